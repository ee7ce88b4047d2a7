"""tdm_ctl tests: register map, descriptor checks, queue, ring, log, abort."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from tdm_fields import CFG, JOB, RECORD, STATUS_ABORTED, pack, unpack

UNITS = 7
INFO_W = 17
EVENTS = 14
OKAY = 0
SLVERR = 2

# Register addresses
ID, STATUS, CONTROL, INJECT, IRQ_STATUS, IRQ_ENABLE = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014
WATCHDOG, RE_INTERVAL, WATERMARK, TIGHT_SHIFT, LLR_CLIP = 0x020, 0x024, 0x028, 0x02C, 0x030
DESC = [0x040, 0x044, 0x048, 0x04C]
PUSH, PUSH_RESULT = 0x050, 0x054
REC = [0x060, 0x064, 0x068, 0x06C, 0x070]
REC_POP = 0x074
LOG_STATUS, LOG0, LOG1, LOG_POP = 0x080, 0x084, 0x088, 0x08C
EVENT_COUNT = 0x0C0
PERF = [0x100, 0x104, 0x108, 0x10C, 0x110, 0x114]
PERF_CLEAR = 0x118

EV_DESC_REJECT, EV_ABORT = 11, 12
IRQ_RECORD, IRQ_REJECT, IRQ_EVENT, IRQ_IDLE = 1, 2, 4, 8

# Unit index in the testbench and its error-log source
UNIT_INGEST, UNIT_QR, UNIT_LLL, UNIT_STATE, UNIT_SEARCH, UNIT_LLR, UNIT_OUT = range(7)

IDLE_INPUTS = {
    "s_axil_awvalid": 0, "s_axil_awaddr": 0, "s_axil_awprot": 0, "s_axil_wvalid": 0,
    "s_axil_wdata": 0, "s_axil_wstrb": 0xF, "s_axil_bready": 0, "s_axil_arvalid": 0,
    "s_axil_araddr": 0, "s_axil_arprot": 0, "s_axil_rready": 0, "job_ready": 0,
    "record_valid": 0, "record_data": 0, "event_hit": 0, "event_info": 0, "busy": 0,
    "prb_done": 0, "held_starts": 0,
}


def good_desc(rng, tag=None):
    """A descriptor inside every range."""
    first = rng.randint(0, 272)
    return {
        "tag": rng.randint(0, 255) if tag is None else tag,
        "layers": rng.randint(1, 8),
        "m": rng.randint(1, 8),
        "delta": rng.randint(50, 99),
        "adaptive_en": rng.randint(0, 1),
        "lll_en": rng.randint(0, 1),
        "first_prb": first,
        "prb_count": rng.randint(1, 273 - first),
        "mods": rng.getrandbits(16),
        "c": rng.getrandbits(8),
        "swap_cap": rng.getrandbits(8),
        "llr_scale": rng.getrandbits(8),
        "reserved": [0, 0, 0],
    }


def desc_words(d):
    w0 = (d["tag"] | (d["layers"] << 8) | (d["m"] << 12) | (d["delta"] << 16)
          | (d["adaptive_en"] << 24) | (d["lll_en"] << 25) | d["reserved"][0])
    w1 = d["first_prb"] | (d["prb_count"] << 16) | d["reserved"][1]
    w2 = d["mods"] | (d["c"] << 16) | (d["swap_cap"] << 24)
    w3 = d["llr_scale"] | d["reserved"][2]
    return [w0 & 0xFFFFFFFF, w1 & 0xFFFFFFFF, w2, w3 & 0xFFFFFFFF]


def expected_reason(d, queued, outstanding, seq_busy=False, tag_busy=False):
    """Reference check of a descriptor, lowest code first."""
    if queued >= 16:
        return 1
    if outstanding >= 16:
        return 2
    if d["first_prb"] > 272:
        return 3
    if d["prb_count"] == 0 or d["prb_count"] > 273:
        return 4
    if d["first_prb"] + d["prb_count"] > 273:
        return 5
    if d["layers"] == 0 or d["layers"] > 8:
        return 6
    if d["delta"] < 50 or d["delta"] > 99:
        return 7
    if d["m"] == 0 or d["m"] > 8:
        return 8
    if any(d["reserved"]):
        return 9
    if seq_busy:
        return 10
    if tag_busy:
        return 11
    return 0


class Bench:
    """Register-port driver and sideband access for one tdm_ctl."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.hit = [0] * UNITS
        self.info = [0] * UNITS

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        for name, value in IDLE_INPUTS.items():
            getattr(dut, name).value = value
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        for name, value in IDLE_INPUTS.items():
            getattr(dut, name).value = value
        dut.rst_n.value = 1

    async def cycle(self):
        await RisingEdge(self.dut.clk)

    async def _offer(self, valid, ready, delay=0):
        for _ in range(delay):
            await self.cycle()
        valid.value = 1
        while True:
            await ReadOnly()
            taken = int(ready.value)
            await self.cycle()
            if taken:
                valid.value = 0
                return

    async def write(self, addr, data, aw_delay=0, w_delay=0):
        dut = self.dut
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data
        aw = cocotb.start_soon(self._offer(dut.s_axil_awvalid, dut.s_axil_awready, aw_delay))
        w = cocotb.start_soon(self._offer(dut.s_axil_wvalid, dut.s_axil_wready, w_delay))
        await aw
        await w
        dut.s_axil_bready.value = 1
        while True:
            await ReadOnly()
            if int(dut.s_axil_bvalid.value):
                resp = int(dut.s_axil_bresp.value)
                await self.cycle()
                dut.s_axil_bready.value = 0
                return resp
            await self.cycle()

    async def read(self, addr):
        dut = self.dut
        dut.s_axil_araddr.value = addr
        await self._offer(dut.s_axil_arvalid, dut.s_axil_arready)
        dut.s_axil_rready.value = 1
        while True:
            await ReadOnly()
            if int(dut.s_axil_rvalid.value):
                data = int(dut.s_axil_rdata.value)
                resp = int(dut.s_axil_rresp.value)
                await self.cycle()
                dut.s_axil_rready.value = 0
                return data, resp
            await self.cycle()

    async def read_ok(self, addr):
        data, resp = await self.read(addr)
        assert resp == OKAY, f"read of {addr:#05x} answered {resp}"
        return data

    async def write_ok(self, addr, data):
        resp = await self.write(addr, data)
        assert resp == OKAY, f"write of {addr:#05x} answered {resp}"

    async def push(self, d):
        for addr, word in zip(DESC, desc_words(d)):
            await self.write_ok(addr, word)
        await self.write_ok(PUSH, 0)
        return await self.read_ok(PUSH_RESULT)

    async def status(self):
        word = await self.read_ok(STATUS)
        return {"idle": word & 1, "queued": (word >> 4) & 0x1F,
                "running": (word >> 12) & 0x1F, "records": (word >> 20) & 0x1F}

    async def pop_job(self):
        """Take the head job as tdm_ingest does."""
        dut = self.dut
        while True:
            await ReadOnly()
            if int(dut.job_valid.value):
                job = unpack(JOB, int(dut.job_data.value))
                await self.cycle()
                dut.job_ready.value = 1
                await ReadOnly()
                assert int(dut.job_valid.value), "job offer withdrawn"
                await self.cycle()
                dut.job_ready.value = 0
                return job
            await self.cycle()

    async def send_record(self, record):
        dut = self.dut
        dut.record_data.value = pack(RECORD, record)
        dut.record_valid.value = 1
        await ReadOnly()
        assert int(dut.record_ready.value) == 1, "record_i not ready"
        await self.cycle()
        dut.record_valid.value = 0

    def drive_events(self, hits, infos):
        """Drive one cycle of events, hits and infos indexed by unit."""
        hit_word = 0
        info_word = 0
        for unit in range(UNITS):
            hit_word |= hits[unit] << (EVENTS * unit)
            info_word |= infos[unit] << (INFO_W * unit)
        self.dut.event_hit.value = hit_word
        self.dut.event_info.value = info_word

    async def read_log(self):
        entries = []
        while True:
            word0 = await self.read_ok(LOG0)
            if not word0 >> 31:
                return entries
            word1 = await self.read_ok(LOG1)
            entries.append({"events": word0 & 0x3FFF, "source": (word0 >> 16) & 7,
                            "reason": (word0 >> 20) & 0xF, "prb": word1 & 0x1FF,
                            "tag": (word1 >> 16) & 0xFF})
            await self.write_ok(LOG_POP, 0)

    async def read_record(self):
        words = [await self.read_ok(addr) for addr in REC]
        if not words[0] >> 31:
            return None
        return {"tag": words[0] & 0xFF, "status": (words[0] >> 8) & 3,
                "re_count": words[1] & 0xFFFF, "erased_count": words[1] >> 16,
                "clip_count": words[2] & 0xFFFFFF, "capped_prbs": words[3] & 0x1FF,
                "recomputed_prbs": (words[3] >> 16) & 0x1FF, "rank_def_prbs": words[4] & 0x1FF,
                "erased_prbs": (words[4] >> 16) & 0x1FF}

    def unit_field(self, name, unit, bits):
        return (int(getattr(self.dut, name).value) >> (bits * unit)) & ((1 << bits) - 1)


