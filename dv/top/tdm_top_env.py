"""Top-level testbench environment."""

import itertools
import logging
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiResp, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSink, AxiStreamSource)

import tdm_regs as regs
from tdm_model import bittrue, stimulus, stream
from tdm_model.job import Config, Job
from tdm_tb import CLOCK_PERIOD_NS, start

RE_PER_PRB = 144
IN_BYTES = 8
OUT_BYTES = 16

# Output tuser bits
U_FIRST_RE = 0
U_ERASED = 1
U_TIGHT = 2
U_WATCHDOG = 3
U_CLIPPED = 4
U_RANK_DEF = 5
U_CAPPED = 6
U_RECOMPUTED = 7
U_PRB_ERASED = 8
U_FIRST_PRB = 9
U_FIRST_JOB = 10
U_LAST_JOB = 11
U_ABORTED = 12
U_PRB_SHIFT = 13
U_TAG_SHIFT = 22
PRB_FLAG_BITS = (U_RANK_DEF, U_CAPPED, U_RECOMPUTED, U_PRB_ERASED)

# Register values after reset
RESET_VALUES = {
    "ID": regs.ID_VALUE, "STATUS": 1, "IRQ_STATUS": 0, "IRQ_ENABLE": 0,
    "WATCHDOG": regs.WATCHDOG_RESET, "RE_INTERVAL": regs.RE_INTERVAL_RESET,
    "WATERMARK": regs.WATERMARK_RESET, "TIGHT_SHIFT": regs.TIGHT_SHIFT_RESET,
    "LLR_CLIP": regs.LLR_CLIP_RESET, "PUSH_RESULT": 0, "REC0": 0, "LOG_STATUS": 0, "LOG0": 0,
}

IDLE_INPUTS = {
    "s_axil_awvalid": 0, "s_axil_awaddr": 0, "s_axil_awprot": 0, "s_axil_wvalid": 0,
    "s_axil_wdata": 0, "s_axil_wstrb": 0xF, "s_axil_bready": 0, "s_axil_arvalid": 0,
    "s_axil_araddr": 0, "s_axil_arprot": 0, "s_axil_rready": 0,
    "s_axis_ch_tvalid": 0, "s_axis_ch_tdata": 0, "s_axis_ch_tuser": 0, "s_axis_ch_tlast": 0,
    "s_axis_re_tvalid": 0, "s_axis_re_tdata": 0, "s_axis_re_tuser": 0, "s_axis_re_tlast": 0,
    "m_axis_llr_tready": 1,
}


class CheckError(AssertionError):
    pass


# Stimulus

@dataclass
class PrbData:
    H_q: np.ndarray
    nvar_q: int
    y_q: np.ndarray
    erased: bool = False
    re_erased: bool = False
    recomputed: bool = False
    may_recompute: bool = False
    may_erase: bool = False
    erased_res: set = field(default_factory=set)
    header_flags: dict = field(default_factory=dict)


@dataclass
class JobStim:
    job: Job
    prbs: list

    @property
    def prb_numbers(self):
        return [self.job.first_prb + index for index in range(self.job.prb_count)]


def random_job(rng, **fixed):
    layers = fixed.pop("layers", rng.randint(1, 8))
    values = dict(
        layers=layers,
        mods=tuple(rng.randint(0, 3) for _ in range(8)),
        m=rng.randint(1, 8),
        c=rng.randint(16, 255),
        adaptive_en=0,
        lll_en=0,
        delta=rng.randint(50, 99),
        swap_cap=rng.randint(0, 255),
        llr_scale=rng.randint(4, 64),
        tag=rng.randint(0, 255),
        first_prb=rng.randint(0, 260),
        prb_count=2,
    )
    values.update(fixed)
    return Job(**values)


def allow_replays(stims, job_index, prb_index, count=4):
    """Let the PRBs that follow a state parity hit carry the recomputed flag.

    A recompute drops and replays every PRB that is still in preprocessing, which is at
    most four PRBs behind the one hit, in its own job or in later ones.
    """
    after = [prb for stim in stims[job_index:] for prb in stim.prbs][prb_index + 1:]
    for prb in after[:count]:
        prb.may_recompute = True


def make_stimulus(job, seed, ebn0_db=20.0, channel=None, junk_columns=True, entry_power=None):
    """Random channels, symbols and noise for every PRB of a job."""
    rng = np.random.default_rng(seed)
    prbs = []
    power = stimulus.ENTRY_POWER if entry_power is None else entry_power
    for _ in range(job.prb_count):
        H = channel(rng, job) if channel else stimulus.rayleigh_channel(rng, job.layers, power)
        case = stimulus.transmit(rng, H, job, ebn0_db, RE_PER_PRB, power)
        H_q = case.H_q.copy()

        # Fill the columns past the layer count, which the block must ignore
        if junk_columns and job.layers < 8:
            junk = rng.integers(-(1 << 15), 1 << 15, (8, 8 - job.layers, 2))
            H_q[:, job.layers:] = junk
        prbs.append(PrbData(H_q=H_q, nvar_q=case.nvar_q, y_q=case.y_q))
    return JobStim(job=job, prbs=prbs)


