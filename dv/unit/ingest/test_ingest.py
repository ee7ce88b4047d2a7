"""Ingest unit tests against the framing rules model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from ingest_rules import (
    CH_BEATS,
    CHAN_ENTRY_FIELDS,
    CHAN_OLDEST_FIELDS,
    JOB_FIELDS,
    PRB_BEATS_RE,
    PRB_INFO_FIELDS,
    RE_BEATS,
    RE_FIELDS,
    RE_PER_PRB,
    ChannelEntries,
    Job,
    apply_rules,
    expected_records,
    expected_tokens,
    job_beats,
    pack,
    prb_beats,
    unpack,
)

CLOCK_NS = 2
EV_FRAMING_CH = 0
EV_FRAMING_RE = 1
EV_PARITY_RE = 3
TIMEOUT_CYCLES = 200_000
OLDEST_ERRORS_LOGGED = 10


def beats_to_frames(beats):
    """Cut a beat list into frames at every tlast, so that the source drives tlast as listed."""
    frames = []
    data = bytearray()
    users = []
    for beat in beats:
        data += beat.data.to_bytes(8, "little")
        users += [beat.user] * 8
        if beat.last:
            frames.append(AxiStreamFrame(bytes(data), tuser=users))
            data = bytearray()
            users = []
    if data:
        raise ValueError("beat list must end with tlast")
    return frames


def pause_pattern(rng, busy_rate):
    """Endless random pause pattern for a source."""
    while True:
        yield rng.random() < busy_rate


class Env:
    """Drives the ingest ports around one test: sources, job queue, channel reader, freer and sink."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.prb_ready_rate = 0.7
        self.re_ready_rate = 0.7
        self.read_gap_rate = 0.2
        self.free_delay = (0, 20)
        self.free_by_name = False
        self.auto_free = True
        self.free_after_res = False
        self.record_delay = 0
        self.record_limit = None
        self.seq_counter = 0
        self.cycle = 0
        self.oldest_checks = 0
        self.oldest_named = 0
        self.oldest_erased = 0
        self.oldest_errors = []
        self.oldest_seen = []
        self.clear()

    def clear(self):
        """Forget every job and output, as a reset does."""
        self.queue = []
        self.started = []
        self.closed = set()
        self.ended = set()
        self.records_due = []
        self.records = []
        self.records_to_read = []
        self.tokens = []
        self.read_words = []
        self.events = {EV_FRAMING_CH: 0, EV_FRAMING_RE: 0, EV_PARITY_RE: 0}
        self.event_infos = {EV_FRAMING_CH: [], EV_FRAMING_RE: [], EV_PARITY_RE: []}
        self.parity_hits = []
        self.collisions = 0
        self.wait = 0
        self.longest_wait = 0
        self.abort_requests = []
        self.abort_write = False
        self.abort_flush = False
        self.next_abort_cycle = 0
        self.pulse_now = False
        self.pulse_cycle = None
        self.pulses = 0
        self.held_expected = 0
        self.held_checks = 0
        self.held_errors = []
        self.port_started = set()
        self.removed = []
        self.stop_after = {"ch": None, "re": None}
        self.taken = {"ch": 0, "re": 0}
        self.inject_now = 0
        self.reset_transfers = 0
        self.first_beat_cycle = None
        self.reader = None
        self.request_up = False
        self.free_queue = []
        self.free_waiting = {}
        self.prbs_sent = set()
        self.record_cycles = []
        self.transfers = {}
        self.entries = ChannelEntries()
        self.oldest_due = None
        self.oldest_pending = None
        self.aborted = False

    # Set up
    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        for name in ("job_valid", "job_data", "prb_ready", "chan_req", "chan_entry", "chan_addr",
                     "free_valid", "free_data", "re_ready", "ctl_abort", "inject", "ended",
                     "queue_valid", "queue_tag", "s_axis_ch_tvalid", "s_axis_re_tvalid"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)

        # Sources keep offering beats through a reset, so that a beat can wait for the first cycle after it
        self.ch_src = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_ch"), dut.clk)
        self.re_src = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_re"), dut.clk)
        self.ch_src.log.setLevel("WARNING")
        self.re_src.log.setLevel("WARNING")
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run_cycles())

    def new_job(self, tag, first_prb, prb_count, **kwargs):
        job = Job(seq=self.seq_counter % 16, tag=tag, first_prb=first_prb, prb_count=prb_count, **kwargs)
        self.seq_counter += 1
        return job

    def push(self, job):
        self.queue.append(job)

    async def send(self, source, beats):
        for frame in beats_to_frames(beats):
            await source.send(frame)

    # Cycle loop: drive after the edge, sample in the read-only phase
    async def run_cycles(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.apply_transfers()
            snapshot = (self.entries.oldest(), len(self.entries.live_records))
            self.drive()
            await ReadOnly()
            self.sample()

            # chan_oldest is registered, so it shows the entries of this cycle in the next one
            self.oldest_due = snapshot + (self.aborted,) if int(dut.rst_n.value) else None

    def drive(self):
        dut = self.dut
        rng = self.rng

        # Job queue in the role of tdm_ctl, which writes a job's record some time after its closing token
        while self.records_due and self.records_due[0][0] <= self.cycle:
            _, seq = self.records_due.pop(0)
            self.closed.add(seq)
            self.ended.discard(seq)

        # Abort write as tdm_ctl takes it. The queue offers no job in the write cycle and the next,
        # the units see the abort in the next, and the register port takes the next write no
        # sooner than four cycles after the first.
        pulse = self.abort_write
        self.abort_write = False
        if not pulse and self.abort_requests and self.cycle >= self.next_abort_cycle:
            self.abort_flush = self.abort_requests.pop(0)
            self.abort_write = True
            self.next_abort_cycle = self.cycle + 4
            self.held_expected = self.port_started_count()
        self.aborted = pulse
        self.pulse_now = pulse
        if pulse:
            self.pulse_cycle = self.cycle
            self.pulses += 1
            if self.abort_flush:
                self.queue = []
            self.ended |= {job.seq for job in self.started if job.seq not in self.closed}
            self.log.info("abort%s, ended jobs %s", " with flush" if self.abort_flush else "",
                          sorted(self.ended))
            self.entries.abort(job.seq for job in self.started)
            self.oldest_pending = None

            # The front end returns no entry of an ended job, and tdm_qr stops reading one
            self.free_queue = [item for item in self.free_queue if item[2] not in self.ended]
            self.free_waiting = {key: value for key, value in self.free_waiting.items()
                                 if key[0] not in self.ended}
            self.records_to_read = [record for record in self.records_to_read
                                    if record["seq"] not in self.ended]
        dut.ctl_abort.value = int(pulse)
        dut.inject.value = self.inject_now
        self.inject_now = 0
        dut.job_valid.value = int(bool(self.queue) and not (pulse or self.abort_write))
        dut.job_data.value = self.queue[0].packed() if self.queue else 0
        valid_bits = 0
        tags = 0
        for index, job in enumerate(self.queue[:16]):
            valid_bits |= 1 << index
            tags |= job.tag << (8 * index)
        dut.queue_valid.value = valid_bits
        dut.queue_tag.value = tags
        dut.ended.value = sum(1 << seq for seq in self.ended)

        # Sinks
        ready = rng.random() < self.prb_ready_rate
        dut.prb_ready.value = int(ready and (self.record_limit is None or len(self.records) < self.record_limit))
        dut.re_ready.value = int(rng.random() < self.re_ready_rate)

        # Channel reader in the role of tdm_qr, a request stays up until it is granted
        if self.reader is None and self.records_to_read:
            self.reader = {"record": self.records_to_read.pop(0), "word": 0, "data": []}
        if not self.request_up and self.reader is not None and self.reader["word"] < CH_BEATS:
            self.request_up = rng.random() >= self.read_gap_rate
        dut.chan_req.value = int(self.request_up)
        if self.request_up:
            dut.chan_entry.value = self.reader["record"]["chan_entry"]
            dut.chan_addr.value = self.reader["word"]

        # Channel entries go back in the role of the front end
        if self.free_queue and self.free_queue[0][0] <= self.cycle:
            dut.free_valid.value = 1
            dut.free_data.value = self.free_queue[0][1]
        else:
            dut.free_valid.value = 0

    def sample(self):
        dut = self.dut
        self.transfers = {}
        if not int(dut.rst_n.value):
            if int(dut.s_axis_ch_tready.value) or int(dut.s_axis_re_tready.value):
                self.reset_transfers += 1
            return
        if int(dut.s_axis_ch_tvalid.value) and int(dut.s_axis_ch_tready.value) and self.first_beat_cycle is None:
            self.first_beat_cycle = self.cycle
        for stream, source in (("ch", self.ch_src), ("re", self.re_src)):
            if int(getattr(dut, f"s_axis_{stream}_tvalid").value) and int(getattr(dut, f"s_axis_{stream}_tready").value):
                self.transfers[f"{stream}_beat"] = int(getattr(dut, f"s_axis_{stream}_tuser").value)
                self.taken[stream] += 1
                # Pause the source before the next edge, so that it offers no further beat
                if self.taken[stream] == self.stop_after[stream]:
                    source.pause = True
        if self.pulse_now:
            self.check_held_starts()
        if int(dut.job_valid.value) and int(dut.job_ready.value):
            self.transfers["job"] = True
        if int(dut.prb_valid.value) and int(dut.prb_ready.value):
            self.transfers["prb"] = int(dut.prb_data.value)
        if int(dut.re_valid.value) and int(dut.re_ready.value):
            self.transfers["re"] = int(dut.re_data.value)
        if int(dut.chan_req.value):
            if int(dut.chan_gnt.value):
                self.transfers["gnt"] = True
                self.wait = 0
            else:
                self.collisions += 1
                self.wait += 1
                self.longest_wait = max(self.longest_wait, self.wait)
        if int(dut.chan_rvalid.value):
            self.transfers["rdata"] = (int(dut.chan_rdata.value), int(dut.chan_perr.value))
        if int(dut.free_valid.value) and int(dut.free_ready.value):
            self.transfers["free"] = int(dut.free_data.value)
        self.check_oldest()
        hits = int(dut.event_hit.value)
        info = int(dut.event_info.value) if hits else 0
        for bit in self.events:
            if hits >> bit & 1:
                self.events[bit] += 1
                self.event_infos[bit].append(info)

    def apply_transfers(self):
        transfers = self.transfers
        self.transfers = {}
        if "job" in transfers:
            job = self.queue.pop(0)
            self.started.append(job)
            self.closed.discard(job.seq)
            self.port_started.discard(job.seq)
            self.entries.job_started(job.seq)
        if "ch_beat" in transfers:
            self.channel_start(transfers["ch_beat"])
        if "prb" in transfers:
            record = unpack(PRB_INFO_FIELDS, transfers["prb"])
            record.update(unpack(JOB_FIELDS, record.pop("job")))
            self.records.append(record)
            self.record_cycles.append(self.cycle)
            self.entries.record(record)
            self.check_pending_oldest()
            if record["seq"] in self.ended:
                pass
            elif record["erased"]:
                self.free_later(record["chan_entry"], record["seq"], record["prb"])
            else:
                self.records_to_read.append(record)
        if "gnt" in transfers:
            self.reader["word"] += 1
            self.request_up = False
        if "rdata" in transfers:
            data, perr = transfers["rdata"]
            self.reader["data"].append(data)
            if perr:
                self.parity_hits.append((self.reader["record"]["prb"], len(self.reader["data"]) - 1))
            if len(self.reader["data"]) == CH_BEATS:
                record = self.reader["record"]
                self.read_words.append((record["seq"], record["prb"], self.reader["data"]))
                if record["seq"] not in self.ended:
                    self.free_later(record["chan_entry"], record["seq"], record["prb"])
                self.reader = None
        if "free" in transfers:
            self.free_queue.pop(0)
            self.entries.release(transfers["free"])
        if "re" in transfers:
            token = unpack(RE_FIELDS, transfers["re"])
            token.update(unpack(JOB_FIELDS, token.pop("job")))
            self.tokens.append(token)
            if token["last_of_prb"]:
                self.prb_sent(token["seq"], token["prb"])
            if token["last_of_job"]:
                self.records_due.append((self.cycle + self.record_delay, token["seq"]))
                self.records_due.sort()
            if len(self.tokens) % 1000 == 0:
                self.log.info("%d RE tokens out", len(self.tokens))

    def channel_start(self, user):
        """A start-of-job beat taken by the channel port starts the queued job of its tag and every job
        ahead of it, whether or not the unit has acted on the beat yet."""
        if user & 3 != 3:
            return
        tag = (user >> 11) & 0xFF
        tags = [job.tag for job in self.queue]
        if tag in tags:
            self.port_started |= {job.seq for job in self.queue[:tags.index(tag) + 1]}

    def port_started_count(self):
        """Queued jobs, from the head, that the channel port has started."""
        count = 0
        while count < len(self.queue) and self.queue[count].seq in self.port_started:
            count += 1
        later = [job.tag for job in self.queue[count:] if job.seq in self.port_started]
        assert not later, f"jobs {later} started behind a job that was not"
        return count

    def check_held_starts(self):
        """In the abort cycle, held_starts gives the queued jobs that the port had started when the
        abort write took effect. tdm_ctl removes them unless the abort flushes the queue."""
        held = int(self.dut.held_starts.value)
        self.held_checks += 1
        if held != self.held_expected:
            message = (f"cycle {self.cycle}: held_starts {held} at the abort, the port transfers give "
                       f"{self.held_expected}")
            self.log.error(message)
            self.held_errors.append(message)
        if self.abort_flush:
            return
        removed = self.queue[:held]
        self.queue = self.queue[held:]
        self.removed += removed
        self.port_started -= {job.seq for job in removed}
        if removed:
            self.log.info("abort removes queued jobs %s, started by beats the port took",
                          [hex(job.tag) for job in removed])

    def request_abort(self, flush=False):
        self.abort_requests.append(flush)

    async def abort(self, flush=False):
        """Write an abort and return once the units have seen it, with the cycle of the abort."""
        pulses = self.pulses + len(self.abort_requests) + int(self.abort_write) + 1
        self.request_abort(flush)
        while self.pulses < pulses:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        return self.pulse_cycle

    def stop_source(self, stream):
        """Drop what a source still has to send, as an upstream does after an abort."""
        source = self.ch_src if stream == "ch" else self.re_src
        source.clear()
        source._handle_reset(True)
        source._handle_reset(False)
        source.pause = False
        self.stop_after[stream] = None

    def check_oldest(self):
        """Compare chan_oldest with the entries of the cycle before."""
        if self.oldest_due is None:
            return
        expected, known, aborted = self.oldest_due
        fields = unpack(CHAN_OLDEST_FIELDS, int(self.dut.chan_oldest.value))
        seen = (fields["seq"], fields["prb"], fields["entry"], fields["erased"]) if fields["flag"] else None
        if not self.oldest_seen or self.oldest_seen[-1][1] != seen:
            self.oldest_seen.append((self.cycle, seen))
        self.oldest_checks += 1

        # Check the named entry, or an entry whose record has not left yet
        if aborted:
            self.oldest_mismatch(seen, None, "after an abort")
        elif expected is not None:
            self.oldest_named += 1
            self.oldest_erased += expected[3]
            self.oldest_mismatch(seen, expected, "")
        elif seen is not None:
            if self.oldest_pending is not None and self.oldest_pending[0] == known:
                # The open PRB may break, so its erased flag may rise before the record leaves
                shown = self.oldest_pending[1]
                if seen[:3] == shown[:3] and seen[3] >= shown[3]:
                    self.oldest_pending = (known, seen)
                else:
                    self.oldest_mismatch(seen, shown, "before its record")
            else:
                self.oldest_pending = (known, seen)
                self.check_pending_oldest()

    def check_pending_oldest(self):
        """An entry shown before its record must be the one that the next live record names, and
        shown erased only when that record is erased."""
        if self.oldest_pending is None:
            return
        index, seen = self.oldest_pending
        if index < len(self.entries.live_records):
            self.oldest_pending = None
            expected = self.entries.live_records[index]
            if seen[:3] == expected[:3] and seen[3] <= expected[3]:
                return
            self.oldest_mismatch(seen, expected, "ahead of its record")

    def oldest_mismatch(self, seen, expected, where):
        if seen == expected:
            return
        message = (f"cycle {self.cycle}: chan_oldest {seen} {where}, expected {expected} "
                   f"(seq, prb, entry, erased)")
        if len(self.oldest_errors) < OLDEST_ERRORS_LOGGED:
            self.log.error(message)
        self.oldest_errors.append(message)

    def assert_oldest(self):
        """Fail on any chan_oldest mismatch so far."""
        assert self.oldest_checks > 0, "chan_oldest never checked"
        assert not self.oldest_errors, (f"{len(self.oldest_errors)} chan_oldest mismatches, first: "
                                        f"{self.oldest_errors[0]}")
        self.log.info("chan_oldest matched the model on %d cycles, %d of them naming a recorded entry, "
                      "%d of those erased", self.oldest_checks, self.oldest_named, self.oldest_erased)

    def free_later(self, entry, seq, prb):
        if not self.auto_free:
            return

        # Hold the entry until the PRB's REs have left, as the front end releases it
        if self.free_after_res:
            if (seq, prb) not in self.prbs_sent:
                self.free_waiting[(seq, prb)] = entry
                return
            self.prbs_sent.discard((seq, prb))
        low, high = self.free_delay
        if self.free_by_name:
            # Release by name, as tdm_chan_free_t packs it, with the entry field zero
            entry = (1 << 16) | (seq << 12) | (prb << 3)
        self.free_queue.append((self.cycle + self.rng.randint(low, high), entry, seq))
        self.free_queue.sort(key=lambda item: item[0])

    def prb_sent(self, seq, prb):
        """The last RE of a PRB has left, so its channel entry can go back."""
        self.prbs_sent.add((seq, prb))
        if (seq, prb) in self.free_waiting:
            entry = self.free_waiting.pop((seq, prb))
            self.free_later(entry, seq, prb)

    async def wait_idle(self, expected_tokens, expected_records, limit=TIMEOUT_CYCLES):
        """Wait for the expected output counts and for busy to fall."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (len(self.tokens) >= expected_tokens and len(self.records) >= expected_records
                    and self.reader is None and not self.records_to_read and not self.free_queue
                    and not self.free_waiting
                    and self.ch_src.idle() and self.re_src.idle()):
                await ClockCycles(self.dut.clk, 20)
                if not int(self.dut.busy.value):
                    self.assert_oldest()
                    assert not self.held_errors, (f"{len(self.held_errors)} held_starts mismatches, first: "
                                                  f"{self.held_errors[0]}")
                    return
        raise AssertionError(f"not idle after {limit} cycles: {len(self.tokens)}/{expected_tokens} tokens, "
                             f"{len(self.records)}/{expected_records} records, busy {int(self.dut.busy.value)}")


async def make_env(dut, seed):
    env = Env(dut, seed)
    await env.start()
    return env


def compare_records(env, result, offset=0):
    expected = expected_records(result)
    got = env.records[offset:]
    assert len(got) == len(expected), f"{len(got)} PRB records, expected {len(expected)}"
    for index, (record, want) in enumerate(zip(got, expected)):
        for key, value in want.items():
            assert record[key] == value, f"PRB record {index}: {key} is {record[key]}, expected {value}"
        assert record["recompute"] == 0
    # Stored words read back equal what the stream delivered
    words = {(outcome.job.seq, outcome.prb): outcome.words for outcome in result.prbs if not outcome.erased}
    read = {(seq, prb): data for seq, prb, data in env.read_words}
    for key, data in words.items():
        assert key in read, f"PRB {key} never read"
        assert read[key] == data, f"PRB {key}: channel words differ"


def compare_tokens(env, result, offset=0, ignore_erased=frozenset()):
    expected = expected_tokens(result)
    got = env.tokens[offset:]
    assert len(got) == len(expected), f"{len(got)} RE tokens, expected {len(expected)}"
    for index, (token, want) in enumerate(zip(got, expected)):
        for key, value in want.items():
            if index in ignore_erased and key in ("erased", "y"):
                continue
            assert token[key] == value, (f"token {index} (PRB {want['prb']} RE {want['re_idx']}): {key} is "
                                         f"{token[key]:#x}, expected {value:#x}")


async def run_clean_jobs(env, jobs, ch_beats, re_beats, limit=TIMEOUT_CYCLES):
    """Send both streams and wait for the outputs."""
    for job in jobs:
        env.push(job)
    ch_result = apply_rules(jobs, ch_beats, CH_BEATS)
    re_result = apply_rules(jobs, re_beats, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))
    await env.wait_idle(len(re_result.prbs) * RE_PER_PRB, len(ch_result.prbs), limit)
    return ch_result, re_result


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_normal_jobs(dut):
    """Jobs of several PRB ranges with random gaps and random ready."""
    env = await make_env(dut, 11)
    env.ch_src.set_pause_generator(pause_pattern(random.Random(1), 0.3))
    env.re_src.set_pause_generator(pause_pattern(random.Random(2), 0.2))
    rng = random.Random(3)
    jobs = [env.new_job(0x10, 0, 1), env.new_job(0x11, 5, 3), env.new_job(0x12, 271, 2),
            env.new_job(0x13, 100, 2)]
    ch_beats = [beat for job in jobs for beat in job_beats(rng, job, CH_BEATS)]
    re_beats = [beat for job in jobs for beat in job_beats(rng, job, PRB_BEATS_RE)]
    dut._log.info("4 jobs, %d PRBs, random valid and ready", sum(job.prb_count for job in jobs))
    ch_result, re_result = await run_clean_jobs(env, jobs, ch_beats, re_beats)
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    assert ch_result.errors == 0 and re_result.errors == 0
    assert env.events[EV_FRAMING_CH] == 0 and env.events[EV_FRAMING_RE] == 0, "framing event on clean streams"
    dut._log.info("%d records and %d tokens match the model", len(env.records), len(env.tokens))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_channel_runs_ahead(dut):
    """The channel stream finishes several jobs before the RE stream starts (DR-03)."""
    env = await make_env(dut, 12)
    env.re_ready_rate = 0.9
    rng = random.Random(4)
    jobs = [env.new_job(0x20 + index, 10 * index, 2) for index in range(5)]
    ch_beats = [beat for job in jobs for beat in job_beats(rng, job, CH_BEATS)]
    re_beats = [beat for job in jobs for beat in job_beats(rng, job, PRB_BEATS_RE)]
    for job in jobs:
        env.push(job)
    ch_result = apply_rules(jobs, ch_beats, CH_BEATS)
    re_result = apply_rules(jobs, re_beats, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))

    # Channel side alone first: it may hold 8 PRBs while nothing is freed
    env.free_delay = (400, 500)
    await ClockCycles(dut.clk, 800)
    dut._log.info("channel stream ahead by %d records before any RE beat", len(env.records))
    assert len(env.records) >= 8, "channel stream did not run ahead"
    assert len(env.tokens) == 0
    cocotb.start_soon(env.send(env.re_src, re_beats))
    await env.wait_idle(len(re_result.prbs) * RE_PER_PRB, len(ch_result.prbs))
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    dut._log.info("streams in different jobs: %d records and %d tokens match", len(env.records),
                  len(env.tokens))


def corrupt(kind, rng, jobs, beats_per_prb):
    """One stream with one framing fault of the given kind in the second job."""
    beats = []
    for number, job in enumerate(jobs):
        prbs = list(range(job.first_prb, job.last_prb + 1))
        for prb in prbs:
            first = prb == job.first_prb
            chunk = prb_beats(rng, job, prb, beats_per_prb, first)
            target = number == 1 and prb == job.first_prb + 1
            if target and kind == "early_tlast":
                chunk[beats_per_prb // 2].last = 1
            elif target and kind == "missing_tlast":
                chunk[-1].last = 0
            elif target and kind == "dropped_beat":
                del chunk[beats_per_prb // 3]
            elif target and kind == "wrong_prb":
                chunk[0].prb = job.first_prb
            elif target and kind == "skipped_prb":
                continue
            elif target and kind == "soj_mid_job":
                chunk[0].soj = 1
                chunk[0].tag = jobs[2].tag
                chunk[0].prb = jobs[2].first_prb
            elif number == 1 and first and kind == "wrong_tag":
                chunk[0].tag = 0xEE
            elif number == 1 and first and kind == "job_ahead":
                chunk[0].tag = jobs[2].tag
                chunk[0].prb = jobs[2].first_prb
            elif target and kind == "stray_sop":
                chunk[beats_per_prb // 2].sop = 1
                chunk[beats_per_prb // 2].prb = prb + 1
            elif target and kind == "stray_soj_unknown":
                chunk[0].soj = 1
                chunk[0].tag = 0xEE
            elif target and kind == "stray_soj_current":
                chunk[0].soj = 1
                chunk[0].tag = job.tag
            elif target and kind == "soj_later":
                chunk[0].soj = 1
                chunk[0].tag = jobs[3].tag
                chunk[0].prb = jobs[3].first_prb
            elif target and kind == "sop_tlast":
                chunk[0].last = 1
            beats.extend(chunk)
    # A missing tlast must still end the stream with tlast
    if not beats[-1].last:
        beats[-1].last = 1
    return beats


FAULTS = ["early_tlast", "missing_tlast", "dropped_beat", "wrong_prb", "skipped_prb", "wrong_tag",
          "soj_mid_job", "job_ahead", "stray_sop", "stray_soj_unknown", "stray_soj_current", "soj_later",
          "sop_tlast"]

# Erased PRBs of the faulty stream as (tag, PRB), written out by hand for the start-of-job cases
ERASED_BY_HAND = {
    "wrong_tag": {(0x41, 20), (0x41, 21), (0x41, 22)},
    "stray_soj_unknown": {(0x41, 21)},
    "stray_soj_current": {(0x41, 21)},
    "soj_later": {(0x41, 21), (0x41, 22), (0x42, 50), (0x42, 51)},
    "sop_tlast": {(0x41, 21)},
}


async def framing_case(dut, stream, kind, seed):
    env = await make_env(dut, seed)
    env.ch_src.set_pause_generator(pause_pattern(random.Random(seed + 1), 0.1))
    rng = random.Random(seed + 2)
    jobs = [env.new_job(0x40, 3, 1), env.new_job(0x41, 20, 3), env.new_job(0x42, 50, 2),
            env.new_job(0x43, 7, 1)]
    clean_ch = [beat for job in jobs for beat in job_beats(rng, job, CH_BEATS)]
    clean_re = [beat for job in jobs for beat in job_beats(rng, job, PRB_BEATS_RE)]
    if stream == "ch":
        ch_beats = corrupt(kind, rng, jobs, CH_BEATS)
        re_beats = clean_re
    else:
        ch_beats = clean_ch
        re_beats = corrupt(kind, rng, jobs, PRB_BEATS_RE)
    env.re_ready_rate = 0.95
    ch_result, re_result = await run_clean_jobs(env, jobs, ch_beats, re_beats)
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    erased_ch = sum(outcome.erased for outcome in ch_result.prbs)
    erased_re = sum(outcome.erased for outcome in re_result.prbs)
    faulty = ch_result if stream == "ch" else re_result
    assert faulty.errors > 0, "the fault was not a framing error in the model"
    ev_faulty = EV_FRAMING_CH if stream == "ch" else EV_FRAMING_RE
    ev_clean = EV_FRAMING_RE if stream == "ch" else EV_FRAMING_CH
    assert env.events[ev_faulty] > 0, "no framing event logged"
    assert env.events[ev_faulty] == faulty.events, \
        f"{env.events[ev_faulty]} framing events, the rules give {faulty.events}"
    assert env.events[ev_clean] == 0, "framing event on the clean stream"
    if kind in ERASED_BY_HAND:
        if stream == "ch":
            units = [(record["tag"], record["prb"], record["erased"]) for record in env.records]
        else:
            units = [(token["tag"], token["prb"], token["erased"]) for token in env.tokens]
        erased = {(tag, prb) for tag, prb, flag in units if flag}
        assert erased == ERASED_BY_HAND[kind], (f"erased PRBs {sorted(erased)}, "
                                                f"expected {sorted(ERASED_BY_HAND[kind])}")
        assert {tag for tag, _, _ in units} == {job.tag for job in jobs}, "a job never left the stream"
    if kind.startswith("stray_soj") or kind == "sop_tlast":
        assert env.events[ev_faulty] == 1, f"{env.events[ev_faulty]} framing events for one faulty beat"
    dut._log.info("%s on the %s stream: %d/%d PRBs erased (ch/re), %d events, outputs match", kind, stream,
                  erased_ch, erased_re, env.events[ev_faulty])


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(kind=FAULTS)
async def test_framing_channel(dut, kind):
    """A framing fault on the channel stream (DR-06, DR-07, review case 3)."""
    await framing_case(dut, "ch", kind, 100 + FAULTS.index(kind))


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(kind=FAULTS)
async def test_framing_re(dut, kind):
    """A framing fault on the RE stream (DR-06, DR-07, review case 3)."""
    await framing_case(dut, "re", kind, 200 + FAULTS.index(kind))


def skip_streams(rng, jobs, skipped):
    """Both streams of the jobs, with the channel stream leaving out the skipped ones and the RE
    stream sending every job whole."""
    ch_beats = [beat for job in jobs if job not in skipped for beat in job_beats(rng, job, CH_BEATS)]
    re_beats = [beat for job in jobs for beat in job_beats(rng, job, PRB_BEATS_RE)]
    return ch_beats, re_beats


SKIP_PRBS = 24
SKIP_IDLE_CYCLES = 60_000


@cocotb.test(timeout_time=400, timeout_unit="us")
@cocotb.parametrize(release=["bench", "after_res"])
async def test_skip_long_job(dut, release):
    """The channel stream skips a queued job of 24 PRBs, three times the channel entries, while the
    RE stream sends it whole. With after_res releases, the front end returns each entry only after
    the REs of its PRB have left, so the fill of the skipped job can go on only while its REs run."""
    env = await make_env(dut, 400 + ["bench", "after_res"].index(release))
    env.free_after_res = release == "after_res"
    env.re_ready_rate = 0.9
    rng = random.Random(401)
    jobs = [env.new_job(0x30, 2, 2), env.new_job(0x31, 40, SKIP_PRBS), env.new_job(0x32, 200, 3)]
    skipped = jobs[1]
    ch_beats, re_beats = skip_streams(rng, jobs, [skipped])
    dut._log.info("%s releases: channel stream skips job %#x of %d PRBs", release, skipped.tag, SKIP_PRBS)
    ch_result, re_result = await run_clean_jobs(env, jobs, ch_beats, re_beats, SKIP_IDLE_CYCLES)

    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    skipped_records = [record for record in env.records if record["seq"] == skipped.seq]
    assert len(skipped_records) == SKIP_PRBS and all(record["erased"] for record in skipped_records), \
        "skipped job did not leave as erased records of all its PRBs"
    assert env.events[EV_FRAMING_CH] == ch_result.events, \
        f"{env.events[EV_FRAMING_CH]} channel framing events, the rules give {ch_result.events}"
    assert env.events[EV_FRAMING_RE] == re_result.events, \
        f"{env.events[EV_FRAMING_RE]} RE framing events, the rules give {re_result.events}"
    assert ch_result.events == 1 and re_result.events == 0
    assert env.event_infos[EV_FRAMING_CH][0] == (jobs[2].tag << 9 | jobs[2].first_prb), \
        "framing event does not name the beat of the later job"
    cycles = [cycle for cycle, record in zip(env.record_cycles, env.records) if record["seq"] == skipped.seq]
    dut._log.info("%d records and %d tokens match the rules, one framing event, skipped job's records "
                  "from cycle %d to %d", len(env.records), len(env.tokens), cycles[0], cycles[-1])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_skip_long_job_two(dut):
    """One start-of-job beat skips two queued jobs of 10 and 24 PRBs, with channel entries returned
    only after their PRBs' REs. Both jobs start and fill in turn, and the beat raises one event."""
    env = await make_env(dut, 405)
    env.free_after_res = True
    env.re_ready_rate = 0.9
    rng = random.Random(406)
    jobs = [env.new_job(0x34, 2, 1), env.new_job(0x35, 60, 10), env.new_job(0x36, 80, SKIP_PRBS),
            env.new_job(0x37, 200, 2)]
    skipped = jobs[1:3]
    ch_beats, re_beats = skip_streams(rng, jobs, skipped)
    ch_result, re_result = await run_clean_jobs(env, jobs, ch_beats, re_beats, SKIP_IDLE_CYCLES)

    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    for job in skipped:
        records = [record for record in env.records if record["seq"] == job.seq]
        assert len(records) == job.prb_count and all(record["erased"] for record in records), \
            f"skipped job {job.tag:#x} did not leave as erased records of all its PRBs"
    assert env.events[EV_FRAMING_CH] == ch_result.events == 1, \
        f"{env.events[EV_FRAMING_CH]} channel framing events, the rules give {ch_result.events}"
    assert env.events[EV_FRAMING_RE] == re_result.events == 0, \
        f"{env.events[EV_FRAMING_RE]} RE framing events, the rules give {re_result.events}"
    dut._log.info("%d records and %d tokens match the rules, one framing event for two skipped jobs",
                  len(env.records), len(env.tokens))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_skip_long_job_abort(dut):
    """An abort while the erased PRBs of a skipped 24-PRB job are being filled. The channel port
    took the later job's start-of-job beat before the abort, so the abort ends that job too, and
    every job that the channel stream started closes once."""
    env = await make_env(dut, 410)
    env.free_after_res = True
    env.re_ready_rate = 0.9
    rng = random.Random(411)
    jobs = [env.new_job(0x38, 2, 1), env.new_job(0x39, 40, SKIP_PRBS), env.new_job(0x3A, 200, 2)]
    before, skipped, after = jobs
    live = env.new_job(0x3B, 100, 1)
    for job in jobs:
        env.push(job)
    ch_beats = job_beats(rng, before, CH_BEATS) + job_beats(rng, after, CH_BEATS)
    re_beats = job_beats(rng, before, PRB_BEATS_RE) + job_beats(rng, skipped, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))

    # Abort once a third of the skipped job's records have left
    def skipped_records():
        return [record for record in env.records if record["seq"] == skipped.seq]

    await wait_until(env, lambda: len(skipped_records()) >= SKIP_PRBS // 3, "a third of the skipped records",
                     limit=SKIP_IDLE_CYCLES)
    at_abort = len(skipped_records())
    assert at_abort < SKIP_PRBS, "the skipped job was filled before the abort"
    assert skipped in env.started and after not in env.started, "jobs started other than the skipped one"
    await env.abort()
    env.stop_source("ch")
    env.stop_source("re")
    start = len(env.tokens)
    dut._log.info("abort with %d of %d skipped records out, ended jobs %s, removed %s", at_abort, SKIP_PRBS,
                  sorted(env.ended), [hex(job.tag) for job in env.removed])
    assert skipped.seq in env.ended, "skipped job not ended by the abort"
    assert env.removed == [after], "the later job, whose start the port had taken, was not removed"

    await finish_with_live_job(env, rng, live, start)

    # Check the skipped job's erased records, cut short by the abort, and its closing token
    records = skipped_records()
    assert at_abort <= len(records) <= at_abort + 2 and len(records) < SKIP_PRBS, \
        f"{len(records)} skipped records, {at_abort} out at the abort"
    for index, record in enumerate(records):
        assert record["prb"] == skipped.first_prb + index and record["erased"], \
            f"skipped record {index}: PRB {record['prb']} erased {record['erased']}"
    counts = closing_counts(env, jobs)
    assert counts == {before.tag: 1, skipped.tag: 1, after.tag: 0}, f"closing tokens per job: {counts}"
    check_ended_job(tokens_of(env, skipped.seq), skipped, True)
    assert after not in env.started, "the removed job started after the abort"
    assert not [record for record in env.records if record["seq"] == after.seq], "records of the removed job"

    # One framing event, for the skip
    assert env.events[EV_FRAMING_CH] == 1, f"{env.events[EV_FRAMING_CH]} channel framing events"
    assert env.events[EV_FRAMING_RE] == 0, f"{env.events[EV_FRAMING_RE]} RE framing events"
    dut._log.info("skipped job: %d erased records and one closing token, later job removed, next job "
                  "bit-exact", len(records))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_parity_injection(dut):
    """A flipped parity bit in each buffer: one channel word read with perr, one RE erased."""
    env = await make_env(dut, 31)
    rng = random.Random(32)
    jobs = [env.new_job(0x60, 40, 3)]
    ch_beats = job_beats(rng, jobs[0], CH_BEATS)
    re_beats = job_beats(rng, jobs[0], PRB_BEATS_RE)
    for job in jobs:
        env.push(job)
    ch_result = apply_rules(jobs, ch_beats, CH_BEATS)
    re_result = apply_rules(jobs, re_beats, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))

    # One injection into each buffer while the streams are in the middle of the job
    await ClockCycles(dut.clk, 40)
    env.inject_now = 1
    await ClockCycles(dut.clk, 400)
    env.inject_now = 2
    dut._log.info("parity flip requested on the channel buffer, then on the RE buffer")
    await env.wait_idle(len(re_result.prbs) * RE_PER_PRB, len(ch_result.prbs))

    assert len(env.parity_hits) == 1, f"{len(env.parity_hits)} channel words read with perr, expected 1"
    compare_records(env, ch_result)
    expected = expected_tokens(re_result)
    hit = [index for index, (token, want) in enumerate(zip(env.tokens, expected))
           if token["erased"] != want["erased"]]
    assert len(hit) == 1, f"{len(hit)} REs erased by parity, expected 1"
    compare_tokens(env, re_result, ignore_erased=frozenset(hit))
    token = env.tokens[hit[0]]
    assert token["erased"] == 1 and token["y"] == 0, "parity-hit RE still carries data"
    assert env.events[EV_PARITY_RE] == 1, f"{env.events[EV_PARITY_RE]} RE parity events, expected 1"
    assert env.event_infos[EV_PARITY_RE][0] == (token["tag"] << 9 | token["prb"]), "wrong parity event info"
    dut._log.info("channel word %s read with perr, RE %d of PRB %d erased with its event",
                  env.parity_hits[0], token["re_idx"], token["prb"])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_bank_arbitration(dut):
    """Reads of one bank meet stream writes to the same bank and wait (review case 1)."""
    env = await make_env(dut, 41)
    env.prb_ready_rate = 1.0
    env.read_gap_rate = 0.0
    env.re_ready_rate = 1.0
    # Each entry returns about two PRB reads later, so the stream refills a bank that is being read
    env.free_delay = (60, 75)
    rng = random.Random(42)
    jobs = [env.new_job(0x70, 0, 24)]
    ch_beats = job_beats(rng, jobs[0], CH_BEATS)
    re_beats = job_beats(rng, jobs[0], PRB_BEATS_RE)
    ch_result, re_result = await run_clean_jobs(env, jobs, ch_beats, re_beats)
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    dut._log.info("%d read requests waited for a stream write, all %d PRBs read back intact",
                  env.collisions, len(env.read_words))
    assert env.collisions > 0, "no read met a write on its bank"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_read_wait_skipped_prbs(dut):
    """Every odd PRB missing, so that the stream writes one bank only while reads wait on it."""
    env = await make_env(dut, 43)
    env.prb_ready_rate = 1.0
    env.read_gap_rate = 0.0
    env.re_ready_rate = 1.0
    env.free_delay = (0, 0)
    rng = random.Random(44)
    job = env.new_job(0x71, 0, 41)
    ch_beats = [beat for prb in range(0, 41, 2) for beat in prb_beats(rng, job, prb, CH_BEATS, prb == 0)]
    re_beats = [beat for prb in range(0, 41, 2) for beat in prb_beats(rng, job, prb, PRB_BEATS_RE, prb == 0)]
    ch_result, re_result = await run_clean_jobs(env, [job], ch_beats, re_beats)
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    dut._log.info("%d read requests met a write, longest wait %d cycles", env.collisions, env.longest_wait)
    assert env.collisions > 0, "no read met a write on its bank"
    assert env.longest_wait <= CH_BEATS, f"a read waited {env.longest_wait} cycles"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_free_by_name(dut):
    """Every channel entry released by its job and PRB instead of its index, with missing PRBs
    filled erased, two jobs in flight and random release delays. The unit must go idle, so every
    entry came back."""
    env = await make_env(dut, 45)
    env.free_by_name = True
    env.free_delay = (0, 60)
    env.ch_src.set_pause_generator(pause_pattern(random.Random(46), 0.2))
    rng = random.Random(47)
    first = env.new_job(0x72, 0, 21)
    second = env.new_job(0x73, 30, 6)
    jobs = [first, second]
    kept = [prb for prb in range(0, 21) if prb % 3 != 1]
    ch_beats = [beat for prb in kept for beat in prb_beats(rng, first, prb, CH_BEATS, prb == 0)]
    re_beats = [beat for prb in kept for beat in prb_beats(rng, first, prb, PRB_BEATS_RE, prb == 0)]
    ch_beats += job_beats(rng, second, CH_BEATS)
    re_beats += job_beats(rng, second, PRB_BEATS_RE)
    ch_result, re_result = await run_clean_jobs(env, jobs, ch_beats, re_beats)
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    dut._log.info("%d PRB records, every channel entry released by name", len(env.records))