def check_job(job, d, seq):
    for name in ("tag", "layers", "m", "delta", "adaptive_en", "lll_en", "first_prb",
                 "prb_count", "mods", "c", "swap_cap", "llr_scale"):
        assert job[name] == d[name], f"job field {name}: {job[name]} != {d[name]}"
    assert job["seq"] == seq, f"job seq {job['seq']} != {seq}"


RESET_VALUES = [
    (ID, 0x54444D01), (STATUS, 1), (CONTROL, 0), (INJECT, 0), (IRQ_STATUS, 0), (IRQ_ENABLE, 0),
    (WATCHDOG, 8), (RE_INTERVAL, 1953), (WATERMARK, 192), (TIGHT_SHIFT, 1), (LLR_CLIP, 127),
    (DESC[0], 0), (DESC[1], 0), (DESC[2], 0), (DESC[3], 0), (PUSH, 0), (PUSH_RESULT, 0),
    (REC[0], 0), (REC[1], 0), (REC[2], 0), (REC[3], 0), (REC[4], 0), (REC_POP, 0),
    (LOG_STATUS, 0), (LOG0, 0), (LOG1, 0), (LOG_POP, 0), (PERF_CLEAR, 0),
] + [(EVENT_COUNT + 4 * k, 0) for k in range(EVENTS)] + [(addr, 0) for addr in PERF[1:]]

RW_MASKS = [(WATCHDOG, 0xF), (RE_INTERVAL, 0xFFFF), (WATERMARK, 0xFFFF), (TIGHT_SHIFT, 0x7),
            (LLR_CLIP, 0x7F), (IRQ_ENABLE, 0xF)] + [(addr, 0xFFFFFFFF) for addr in DESC]