# Beat builders

def channel_beats(prb, prb_number, tag, start_of_job):
    """The 33 channel beats of a PRB as [tdata, tuser, tlast]."""
    beats = stream.channel_beats(prb.H_q, prb.nvar_q, prb_number, soj=start_of_job, tag=tag)
    return [[beat.tdata, beat.tuser, beat.tlast] for beat in beats]


def re_beats(prb, prb_number, tag, start_of_job):
    """The 576 RE beats of a PRB as [tdata, tuser, tlast]."""
    beats = stream.re_beats(prb.y_q, prb_number, soj=start_of_job, tag=tag)
    return [[beat.tdata, beat.tuser, beat.tlast] for beat in beats]


def frame_of(beats):
    """One AXI4-Stream frame that ends on the beat with tlast, tuser given per byte."""
    data = bytearray()
    users = []
    for tdata, tuser, _ in beats:
        data += int(tdata).to_bytes(IN_BYTES, "little")
        users += [tuser] * IN_BYTES
    return AxiStreamFrame(bytes(data), tuser=users)


def frames_of(beats):
    """Split a beat list into frames at every tlast, and a trailing frame without one."""
    frames = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat[2]:
            frames.append(current)
            current = []
    if current:
        frames.append(current)
    return frames


def clock_cycle():
    """Cycle number of the current simulation time, the same in every coroutine."""
    return int(get_sim_time(unit="ns")) // CLOCK_PERIOD_NS


class BeatSource:
    """Drives one input stream a beat at a time and keeps the cycle of every transfer."""

    def __init__(self, dut, prefix):
        self.clock = dut.clk
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.beats = deque()
        self.current = None
        self.taken = []
        cocotb.start_soon(self._run())

    def send_beats(self, beats):
        self.beats.extend(tuple(beat) for beat in beats)

    def clear(self):
        """Drop every beat not yet offered. An offered beat stays valid until it is taken."""
        self.beats.clear()

    def empty(self):
        return not self.beats and self.current is None

    def idle(self):
        return self.empty()

    def set_pause_generator(self, generator):
        if generator is not None:
            raise CheckError("a beat source runs without pauses")

    def starts_taken(self):
        """(cycle, tag) of every start-of-job beat taken."""
        return [(cycle, (tuser >> stream.TAG_SHIFT) & 0xFF) for cycle, tuser, _ in self.taken
                if tuser & stream.SOJ]

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            if self.current is not None and int(self.tready.value):
                self.taken.append((clock_cycle(), self.current[1], self.current[2]))
                self.current = None
            if self.current is None and self.beats:
                self.current = self.beats.popleft()
                self.tdata.value = int(self.current[0])
                self.tuser.value = int(self.current[1])
                self.tlast.value = int(self.current[2])
                self.tvalid.value = 1
            elif self.current is None:
                self.tvalid.value = 0
                self.tlast.value = 0


# Expected output

@dataclass
class ExpectedRe:
    job: "JobExpect"
    prb_index: int
    prb_number: int
    re_index: int
    erased: bool


class PrbExpect:
    def __init__(self, job_stim, index, cfg):
        self.stim = job_stim.prbs[index]
        self.job = job_stim.job
        self.cfg = cfg
        self.number = job_stim.job.first_prb + index
        self._states = {}
        self._normal = {}
        self.output_taken = False
        self.seen_recomputed = None
        self.seen_erased = None

    def state_for(self, recomputed=False):
        """Model state of the PRB, with the recompute swap cap when the output says so."""
        recomputed = bool(recomputed)
        if recomputed not in self._states:
            self._states[recomputed] = bittrue.prepare(self.stim.H_q, self.stim.nvar_q, self.job,
                                                       erased=self.stim.erased,
                                                       recomputed=recomputed)
        return self._states[recomputed]

    @property
    def state(self):
        return self.state_for(self.stim.recomputed)

    @property
    def erased(self):
        return bool(self.stim.erased or self.state.erased or self.seen_erased)

    def take_output_flags(self, recomputed, erased):
        """Keep the flags that only the output can tell from the PRB's first RE."""
        if not self.output_taken:
            self.output_taken = True
            self.seen_recomputed = recomputed if self.stim.may_recompute else None
            self.seen_erased = erased if self.may_erase_capped() else None

    def may_erase_capped(self):
        """A recompute ended by its own cap may erase the PRB, but never an uncapped one."""
        return bool(self.stim.may_erase and self.job.swap_cap > bittrue.RECOMPUTE_CAP
                    and self.state_for(True).capped)

    def flags(self):
        """PRB flags in tuser. An RE-stream erasure leaves the state flags open."""
        recomputed = int(self.stim.recomputed)
        if self.stim.may_recompute and self.seen_recomputed is not None:
            recomputed = int(self.seen_recomputed)
        if self.erased:
            # A clean header with the same flips in both stores keeps its flags on an erased PRB
            flags = {U_RANK_DEF: 0, U_CAPPED: 0, U_RECOMPUTED: recomputed, U_PRB_ERASED: 1}
            flags.update(self.stim.header_flags)
            return flags
        if self.stim.re_erased:
            return {}
        state = self.state_for(recomputed)
        return {U_RANK_DEF: int(state.rank_def), U_CAPPED: int(state.prb_capped),
                U_RECOMPUTED: recomputed, U_PRB_ERASED: 0}

    def result(self, re_index, tightened, recomputed_seen=None):
        """LLR bytes, watchdog flag and clip count of one RE."""
        recomputed = bool(self.stim.recomputed if recomputed_seen is None else recomputed_seen)
        state = self.state_for(recomputed)
        if not tightened:
            if recomputed not in self._normal:
                out, fired, clips, _ = bittrue.detect_batch(state, self.stim.y_q, self.job,
                                                            self.cfg, None)
                self._normal[recomputed] = (out, fired, clips)
            out, fired, clips = self._normal[recomputed]
            return out[re_index], bool(fired[re_index]), int(clips[re_index])
        out, fired, clips, _ = bittrue.detect_batch(state, self.stim.y_q[re_index:re_index + 1],
                                                    self.job, self.cfg, np.array([True]))
        return out[0], bool(fired[0]), int(clips[0])


