"""tdm_out tests: RE packing, records, erasure and abort under backpressure."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from tdm_fields import RECORD, STATUS_ABORTED, STATUS_FLAGGED, STATUS_OK, pack_llr, unpack

IDLE_INPUTS = {"llr_valid": 0, "llr_data": 0, "m_axis_llr_tready": 0, "record_ready": 1,
               "ended": 0, "abort_pulse": 0}


def re_bits(job):
    return sum(2 * (((job["mods"] >> (2 * layer)) & 3) + 1) for layer in range(job["layers"]))


def make_job(rng, seq, tag):
    return {"seq": seq, "tag": tag, "first_prb": rng.randint(0, 200), "prb_count": 3,
            "layers": rng.randint(1, 8), "mods": rng.getrandbits(16), "delta": 75, "m": 4,
            "c": 16, "adaptive_en": 0, "lll_en": 1, "swap_cap": 20, "llr_scale": 16}


def make_tokens(rng, job, prb_sizes, erase_rate=0.05, cut_last=None):
    """Tokens of one job, PRB by PRB."""
    tokens = []
    for prb_index, size in enumerate(prb_sizes):
        prb_flags = {"prb_erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0}
        if rng.random() < 0.3:
            name = rng.choice(list(prb_flags))
            prb_flags[name] = 1
        for re_index in range(size):
            last_of_prb = int(re_index == size - 1)
            erased = int(prb_flags["prb_erased"] or rng.random() < erase_rate)
            clip_count = rng.choice([0, 0, 0, rng.randint(1, 255)])
            tokens.append({
                "job": job,
                "prb": job["first_prb"] + prb_index,
                "re_idx": re_index,
                "flags": {"first_of_prb": int(re_index == 0), "last_of_prb": last_of_prb,
                          "first_of_job": int(prb_index == 0 and re_index == 0),
                          "last_of_job": int(prb_index == len(prb_sizes) - 1 and last_of_prb),
                          "erased": erased, "marker": 0,
                          "tightened": int(rng.random() < 0.05),
                          "watchdog": int(rng.random() < 0.05), "bank": prb_index & 1},
                "prb_flags": prb_flags,
                "clipped": int(clip_count != 0),
                "clip_count": clip_count,
                "llr": [rng.getrandbits(8) for _ in range(64)],
            })
    return tokens


def make_marker(rng, job):
    return {"job": job, "prb": 0, "re_idx": 0,
            "flags": {"first_of_prb": 0, "last_of_prb": 0, "first_of_job": 0, "last_of_job": 1,
                      "erased": 1, "marker": 1, "tightened": 0, "watchdog": 0, "bank": 0},
            "prb_flags": {"prb_erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0},
            "clipped": 0, "clip_count": 0, "llr": [rng.getrandbits(8) for _ in range(64)]}


def encode(token):
    return pack_llr(token["job"], token["prb"], token["re_idx"], token["flags"],
                    token["prb_flags"], token["clipped"], token["clip_count"], token["llr"])


def expected_beats(token, aborted):
    """Independent packer: the beats of one RE as (tdata, tkeep, tuser, tlast)."""
    job = token["job"]
    flags = token["flags"]
    prb_flags = token["prb_flags"]
    bits = re_bits(job)
    beats = (bits + 15) // 16
    erased = flags["erased"] or prb_flags["prb_erased"] or aborted
    data = bytes(64) if erased else bytes(token["llr"][:bits]) + bytes(64 - bits)
    base = ((int(erased) << 1)
            | (int(flags["tightened"] and not erased) << 2)
            | (int(flags["watchdog"] and not erased) << 3)
            | (int(token["clipped"] and not erased) << 4)
            | (prb_flags["rank_def"] << 5) | (prb_flags["capped"] << 6)
            | (prb_flags["recomputed"] << 7) | (prb_flags["prb_erased"] << 8)
            | (int(aborted) << 12) | (token["prb"] << 13) | (job["tag"] << 22))
    result = []
    for beat in range(beats):
        first = beat == 0
        last = beat == beats - 1
        user = (base | int(first) | (int(first and flags["first_of_prb"]) << 9)
                | (int(first and flags["first_of_job"]) << 10)
                | (int(last and flags["last_of_job"]) << 11))
        keep = (1 << (bits - 16 * beat)) - 1 if last else 0xFFFF
        tdata = int.from_bytes(data[16 * beat:16 * beat + 16], "little")
        result.append((tdata, keep, user, int(last and flags["last_of_prb"])))
    return result


def expected_record(tokens, aborted_flags):
    """Completion record from the tokens of one job and which of them left aborted."""
    record = {"tag": tokens[-1]["job"]["tag"], "re_count": 0, "erased_count": 0,
              "clip_count": 0, "capped_prbs": 0, "recomputed_prbs": 0, "rank_def_prbs": 0,
              "erased_prbs": 0}
    flagged = False
    aborted_any = False
    for token, aborted in zip(tokens, aborted_flags):
        flags = token["flags"]
        prb_flags = token["prb_flags"]
        aborted_any |= aborted
        if flags["marker"]:
            continue
        erased = flags["erased"] or prb_flags["prb_erased"] or aborted
        record["re_count"] += 1
        record["erased_count"] += int(erased)
        record["clip_count"] += 0 if erased else token["clip_count"]
        if flags["first_of_prb"]:
            record["capped_prbs"] += prb_flags["capped"]
            record["recomputed_prbs"] += prb_flags["recomputed"]
            record["rank_def_prbs"] += prb_flags["rank_def"]
            record["erased_prbs"] += prb_flags["prb_erased"]
        flagged |= bool(erased or flags["tightened"] or flags["watchdog"]
                        or any(prb_flags.values()))
    record["status"] = (STATUS_ABORTED if aborted_any else
                        STATUS_FLAGGED if flagged else STATUS_OK)
    return record


class Bench:
    """Token source, beat sink and record monitor, one cycle at a time."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.log = dut._log
        self.pending = []
        self.offered = None
        self.accepted = []
        self.beats = []
        self.records = []
        self.cycle_count = 0
        self.offer_rate = 1.0
        self.ready_rate = 1.0
        self.record_ready_rate = 1.0
        self.ended = 0
        self.beat_cycles = 0
        self.first_cycles = []
        self.first_pending = False

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        await self.reset()

    async def reset(self):
        dut = self.dut
        for name, value in IDLE_INPUTS.items():
            getattr(dut, name).value = value
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1

    async def run(self, cycles, until_drained=False):
        dut = self.dut
        rng = self.rng
        for _ in range(cycles):
            if self.offered is None and self.pending and rng.random() < self.offer_rate:
                self.offered = self.pending.pop(0)
            dut.llr_valid.value = int(self.offered is not None)
            if self.offered is not None:
                dut.llr_data.value = self.offered["encoded"]
            dut.m_axis_llr_tready.value = int(rng.random() < self.ready_rate)
            dut.record_ready.value = int(rng.random() < self.record_ready_rate)
            dut.ended.value = self.ended
            await ReadOnly()
            # Cycle in which each RE's first beat becomes valid
            if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tuser.value) & 1:
                if not self.first_pending:
                    self.first_cycles.append(self.cycle_count)
                self.first_pending = not int(dut.m_axis_llr_tready.value)
            if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tready.value):
                self.beats.append((int(dut.m_axis_llr_tdata.value), int(dut.m_axis_llr_tkeep.value),
                                   int(dut.m_axis_llr_tuser.value), int(dut.m_axis_llr_tlast.value)))
                self.beat_cycles += 1
            if int(dut.record_valid.value) and int(dut.record_ready.value):
                self.records.append(unpack(RECORD, int(dut.record_data.value)))
            if self.offered is not None and int(dut.llr_ready.value):
                self.offered["accepted_cycle"] = self.cycle_count
                self.accepted.append(self.offered)
                self.offered = None
            self.cycle_count += 1
            await RisingEdge(dut.clk)
            if until_drained and not self.pending and self.offered is None \
                    and not int(dut.busy.value):
                return

    def queue(self, tokens):
        for token in tokens:
            token["encoded"] = encode(token)
            self.pending.append(token)

    def split_res(self):
        """Group output beats into REs by the first-beat flag."""
        res = []
        for beat in self.beats:
            if beat[2] & 1:
                res.append([])
            assert res, "first output beat lacks the first-beat flag"
            res[-1].append(beat)
        return res