READ_ONLY = [ID, STATUS, PUSH_RESULT] + REC + [LOG0, LOG1] + PERF
UNMAPPED = [0x018, 0x01C, 0x034, 0x03C, 0x058, 0x05C, 0x078, 0x07C, 0x090, 0x0BC, 0x0F8,
            0x0FC, 0x11C, 0x200, 0x7FC, 0xFFC]


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_register_map(dut):
    """Reset values, access types and SLVERR."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(101)

    bench.log.info("reset values of %d registers", len(RESET_VALUES))
    for addr, value in RESET_VALUES:
        data = await bench.read_ok(addr)
        assert data == value, f"reset value of {addr:#05x}: {data:#x}, expected {value:#x}"
    assert await bench.read_ok(PERF[0]) > 0, "cycle counter does not count"

    bench.log.info("read-write registers keep their own bits")
    for addr, mask in RW_MASKS:
        for _ in range(3):
            value = rng.getrandbits(32)
            await bench.write_ok(addr, value)
            data = await bench.read_ok(addr)
            assert data == value & mask, f"{addr:#05x}: wrote {value:#x}, read {data:#x}"

    bench.log.info("settings reach every unit")
    settings = {"watchdog_limit": 5, "re_interval": 2000, "watermark": 77, "tight_shift": 3,
                "llr_clip": 100}
    for addr, name in [(WATCHDOG, "watchdog_limit"), (RE_INTERVAL, "re_interval"),
                       (WATERMARK, "watermark"), (TIGHT_SHIFT, "tight_shift"),
                       (LLR_CLIP, "llr_clip")]:
        await bench.write_ok(addr, settings[name])
    await bench.cycle()
    for unit in range(UNITS):
        cfg = unpack(CFG, bench.unit_field("cfg", unit, 46))
        assert cfg == settings, f"unit {unit} cfg {cfg}"

    bench.log.info("read-only registers ignore writes")
    for addr in READ_ONLY:
        before = await bench.read_ok(addr)
        resp = await bench.write(addr, 0xFFFFFFFF)
        assert resp == OKAY, f"write to read-only {addr:#05x} answered {resp}"
        after = await bench.read_ok(addr)
        if addr != PERF[0]:
            assert after == before, f"read-only {addr:#05x} changed from {before:#x} to {after:#x}"

    bench.log.info("unmapped addresses answer SLVERR")
    for addr in UNMAPPED:
        data, resp = await bench.read(addr)
        assert resp == SLVERR and data == 0, f"read of {addr:#05x}: resp {resp} data {data:#x}"
        resp = await bench.write(addr, 0x1234)
        assert resp == SLVERR, f"write of {addr:#05x}: resp {resp}"
    assert await bench.read_ok(WATCHDOG) == 5, "unmapped write changed a register"

    bench.log.info("parity injection pulses")
    for bits in [1, 2, 4, 7]:
        seen = []
        dut.s_axil_awaddr.value = INJECT
        task = cocotb.start_soon(bench.write(INJECT, bits))
        for _ in range(12):
            await ReadOnly()
            seen.append((bench.unit_field("inject", UNIT_INGEST, 2),
                         bench.unit_field("inject", UNIT_STATE, 2),
                         [bench.unit_field("inject", unit, 2)
                          for unit in (UNIT_QR, UNIT_LLL, UNIT_SEARCH, UNIT_LLR, UNIT_OUT)]))
            await bench.cycle()
        await task
        pulses = [s for s in seen if s[0] or s[1]]
        assert len(pulses) == 1, f"inject {bits}: {len(pulses)} pulse cycles"
        assert pulses[0][0] == bits & 3 and pulses[0][1] == bits >> 2, f"inject {bits}: {pulses}"
        assert all(v == 0 for s in seen for v in s[2]), "inject reached another unit"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_descriptor_rules(dut):
    """Every rule broken once, boundaries accepted, jobs carry the descriptor."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(202)

    cases = []
    for name, field, value in [
        ("first_prb", "first_prb", 273), ("first_prb", "first_prb", 511),
        ("prb_count zero", "prb_count", 0), ("prb_count", "prb_count", 274),
        ("layers zero", "layers", 0), ("layers", "layers", 9),
        ("delta low", "delta", 49), ("delta high", "delta", 100),
        ("m zero", "m", 0), ("m", "m", 9),
    ]:
        d = good_desc(rng)
        d[field] = value
        if field == "prb_count" and value == 274:
            d["first_prb"] = 0
        cases.append((name, d))
    d = good_desc(rng)
    d["first_prb"], d["prb_count"] = 200, 74
    cases.append(("range", d))
    d = good_desc(rng)
    d["first_prb"], d["prb_count"] = 260, 14
    cases.append(("range past PRB 255", d))
    for word, bit in [(0, 23), (0, 26), (0, 31), (1, 9), (1, 15), (1, 25), (1, 31), (2, 8), (2, 31)]:
        d = good_desc(rng)
        d["reserved"][word] = 1 << bit
        cases.append((f"reserved DESC{0 if word == 0 else word if word == 1 else 3} bit {bit}", d))

    expected_counter = 0
    pushes = 0
    for name, d in cases:
        reason = expected_reason(d, 0, 0)
        assert reason != 0
        result = await bench.push(d)
        pushes += 1
        expected_counter += 1
        bench.log.info("rule %-22s reason %d result %#x", name, reason, result)
        assert result & 0xF == reason, f"{name}: reason {result & 0xF}, expected {reason}"
        assert (result >> 4) & 0xF == 0, f"{name}: seq given to a rejected push"
        assert (result >> 8) & 0xFF == d["tag"], f"{name}: tag in push result"
        assert (result >> 16) & 0xFF == pushes, f"{name}: push count"
        log = await bench.read_log()
        assert log == [{"events": 1 << EV_DESC_REJECT, "source": 0, "reason": reason,
                        "prb": d["first_prb"] & 0x1FF, "tag": d["tag"]}], f"{name}: log {log}"
        status = await bench.status()
        assert status["queued"] == 0 and status["records"] == 0, f"{name}: {status}"
        assert not int(dut.job_valid.value), f"{name}: rejected job offered"
    count = await bench.read_ok(EVENT_COUNT + 4 * EV_DESC_REJECT)
    assert count == expected_counter, f"reject counter {count}, expected {expected_counter}"
    irq_status = await bench.read_ok(IRQ_STATUS)
    assert irq_status & IRQ_REJECT and not irq_status & IRQ_RECORD, f"irq status {irq_status:#x}"

    bench.log.info("boundary descriptors are accepted")
    boundaries = []
    for first, number, layers, delta, m in [(272, 1, 1, 50, 1), (0, 273, 8, 99, 8),
                                            (100, 173, 4, 75, 4), (260, 13, 2, 60, 2)]:
        d = good_desc(rng)
        d.update(first_prb=first, prb_count=number, layers=layers, delta=delta, m=m)
        boundaries.append(d)
    for seq, d in enumerate(boundaries):
        result = await bench.push(d)
        assert result & 0xF == 0, f"boundary push rejected with {result & 0xF}"
        assert (result >> 4) & 0xF == seq, f"seq {(result >> 4) & 0xF}, expected {seq}"
    for seq, d in enumerate(boundaries):
        job = await bench.pop_job()
        check_job(job, d, seq)
    bench.log.info("%d rejections and %d accepts checked", len(cases), len(boundaries))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_queue_and_ring_full(dut):
    """Queue full, ring full with 16 outstanding, REC_POP frees a slot."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(303)

    descs = [good_desc(rng, tag=index + 1) for index in range(16)]
    for index, d in enumerate(descs):
        result = await bench.push(d)
        assert result & 0xF == 0, f"push {index} rejected with {result & 0xF}"
    tags = int(dut.queue_tag.value)
    assert int(dut.queue_valid.value) == 0xFFFF
    for index in range(16):
        assert (tags >> (8 * index)) & 0xFF == index + 1, f"queue_tag[{index}]"

    bench.log.info("seventeenth push hits the full queue")
    result = await bench.push(good_desc(rng))
    assert result & 0xF == 1, f"reason {result & 0xF}, expected QUEUE_FULL"

    bench.log.info("start every job, complete ten")
    for index in range(16):
        job = await bench.pop_job()
        check_job(job, descs[index], index)
    records = []
    for index in range(10):
        record = {"tag": index + 1, "status": rng.randint(0, 2), "re_count": rng.getrandbits(16),
                  "erased_count": rng.getrandbits(16), "clip_count": rng.getrandbits(24),
                  "capped_prbs": rng.getrandbits(9), "recomputed_prbs": rng.getrandbits(9),
                  "rank_def_prbs": rng.getrandbits(9), "erased_prbs": rng.getrandbits(9)}
        records.append(record)
        await bench.send_record(record)
    status = await bench.status()
    assert status == {"idle": 0, "queued": 0, "running": 6, "records": 10}, f"{status}"

    bench.log.info("ring full with 6 running and 10 unread")
    result = await bench.push(good_desc(rng))
    assert result & 0xF == 2, f"reason {result & 0xF}, expected RING_FULL"

    bench.log.info("read and pop one record, then a push fits")
    first = await bench.read_record()
    assert first == records[0], f"record {first} != {records[0]}"
    await bench.write_ok(REC_POP, 0)
    result = await bench.push(good_desc(rng, tag=99))
    assert result & 0xF == 0 and (result >> 4) & 0xF == 0, f"push after pop: {result:#x}"
    result = await bench.push(good_desc(rng))
    assert result & 0xF == 2, "second push after one pop must find the ring full"

    bench.log.info("drain the ring in order")
    for record in records[1:]:
        got = await bench.read_record()
        assert got == record, f"record {got} != {record}"
        await bench.write_ok(REC_POP, 0)
    assert await bench.read_record() is None
    await bench.write_ok(REC_POP, 0)
    status = await bench.status()
    assert status["records"] == 0 and status["running"] == 6 and status["queued"] == 1


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_write_order_and_races(dut):
    """AW and W in either order, back-to-back writes, read against write, W1C race."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(404)

    for aw_delay, w_delay in [(0, 0), (0, 1), (0, 3), (2, 0), (5, 0), (1, 1)]:
        value = rng.getrandbits(32)
        resp = await bench.write(DESC[1], value, aw_delay=aw_delay, w_delay=w_delay)
        assert resp == OKAY
        data = await bench.read_ok(DESC[1])
        bench.log.info("AW delay %d, W delay %d: %#x", aw_delay, w_delay, data)
        assert data == value, f"AW {aw_delay} W {w_delay}: read {data:#x}, wrote {value:#x}"

    bench.log.info("back-to-back writes land in order")
    values = [rng.getrandbits(32) for _ in range(6)]
    for index, value in enumerate(values):
        await bench.write_ok(DESC[index % 2], value)
    assert await bench.read_ok(DESC[0]) == values[4]
    assert await bench.read_ok(DESC[1]) == values[5]

    bench.log.info("read and write of one register in the same cycle")
    await bench.write_ok(WATERMARK, 0x1111)
    dut.s_axil_araddr.value = WATERMARK
    write_task = cocotb.start_soon(bench.write(WATERMARK, 0x2222))
    await RisingEdge(dut.clk)
    # The write takes effect in the cycle after AW and W are taken
    dut.s_axil_arvalid.value = 1
    await ReadOnly()
    assert int(dut.s_axil_arready.value)
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 1
    await ReadOnly()
    assert int(dut.s_axil_rvalid.value)
    raced = int(dut.s_axil_rdata.value)
    await RisingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    await write_task
    assert raced == 0x1111, f"read in the write cycle returned {raced:#x}"
    assert await bench.read_ok(WATERMARK) == 0x2222

    bench.log.info("W1C in the cycle an event sets the same bit")
    await bench.write_ok(IRQ_ENABLE, 0xF)
    await bench.push(good_desc(rng, tag=5))
    await bench.pop_job()
    status = await bench.read_ok(IRQ_STATUS)
    await bench.write_ok(IRQ_STATUS, status)
    assert await bench.read_ok(IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0
    await bench.push({**good_desc(rng), "layers": 0})
    assert await bench.read_ok(IRQ_STATUS) & IRQ_REJECT
    dut.s_axil_awaddr.value = IRQ_STATUS
    dut.s_axil_wdata.value = IRQ_RECORD | IRQ_REJECT
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    # The record arrives in the commit cycle of the W1C write
    dut.record_data.value = pack(RECORD, {"tag": 5})
    dut.record_valid.value = 1
    await RisingEdge(dut.clk)
    dut.record_valid.value = 0
    dut.s_axil_bready.value = 1
    await ReadOnly()
    assert int(dut.s_axil_bvalid.value), "B expected two cycles after AW and W"
    await RisingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    status = await bench.read_ok(IRQ_STATUS)
    bench.log.info("IRQ_STATUS after the race: %#x", status)
    assert status & IRQ_RECORD, "event lost to a W1C write in the same cycle"
    assert not status & IRQ_REJECT, "W1C did not clear the other bit"
    assert int(dut.irq.value) == 1
    await bench.write_ok(IRQ_STATUS, 0xF)
    await bench.cycle()
    await ReadOnly()
    assert int(dut.irq.value) == 0, "irq stays high after clearing"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort(dut):
    """Abort without and with flush, ended vector, records of flushed jobs."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(505)

    descs = [good_desc(rng, tag=0x20 + index) for index in range(4)]
    for d in descs:
        await bench.push(d)
    running = [await bench.pop_job() for _ in range(2)]

    bench.log.info("abort without flush ends the two running jobs")
    pulses = []

    async def watch(cycles):
        for _ in range(cycles):
            await ReadOnly()
            pulses.append((int(dut.abort_pulse.value), [bench.unit_field("ended", u, 16)
                                                        for u in range(UNITS)],
                           int(dut.job_valid.value)))
            await bench.cycle()

    watcher = cocotb.start_soon(watch(10))
    await bench.write_ok(CONTROL, 1)
    await watcher
    abort_cycles = [index for index, p in enumerate(pulses) if p[0]]
    assert len(abort_cycles) == 1, f"abort pulse cycles {abort_cycles}"
    at = abort_cycles[0]
    assert pulses[at][0] == (1 << UNITS) - 1, "abort missing on a unit"
    expected_ended = sum(1 << job["seq"] for job in running)
    assert all(e == expected_ended for e in pulses[at][1]), f"ended {pulses[at][1]}"
    assert all(e == 0 for e in pulses[at - 1][1]), "ended set before the abort pulse"
    assert not pulses[at][2] and not pulses[at - 1][2], "queue offered a job during the abort"
    assert pulses[at + 1][2], "queue closed after the abort"
    status = await bench.status()
    assert status["queued"] == 2 and status["running"] == 2, f"{status}"
    log = await bench.read_log()
    assert log == [{"events": 1 << EV_ABORT, "source": 0, "reason": 0, "prb": 0, "tag": 0}], log

    bench.log.info("records clear the ended bits one by one")
    await bench.send_record({"tag": running[0]["tag"], "status": STATUS_ABORTED})
    await bench.cycle()
    assert bench.unit_field("ended", UNIT_QR, 16) == 1 << running[1]["seq"]
    await bench.send_record({"tag": running[1]["tag"], "status": STATUS_ABORTED})
    await bench.cycle()
    assert bench.unit_field("ended", UNIT_QR, 16) == 0

    bench.log.info("abort with flush while a record arrives")
    started = await bench.pop_job()
    more = [good_desc(rng, tag=0x40 + index) for index in range(3)]
    for d in more:
        await bench.push(d)
    queued_tags = [descs[3]["tag"]] + [d["tag"] for d in more]
    dut.s_axil_awaddr.value = CONTROL
    dut.s_axil_wdata.value = 3
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.record_data.value = pack(RECORD, {"tag": started["tag"], "re_count": 7})
    dut.record_valid.value = 1
    await RisingEdge(dut.clk)
    dut.record_valid.value = 0
    await ReadOnly()
    assert bench.unit_field("ended", UNIT_INGEST, 16) == 0, "job completed in the abort cycle ended"
    await RisingEdge(dut.clk)
    dut.s_axil_bready.value = 1
    await RisingEdge(dut.clk)
    dut.s_axil_bready.value = 0

    status = await bench.status()
    assert status["queued"] == 0 and status["running"] == 0, f"{status}"
    got = []
    while (record := await bench.read_record()) is not None:
        got.append(record)
        await bench.write_ok(REC_POP, 0)
    expected = [(running[0]["tag"], STATUS_ABORTED), (running[1]["tag"], STATUS_ABORTED),
                (started["tag"], 0)] + [(tag, STATUS_ABORTED) for tag in queued_tags]
    assert [(r["tag"], r["status"]) for r in got] == expected, f"records {got}"
    assert got[2]["re_count"] == 7
    assert all(r["re_count"] == 0 for r in got[3:]), "flushed record has counts"
    log = await bench.read_log()
    assert log == [{"events": 1 << EV_ABORT, "source": 0, "reason": 1, "prb": 0, "tag": 0}], log

    bench.log.info("a push after the abort runs normally")
    d = good_desc(rng, tag=0x77)
    result = await bench.push(d)
    assert result & 0xF == 0
    job = await bench.pop_job()
    check_job(job, d, (result >> 4) & 0xF)
    await bench.send_record({"tag": 0x77})
    await ClockCycles(dut.clk, 2)
    status = await bench.status()
    assert status["idle"] == 1 and status["records"] == 1, f"{status}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_events_and_counters(dut):
    """Simultaneous events, log order, overflow, counters and their clear race."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(606)

    bench.log.info("every unit reports in one cycle, twice")
    expected_log = []
    expected_count = [0] * EVENTS
    for _ in range(2):
        hits = [rng.getrandbits(11) | 1 for _ in range(UNITS)]
        infos = [rng.getrandbits(INFO_W) for _ in range(UNITS)]
        bench.drive_events(hits, infos)
        await bench.cycle()
        bench.drive_events([0] * UNITS, [0] * UNITS)
        for unit in range(UNITS):
            expected_log.append({"events": hits[unit], "source": unit + 1, "reason": 0,
                                 "prb": infos[unit] & 0x1FF, "tag": infos[unit] >> 9})
            for k in range(EVENTS):
                expected_count[k] += (hits[unit] >> k) & 1
    await ClockCycles(dut.clk, 3)
    status = await bench.read_ok(LOG_STATUS)
    assert status == 14, f"log status {status:#x}"

    bench.log.info("a third burst overflows the log")
    hits = [1 << 9] * UNITS
    infos = [unit for unit in range(UNITS)]
    bench.drive_events(hits, infos)
    await bench.cycle()
    bench.drive_events([0] * UNITS, [0] * UNITS)
    for unit in range(2):
        expected_log.append({"events": 1 << 9, "source": unit + 1, "reason": 0, "prb": unit,
                             "tag": 0})
    expected_count[9] += UNITS
    await ClockCycles(dut.clk, 3)
    status = await bench.read_ok(LOG_STATUS)
    assert status == 16 | 0x100, f"log status {status:#x}"
    for k in range(EVENTS):
        count = await bench.read_ok(EVENT_COUNT + 4 * k)
        assert count == expected_count[k], f"counter {k}: {count} != {expected_count[k]}"
    log = await bench.read_log()
    assert log == expected_log, "log entries out of order or wrong"
    await bench.write_ok(LOG_STATUS, 0x100)
    assert await bench.read_ok(LOG_STATUS) == 0

    bench.log.info("counter clear in the cycle of a report keeps that report")
    k = 3
    dut.s_axil_awaddr.value = EVENT_COUNT + 4 * k
    dut.s_axil_wdata.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    # Reports reach the counters two cycles after the unit pulses them
    bench.drive_events([1 << k, 1 << k, 0, 0, 0, 0, 1 << k], [0] * UNITS)
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    bench.drive_events([0] * UNITS, [0] * UNITS)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.s_axil_bready.value = 1
    await RisingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    count = await bench.read_ok(EVENT_COUNT + 4 * k)
    assert count == 3, f"counter after clear race: {count}"

    bench.log.info("counters saturate")
    bench.drive_events([1] * UNITS, [0] * UNITS)
    await ClockCycles(dut.clk, 9400)
    bench.drive_events([0] * UNITS, [0] * UNITS)
    await ClockCycles(dut.clk, 3)
    assert await bench.read_ok(EVENT_COUNT) == 0xFFFF
    assert (await bench.read_ok(IRQ_STATUS)) & IRQ_EVENT

    bench.log.info("performance counters")
    await bench.write_ok(PERF_CLEAR, 0)
    start = await bench.read_ok(PERF[0])
    pattern = []
    for cycle in range(200):
        busy = rng.getrandbits(UNITS)
        done = rng.getrandbits(UNITS)
        dut.busy.value = busy
        dut.prb_done.value = done
        pattern.append((busy, done))
        await bench.cycle()
    dut.busy.value = 0
    dut.prb_done.value = 0
    await ClockCycles(dut.clk, 3)
    values = [await bench.read_ok(addr) for addr in PERF]
    expected = [
        sum(((b >> UNIT_QR) & 1) for b, _ in pattern), sum(((d >> UNIT_QR) & 1) for _, d in pattern),
        sum(((b >> UNIT_LLL) & 1) for b, _ in pattern), sum(((d >> UNIT_LLL) & 1) for _, d in pattern),
    ]
    res_out = sum(((d >> UNIT_OUT) & 1) for _, d in pattern)
    assert values[1] == res_out, f"REs out {values[1]} != {res_out}"
    assert values[2:] == expected, f"busy and PRB counters {values[2:]} != {expected}"
    assert values[0] > start + 200, "cycle counter"
    await bench.write_ok(PERF_CLEAR, 0)
    assert await bench.read_ok(PERF[2]) == 0

    bench.log.info("idle follows the units and raises its interrupt")
    await bench.write_ok(IRQ_STATUS, 0xF)
    dut.busy.value = 1 << UNIT_SEARCH
    await ClockCycles(dut.clk, 2)
    assert (await bench.status())["idle"] == 0
    dut.busy.value = 0
    await ClockCycles(dut.clk, 2)
    assert (await bench.status())["idle"] == 1
    assert (await bench.read_ok(IRQ_STATUS)) & IRQ_IDLE


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Reset while jobs, events and a write are in flight, then access in the first cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(707)

    for round_index in range(3):
        bench.log.info("round %d: traffic before reset", round_index)
        for index in range(rng.randint(3, 8)):
            await bench.push(good_desc(rng, tag=index))
        await bench.pop_job()
        bench.drive_events([rng.getrandbits(EVENTS) for _ in range(UNITS)], [0] * UNITS)
        await bench.cycle()
        bench.drive_events([0] * UNITS, [0] * UNITS)
        dut.s_axil_awaddr.value = CONTROL
        dut.s_axil_wdata.value = 1
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 0
        await ClockCycles(dut.clk, rng.randint(1, 3))

        # Reset with AW held and no W yet
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.s_axil_awready.value) and not int(dut.s_axil_arready.value)
        assert not int(dut.job_valid.value)
        await RisingEdge(dut.clk)
        for name, value in {**IDLE_INPUTS}.items():
            getattr(dut, name).value = value
        dut.rst_n.value = 1

        # Write in the first cycle after reset
        value = rng.getrandbits(16)
        dut.s_axil_awaddr.value = WATERMARK
        dut.s_axil_wdata.value = value
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        await ReadOnly()
        assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value), \
            "write not taken in the first cycle after reset"
        await RisingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_bready.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_axil_bvalid.value) and int(dut.s_axil_bresp.value) == OKAY
        await RisingEdge(dut.clk)
        dut.s_axil_bready.value = 0
        assert await bench.read_ok(WATERMARK) == value
        status = await bench.status()
        assert status == {"idle": 1, "queued": 0, "running": 0, "records": 0}, f"{status}"
        assert await bench.read_ok(LOG_STATUS) == 0
        assert await bench.read_ok(PUSH_RESULT) == 0
        assert bench.unit_field("ended", UNIT_INGEST, 16) == 0
        for k in range(EVENTS):
            assert await bench.read_ok(EVENT_COUNT + 4 * k) == 0, f"counter {k} kept over reset"

        # Read in the first cycle after a second reset
        await bench.reset(2)
        dut.s_axil_araddr.value = RE_INTERVAL
        dut.s_axil_arvalid.value = 1
        await ReadOnly()
        assert int(dut.s_axil_arready.value), "read not taken in the first cycle after reset"
        await RisingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        dut.s_axil_rready.value = 1
        await ReadOnly()
        assert int(dut.s_axil_rvalid.value) and int(dut.s_axil_rdata.value) == 1953
        await RisingEdge(dut.clk)
        dut.s_axil_rready.value = 0
        d = good_desc(rng)
        result = await bench.push(d)
        assert result & 0xF == 0 and (result >> 4) & 0xF == 0, "seq not restarted by reset"
        check_job(await bench.pop_job(), d, 0)
        await bench.reset()


