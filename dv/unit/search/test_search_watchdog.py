"""Watchdog reports of the search unit against the model's search."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tdm_model import Job, bittrue as bt, stimulus
import tdm_words as tw
from test_search_fe import Bench, CFG, Entry

EV_WATCHDOG = 8
EV_TIGHTENED = 9
TIMEOUT = 20000


class Prb:
    """One PRB of a job, with the REs that the model's search cuts."""

    def __init__(self, job, prb, count):
        self.job = job
        self.prb = prb
        self.count = count
        self.cut = []
        self.words = []
        self.first_start = None
        self.last_leave = None

    @property
    def name(self):
        return (self.job.tag, self.prb)


class SearchBench(Bench):
    """The whole search unit with a model of the state buffer, the channel buffer and the LLR
    unit's banks."""

    def __init__(self, dut, seed, watermark=0xFFFF, list_stall=0.2):
        super().__init__(dut, seed, re_stall=0.0, watermark=watermark, interval=256)
        self.cfg["watchdog_limit"] = 1
        self.list_stall = list_stall
        self.prbs = []
        self.reports = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        for name in ("re_valid", "re_data", "state_avail", "state_rvalid", "state_rdata",
                     "state_perr", "state_repaired", "chan_free_ready", "chan_oldest",
                     "recompute_ready", "llr_bank_free", "list_ready", "y0_ready", "ended",
                     "abort"):
            getattr(dut, name).value = 0
        dut.cfg.value = tw.pack(CFG, self.cfg)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1

    def add_prb(self, rng, job, prb, count, first_prb=False, last_prb=False):
        """Queue one PRB with its state entry and REs, and mark the REs that the model cuts."""
        generator = np.random.default_rng(rng.randint(0, 1 << 30))
        H = stimulus.rayleigh_channel(generator, job.layers)
        case = stimulus.transmit(generator, H, job, 20.0, count)
        state = bt.prepare(case.H_q, case.nvar_q, job)
        chan_entry = len(self.prbs) % 8
        words = tw.state_words(state, job, prb=prb, chan_entry=chan_entry)
        entry = Entry(words, seq=job.seq, tag=job.tag, prb=prb, chan_entry=chan_entry,
                      job=tw.job_fields(job))
        self.entries.append(entry)
        self.order.add(entry)
        item = Prb(job, prb, count)

        # Every RE is tightened when the watermark is zero, and the search then runs on c >> shift
        c_eff = job.c >> self.cfg["tight_shift"] if self.cfg["watermark"] == 0 else job.c
        for re_idx in range(count):
            _, y_red = bt.frontend(state, case.y_q[re_idx])
            result = bt.search(state, y_red, job, c_eff, self.cfg["watchdog_limit"])
            item.cut.append(result.watchdog)
            first = re_idx == 0
            last = re_idx == count - 1
            item.words.append(tw.pack(tw.RE, {
                "job": tw.job_fields(job), "prb": prb, "re_idx": re_idx,
                "first_of_prb": int(first), "last_of_prb": int(last),
                "first_of_job": int(first and first_prb), "last_of_job": int(last and last_prb),
                "y": [int(v) for pair in case.y_q[re_idx] for v in pair]}))
        self.prbs.append(item)
        return item

    async def run(self, limit=TIMEOUT):
        """Drive every queued RE and collect the tokens and event reports until all have left."""
        dut = self.dut
        self.reads = [None, None]
        self.read_word = None
        llr_valid = [0, 0]
        releases = [0, 0]
        res = [(prb, re_idx) for prb in self.prbs for re_idx in range(prb.count)]
        words = [word for prb in self.prbs for word in prb.words]
        re_index = 0
        re_valid = 0
        tok_index = 0
        cycle = 0
        idle = 0
        while tok_index < len(res) or self.entries:
            await ReadOnly()
            cycle += 1
            idle += 1
            assert idle < limit, f"stuck at token {tok_index} of {len(res)}, RE {re_index}"

            # Mark the start of every PRB
            if re_valid and int(dut.re_ready.value):
                prb, re_idx = res[re_index]
                if re_idx == 0:
                    prb.first_start = cycle
                re_index += 1
                re_valid = 0
                idle = 0

            # Serve the state buffer and the channel entries
            self.sample_state(cycle)
            if int(dut.chan_free_valid.value) and int(dut.chan_free_ready.value):
                self.release_channel(int(dut.chan_free_data.value))

            # Model the LLR unit's banks, released by the closing token of each PRB
            if int(dut.llr_set_valid.value):
                bank = int(dut.llr_wr_bank.value)
                assert not llr_valid[bank], f"LLR bank {bank} set while valid"
                llr_valid[bank] = 1

            # Check every token's watchdog flag against the model
            if int(dut.list_valid.value) and int(dut.list_ready.value):
                got = tw.unpack(tw.TOKEN, int(dut.list_data.value))
                prb, re_idx = res[tok_index]
                assert (got["job"]["tag"], got["prb"], got["re_idx"]) == (*prb.name, re_idx), \
                    f"token {tok_index} is {got['job']['tag']}/{got['prb']}/{got['re_idx']}"
                assert got["flags"]["watchdog"] == int(prb.cut[re_idx]), \
                    f"token {tok_index}: watchdog flag {got['flags']['watchdog']}, model {prb.cut[re_idx]}"
                if got["flags"]["last_of_prb"]:
                    prb.last_leave = cycle
                    releases[got["flags"]["bank"]] += 1
                tok_index += 1
                idle = 0
            for bank in range(2):
                if releases[bank] and llr_valid[bank]:
                    releases[bank] -= 1
                    llr_valid[bank] = 0

            self.sample_events(cycle)

            await RisingEdge(dut.clk)

            # Next inputs
            if not re_valid and re_index < len(res) and self.rng.random() >= self.re_stall:
                re_valid = 1
                dut.re_data.value = words[re_index]
            dut.re_valid.value = re_valid
            self.drive_state(cycle)
            dut.chan_free_ready.value = int(self.rng.random() < 0.7)
            dut.recompute_ready.value = 1
            dut.list_ready.value = int(self.rng.random() >= self.list_stall)
            dut.y0_ready.value = 1
            dut.llr_bank_free.value = (0 if llr_valid[0] else 1) | (0 if llr_valid[1] else 2)
            self.order.drive(dut)
        for _ in range(40):
            await ReadOnly()
            self.sample_events(cycle)
            await RisingEdge(dut.clk)
            cycle += 1
        assert int(dut.busy.value) == 0, "search unit still busy"
        self.dut._log.info("%d tokens match the model's watchdog flags", tok_index)

    def sample_events(self, cycle):
        """Keep every report, with None for a name that holds unknown bits."""
        hits = int(self.dut.event_hit.value)
        if hits:
            info = self.dut.event_info.value
            self.reports.append((cycle, hits, int(info) if info.is_resolvable else None))

    def check_watchdog_reports(self):
        """Every WATCHDOG entry names the job tag and PRB of an RE that the model cuts, while that
        PRB is inside the unit. Every PRB with a cut RE has a report while the PRBs run one at a
        time."""
        names = {prb.name: prb for prb in self.prbs}
        reported = set()
        for cycle, hits, info in self.reports:
            if not (hits >> EV_WATCHDOG) & 1:
                continue
            assert info is not None, f"cycle {cycle}: WATCHDOG entry with unknown bits in its name"
            name = (info >> 9, info & 0x1FF)
            assert name in names, f"cycle {cycle}: WATCHDOG names tag {name[0]} PRB {name[1]}, no such PRB"
            prb = names[name]
            assert any(prb.cut), f"cycle {cycle}: WATCHDOG names tag {name[0]} PRB {name[1]}, which has no cut RE"
            assert prb.first_start is not None and prb.first_start <= cycle <= prb.last_leave, \
                (f"cycle {cycle}: WATCHDOG names tag {name[0]} PRB {name[1]}, inside from cycle "
                 f"{prb.first_start} to {prb.last_leave}")
            reported.add(name)
        return reported