class JobExpect:
    def __init__(self, job_stim, cfg):
        self.stim = job_stim
        self.job = job_stim.job
        self.prbs = [PrbExpect(job_stim, index, cfg) for index in range(len(job_stim.prbs))]
        self.aborted = False
        self.done = Event()
        self.seen = 0
        self.erased_seen = 0
        self.clip_sum = 0
        self.flagged = False
        self.prb_counts = {U_CAPPED: 0, U_RECOMPUTED: 0, U_RANK_DEF: 0, U_PRB_ERASED: 0}
        self.prbs_started = set()
        self.tightened = 0
        self.res_expected = 0
        self.captured = []

    def record(self):
        if self.aborted:
            status = regs.STATUS_ABORTED
        elif self.flagged:
            status = regs.STATUS_FLAGGED
        else:
            status = regs.STATUS_OK
        return {
            "tag": self.job.tag,
            "status": status,
            "re_count": self.seen,
            "erased_count": self.erased_seen,
            "clip_count": self.clip_sum,
            "capped_prbs": self.prb_counts[U_CAPPED],
            "recomputed_prbs": self.prb_counts[U_RECOMPUTED],
            "rank_def_prbs": self.prb_counts[U_RANK_DEF],
            "erased_prbs": self.prb_counts[U_PRB_ERASED],
        }


@dataclass
class OutRe:
    data: bytes
    keeps: list
    users: list
    tlast: bool


def bit(value, index):
    return (value >> index) & 1