async def write_with(bench, addr, data, during_commit, before_commit=None):
    """Write with AW and W together, driving other inputs around the commit cycle."""
    dut = bench.dut
    dut.s_axil_awaddr.value = addr
    dut.s_axil_wdata.value = data
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    if before_commit:
        before_commit(True)
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    if before_commit:
        before_commit(False)
    during_commit(True)
    await RisingEdge(dut.clk)
    during_commit(False)
    dut.s_axil_bready.value = 1
    await ReadOnly()
    assert int(dut.s_axil_bvalid.value), "B expected two cycles after AW and W"
    resp = int(dut.s_axil_bresp.value)
    await RisingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    return resp


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_same_cycle_requests(dut):
    """Pops, reads and pushes that meet a write, an entry or a job start."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(808)

    def record_in(tag):
        def drive(on):
            dut.record_data.value = pack(RECORD, {"tag": tag})
            dut.record_valid.value = int(on)
        return drive

    bench.log.info("REC_POP on an empty ring while a record is written")
    for index in range(3):
        await bench.push(good_desc(rng, tag=0x10 + index))
        await bench.pop_job()
    await write_with(bench, REC_POP, 0, record_in(0x10))
    assert (await bench.status())["records"] == 1, "pop of an empty ring removed the new record"
    assert (await bench.read_record())["tag"] == 0x10

    bench.log.info("REC_POP of one record while the next is written")
    await write_with(bench, REC_POP, 0, record_in(0x11))
    status = await bench.status()
    assert status["records"] == 1, f"{status}"
    assert (await bench.read_record())["tag"] == 0x11

    bench.log.info("read of REC0 in the cycle a record is written")
    await bench.write_ok(REC_POP, 0)
    dut.s_axil_araddr.value = REC[0]
    dut.s_axil_arvalid.value = 1
    record_in(0x12)(True)
    await ReadOnly()
    assert int(dut.s_axil_arready.value)
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    record_in(0x12)(False)
    dut.s_axil_rready.value = 1
    await ReadOnly()
    raced = int(dut.s_axil_rdata.value)
    await RisingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    assert raced == 0, f"read in the write cycle saw {raced:#x}"
    assert (await bench.read_record())["tag"] == 0x12
    await bench.write_ok(REC_POP, 0)

    bench.log.info("LOG_POP on an empty log while an entry is written")

    def event_from_lll(on):
        hits = [0] * UNITS
        infos = [0] * UNITS
        if on:
            hits[UNIT_LLL] = 1 << 6
            infos[UNIT_LLL] = (0x5A << 9) | 17
        bench.drive_events(hits, infos)

    await write_with(bench, LOG_POP, 0, lambda on: None, before_commit=event_from_lll)
    assert await bench.read_ok(LOG_STATUS) == 1, "pop of an empty log removed the new entry"
    bench.log.info("LOG_POP of one entry while the next is written")
    await write_with(bench, LOG_POP, 0, lambda on: None, before_commit=event_from_lll)
    assert await bench.read_ok(LOG_STATUS) == 1
    log = await bench.read_log()
    assert log == [{"events": 1 << 6, "source": UNIT_LLL + 1, "reason": 0, "prb": 17,
                    "tag": 0x5A}], f"{log}"

    bench.log.info("push on a full queue in the cycle a job starts")
    await bench.reset()
    for index in range(16):
        await bench.push(good_desc(rng, tag=index))

    def start_job(on):
        dut.job_ready.value = int(on)

    for addr, word in zip(DESC, desc_words(good_desc(rng, tag=0xEE))):
        await bench.write_ok(addr, word)
    await write_with(bench, PUSH, 0, start_job)
    result = await bench.read_ok(PUSH_RESULT)
    assert result & 0xF == 1, f"push beside a job start: reason {result & 0xF}"
    status = await bench.status()
    assert status["queued"] == 15 and status["running"] == 1, f"{status}"
    await bench.write_ok(PUSH, 0)
    result = await bench.read_ok(PUSH_RESULT)
    assert result & 0xF == 2, "ring must be full with 16 outstanding"


def reject_entry(d, reason):
    return {"events": 1 << EV_DESC_REJECT, "source": 0, "reason": reason, "prb": d["first_prb"],
            "tag": d["tag"]}


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_sequence_reuse(dut):
    """Flush, pop every record, push: rejected while the ended job's sequence number is live."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(909)

    first = good_desc(rng, tag=0x80)
    result = await bench.push(first)
    assert result & 0xFF == 0, f"first push {result:#x}"
    running = await bench.pop_job()
    for index in range(15):
        result = await bench.push(good_desc(rng, tag=0x81 + index))
        assert result & 0xF == 0 and (result >> 4) & 0xF == index + 1, f"push {index}: {result:#x}"

    bench.log.info("abort with flush, then pop the 15 ABORTED records")
    await bench.write_ok(CONTROL, 3)
    for index in range(15):
        record = await bench.read_record()
        assert (record["tag"], record["status"]) == (0x81 + index, STATUS_ABORTED), f"{record}"
        await bench.write_ok(REC_POP, 0)
    status = await bench.status()
    assert status == {"idle": 0, "queued": 0, "running": 1, "records": 0}, f"{status}"
    assert bench.unit_field("ended", UNIT_OUT, 16) == 1 << running["seq"]
    await bench.read_log()

    bench.log.info("the next sequence number is still the ended job's")
    d = good_desc(rng, tag=0x90)
    result = await bench.push(d)
    reason = expected_reason(d, 0, 1, seq_busy=True)
    assert result & 0xFFFF == (d["tag"] << 8) | reason, f"push result {result:#x}, reason {reason}"
    assert await bench.read_log() == [reject_entry(d, reason)]
    assert (await bench.read_ok(IRQ_STATUS)) & IRQ_REJECT
    assert (await bench.status())["queued"] == 0, "rejected push was queued"

    bench.log.info("a reserved bit is reported ahead of the busy sequence number")
    bad = dict(d, reserved=[1 << 23, 0, 0])
    result = await bench.push(bad)
    assert result & 0xF == expected_reason(bad, 0, 1, seq_busy=True) == 9, f"{result:#x}"
    await bench.read_log()

    bench.log.info("the ended job's record frees its sequence number")
    await bench.send_record({"tag": running["tag"], "status": STATUS_ABORTED})
    result = await bench.push(d)
    assert result & 0xFF == 0, f"push after the record {result:#x}"
    check_job(await bench.pop_job(), d, 0)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_duplicate_tags(dut):
    """A repeated tag is rejected while its job is queued or running, and accepted after its record."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(1010)

    d = good_desc(rng, tag=0x55)
    other = good_desc(rng, tag=0x56)
    assert (await bench.push(d)) & 0xF == 0

    bench.log.info("same tag while the first job is queued")
    again = good_desc(rng, tag=0x55)
    result = await bench.push(again)
    reason = expected_reason(again, 1, 1, tag_busy=True)
    assert result & 0xFFFF == (0x55 << 8) | reason, f"push result {result:#x}, reason {reason}"
    assert await bench.read_log() == [reject_entry(again, reason)]

    bench.log.info("same tag while the first job is running")
    job = await bench.pop_job()
    check_job(job, d, 0)
    result = await bench.push(again)
    assert result & 0xF == 11, f"push result {result:#x}"
    bad = dict(again, reserved=[0, 1 << 31, 0])
    assert (await bench.push(bad)) & 0xF == expected_reason(bad, 0, 1, tag_busy=True) == 9
    result = await bench.push(other)
    assert result & 0xF == 0 and (result >> 4) & 0xF == 1, f"other tag {result:#x}"
    await bench.read_log()

    bench.log.info("accepted once the record is written, before it is read")
    await bench.send_record({"tag": 0x55})
    assert (await bench.status())["records"] == 1
    result = await bench.push(again)
    assert result & 0xF == 0 and (result >> 4) & 0xF == 2, f"push after the record {result:#x}"

    bench.log.info("a flushed job's tag is free again")
    repeated = good_desc(rng, tag=0x56)
    result = await bench.push(repeated)
    assert result & 0xF == 11, f"queued tag {result:#x}"
    await bench.write_ok(CONTROL, 3)
    result = await bench.push(good_desc(rng, tag=0x56))
    assert result & 0xF == 0, f"tag of a flushed job {result:#x}"
    result = await bench.push(good_desc(rng, tag=0x55))
    assert result & 0xF == 0, f"tag of a flushed job {result:#x}"
    assert await bench.read_log() == [reject_entry(repeated, 11),
                                      {"events": 1 << EV_ABORT, "source": 0, "reason": 1, "prb": 0,
                                       "tag": 0}]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_response(dut):
    """The abort write answers one cycle after the ended vector is set, other writes do not wait."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(1111)
    for index in range(2):
        await bench.push(good_desc(rng, tag=0x60 + index))
    job = await bench.pop_job()

    async def timed_write(addr, data):
        """Cycles from the AW and W transfer to the first bvalid, and the ended vector of each."""
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        await RisingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        trace = []
        for _ in range(6):
            await ReadOnly()
            trace.append((int(dut.s_axil_bvalid.value), bench.unit_field("ended", UNIT_OUT, 16),
                          int(dut.s_axil_awready.value) or int(dut.s_axil_wready.value)))
            await RisingEdge(dut.clk)
        dut.s_axil_bready.value = 1
        await RisingEdge(dut.clk)
        dut.s_axil_bready.value = 0
        return trace

    trace = await timed_write(WATCHDOG, 8)
    first_b = [entry[0] for entry in trace].index(1)
    bench.log.info("ordinary write: B %d cycles after the transfer", first_b + 1)
    assert first_b == 1, f"ordinary write answered at {first_b}"

    trace = await timed_write(CONTROL, 1)
    first_b = [entry[0] for entry in trace].index(1)
    first_ended = [entry[1] != 0 for entry in trace].index(True)
    bench.log.info("abort write: ended set %d and B %d cycles after the transfer", first_ended + 1,
                   first_b + 1)
    assert trace[first_ended][1] == 1 << job["seq"], f"ended {trace[first_ended][1]:#x}"
    assert first_b == first_ended + 1, f"B at {first_b}, ended at {first_ended}"
    assert not any(entry[2] for entry in trace), "register port took a write before B was accepted"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_irq_low(dut):
    """rst_n falls between two clock edges with irq high: irq is low at once."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(1212)
    await bench.write_ok(IRQ_ENABLE, 0xF)
    bad = good_desc(rng)
    bad["layers"] = 0
    result = await bench.push(bad)
    assert result & 0xF == 6, f"push result {result:#x}"
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1, "irq not raised by the rejected push"
    bench.log.info("irq high after a rejected push, rst_n falls")

    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.irq.value) == 0, "irq high with rst_n low before the edge"
    await RisingEdge(dut.clk)
    await bench.reset()
    assert int(dut.irq.value) == 0
    bench.log.info("irq low in the cycle in which rst_n fell")


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(flush=[False, True])
async def test_abort_held_starts(dut, flush):
    """Queued jobs that tdm_ingest reports in held_starts in the abort cycle leave the queue with
    ABORTED records at once, in queue order. With flush every queued job leaves instead."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(1313 + flush)
    descs = [good_desc(rng, tag=0x30 + index) for index in range(5)]
    for d in descs:
        await bench.push(d)
    running = await bench.pop_job()
    queued = descs[1:]

    # held_starts outside an abort removes nothing
    dut.held_starts.value = 2
    await ClockCycles(dut.clk, 20)
    status = await bench.status()
    assert status["queued"] == 4 and status["records"] == 0, f"{status}"

    bench.log.info("abort%s with held_starts 2", " and flush" if flush else "")
    await bench.write_ok(CONTROL, 3 if flush else 1)
    dut.held_starts.value = 0
    status = await bench.status()
    removed = queued if flush else queued[:2]
    kept = [] if flush else queued[2:]
    assert status["queued"] == len(kept) and status["running"] == 1, f"{status}"
    assert status["records"] == len(removed), f"{status}"
    got = []
    while (record := await bench.read_record()) is not None:
        got.append(record)
        await bench.write_ok(REC_POP, 0)
    assert [(r["tag"], r["status"]) for r in got] == [(d["tag"], STATUS_ABORTED) for d in removed], \
        f"records {got}"
    assert all(r["re_count"] == 0 and r["erased_count"] == 0 for r in got), "removed job has counts"
    assert bench.unit_field("ended", UNIT_INGEST, 16) == 1 << running["seq"], "ended vector"

    # The removed tags are free again, and the kept jobs start in order
    again = dict(removed[0])
    result = await bench.push(again)
    assert result & 0xF == 0, f"push of a removed tag answered {result:#x}"
    for d in kept + [again]:
        job = await bench.pop_job()
        assert job["tag"] == d["tag"], f"job {job['tag']:#x} started, expected {d['tag']:#x}"
    bench.log.info("%d jobs removed with ABORTED records, %d kept and started in order", len(removed),
                   len(kept))