def check_in_order(bench, jobs):
    """Compare every RE and record with the independent packer, no abort."""
    res = bench.split_res()
    tokens = [t for job_tokens in jobs for t in job_tokens if not t["flags"]["marker"]]
    assert len(res) == len(tokens), f"{len(res)} REs out, {len(tokens)} sent"
    for index, (got, token) in enumerate(zip(res, tokens)):
        expected = expected_beats(token, False)
        assert got == expected, (f"RE {index} (job {token['job']['tag']} PRB {token['prb']} "
                                 f"RE {token['re_idx']}): got {got}, expected {expected}")
    expected_records = [expected_record(job_tokens, [False] * len(job_tokens))
                        for job_tokens in jobs]
    assert bench.records == expected_records, (
        f"records {bench.records}, expected {expected_records}")


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_random_jobs(dut):
    """Random jobs under random backpressure, every beat and record checked."""
    rng = random.Random(1101)
    bench = Bench(dut, rng)
    await bench.start()

    jobs = []
    for index in range(10):
        job = make_job(rng, index % 16, 0x30 + index)
        sizes = [rng.choice([144, rng.randint(1, 40)]) for _ in range(rng.randint(1, 3))]
        jobs.append(make_tokens(rng, job, sizes))
    bench.queue([t for job_tokens in jobs for t in job_tokens])
    patterns = [(1.0, 1.0), (0.5, 0.5), (1.0, 0.2), (0.3, 1.0), (1.0, 0.9), (0.9, 0.05)]
    while bench.pending or bench.offered is not None or int(dut.busy.value):
        offer, ready = patterns[rng.randrange(len(patterns))]
        bench.offer_rate = offer
        bench.ready_rate = ready
        bench.record_ready_rate = rng.choice([1.0, 0.5])
        await bench.run(rng.randint(50, 600))
        bench.log.info("cycle %d: %d tokens in, %d beats out, %d records",
                       bench.cycle_count, len(bench.accepted), len(bench.beats),
                       len(bench.records))
        assert bench.cycle_count < 200000, "output stopped"
    bench.ready_rate = 1.0
    await bench.run(20)
    check_in_order(bench, jobs)
    bench.log.info("%d REs and %d records match", len(bench.split_res()), len(bench.records))


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_full_throughput(dut):
    """One beat a cycle for every RE size from one to four beats."""
    rng = random.Random(1202)
    bench = Bench(dut, rng)
    await bench.start()
    for layers, mods in [(1, 0x0000), (8, 0x0000), (2, 0xFFFF), (8, 0xAAAA), (8, 0xFFFF),
                         (5, 0x0123)]:
        job = make_job(rng, 1, layers)
        job["layers"], job["mods"] = layers, mods
        tokens = make_tokens(rng, job, [144])
        bench.beats.clear()
        bench.records.clear()
        bench.beat_cycles = 0
        bench.queue(tokens)
        await bench.run(100000, until_drained=True)
        beats = (re_bits(job) + 15) // 16
        cycles = bench.cycle_count
        bench.cycle_count = 0
        bench.log.info("%d bits per RE, %d beats per RE: %d beats in %d cycles",
                       re_bits(job), beats, bench.beat_cycles, cycles)
        assert bench.beat_cycles == 144 * beats
        assert cycles <= 144 * beats + 8, f"{cycles} cycles for {144 * beats} beats"
        check_in_order(bench, [tokens])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_erased_and_markers(dut):
    """Erased REs carry zeros, markers give no beat, markers of ended jobs close them."""
    rng = random.Random(1303)
    bench = Bench(dut, rng)
    await bench.start()
    job_a = make_job(rng, 2, 0xA1)
    tokens_a = make_tokens(rng, job_a, [20, 20], erase_rate=0.5)
    job_b = make_job(rng, 3, 0xB2)
    tokens_b = make_tokens(rng, job_b, [10], erase_rate=1.0)
    bench.queue(tokens_a + tokens_b)
    bench.ready_rate = 0.6
    await bench.run(100000, until_drained=True)
    check_in_order(bench, [tokens_a, tokens_b])
    assert bench.records[1]["erased_count"] == 10 and bench.records[1]["clip_count"] == 0

    bench.log.info("markers of ended jobs give ABORTED records and no beats")
    bench.beats.clear()
    bench.records.clear()
    bench.ended = (1 << 5) | (1 << 6)
    markers = [make_marker(rng, make_job(rng, 5, 0xC5)), make_marker(rng, make_job(rng, 6, 0xC6))]
    bench.queue(markers)
    await bench.run(1000, until_drained=True)
    assert not bench.beats, "a marker produced a beat"
    assert [(r["tag"], r["status"], r["re_count"]) for r in bench.records] == \
        [(0xC5, STATUS_ABORTED, 0), (0xC6, STATUS_ABORTED, 0)], f"{bench.records}"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_abort_under_backpressure(dut):
    """Backpressure held across an abort: no beat lost or changed, cut PRB closed."""
    rng = random.Random(1404)
    for round_index in range(4):
        bench = Bench(dut, rng)
        if round_index == 0:
            await bench.start()
        else:
            await bench.reset()
        job_a = make_job(rng, 4, 0xA0 + round_index)
        job_a["layers"] = rng.randint(1, 8)
        cut = rng.randint(10, 100)
        tokens_a = make_tokens(rng, job_a, [144, 144], erase_rate=0.0)
        # The abort cuts the second PRB after its accepted REs
        tokens_a = tokens_a[:144 + cut]
        tokens_a[-1]["flags"]["last_of_prb"] = 1
        tokens_a[-1]["flags"]["last_of_job"] = 1
        job_b = make_job(rng, 5, 0xB0 + round_index)
        job_c = make_job(rng, 6, 0xC0 + round_index)
        job_d = make_job(rng, 7, 0xD0 + round_index)
        tokens_d = make_tokens(rng, job_d, [30], erase_rate=0.0)
        abort_at = 144 + rng.randint(0, cut - 5)

        bench.queue(tokens_a[:abort_at])
        bench.ready_rate = 0.7
        while bench.offered is not None or bench.pending:
            await bench.run(1)
        bench.ready_rate = 0.0
        bench.queue(tokens_a[abort_at:abort_at + 3])
        await bench.run(40)
        held = list(bench.beats)
        bench.log.info("round %d: output held with %d beats out, abort after RE %d of %d",
                       round_index, len(held), abort_at, len(tokens_a))

        # Abort while the output is stalled
        dut.abort_pulse.value = 1
        bench.ended = (1 << 4) | (1 << 5) | (1 << 6)
        await bench.run(1)
        dut.abort_pulse.value = 0
        bench.queue(tokens_a[abort_at + 3:] + [make_marker(rng, job_b), make_marker(rng, job_c)])
        await bench.run(200)
        assert bench.beats == held, "a beat left while tready was low"

        # Records clear the ended bits, then the next job runs clean
        bench.ready_rate = 0.5
        for _ in range(20000):
            await bench.run(1)
            done = {record["tag"] for record in bench.records}
            if job_a["tag"] in done:
                bench.ended &= ~(1 << 4)
            if job_b["tag"] in done:
                bench.ended &= ~(1 << 5)
            if job_c["tag"] in done:
                bench.ended &= ~(1 << 6)
            if len(bench.records) == 3 and not int(dut.busy.value):
                break
        assert bench.ended == 0, f"records missing: {bench.records}"
        bench.queue(tokens_d)
        await bench.run(100000, until_drained=True)

        # Sort every RE of A into normal or aborted, in order
        res = bench.split_res()
        assert len(res) == len(tokens_a) + len(tokens_d), f"{len(res)} REs out"
        aborted_flags = []
        for index, (got, token) in enumerate(zip(res, tokens_a)):
            if got == expected_beats(token, False):
                aborted_flags.append(False)
            else:
                assert got == expected_beats(token, True), f"RE {index} of A is neither"
                aborted_flags.append(True)
        first_aborted = aborted_flags.index(True)
        assert all(aborted_flags[first_aborted:]), "normal RE after an aborted one"
        complete_before = sum(1 for beat in held if beat[2] & 1) - 1
        assert first_aborted >= complete_before, "RE that had left before the abort changed"
        assert first_aborted <= abort_at + 3, "RE sent after the abort left with LLRs"
        assert res[len(tokens_a) - 1][-1][3] == 1, "cut PRB not closed by tlast"
        for got, token in zip(res[len(tokens_a):], tokens_d):
            assert got == expected_beats(token, False), "next job not clean after the abort"
        expected = [expected_record(tokens_a, aborted_flags),
                    {**expected_record([make_marker(rng, job_b)], [True])},
                    {**expected_record([make_marker(rng, job_c)], [True])},
                    expected_record(tokens_d, [False] * len(tokens_d))]
        assert bench.records == expected, f"records {bench.records}, expected {expected}"
        bench.log.info("round %d: %d REs of A normal, %d aborted, records in order", round_index,
                       first_aborted, len(tokens_a) - first_aborted)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Reset with beats held and tokens in flight, then traffic from the first cycle."""
    rng = random.Random(1505)
    bench = Bench(dut, rng)
    await bench.start()
    for round_index in range(3):
        job = make_job(rng, 1, 0x60 + round_index)
        bench.queue(make_tokens(rng, job, [40]))
        bench.ready_rate = 0.3
        await bench.run(rng.randint(10, 60))
        # The upstream unit shares the reset, so its offer drops with it
        dut.rst_n.value = 0
        dut.llr_valid.value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.m_axis_llr_tvalid.value) and not int(dut.record_valid.value)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        bench = Bench(dut, rng)
        job = make_job(rng, 2, 0x70 + round_index)
        tokens = make_tokens(rng, job, [rng.randint(5, 30)])
        bench.queue(tokens)
        bench.ready_rate = 1.0
        # Offer a token in the first cycle after reset
        bench.offered = bench.pending.pop(0)
        await bench.run(1)
        assert len(bench.accepted) == 1, "token refused in the first cycle after reset"
        await bench.run(10000, until_drained=True)
        check_in_order(bench, [tokens])
        bench.log.info("round %d: clean job after reset", round_index)


PORT_PATTERNS = ["held", "flowing", "random"]


@cocotb.test(timeout_time=100, timeout_unit="us")
@cocotb.parametrize(pattern=PORT_PATTERNS)
async def test_abort_port_rule(dut, pattern):
    """REs whose first beat is valid when the abort write answers keep their LLRs, later ones are erased."""
    rng = random.Random(1606 + PORT_PATTERNS.index(pattern))
    bench = Bench(dut, rng)
    await bench.start()
    job = make_job(rng, 4, 0xE0)
    # One beat per RE, so that the next RE waits behind the held one and REs meet the answer cycle
    if pattern != "random":
        job["layers"], job["mods"] = 4, 0x0000
    tokens = make_tokens(rng, job, [144, 144], erase_rate=0.0)
    tokens = tokens[:200]
    tokens[-1]["flags"]["last_of_prb"] = 1
    tokens[-1]["flags"]["last_of_job"] = 1
    bench.queue(tokens)

    # Run into the job, then hold or keep the output going while the abort arrives
    bench.ready_rate = {"held": 0.8, "flowing": 1.0, "random": 0.5}[pattern]
    while len(bench.first_cycles) < 60:
        await bench.run(1)
    if pattern == "held":
        bench.ready_rate = 0.0
        await bench.run(30)

    # tdm_ctl sets ended with the abort pulse and answers the write in the next cycle
    ended_cycle = bench.cycle_count
    answer_cycle = ended_cycle + 1
    dut.abort_pulse.value = 1
    bench.ended = 1 << job["seq"]
    await bench.run(1)
    dut.abort_pulse.value = 0
    if pattern == "held":
        await bench.run(30)
        bench.ready_rate = 0.8
    for _ in range(20000):
        await bench.run(1)
        if bench.records:
            bench.ended = 0
        if bench.records and not int(dut.busy.value):
            break
    bench.log.info("%s: ended in cycle %d, abort answered in cycle %d, %d REs out", pattern, ended_cycle,
                   answer_cycle, len(bench.first_cycles))

    res = bench.split_res()
    assert len(res) == len(tokens) == len(bench.first_cycles), (
        f"{len(res)} REs out, {len(bench.first_cycles)} first beats, {len(tokens)} sent")
    aborted_flags = [cycle > answer_cycle for cycle in bench.first_cycles]
    for index, (got, token) in enumerate(zip(res, tokens)):
        expected = expected_beats(token, aborted_flags[index])
        assert got == expected, (f"RE {index}, first beat valid in cycle {bench.first_cycles[index]}: "
                                 f"{'erased' if aborted_flags[index] else 'LLRs'} expected")
    assert bench.records == [expected_record(tokens, aborted_flags)], f"record {bench.records}"
    kept = aborted_flags.index(True)
    assert 0 < kept < len(tokens), "the abort split no RE from another"
    if pattern == "held":
        # The RE held on the port keeps its LLRs, the one already waiting behind it does not
        assert bench.first_cycles[kept - 1] < ended_cycle, "no RE was held across the abort"
        assert bench.first_cycles[kept] > answer_cycle + 20, "the next RE did not wait"
    if pattern == "flowing":
        assert bench.first_cycles[kept - 1] == answer_cycle, "no RE became valid in the answer cycle"
        assert bench.first_cycles[kept] == answer_cycle + 1, "gap after the answer cycle"
    bench.log.info("%s: %d REs with LLRs, the first erased RE became valid in cycle %d", pattern, kept,
                   bench.first_cycles[kept])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_tlast_low(dut):
    """rst_n falls between two clock edges while the last beat of a PRB waits on the port:
    tvalid and tlast are low at once."""
    rng = random.Random(1707)
    bench = Bench(dut, rng)
    await bench.start()
    job = make_job(rng, 5, 0x5E)
    bench.queue(make_tokens(rng, job, [3], erase_rate=0.0))

    # Drive between edges: take every beat up to the one with tlast, then hold that one
    offered = None
    for _ in range(1000):
        await FallingEdge(dut.clk)
        held = int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tlast.value)
        dut.m_axis_llr_tready.value = int(not held)
        if held:
            dut.llr_valid.value = 0
            break
        if offered is None and bench.pending:
            offered = bench.pending.pop(0)
        dut.llr_valid.value = int(offered is not None)
        if offered is not None:
            dut.llr_data.value = offered["encoded"]
        await ReadOnly()
        if offered is not None and int(dut.llr_ready.value):
            offered = None
    else:
        raise AssertionError("no beat with tlast reached the port")
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tlast.value), "last beat not held"
    bench.log.info("last beat of the PRB held with tvalid and tlast high, rst_n falls")

    dut.rst_n.value = 0
    await ReadOnly()
    tvalid = int(dut.m_axis_llr_tvalid.value)
    tlast = int(dut.m_axis_llr_tlast.value)
    assert not tvalid and not tlast, f"tvalid {tvalid} and tlast {tlast} with rst_n low before the edge"
    await RisingEdge(dut.clk)
    await bench.reset()
    bench.log.info("tvalid and tlast low in the cycle in which rst_n fell")