async def wait_until(env, condition, what, limit=20000):
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if condition():
            return
    raise AssertionError(f"{what} not reached after {limit} cycles")


def oldest_now(env):
    """chan_oldest as last sampled, (seq, prb, entry, erased) or None."""
    return env.oldest_seen[-1][1] if env.oldest_seen else None


def named(record):
    return record["seq"], record["prb"], record["chan_entry"], record["erased"]


async def release_now(env, record, by_name):
    """Return one channel entry, by name or by index, and give chan_oldest time to follow."""
    if by_name:
        word = pack(CHAN_ENTRY_FIELDS, {"flag": 1, "seq": record["seq"], "prb": record["prb"]})
    else:
        word = pack(CHAN_ENTRY_FIELDS, {"entry": record["chan_entry"]})
    env.free_queue.append((env.cycle, word, record["seq"]))
    await wait_until(env, lambda: not env.free_queue, "release")
    await ClockCycles(env.dut.clk, 3)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_oldest_release_order(dut):
    """Channel entries released out of allocation order, by name and by index, with freed indices
    taken again by a later job: chan_oldest follows the oldest entry that remains."""
    env = await make_env(dut, 91)
    env.auto_free = False
    env.prb_ready_rate = 1.0
    env.re_ready_rate = 1.0
    rng = random.Random(92)
    job_a = env.new_job(0x61, 40, 8)
    job_b = env.new_job(0x62, 50, 2)
    jobs = [job_a, job_b]
    for job in jobs:
        env.push(job)
    ch_beats = [beat for job in jobs for beat in job_beats(rng, job, CH_BEATS)]
    re_beats = [beat for job in jobs for beat in job_beats(rng, job, PRB_BEATS_RE)]
    ch_result = apply_rules(jobs, ch_beats, CH_BEATS)
    re_result = apply_rules(jobs, re_beats, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))

    # Fill all eight entries with A
    await wait_until(env, lambda: len(env.records) == 8 and not env.records_to_read and env.reader is None,
                     "eight records of A read")
    await ClockCycles(dut.clk, 3)
    by_prb = {record["prb"]: record for record in env.records}
    held = list(env.records)
    dut._log.info("A holds entries %s", [record["chan_entry"] for record in held])
    assert oldest_now(env) == named(held[0]), f"chan_oldest {oldest_now(env)}, expected {named(held[0])}"

    async def release(prb, by_name):
        record = by_prb[prb]
        await release_now(env, record, by_name)
        held.remove(record)
        expected = named(held[0]) if held else None
        dut._log.info("PRB %d released by %s, chan_oldest %s", prb, "name" if by_name else "index",
                      oldest_now(env))
        assert oldest_now(env) == expected, f"chan_oldest {oldest_now(env)}, expected {expected}"

    # Release a younger entry, then the oldest, so that B takes both freed indices
    await release(43, True)
    await release(40, False)
    await wait_until(env, lambda: len(env.records) == 10 and not env.records_to_read and env.reader is None,
                     "records of B read")
    await ClockCycles(dut.clk, 3)
    for record in env.records[8:]:
        by_prb[record["prb"]] = record
        held.append(record)
    dut._log.info("B took entries %s", [record["chan_entry"] for record in env.records[8:]])
    assert {by_prb[50]["chan_entry"], by_prb[51]["chan_entry"]} == {by_prb[40]["chan_entry"],
                                                                    by_prb[43]["chan_entry"]}, \
        "B did not reuse the freed entries"

    # Release oldest and younger entries in turn until B's lower indices are the oldest left
    for prb, by_name in [(41, False), (44, True), (42, True), (45, False), (47, True), (46, False),
                         (50, True), (51, False)]:
        if prb == 46:
            assert min(record["chan_entry"] for record in held) < by_prb[46]["chan_entry"], \
                "no held entry has a lower index than the oldest"
        await release(prb, by_name)

    await env.wait_idle(len(re_result.prbs) * RE_PER_PRB, len(ch_result.prbs))
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    dut._log.info("chan_oldest followed %d releases out of order", 10)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_oldest_abort_held(dut):
    """An abort with entries held, one of them open: no entry of the ended job shows on chan_oldest
    while it waits, and the entries of the next job are named in order."""
    env = await make_env(dut, 93)
    env.auto_free = False
    env.prb_ready_rate = 1.0
    env.record_delay = 600
    rng = random.Random(94)
    job_a = env.new_job(0x63, 10, 5)
    live = env.new_job(0x64, 20, 2)
    env.push(job_a)
    cocotb.start_soon(env.send(env.ch_src, job_beats(rng, job_a, CH_BEATS)))
    cocotb.start_soon(env.send(env.re_src, job_beats(rng, job_a, PRB_BEATS_RE)))

    # Wait for four records, with the fifth PRB open
    await wait_until(env, lambda: len(env.records) == 4, "four records of A")
    await ClockCycles(dut.clk, 5)
    first = env.records[0]
    assert oldest_now(env) == named(first), f"chan_oldest {oldest_now(env)}, expected {named(first)}"
    await release_now(env, first, True)
    assert oldest_now(env) == named(env.records[1]), "chan_oldest did not move to A's second PRB"
    zombies = {record["chan_entry"] for record in env.records[1:]}

    abort_cycle = await env.abort()
    dut._log.info("abort with A's entries %s held and one PRB open", sorted(zombies))

    # Start the next job while A's entries wait for its record
    env.push(live)
    ch_live = job_beats(rng, live, CH_BEATS)
    re_live = job_beats(rng, live, PRB_BEATS_RE)
    start = len(env.tokens)
    cocotb.start_soon(env.send(env.ch_src, ch_live))
    cocotb.start_soon(env.send(env.re_src, re_live))
    await wait_until(env, lambda: sum(record["seq"] == live.seq for record in env.records) == 2
                     and not env.records_to_read and env.reader is None, "records of the next job read")
    await ClockCycles(dut.clk, 3)
    live_records = [record for record in env.records if record["seq"] == live.seq]
    assert job_a.seq in env.ended, "A's entries were freed before the check"
    assert oldest_now(env) == named(live_records[0]), \
        f"chan_oldest {oldest_now(env)}, expected {named(live_records[0])}"
    await release_now(env, live_records[0], True)
    assert job_a.seq in env.ended, "A's entries were freed before the check"
    assert oldest_now(env) == named(live_records[1]), \
        f"chan_oldest {oldest_now(env)}, expected {named(live_records[1])}"
    dut._log.info("next job's entries %s named in order while A's entries %s wait",
                  [record["chan_entry"] for record in live_records], sorted(zombies))
    await release_now(env, live_records[1], False)
    assert oldest_now(env) is None, f"chan_oldest {oldest_now(env)} with no live entry"

    await env.wait_idle(0, 0)
    shown = [value for cycle, value in env.oldest_seen if cycle > abort_cycle and value is not None]
    ghosts = [value for value in shown if value[0] == job_a.seq]
    assert not ghosts, f"entries of the ended job shown after the abort: {ghosts}"
    assert shown, "no live entry shown after the abort"
    assert not env.ended, f"ended jobs never closed: {env.ended}"
    check_ended_job(tokens_of(env, job_a.seq), job_a, True)
    view = type("View", (), {})()
    view.tokens = tokens_of(env, live.seq, start)
    compare_tokens(view, apply_rules([live], re_live, PRB_BEATS_RE))
    view.records = live_records
    view.read_words = [item for item in env.read_words if item[0] == live.seq]
    compare_records(view, apply_rules([live], ch_live, CH_BEATS))
    dut._log.info("no entry of the ended job shown in %d changes of chan_oldest after the abort",
                  len([1 for cycle, _ in env.oldest_seen if cycle > abort_cycle]))