class Scoreboard:
    """Checks every RE that leaves against the model, once and in order."""

    def __init__(self, log):
        self.log = log
        self.queue = deque()
        self.jobs = deque()
        self.checked = 0

    def add_job(self, job_expect, res=None):
        self.jobs.append(job_expect)
        for prb_index, prb in enumerate(job_expect.prbs):
            for re_index in range(RE_PER_PRB):
                if res is not None and (prb_index, re_index) not in res:
                    continue
                erased = prb.stim.erased or prb.stim.re_erased or re_index in prb.stim.erased_res
                self.queue.append(ExpectedRe(job_expect, prb_index, prb.number, re_index, erased))
                job_expect.res_expected += 1
        if job_expect.res_expected == 0:
            job_expect.done.set()

    def clear(self):
        self.queue.clear()
        self.jobs.clear()

    def _fail(self, expected, message):
        job = expected.job.job if expected else None
        where = (f"job tag {job.tag} layers {job.layers} mods {job.mods[:job.layers]} "
                 f"PRB {expected.prb_number} RE {expected.re_index}") if expected else "no RE expected"
        raise CheckError(f"{where}: {message}")

    def drop_aborted(self, job_expect):
        """Forget the REs of an aborted job that never left."""
        while self.queue and self.queue[0].job is job_expect:
            self.queue.popleft()
        job_expect.done.set()

    def check(self, out):
        users = out.users
        first = users[0]
        tag = (first >> U_TAG_SHIFT) & 0xFF

        # Skip what an abort cut off
        while self.queue and self.queue[0].job.aborted and tag != self.queue[0].job.job.tag:
            self.drop_aborted(self.queue[0].job)
        if not self.queue:
            self._fail(None, f"unexpected RE with tuser {first:#010x}")
        expected = self.queue.popleft()
        job_expect = expected.job
        job = job_expect.job
        prb = job_expect.prbs[expected.prb_index]

        # Beat count and tkeep
        beats = job.beats
        if len(users) != beats:
            self._fail(expected, f"{len(users)} beats, expected {beats}")
        tail = job.bits - OUT_BYTES * (beats - 1)
        for index, keep in enumerate(out.keeps):
            want = (1 << OUT_BYTES) - 1 if index < beats - 1 else (1 << tail) - 1
            if keep != want:
                self._fail(expected, f"beat {index} tkeep {keep:#06x}, expected {want:#06x}")

        # RE flags taken from the output
        tightened = bit(first, U_TIGHT)
        recomputed = bit(first, U_RECOMPUTED)
        aborted = bit(first, U_ABORTED)
        erased = bit(first, U_ERASED)
        if aborted and not job_expect.aborted:
            self._fail(expected, "aborted flag on a job that was not aborted")

        # Expected bytes and flags
        want_user = {U_TAG_SHIFT: job.tag, U_PRB_SHIFT: expected.prb_number}
        flags = {}
        if aborted:
            want_bytes = [0] * job.bits
            flags[U_ERASED] = 1
        else:
            prb.take_output_flags(recomputed, bit(first, U_PRB_ERASED))
            prb_flags = prb.flags()
            flags.update(prb_flags)
            if expected.erased or prb.erased:
                want_bytes = [0] * job.bits
                flags.update({U_ERASED: 1, U_WATCHDOG: 0, U_CLIPPED: 0})
                clips = 0
            else:
                llr, fired, clips = prb.result(expected.re_index, tightened, recomputed)
                want_bytes = [int(value) & 0xFF for value in llr[:job.bits]]
                flags.update({U_ERASED: 0, U_WATCHDOG: int(fired), U_CLIPPED: int(clips > 0)})
            job_expect.clip_sum += clips
        if job_expect.aborted and not aborted and erased and not (expected.erased or prb.erased):
            self._fail(expected, "erased without the aborted flag")

        data = list(out.data)
        seen_bytes = data[:job.bits]
        if seen_bytes != want_bytes:
            self._fail(expected, f"LLR bytes differ with tuser {first:#010x}\n  expected {want_bytes}\n"
                       f"  seen     {seen_bytes}")
        if any(data[job.bits:]):
            self._fail(expected, "bytes past the RE's LLRs are not zero")

        # Sideband on every beat
        first_left = expected.prb_index not in job_expect.prbs_started
        first_of_prb = expected.re_index == 0
        last_of_prb = expected.re_index == RE_PER_PRB - 1
        first_of_job = first_of_prb and expected.prb_index == 0
        last_of_job = last_of_prb and expected.prb_index == job.prb_count - 1
        for index, user in enumerate(users):
            want = {U_FIRST_RE: int(index == 0), U_FIRST_PRB: int(index == 0 and first_of_prb),
                    U_FIRST_JOB: int(index == 0 and first_of_job), U_ABORTED: aborted}
            if not job_expect.aborted:
                want[U_LAST_JOB] = int(index == beats - 1 and last_of_job)
            want.update(flags)
            for position, value in want.items():
                if bit(user, position) != value:
                    self._fail(expected, f"beat {index} tuser {user:#010x}: bit {position} is "
                               f"{bit(user, position)}, expected {value}")
            if bit(user, U_TIGHT) != tightened:
                self._fail(expected, f"beat {index} tightened flag differs within the RE")
            if (user >> U_PRB_SHIFT) & 0x1FF != expected.prb_number:
                self._fail(expected, f"beat {index} PRB field {(user >> U_PRB_SHIFT) & 0x1FF}")
            if (user >> U_TAG_SHIFT) & 0xFF != job.tag:
                self._fail(expected, f"beat {index} tag field {(user >> U_TAG_SHIFT) & 0xFF}")
            if user >> 30:
                self._fail(expected, f"beat {index} reserved tuser bits set")

        # tlast closes every PRB, or a PRB cut by an abort
        if job_expect.aborted:
            if last_of_prb and not out.tlast:
                self._fail(expected, "tlast missing on the last RE of the PRB")
        elif out.tlast != last_of_prb:
            self._fail(expected, f"tlast is {int(out.tlast)}, expected {int(last_of_prb)}")

        job_expect.captured.append((expected.prb_index, expected.re_index, seen_bytes))

        # Counts for the completion record
        job_expect.prbs_started.add(expected.prb_index)
        job_expect.seen += 1
        if erased:
            job_expect.erased_seen += 1
        if tightened:
            job_expect.tightened += 1
        if erased or tightened or bit(first, U_WATCHDOG) or any(bit(first, b) for b in PRB_FLAG_BITS):
            job_expect.flagged = True
        if first_left:
            for position in job_expect.prb_counts:
                job_expect.prb_counts[position] += bit(first, position)
        self.checked += 1
        if job_expect.seen == job_expect.res_expected:
            job_expect.done.set()


# Environment