def qpsk_job(layers, tag, seq, first_prb):
    return Job(layers=layers, mods=(0,) * layers, m=8, c=64, adaptive_en=0, tag=tag, seq=seq,
               first_prb=first_prb, prb_count=1)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_watchdog_one_job_at_a_time(dut):
    """Jobs of one PRB, each run alone, with 1 to 8 QPSK layers, M = 8 and a watchdog limit of 1.
    Every WATCHDOG report must name the job and PRB that is running."""
    bench = SearchBench(dut, seed=41)
    await bench.start()
    rng = random.Random(4101)
    tags = rng.sample(range(256), 16)
    first_prbs = rng.sample(range(1, 273), 16)
    with_cut = 0
    for index in range(16):
        layers = 1 + index % 8
        job = qpsk_job(layers, tags[index], index % 16, first_prbs[index])
        prb = bench.add_prb(rng, job, first_prbs[index], 6, first_prb=True, last_prb=True)
        dut._log.info("job tag %d PRB %d, %d layers: model cuts %d of %d REs", job.tag, prb.prb,
                      layers, sum(prb.cut), prb.count)
        await bench.run()
        reported = bench.check_watchdog_reports()
        bench.prbs = []
        bench.reports = []
        if any(prb.cut):
            with_cut += 1
            assert prb.name in reported, f"no WATCHDOG report names tag {job.tag} PRB {prb.prb}"
        else:
            assert not reported, f"WATCHDOG reported for tag {job.tag} PRB {prb.prb} without a cut"
    dut._log.info("%d jobs with cut REs, each named by its own reports", with_cut)
    assert with_cut >= 8, "too few jobs with cut REs"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_watchdog_with_tightened(dut):
    """Back-to-back jobs of several PRBs with every PRB tightened, so that TIGHTENED reports of
    the front end meet the cuts of the stages. Every WATCHDOG report must name a PRB with a cut
    RE that is inside, and every TIGHTENED report the PRB whose first RE starts."""
    bench = SearchBench(dut, seed=42, watermark=0, list_stall=0.4)
    await bench.start()
    rng = random.Random(4202)
    prb_list = []
    for index in range(6):
        layers = rng.choice([4, 6, 8])
        first = rng.randint(0, 260)
        job = Job(layers=layers, mods=tuple(rng.choice([0, 1]) for _ in range(layers)), m=8, c=64,
                  tag=rng.randint(0, 255), seq=index, first_prb=first, prb_count=3)
        for prb in range(3):
            prb_list.append(bench.add_prb(rng, job, first + prb, 8, first_prb=prb == 0,
                                          last_prb=prb == 2))
    await bench.run()
    reported = bench.check_watchdog_reports()
    tightened = [(info >> 9, info & 0x1FF) for _, hits, info in bench.reports
                 if (hits >> EV_TIGHTENED) & 1]
    assert tightened == [prb.name for prb in prb_list], f"TIGHTENED reports name {tightened}"
    both = sum(1 for _, hits, _ in bench.reports
               if (hits >> EV_TIGHTENED) & 1 and (hits >> EV_WATCHDOG) & 1)
    dut._log.info("%d PRBs named by WATCHDOG reports, %d TIGHTENED reports, %d entries with both",
                  len(reported), len(tightened), both)
    assert len(reported) >= len(prb_list) // 2, "too few PRBs named by WATCHDOG reports"