def tokens_of(env, seq, start=0):
    return [token for token in env.tokens[start:] if token["seq"] == seq]


def check_ended_job(tokens, job, started_on_re):
    """Tokens of an ended job: PRBs in order, each closed, one closing token for the job."""
    closing = [token for token in tokens if token["last_of_job"]]
    assert len(closing) == 1, f"job {job.tag:#x}: {len(closing)} tokens with last_of_job"
    assert tokens and tokens[-1]["last_of_job"], f"job {job.tag:#x}: tokens after its closing token"
    markers = [token for token in tokens if token["marker"]]
    for token in markers:
        assert token["erased"] and token["no_state"] and token["last_of_job"], "malformed marker"
    if not started_on_re:
        assert len(tokens) == 1 and markers, f"job {job.tag:#x}: expected a single marker"
        return
    data = [token for token in tokens if not token["marker"]]
    prb = None
    for token in data:
        if prb != token["prb"]:
            assert prb is None or last["last_of_prb"], f"job {job.tag:#x}: PRB {prb} left open"
            assert token["re_idx"] == 0, f"job {job.tag:#x}: PRB {token['prb']} does not start at RE 0"
            prb = token["prb"]
        else:
            assert token["re_idx"] == last["re_idx"] + 1, f"job {job.tag:#x}: RE index jumps"
        last = token
    assert not data or data[-1]["last_of_prb"], f"job {job.tag:#x}: last PRB left open"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_streams_apart(dut):
    """Abort while the channel stream is in job B and the RE stream in job A (DR-09)."""
    env = await make_env(dut, 51)
    env.re_ready_rate = 0.3
    rng = random.Random(52)
    job_a = env.new_job(0x51, 10, 2)
    job_b = env.new_job(0x52, 30, 2)
    job_c = env.new_job(0x53, 60, 2)
    for job in (job_a, job_b, job_c):
        env.push(job)
    ch_ab = job_beats(rng, job_a, CH_BEATS) + job_beats(rng, job_b, CH_BEATS)
    re_ab = job_beats(rng, job_a, PRB_BEATS_RE) + job_beats(rng, job_b, PRB_BEATS_RE)
    ch_c = job_beats(rng, job_c, CH_BEATS)
    re_c = job_beats(rng, job_c, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_ab))
    cocotb.start_soon(env.send(env.re_src, re_ab))

    # Wait until the RE side is inside A's second PRB and the channel side has started B
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if len(env.tokens) >= 100 and len(env.started) >= 2:
            break
    assert len(env.started) == 2, "channel stream did not reach job B"
    assert all(token["seq"] == job_a.seq for token in env.tokens)
    await ClockCycles(dut.clk, 200)
    abort_cycle = await env.abort()
    dut._log.info("abort with %d tokens of A out, channel side in B", len(env.tokens))

    # The rest of A and B arrives and is discarded, then C follows on both streams
    await ClockCycles(dut.clk, 10)
    env.re_ready_rate = 1.0
    cocotb.start_soon(env.send(env.ch_src, ch_c))
    cocotb.start_soon(env.send(env.re_src, re_c))
    c_ch = apply_rules([job_c], ch_c, CH_BEATS)
    c_re = apply_rules([job_c], re_c, PRB_BEATS_RE)
    for _ in range(TIMEOUT_CYCLES):
        await RisingEdge(dut.clk)
        if len(tokens_of(env, job_c.seq)) >= job_c.prb_count * RE_PER_PRB and not env.ended:
            break
    await env.wait_idle(0, 0)
    dut._log.info("idle %d cycles after the abort", env.cycle - abort_cycle)

    check_ended_job(tokens_of(env, job_a.seq), job_a, True)
    check_ended_job(tokens_of(env, job_b.seq), job_b, False)
    assert not env.ended, f"ended jobs never closed: {env.ended}"
    late = [token for token in tokens_of(env, job_a.seq)[-5:]]
    assert all(token["erased"] and token["no_state"] for token in late), "REs of A after the abort not erased"

    # C is bit-exact
    c_tokens = tokens_of(env, job_c.seq)
    env_c = type("View", (), {})()
    env_c.tokens = c_tokens
    compare_tokens(env_c, c_re)
    env_c.records = [record for record in env.records if record["seq"] == job_c.seq]
    env_c.read_words = [item for item in env.read_words if item[0] == job_c.seq]
    compare_records(env_c, c_ch)
    dut._log.info("A: %d tokens, B: marker only, C: %d tokens bit-exact",
                  len(tokens_of(env, job_a.seq)), len(c_tokens))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset in the middle of both streams, then a beat taken in the first cycle after reset."""
    env = await make_env(dut, 61)
    rng = random.Random(62)
    old = env.new_job(0x81, 5, 3)
    env.push(old)
    cocotb.start_soon(env.send(env.ch_src, job_beats(rng, old, CH_BEATS)))
    cocotb.start_soon(env.send(env.re_src, job_beats(rng, old, PRB_BEATS_RE)))
    for _ in range(5000):
        await RisingEdge(dut.clk)
        if len(env.tokens) >= 50:
            break
    assert env.tokens, "no traffic before the reset"

    # Reset with both streams and the outputs busy
    dut._log.info("reset with %d tokens out", len(env.tokens))
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    for source in (env.ch_src, env.re_src):
        source.clear()
        source._handle_reset(True)
        source._handle_reset(False)
    env.clear()

    # The new job's first beats wait at the ports while reset is still low
    new = env.new_job(0x82, 200, 2)
    ch_beats = job_beats(rng, new, CH_BEATS)
    re_beats = job_beats(rng, new, PRB_BEATS_RE)
    env.push(new)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))
    await ClockCycles(dut.clk, 3)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    release_cycle = env.cycle + 1
    ch_result = apply_rules([new], ch_beats, CH_BEATS)
    re_result = apply_rules([new], re_beats, PRB_BEATS_RE)
    await env.wait_idle(len(re_result.prbs) * RE_PER_PRB, len(ch_result.prbs))

    assert env.reset_transfers == 0, "a stream port was ready during reset"
    assert env.first_beat_cycle == release_cycle, (f"first beat taken in cycle {env.first_beat_cycle}, "
                                                   f"reset ended before cycle {release_cycle}")
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    dut._log.info("first beat taken in the first cycle after reset, new job bit-exact")


def mutate(rng, beats, beats_per_prb, rate):
    """Random faults inside PRBs; start-of-job beats keep their flag and tag."""
    out = []
    index = 0
    while index < len(beats):
        beat = beats[index]
        index += 1
        if beat.soj or rng.random() >= rate:
            out.append(beat)
            continue
        kind = rng.choice(["drop", "repeat", "tlast", "no_tlast", "prb", "sop"])
        if kind == "drop":
            continue
        if kind == "repeat":
            out.extend([beat, beat])
        elif kind == "tlast":
            out.append(type(beat)(**{**beat.__dict__, "last": 1}))
        elif kind == "no_tlast":
            out.append(type(beat)(**{**beat.__dict__, "last": 0}))
        elif kind == "prb" and beat.sop:
            out.append(type(beat)(**{**beat.__dict__, "prb": beat.prb + rng.choice([-1, 1, 2])}))
        elif kind == "sop":
            out.append(type(beat)(**{**beat.__dict__, "sop": 1, "prb": rng.randrange(0, 273)}))
        else:
            out.append(beat)
    if not out[-1].last:
        out[-1].last = 1
    return out


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(seed=[71, 72, 73, 74, 75, 76])
async def test_random_faults(dut, seed):
    """Random framing faults on both streams at once against the rules model."""
    env = await make_env(dut, seed)
    env.ch_src.set_pause_generator(pause_pattern(random.Random(seed + 1), 0.2))
    env.re_src.set_pause_generator(pause_pattern(random.Random(seed + 2), 0.1))
    env.re_ready_rate = 0.9
    rng = random.Random(seed + 3)
    jobs = []
    for number in range(5):
        count = rng.randint(1, 3)
        jobs.append(env.new_job(0x90 + number, rng.randint(0, 273 - count), count))
    ch_beats = [beat for job in jobs for beat in job_beats(rng, job, CH_BEATS)]
    re_beats = [beat for job in jobs for beat in job_beats(rng, job, PRB_BEATS_RE)]

    # Faults are rare per beat on the long RE stream, so that most PRBs still arrive whole
    ch_beats = mutate(rng, ch_beats, CH_BEATS, 0.02)
    re_beats = mutate(rng, re_beats, PRB_BEATS_RE, 0.0015)
    ch_result, re_result = await run_clean_jobs(env, jobs, ch_beats, re_beats)
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    assert env.events[EV_FRAMING_CH] == ch_result.events, \
        f"{env.events[EV_FRAMING_CH]} channel framing events, the rules give {ch_result.events}"
    assert env.events[EV_FRAMING_RE] == re_result.events, \
        f"{env.events[EV_FRAMING_RE]} RE framing events, the rules give {re_result.events}"
    dut._log.info("seed %d: %d/%d channel PRBs erased, %d/%d RE PRBs erased, %d/%d events", seed,
                  sum(o.erased for o in ch_result.prbs), len(ch_result.prbs),
                  sum(o.erased for o in re_result.prbs), len(re_result.prbs),
                  env.events[EV_FRAMING_CH], env.events[EV_FRAMING_RE])


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(scenario=["backpressure", "flush", "idle", "erased_range", "twice"])
async def test_abort_variants(dut, scenario):
    """Abort under held backpressure, with a queue flush, when idle, in an erased range, twice."""
    env = await make_env(dut, 81 + ["backpressure", "flush", "idle", "erased_range", "twice"].index(scenario))
    rng = random.Random(90)
    job_a = env.new_job(0xA1, 100, 3)
    job_b = env.new_job(0xA2, 120, 1)
    job_c = env.new_job(0xA3, 140, 2)
    live = env.new_job(0xA4, 7, 2)
    ended_jobs = [] if scenario == "idle" else [job_a, job_b]

    if scenario != "idle":
        for job in (job_a, job_b):
            env.push(job)
        if scenario == "flush":
            env.push(job_c)
        ch_beats = job_beats(rng, job_a, CH_BEATS) + job_beats(rng, job_b, CH_BEATS)
        re_beats = job_beats(rng, job_a, PRB_BEATS_RE) + job_beats(rng, job_b, PRB_BEATS_RE)
        if scenario == "erased_range":
            # A's RE stream opens with B's tag, so A leaves as a range of erased PRBs
            re_beats = job_beats(rng, job_b, PRB_BEATS_RE)
        cocotb.start_soon(env.send(env.ch_src, ch_beats))
        cocotb.start_soon(env.send(env.re_src, re_beats))
        for _ in range(20000):
            await RisingEdge(dut.clk)
            if len(env.tokens) >= 60:
                break
        if scenario == "backpressure":
            env.re_ready_rate = 0.0
            await ClockCycles(dut.clk, 300)

    await env.abort(flush=scenario == "flush")
    if scenario == "twice":
        await ClockCycles(dut.clk, 5)
        await env.abort()
    dut._log.info("%s: abort with %d tokens out", scenario, len(env.tokens))
    if scenario == "backpressure":
        await ClockCycles(dut.clk, 300)
        env.re_ready_rate = 0.8
    start = len(env.tokens)

    # A fresh job after the abort
    env.push(live)
    ch_live = job_beats(rng, live, CH_BEATS)
    re_live = job_beats(rng, live, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_live))
    cocotb.start_soon(env.send(env.re_src, re_live))
    for _ in range(TIMEOUT_CYCLES):
        await RisingEdge(dut.clk)
        if len(tokens_of(env, live.seq, start)) >= live.prb_count * RE_PER_PRB and not env.ended:
            break
    await env.wait_idle(0, 0)

    for job in ended_jobs:
        tokens = tokens_of(env, job.seq)
        if tokens:
            check_ended_job(tokens, job, True)
    assert not env.ended, f"ended jobs never closed: {env.ended}"
    if scenario == "flush":
        assert not tokens_of(env, job_c.seq), "flushed job reached the output"
    view = type("View", (), {})()
    view.tokens = tokens_of(env, live.seq, start)
    compare_tokens(view, apply_rules([live], re_live, PRB_BEATS_RE))
    view.records = [record for record in env.records if record["seq"] == live.seq]
    view.read_words = [item for item in env.read_words if item[0] == live.seq]
    compare_records(view, apply_rules([live], ch_live, CH_BEATS))
    dut._log.info("%s: ended jobs closed once each, next job bit-exact", scenario)


def closing_counts(env, jobs):
    """Tokens with last_of_job of each job, by tag."""
    return {job.tag: sum(1 for token in env.tokens if token["tag"] == job.tag and token["last_of_job"])
            for job in jobs}


async def finish_with_live_job(env, rng, live, start):
    """Send a fresh job on both streams, wait for idle and check it bit-exact."""
    env.push(live)
    ch_live = job_beats(rng, live, CH_BEATS)
    re_live = job_beats(rng, live, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_live))
    cocotb.start_soon(env.send(env.re_src, re_live))
    for _ in range(TIMEOUT_CYCLES):
        await RisingEdge(env.dut.clk)
        if len(tokens_of(env, live.seq, start)) >= live.prb_count * RE_PER_PRB and not env.ended:
            break
    await env.wait_idle(0, 0)
    assert not env.ended, f"ended jobs never closed: {env.ended}"
    view = type("View", (), {})()
    view.tokens = tokens_of(env, live.seq, start)
    compare_tokens(view, apply_rules([live], re_live, PRB_BEATS_RE))
    view.records = [record for record in env.records if record["seq"] == live.seq]
    view.read_words = [item for item in env.read_words if item[0] == live.seq]
    compare_records(view, apply_rules([live], ch_live, CH_BEATS))


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(gap=[1, 2, 4, 7, 12, 40])
async def test_abort_twice(dut, gap):
    """Two aborts a few cycles apart close every started job exactly once."""
    env = await make_env(dut, 300 + gap)
    env.re_ready_rate = 0.5
    env.record_delay = 50
    rng = random.Random(301)
    job_a = env.new_job(0xB1, 30, 2)
    job_b = env.new_job(0xB2, 60, 2)
    job_c = env.new_job(0xB3, 90, 1)
    live = env.new_job(0xB4, 120, 1)
    for job in (job_a, job_b, job_c):
        env.push(job)
    ch_beats = [beat for job in (job_a, job_b, job_c) for beat in job_beats(rng, job, CH_BEATS)]
    re_beats = [beat for job in (job_a, job_b) for beat in job_beats(rng, job, PRB_BEATS_RE)]
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))

    # RE stream inside A's second PRB, channel stream ahead in a later job
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if len(env.tokens) >= 160 and len(env.started) >= 2:
            break
    env.request_abort()
    await ClockCycles(dut.clk, gap)
    await env.abort()
    dut._log.info("second abort %d cycles after the first, %d jobs started, %d tokens out", gap,
                  len(env.started), len(env.tokens))
    started = list(env.started)

    await finish_with_live_job(env, rng, live, len(env.tokens))
    counts = closing_counts(env, started)
    assert all(count == 1 for count in counts.values()), f"closing tokens per job: {counts}"
    for job in started:
        tokens = tokens_of(env, job.seq)
        check_ended_job(tokens, job, any(not token["marker"] for token in tokens))
    dut._log.info("gap %d: %d started jobs closed once each, next job bit-exact", gap, len(started))


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(scenario=["after_close", "broken_tail"])
async def test_abort_closed_job(dut, scenario):
    """An abort never closes again a job whose closing token has already been issued."""
    env = await make_env(dut, 320 + ["after_close", "broken_tail"].index(scenario))
    rng = random.Random(321)
    job_a = env.new_job(0xC1, 140, 2)
    job_b = env.new_job(0xC2, 150, 3)
    live = env.new_job(0xC3, 160, 1)
    for job in (job_a, job_b):
        env.push(job)
    ch_beats = job_beats(rng, job_a, CH_BEATS) + job_beats(rng, job_b, CH_BEATS)
    re_beats = job_beats(rng, job_a, PRB_BEATS_RE) + job_beats(rng, job_b, PRB_BEATS_RE)

    if scenario == "after_close":
        # A's record stays unwritten long after its closing token, so the abort ends A too
        env.record_delay = 3000
        cocotb.start_soon(env.send(env.ch_src, ch_beats))
        cocotb.start_soon(env.send(env.re_src, re_beats))
        for _ in range(20000):
            await RisingEdge(dut.clk)
            if len(tokens_of(env, job_b.seq)) >= 20:
                break
        assert closing_counts(env, [job_a])[job_a.tag] == 1, "A not closed before the abort"
    else:
        # A's last PRB breaks while the output is stalled, so its erased range waits behind its data
        env.re_ready_rate = 0.0
        re_beats[PRB_BEATS_RE + 20].last = 1
        re_beats = re_beats[:PRB_BEATS_RE + 21]
        cocotb.start_soon(env.send(env.ch_src, ch_beats))
        cocotb.start_soon(env.send(env.re_src, re_beats))
        for _ in range(20000):
            await RisingEdge(dut.clk)
            if env.re_src.idle() and len(env.started) == 2:
                break
        await ClockCycles(dut.clk, 50)
        assert not any(token["last_of_job"] for token in env.tokens), "A closed before the abort"

    await env.abort()
    dut._log.info("%s: abort with ended jobs %s, %d tokens out", scenario, sorted(env.ended),
                  len(env.tokens))
    assert job_a.seq in env.ended, "A not ended by the abort"
    env.re_ready_rate = 0.8
    env.record_delay = 30

    await finish_with_live_job(env, rng, live, len(env.tokens))
    counts = closing_counts(env, [job_a, job_b])
    assert counts == {job_a.tag: 1, job_b.tag: 1}, f"closing tokens per job: {counts}"
    check_ended_job(tokens_of(env, job_a.seq), job_a, True)
    if scenario == "after_close":
        a_tokens = tokens_of(env, job_a.seq)
        assert len(a_tokens) == 2 * RE_PER_PRB and not any(token["erased"] for token in a_tokens), \
            "closed job A changed by the abort"
    dut._log.info("%s: A and B closed once each, next job bit-exact", scenario)


def tokens_of_tag(env, tag, start=0):
    return [token for token in env.tokens[start:] if token["tag"] == tag]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_dropped_range(dut):
    """An erased range that waits unstarted behind another job's data is dropped and closed by a marker."""
    env = await make_env(dut, 330)
    env.re_ready_rate = 0.0
    rng = random.Random(331)
    job_x = env.new_job(0xD1, 10, 1)
    job_a = env.new_job(0xD2, 20, 2)
    job_b = env.new_job(0xD3, 30, 2)
    live = env.new_job(0xD4, 40, 1)
    jobs = (job_x, job_a, job_b)
    for job in jobs:
        env.push(job)
    ch_beats = [beat for job in jobs for beat in job_beats(rng, job, CH_BEATS)]

    # The RE stream skips A, so A becomes an erased range queued behind X's data
    re_beats = job_beats(rng, job_x, PRB_BEATS_RE) + job_beats(rng, job_b, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))

    # Hold the output until the RE stream is inside B
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if len(env.started) == 3 and env.cycle > 3000:
            break
    assert len(env.started) == 3, "channel stream did not start all three jobs"
    assert not env.tokens, "a token left while the output was held"
    await env.abort()
    dut._log.info("abort with ended jobs %s and the output held", sorted(env.ended))
    assert {job.seq for job in jobs} <= env.ended, "a started job was not ended by the abort"
    env.re_ready_rate = 0.8

    await finish_with_live_job(env, rng, live, len(env.tokens))
    counts = closing_counts(env, jobs)
    assert all(count == 1 for count in counts.values()), f"closing tokens per job: {counts}"
    check_ended_job(tokens_of(env, job_x.seq), job_x, True)
    x_tokens = tokens_of(env, job_x.seq)
    assert len(x_tokens) == RE_PER_PRB, f"X left {len(x_tokens)} tokens, expected one whole PRB"

    # The range never started, so A leaves as a single marker
    check_ended_job(tokens_of(env, job_a.seq), job_a, False)
    b_tokens = tokens_of(env, job_b.seq)
    check_ended_job(b_tokens, job_b, any(not token["marker"] for token in b_tokens))
    dut._log.info("X: %d tokens, A: marker only, B: %d tokens, next job bit-exact", len(x_tokens),
                  len(b_tokens))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_seq_reused(dut):
    """A job that reuses the sequence number of a job closed by a marker gets only its own marker."""
    env = await make_env(dut, 340)
    env.record_delay = 20
    rng = random.Random(341)

    # J starts on the channel stream only, and the jobs queued behind it are flushed
    job_j = env.new_job(0xE0, 50, 1)
    flushed = [env.new_job(0xE1 + index, 60 + index, 1) for index in range(15)]
    for job in [job_j] + flushed:
        env.push(job)
    cocotb.start_soon(env.send(env.ch_src, job_beats(rng, job_j, CH_BEATS)))
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if env.started and env.records and env.ch_src.idle():
            break
    assert env.started == [job_j], "channel stream did not start J"
    await env.abort(flush=True)
    dut._log.info("abort with flush, ended jobs %s, %d jobs flushed", sorted(env.ended), len(flushed))

    # Wait for J's record, which frees its sequence number
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if not env.ended:
            break
    j_tokens = tokens_of_tag(env, job_j.tag)
    assert len(j_tokens) == 1 and j_tokens[0]["marker"] and j_tokens[0]["last_of_job"], \
        f"J left {len(j_tokens)} tokens, expected one marker"

    # K takes J's sequence number and starts on the channel stream only
    job_k = env.new_job(0xEF, 70, 1)
    assert job_k.seq == job_j.seq, "K does not reuse J's sequence number"
    env.push(job_k)
    cocotb.start_soon(env.send(env.ch_src, job_beats(rng, job_k, CH_BEATS)))
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if len(env.started) == 2 and len(env.records) >= 2 and env.ch_src.idle():
            break
    assert env.started[-1] is job_k, "channel stream did not start K"
    start = len(env.tokens)
    await env.abort()
    dut._log.info("second abort with K started on the channel stream, ended jobs %s", sorted(env.ended))
    assert job_k.seq in env.ended, "K not ended by the abort"

    live = env.new_job(0xF0, 80, 1)
    await finish_with_live_job(env, rng, live, start)
    counts = closing_counts(env, [job_j, job_k])
    assert counts == {job_j.tag: 1, job_k.tag: 1}, f"closing tokens per job: {counts}"
    late = tokens_of_tag(env, job_j.tag, start)
    assert not late, f"{len(late)} tokens of J after the second abort"
    k_tokens = tokens_of_tag(env, job_k.tag)
    assert len(k_tokens) == 1 and k_tokens[0]["marker"], f"K left {len(k_tokens)} tokens, expected one marker"
    dut._log.info("J and K share sequence number %d and got one marker each", job_j.seq)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_restart_later_job(dut):
    """After an abort, each stream restarts on the start-of-job beat of a queued job behind the head.
    The job ahead completes with all its PRBs erased on both streams, and the tagged job runs
    bit-exact."""
    env = await make_env(dut, 350)
    env.re_ready_rate = 1.0
    rng = random.Random(351)
    job_a = env.new_job(0x5A, 10, 2)
    job_b = env.new_job(0x5B, 30, 1)
    job_c = env.new_job(0x5C, 50, 1)
    jobs = [job_a, job_b, job_c]
    for job in jobs:
        env.push(job)
    cocotb.start_soon(env.send(env.ch_src, job_beats(rng, job_a, CH_BEATS)))
    cocotb.start_soon(env.send(env.re_src, job_beats(rng, job_a, PRB_BEATS_RE)))
    await wait_until(env, lambda: len(env.tokens) >= 10, "ten REs of A out")
    await env.abort()
    env.stop_source("ch")
    env.stop_source("re")
    assert env.started == [job_a] and env.queue == [job_b, job_c], "B and C not queued at the abort"
    dut._log.info("abort with %d REs of A out, B and C queued, only C sent after it", len(env.tokens))

    # Only C follows, from its start-of-job beat on each stream
    start = len(env.tokens)
    ch_c = job_beats(rng, job_c, CH_BEATS)
    re_c = job_beats(rng, job_c, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_c))
    cocotb.start_soon(env.send(env.re_src, re_c))
    await wait_until(env, lambda: len(tokens_of(env, job_c.seq, start)) >= RE_PER_PRB and not env.ended,
                     "C's REs out and every ended job closed")
    await env.wait_idle(0, 0)

    # B completes erased and C is bit-exact, as the later-job rule gives
    ch_result = apply_rules([job_b, job_c], ch_c, CH_BEATS)
    re_result = apply_rules([job_b, job_c], re_c, PRB_BEATS_RE)
    later = {job_b.seq, job_c.seq}
    view = type("View", (), {})()
    view.tokens = [token for token in env.tokens[start:] if token["seq"] in later]
    compare_tokens(view, re_result)
    view.records = [record for record in env.records if record["seq"] in later]
    view.read_words = [item for item in env.read_words if item[0] in later]
    compare_records(view, ch_result)
    assert env.events[EV_FRAMING_CH] == ch_result.events == 1, \
        f"{env.events[EV_FRAMING_CH]} channel framing events, the rules give {ch_result.events}"
    assert env.events[EV_FRAMING_RE] == re_result.events == 1, \
        f"{env.events[EV_FRAMING_RE]} RE framing events, the rules give {re_result.events}"
    counts = closing_counts(env, jobs)
    assert counts == {job_a.tag: 1, job_b.tag: 1, job_c.tag: 1}, f"closing tokens per job: {counts}"
    check_ended_job(tokens_of(env, job_a.seq), job_a, True)
    dut._log.info("B: %d erased REs, C: %d REs bit-exact, one framing event per stream",
                  len(tokens_of(env, job_b.seq)), len(tokens_of(env, job_c.seq)))