async def setup(dut, seed, input_gaps=0.2, backpressure=0.3):
    """Start the environment, check the ID register and set random pauses."""
    env = TopEnv(dut, seed)
    await env.start()
    identifier = await env.read(regs.ID)
    if identifier != regs.ID_VALUE:
        raise CheckError(f"ID reads {identifier:#010x}")
    env.set_pauses(input_gaps, backpressure)
    return env


class TopEnv:
    def __init__(self, dut, seed=1, name="top"):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = logging.getLogger(f"cocotb.{name}")
        self.log.setLevel(logging.INFO)
        self.cfg = Config()
        self.cycle = 0
        self.accepted_pushes = 0
        self.pushes = 0
        self.scoreboard = Scoreboard(self.log)
        self.stall_limit = 30000
        self.last_record = None
        self.res_left = {}

    async def start(self, reset_cycles=8, beat_sources=False):
        dut = self.dut
        await start(dut, IDLE_INPUTS, reset_cycles)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        if beat_sources:
            self.ch_source = BeatSource(dut, "s_axis_ch")
            self.re_source = BeatSource(dut, "s_axis_re")
        else:
            self.ch_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_ch"), dut.clk,
                                             dut.rst_n, reset_active_level=False)
            self.re_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_re"), dut.clk,
                                             dut.rst_n, reset_active_level=False)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_llr"), dut.clk,
                                  dut.rst_n, reset_active_level=False)

        # Quiet the per-frame messages of the bus models
        prefix = f"cocotb.{dut._name}."
        for name in list(logging.root.manager.loggerDict):
            if name.startswith(prefix):
                logging.getLogger(name).setLevel(logging.WARNING)
        cocotb.start_soon(self._count_cycles())
        cocotb.start_soon(self._monitor())
        await RisingEdge(dut.clk)

    # Background tasks

    async def _count_cycles(self):
        dut = self.dut
        last_progress = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            moved = False
            for prefix in ("s_axis_ch", "s_axis_re", "m_axis_llr"):
                if int(getattr(dut, f"{prefix}_tvalid").value) and int(getattr(dut, f"{prefix}_tready").value):
                    moved = True
            if moved or self.idle_expected():
                last_progress = self.cycle
            elif self.cycle - last_progress > self.stall_limit:
                await self._report_stall()

    async def _report_stall(self):
        """Read the status registers of a block that stopped moving, then fail."""
        status = await self.status()
        events = [await self.read(regs.event_count(k)) for k in range(regs.EV_CLASSES)]
        busy = [await self.read(address) for address in (regs.PERF_QR_PRBS, regs.PERF_LLL_PRBS,
                                                         regs.PERF_RES_OUT)]
        raise CheckError(f"no stream transfer for {self.stall_limit} cycles at cycle {self.cycle} "
                         f"with {len(self.scoreboard.queue)} REs still expected, STATUS {status}, "
                         f"event counts {events}, PRBs done by QR and LLL and REs out {busy}")

    def limit_cycles(self, limit):
        """Fail the test once it runs past a fixed number of cycles."""
        async def watch():
            while self.cycle <= limit:
                await ClockCycles(self.dut.clk, 500)
            raise CheckError(f"test still running after its budget of {limit} cycles")
        cocotb.start_soon(watch())

    def idle_expected(self):
        return not self.scoreboard.queue and self.ch_source.empty() and self.re_source.empty()

    async def _monitor(self):
        while True:
            frame = await self.sink.recv(compact=False)
            beats = len(frame.tdata) // OUT_BYTES
            current = None
            for index in range(beats):
                data = bytes(frame.tdata[OUT_BYTES * index:OUT_BYTES * (index + 1)])
                keep = sum(frame.tkeep[OUT_BYTES * index + lane] << lane for lane in range(OUT_BYTES))
                user = frame.tuser[OUT_BYTES * index]
                if bit(user, U_FIRST_RE):
                    if current is not None:
                        self.scoreboard.check(current)
                    current = OutRe(data=b"", keeps=[], users=[], tlast=False)
                elif current is None:
                    raise CheckError(f"output beat without a first-beat flag, tuser {user:#010x}")
                current.data += data
                current.keeps.append(keep)
                current.users.append(user)
            if current is not None:
                current.tlast = True
                self.scoreboard.check(current)
            if self.scoreboard.checked and self.scoreboard.checked % 576 == 0:
                self.log.info("checked %d REs", self.scoreboard.checked)

    # Streams

    def count_output(self):
        """Count the REs that leave, by tag, as their first beats are taken."""
        async def watch():
            dut = self.dut
            while True:
                await RisingEdge(dut.clk)
                if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tready.value):
                    user = int(dut.m_axis_llr_tuser.value)
                    if bit(user, U_FIRST_RE):
                        tag = (user >> U_TAG_SHIFT) & 0xFF
                        self.res_left[tag] = self.res_left.get(tag, 0) + 1
        cocotb.start_soon(watch())

    def set_pauses(self, input_gaps=0.0, backpressure=0.0, length=64):
        """Random pause patterns on both inputs and random backpressure on the output."""
        def pattern(probability):
            if probability <= 0:
                return None
            return itertools.cycle([int(self.rng.random() < probability) for _ in range(length)])
        self.ch_source.set_pause_generator(pattern(input_gaps))
        self.re_source.set_pause_generator(pattern(input_gaps))
        self.sink.set_pause_generator(pattern(backpressure))

    def hold_output(self, hold):
        self.sink.pause = hold

    # Registers

    async def write(self, address, value):
        response = await self.axil.write(address, int(value).to_bytes(4, "little"))
        if response.resp != AxiResp.OKAY:
            raise CheckError(f"write to {address:#05x} answered {response.resp}")

    async def read(self, address):
        response = await self.axil.read(address, 4)
        if response.resp != AxiResp.OKAY:
            raise CheckError(f"read of {address:#05x} answered {response.resp}")
        return int.from_bytes(response.data, "little")

    async def configure(self, **settings):
        registers = {"watchdog_limit": regs.WATCHDOG, "re_interval": regs.RE_INTERVAL,
                     "watermark": regs.WATERMARK, "tight_shift": regs.TIGHT_SHIFT,
                     "llr_clip": regs.LLR_CLIP}
        for name, value in settings.items():
            await self.write(registers[name], value)
            setattr(self.cfg, name, value)

    @staticmethod
    def descriptor(job):
        mods = 0
        for layer in range(8):
            mods |= (job.mods[layer] & 3) << (2 * layer)
        word0 = (regs.put(job.tag, "DESC0_TAG") | regs.put(job.layers, "DESC0_LAYERS")
                 | regs.put(job.m, "DESC0_M") | regs.put(job.delta, "DESC0_DELTA")
                 | (regs.DESC0_ADAPTIVE_EN if job.adaptive_en else 0)
                 | (regs.DESC0_LLL_EN if job.lll_en else 0))
        word1 = regs.put(job.first_prb, "DESC1_FIRST_PRB") | regs.put(job.prb_count, "DESC1_PRB_COUNT")
        word2 = mods | regs.put(job.c, "DESC2_C") | regs.put(job.swap_cap, "DESC2_SWAP_CAP")
        word3 = regs.put(job.llr_scale, "DESC3_LLR_SCALE")
        return [word0, word1, word2, word3]

    async def push_words(self, words, tag, expect_reason=0):
        for index, word in enumerate(words):
            await self.write(regs.DESC0 + 4 * index, word)
        await self.write(regs.PUSH, 0)
        result = await self.read(regs.PUSH_RESULT)
        self.pushes += 1
        reason = regs.field(result, "PUSH_RESULT_REASON")
        seq = regs.field(result, "PUSH_RESULT_SEQ")
        if reason != expect_reason:
            raise CheckError(f"push of tag {tag} gave reason {reason}, expected {expect_reason}")
        want_seq = self.accepted_pushes % 16 if reason == 0 else 0
        if seq != want_seq:
            raise CheckError(f"push of tag {tag} gave sequence {seq}, expected {want_seq}")
        if regs.field(result, "PUSH_RESULT_TAG") != tag:
            raise CheckError(f"push result tag {regs.field(result, 'PUSH_RESULT_TAG')}, expected {tag}")
        if regs.field(result, "PUSH_RESULT_COUNT") != self.pushes % 256:
            raise CheckError(f"push count {regs.field(result, 'PUSH_RESULT_COUNT')}, "
                             f"expected {self.pushes % 256}")
        if reason == 0:
            self.accepted_pushes += 1
        return reason, seq

    async def push(self, job, expect_reason=0):
        reason, seq = await self.push_words(self.descriptor(job), job.tag, expect_reason)
        job.seq = seq
        return reason

    def expect(self, job_stim, res=None):
        job_expect = JobExpect(job_stim, self.cfg)
        self.scoreboard.add_job(job_expect, res)
        return job_expect

    def job_beats(self, job_stim):
        job = job_stim.job
        channel = []
        received = []
        for index, prb in enumerate(job_stim.prbs):
            number = job.first_prb + index
            channel.append(channel_beats(prb, number, job.tag, index == 0))
            received.append(re_beats(prb, number, job.tag, index == 0))
        return channel, received

    def send_beats(self, source, prbs):
        beats = [beat for prb in prbs for beat in prb]
        if isinstance(source, BeatSource):
            source.send_beats(beats)
            return

        # Frame the whole job at once, because the source closes every frame with tlast and
        # a PRB without tlast must run into the next one
        for frame_beats in frames_of(beats):
            source.send_nowait(frame_of(frame_beats))

    def send(self, job_stim, channel=None, received=None):
        built_channel, built_received = self.job_beats(job_stim)
        self.send_beats(self.ch_source, channel if channel is not None else built_channel)
        self.send_beats(self.re_source, received if received is not None else built_received)

    async def run_job(self, job_stim, timeout=None):
        """Push, stream and check one job and its completion record."""
        job = job_stim.job
        self.log.info("job tag %d: %d layers, mods %s, M %d, C %d, adaptive %d, LLL %d, PRBs %d+%d",
                      job.tag, job.layers, job.mods[:job.layers], job.m, job.c, job.adaptive_en,
                      job.lll_en, job.first_prb, job.prb_count)
        await self.push(job)
        job_expect = self.expect(job_stim)
        self.send(job_stim)
        await self.check_record(job_expect, timeout)
        return job_expect

    async def abort(self, flush=False):
        """Write an abort and return the cycle in which the write took effect.

        The B response of an abort write is offered two cycles after the write takes effect.
        """
        dut = self.dut
        response = []

        async def watch():
            while True:
                await RisingEdge(dut.clk)
                if int(dut.s_axil_bvalid.value):
                    response.append(clock_cycle())
                    return
        watcher = cocotb.start_soon(watch())
        await self.write(regs.CONTROL, regs.CONTROL_ABORT | (regs.CONTROL_FLUSH if flush else 0))
        if not response:
            watcher.cancel()
            raise CheckError("no B response seen for the abort write")
        return response[0] - 2

    # Completion records

    async def read_record(self, timeout=None):
        limit = timeout or self.record_timeout()
        start_cycle = self.cycle
        while True:
            word0 = await self.read(regs.REC0)
            if word0 & regs.REC0_VALID:
                break
            if self.cycle - start_cycle > limit:
                raise CheckError(f"no completion record within {limit} cycles")
            await ClockCycles(self.dut.clk, 50)
        words = [word0] + [await self.read(regs.REC0 + 4 * index) for index in range(1, 5)]
        await self.write(regs.REC_POP, 0)
        prb_mask = (1 << regs.REC_PRBS_WIDTH) - 1
        return {
            "tag": regs.field(words[0], "REC0_TAG"),
            "status": regs.field(words[0], "REC0_STATUS"),
            "re_count": regs.field(words[1], "REC1_RE_COUNT"),
            "erased_count": regs.field(words[1], "REC1_ERASED_COUNT"),
            "clip_count": regs.field(words[2], "REC2_CLIP_COUNT"),
            "capped_prbs": (words[3] >> regs.REC3_CAPPED_SHIFT) & prb_mask,
            "recomputed_prbs": (words[3] >> regs.REC3_RECOMPUTED_SHIFT) & prb_mask,
            "rank_def_prbs": (words[4] >> regs.REC4_RANK_DEF_SHIFT) & prb_mask,
            "erased_prbs": (words[4] >> regs.REC4_ERASED_SHIFT) & prb_mask,
        }

    def record_timeout(self):
        pending = len(self.scoreboard.queue)
        return 40000 + 40 * pending

    async def check_record(self, job_expect, timeout=None):
        record = await self.read_record(timeout)
        if job_expect.aborted:
            await ClockCycles(self.dut.clk, 10)
            self.scoreboard.drop_aborted(job_expect)
        else:
            await self.wait_event(job_expect.done, 2000, f"REs of job tag {job_expect.job.tag}")
        want = job_expect.record()
        self.last_record = record
        if record != want:
            differ = {key: (want[key], record[key]) for key in want if want[key] != record[key]}
            raise CheckError(f"completion record of tag {job_expect.job.tag} differs "
                             f"(field: expected, seen) {differ}")
        self.log.info("record of tag %d: %s, %d REs, %d erased, %d clipped components",
                      record["tag"], ("OK", "FLAGGED", "ABORTED", "?")[record["status"]],
                      record["re_count"], record["erased_count"], record["clip_count"])
        return record

    async def wait_event(self, event, cycles, what):
        start_cycle = self.cycle
        while not event.is_set():
            if self.cycle - start_cycle > cycles:
                raise CheckError(f"{what} did not arrive within {cycles} cycles")
            await RisingEdge(self.dut.clk)

    # Status

    async def status(self):
        value = await self.read(regs.STATUS)
        return {"idle": regs.field(value, "STATUS_IDLE"), "queued": regs.field(value, "STATUS_QUEUED"),
                "running": regs.field(value, "STATUS_RUNNING"),
                "records": regs.field(value, "STATUS_RECORDS")}

    async def wait_idle(self, limit=20000):
        """Poll STATUS until it reads idle and return the cycles that took."""
        start_cycle = self.cycle
        while True:
            status = await self.status()
            if status["idle"]:
                return self.cycle - start_cycle
            if self.cycle - start_cycle > limit:
                raise CheckError(f"block not idle within {limit} cycles: {status}")

    async def finish(self):
        """Check that nothing is left over and the block is idle."""
        if self.scoreboard.queue:
            raise CheckError(f"{len(self.scoreboard.queue)} REs never left")
        await ClockCycles(self.dut.clk, 20)
        status = await self.status()
        if not status["idle"] or status["queued"] or status["running"]:
            raise CheckError(f"block not idle at the end: {status}")
        self.log.info("done after %d cycles, %d REs checked", self.cycle, self.scoreboard.checked)

    # Reset

    READY_OUTPUTS = ("s_axis_ch_tready", "s_axis_re_tready", "s_axil_awready", "s_axil_wready",
                     "s_axil_arready")
    VALID_OUTPUTS = ("m_axis_llr_tvalid", "s_axil_bvalid", "s_axil_rvalid", "irq")

    async def reset(self, cycles=4, access=None, valid="s_axil_arvalid"):
        """Hold reset, check that every port is closed, and release it as an access starts."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.ch_source.clear()
        self.re_source.clear()
        self.scoreboard.clear()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in self.READY_OUTPUTS + self.VALID_OUTPUTS:
                if int(getattr(dut, name).value):
                    raise CheckError(f"{name} is high during reset")
        await RisingEdge(dut.clk)
        self.sink.clear()
        task = None
        if access is not None:
            task = cocotb.start_soon(access)
            await RisingEdge(getattr(dut, valid))
        dut.rst_n.value = 1
        self.accepted_pushes = 0
        self.pushes = 0
        self.cfg = Config()
        return task


async def check_after_reset(env, cycles=4):
    """Release reset as an ID read starts, then check a write and the reset values."""
    read = await env.reset(cycles=cycles, access=env.read(regs.ID))
    identifier = await read
    if identifier != regs.ID_VALUE:
        raise CheckError(f"first read after reset returned {identifier:#010x}")

    # Write in the first cycles as well
    await env.write(regs.IRQ_ENABLE, 0xF)
    if await env.read(regs.IRQ_ENABLE) != 0xF:
        raise CheckError("IRQ_ENABLE write after reset lost")
    await env.write(regs.IRQ_ENABLE, 0)

    # Check the reset values
    for name, value in RESET_VALUES.items():
        seen = await env.read(getattr(regs, name))
        if seen != value:
            raise CheckError(f"{name} reads {seen:#010x} after reset, expected {value:#010x}")
    for k in range(regs.EV_CLASSES):
        if await env.read(regs.event_count(k)):
            raise CheckError(f"EVENT_COUNT[{k}] not cleared by reset")


# Port watching

class TransferLog:
    """Cycle, tuser and tlast of every transfer on one stream port."""

    def __init__(self, env, prefix):
        self.env = env
        self.prefix = prefix
        self.cycles = []
        self.users = []
        self.lasts = []
        cocotb.start_soon(self._run())

    def __len__(self):
        return len(self.cycles)

    async def _run(self):
        dut = self.env.dut
        valid = getattr(dut, f"{self.prefix}_tvalid")
        ready = getattr(dut, f"{self.prefix}_tready")
        user = getattr(dut, f"{self.prefix}_tuser")
        last = getattr(dut, f"{self.prefix}_tlast")
        while True:
            await RisingEdge(dut.clk)
            if int(valid.value) and int(ready.value):
                self.cycles.append(self.env.cycle)
                self.users.append(int(user.value))
                self.lasts.append(int(last.value))


def watch_output(env, callback):
    """Hand every RE that leaves to a callback before the scoreboard checks it."""
    check = env.scoreboard.check

    def watched(out):
        callback(out)
        check(out)
    env.scoreboard.check = watched


async def pop_log_entry(env):
    """Pop the oldest error-log entry as a dictionary, or return None on an empty log."""
    word0 = await env.read(regs.LOG0)
    if not word0 & regs.LOG0_VALID:
        return None
    word1 = await env.read(regs.LOG1)
    await env.write(regs.LOG_POP, 0)
    return {"events": regs.field(word0, "LOG0_EVENTS"), "source": regs.field(word0, "LOG0_SOURCE"),
            "reason": regs.field(word0, "LOG0_REASON"), "prb": regs.field(word1, "LOG1_PRB"),
            "tag": regs.field(word1, "LOG1_TAG")}


async def drain_log(env):
    entries = []
    while (entry := await pop_log_entry(env)) is not None:
        entries.append(entry)
    return entries


def watch_read_data(env):
    """Fail on a register read whose data has unknown bits, before the bus model takes it."""
    async def watch():
        dut = env.dut
        address = None
        while True:
            await FallingEdge(dut.clk)
            if dut.s_axil_arvalid.value == 1 and dut.s_axil_arready.value == 1:
                address = int(dut.s_axil_araddr.value)
            if dut.s_axil_rvalid.value == 1 and not dut.s_axil_rdata.value.is_resolvable:
                where = "an unknown address" if address is None else f"{address:#05x}"
                raise CheckError(f"read of {where} returns unknown bits {dut.s_axil_rdata.value}")
    cocotb.start_soon(watch())