RECOVERY_CYCLES = 2000


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_held_start(dut):
    """The channel port takes B's start-of-job beat while A's eight PRBs fill the channel buffer, and
    an abort follows. B counts as started, so the abort ends it: the unit reports it in held_starts,
    never starts it afterwards and goes idle."""
    env = await make_env(dut, 360)
    env.auto_free = False
    env.re_ready_rate = 1.0
    rng = random.Random(361)
    job_a = env.new_job(0x6A, 20, 8)
    job_b = env.new_job(0x6B, 40, 10)
    live = env.new_job(0x6C, 60, 1)
    for job in (job_a, job_b):
        env.push(job)

    # A whole and B's first beat on the channel stream, ten REs of A on the RE stream. The PRB
    # records stop after five, so that A's last PRB waits to close with B's beat behind it.
    env.prb_ready_rate = 1.0
    env.record_limit = 5
    env.stop_after["ch"] = job_a.prb_count * CH_BEATS + 1
    env.stop_after["re"] = 10 * RE_BEATS
    cocotb.start_soon(env.send(env.ch_src, job_beats(rng, job_a, CH_BEATS) + job_beats(rng, job_b, CH_BEATS)))
    cocotb.start_soon(env.send(env.re_src, job_beats(rng, job_a, PRB_BEATS_RE)))
    await wait_until(env, lambda: env.taken["ch"] == env.stop_after["ch"] and env.taken["re"] == 40,
                     "A and B's start taken")
    await ClockCycles(dut.clk, 122)
    assert env.started == [job_a] and env.queue == [job_b], "B started or left the queue before the abort"
    await env.abort()
    env.stop_source("ch")
    env.stop_source("re")
    env.auto_free = True
    env.record_limit = None
    dut._log.info("abort with B's start-of-job beat taken, ended jobs %s, removed %s", sorted(env.ended),
                  [hex(job.tag) for job in env.removed])

    # Idle within the recovery time, with B never started
    await wait_until(env, lambda: not env.ended and not int(dut.busy.value), "idle after the abort",
                     limit=RECOVERY_CYCLES)
    idle_cycles = env.cycle - env.pulse_cycle
    assert job_b not in env.started, "B started after the abort"
    assert env.removed == [job_b], f"removed {[hex(job.tag) for job in env.removed]}, expected B"

    await finish_with_live_job(env, rng, live, len(env.tokens))
    counts = closing_counts(env, [job_a, job_b])
    assert counts == {job_a.tag: 1, job_b.tag: 0}, f"closing tokens per job: {counts}"
    check_ended_job(tokens_of(env, job_a.seq), job_a, True)
    assert not [record for record in env.records if record["seq"] == job_b.seq], "records of B"
    dut._log.info("idle %d cycles after the abort, B removed and never started, next job bit-exact",
                  idle_cycles)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_held_re_start(dut):
    """The RE port takes the start-of-job beat of a queued job that the channel stream has not
    started, and an abort follows. The beat is discarded, so the job sent again on both streams
    runs bit-exact with no framing event."""
    env = await make_env(dut, 370)
    rng = random.Random(371)
    job = env.new_job(0x7A, 90, 1)
    env.push(job)
    env.stop_after["re"] = 2
    cocotb.start_soon(env.send(env.re_src, job_beats(rng, job, PRB_BEATS_RE)))
    await wait_until(env, lambda: env.taken["re"] == 2, "two RE beats taken")
    await ClockCycles(dut.clk, 20)
    assert not env.started, "job started without its channel data"
    await env.abort()
    env.stop_source("re")
    assert env.queue == [job] and not env.removed, "the job left the queue at the abort"
    dut._log.info("abort with the RE stream's start-of-job beat held, job still queued")

    # Send the job again with new samples on both streams
    ch_beats = job_beats(rng, job, CH_BEATS)
    re_beats = job_beats(rng, job, PRB_BEATS_RE)
    ch_result = apply_rules([job], ch_beats, CH_BEATS)
    re_result = apply_rules([job], re_beats, PRB_BEATS_RE)
    cocotb.start_soon(env.send(env.ch_src, ch_beats))
    cocotb.start_soon(env.send(env.re_src, re_beats))
    await env.wait_idle(RE_PER_PRB, 1)
    compare_records(env, ch_result)
    compare_tokens(env, re_result)
    assert env.events[EV_FRAMING_CH] == 0 and env.events[EV_FRAMING_RE] == 0, \
        f"framing events {env.events[EV_FRAMING_CH]} and {env.events[EV_FRAMING_RE]}"
    dut._log.info("job sent again after the abort: %d REs bit-exact, no framing event", len(env.tokens))
