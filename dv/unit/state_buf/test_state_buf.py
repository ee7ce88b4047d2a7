"""State buffer against a Python model of its entries."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

ENTRIES = 4
STATE_WORDS = 384
WORD_MASK = (1 << 36) - 1
READ_LATENCY = 2
HDR_WORDS = 5
WORD_BITS = 37
SADDR_BITS = 9

IDLE = {
    "wr_valid": 0, "wr_addr": 0, "wr_data": 0, "wr_commit": 0, "wr_redo": 0, "wr_drop": 0,
    "rd_en": 0, "rd_addr": 0, "rd_pop": 0, "rd_invalidate": 0, "inject": 0, "abort": 0,
}


class Entry:
    def __init__(self):
        self.words = {}
        self.complete = False


class Model:
    """Entries in order, the head first, and the parity flip request."""

    def __init__(self):
        self.entries = deque()
        self.flip_pending = False

    @property
    def avail(self):
        return bool(self.entries) and self.entries[0].complete

    @property
    def full(self):
        return len(self.entries) == ENTRIES


class Writer:
    """Writes planned entries word by word, with redo into an invalidated head."""

    def __init__(self, rng, model):
        self.rng = rng
        self.model = model
        self.plan = None
        self.redo = False
        self.words = {}
        self.held = None
        self.committed = 0
        self.dropped = 0
        self.redone = 0

    def new_plan(self, redo):
        count = self.rng.randint(1, 10)
        addresses = self.rng.sample(range(STATE_WORDS), count)
        self.plan = deque((address, self.rng.getrandbits(36)) for address in addresses)
        self.redo = redo
        self.words = {}

    def drive(self, dut, rate):
        """Return the (valid, addr, data, commit, redo, drop) of this cycle."""
        head_invalid = bool(self.model.entries) and not self.model.entries[0].complete
        if self.held is not None:
            if head_invalid and not self.held[4]:
                self.held = None
                self.plan = None
                return (0, 0, 0, 0, 0, 1)
            return self.held
        if head_invalid and not self.redo:
            if self.plan is not None and self.words:
                self.plan = None
                return (0, 0, 0, 0, 0, 1)
            self.new_plan(True)
        if self.plan is None:
            self.new_plan(False)
        if self.rng.random() > rate:
            return (0, 0, 0, 0, int(self.redo), 0)
        if not self.redo and self.words and self.rng.random() < 0.03:
            self.plan = None
            return (0, 0, 0, 0, 0, 1)
        if self.plan:
            address, data = self.plan[0]
            commit = int(len(self.plan) == 1 and self.rng.random() < 0.5)
            return (1, address, data, commit, int(self.redo), 0)
        return (0, 0, 0, 1, int(self.redo), 0)


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_random_traffic(dut):
    """Write, commit, read, pop, invalidate, redo, drop and inject in random order."""
    await run_traffic(dut, seed=3, cycles=12000, write_rate=0.8, read_rate=0.5)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_read_pressure(dut):
    """Heavy reading, so the writer is refused often."""
    await run_traffic(dut, seed=8, cycles=6000, write_rate=0.95, read_rate=0.9)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_slow_reader(dut):
    """A slow reader keeps every entry taken."""
    await run_traffic(dut, seed=21, cycles=6000, write_rate=0.95, read_rate=0.1)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort(dut):
    """Aborts free every entry while the writer and the reader are busy, and traffic goes on."""
    await run_traffic(dut, seed=34, cycles=8000, write_rate=0.9, read_rate=0.4, abort_rate=0.004)


async def run_traffic(dut, seed, cycles, write_rate, read_rate, abort_rate=0.0):
    Clock(dut.clk, 2, unit="ns").start()
    for name, value in IDLE.items():
        getattr(dut, name).value = value
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1

    rng = random.Random(seed)
    model = Model()
    writer = Writer(rng, model)
    reads = deque([None] * READ_LATENCY)
    stats = {"reads": 0, "pops": 0, "invalidates": 0, "flips": 0, "refused": 0, "full": 0, "aborts": 0,
             "flushed": 0, "repaired": 0}
    read_set = set()
    sampled = None

    for cycle in range(cycles):
        await RisingEdge(dut.clk)

        # Apply the transfers of the edge just taken
        if sampled is not None:
            (valid, address, data, commit, redo, drop), ready, inject, pop, invalidate, abort = sampled
            flip = model.flip_pending or inject
            if abort:
                stats["aborts"] += 1
                stats["flushed"] += len(model.entries)
                model.entries.clear()
                read_set.clear()
            if valid and ready:
                target = model.entries[0] if redo else writer_tail(model, writer)
                writer.words[address] = (data, flip)
                target.words[address] = (data, flip)
                writer.plan.popleft()
                if flip:
                    stats["flips"] += 1
                model.flip_pending = False
            else:
                model.flip_pending = flip
            if valid and not ready:
                stats["refused"] += 1
            writer.held = (valid, address, data, commit, redo, drop) if valid and not ready else None
            if commit and ready:
                if redo:
                    model.entries[0].complete = True
                    writer.redone += 1
                else:
                    entry = writer_tail(model, writer)
                    entry.complete = True
                    model.entries.append(entry)
                    writer.pending_entry = None
                    writer.committed += 1
                writer.plan = None
                writer.redo = False
                writer.words = {}
            if drop:
                writer.pending_entry = None
                writer.dropped += 1
                writer.words = {}
            if pop:
                model.entries.popleft()
                read_set.clear()
                stats["pops"] += 1
            if invalidate:
                model.entries[0].complete = False
                stats["invalidates"] += 1

        # Abort, with the writer dropping its entry in the same cycle
        abort = int(abort_rate > 0 and rng.random() < abort_rate)
        if abort:
            writer.held = None
            writer.plan = None
            writer.redo = False
            writer.words = {}
            writer.pending_entry = None
            write = (0, 0, 0, 0, 0, 1)
        else:
            write = writer.drive(dut, write_rate)
        if write[0] and not write[4] and model.full:
            stats["full"] += 1
        (dut.wr_valid.value, dut.wr_addr.value, dut.wr_data.value, dut.wr_commit.value,
         dut.wr_redo.value, dut.wr_drop.value) = write

        # Reader
        read_address = None
        pop = invalidate = 0
        if model.avail and not abort and rng.random() < read_rate:
            head = model.entries[0]
            choice = rng.random()
            if choice < 0.8:
                read_address = rng.choice(list(head.words))
                read_set.add(read_address)
            elif choice < 0.95 and read_set:
                pop = 1
            elif choice >= 0.97 and not writer.redo:
                invalidate = 1
        dut.rd_en.value = int(read_address is not None)
        dut.rd_addr.value = read_address or 0
        dut.rd_pop.value = pop
        dut.rd_invalidate.value = invalidate
        inject = int(rng.random() < 0.01)
        dut.inject.value = inject
        dut.abort.value = abort

        await ReadOnly()

        # Compare the port against the model
        assert int(dut.rd_avail.value) == model.avail, f"cycle {cycle}: avail {int(dut.rd_avail.value)}"
        expected_ready = read_address is None and (write[4] or not model.full)
        assert int(dut.wr_ready.value) == int(expected_ready), f"cycle {cycle}: ready mismatch"
        expected = reads.popleft()
        if expected is None:
            assert not int(dut.rd_rvalid.value), f"cycle {cycle}: read data without a read"
        else:
            address, (data, flip) = expected
            assert int(dut.rd_rvalid.value), f"cycle {cycle}: read data missing"
            assert int(dut.rd_rdata.value) == data, f"cycle {cycle}: read {int(dut.rd_rdata.value):#x}, expected {data:#x}"
            assert int(dut.rd_perr.value) == int(flip), f"cycle {cycle}: perr {int(dut.rd_perr.value)}, expected {int(flip)}"
            repaired = int(flip and address < HDR_WORDS)
            assert int(dut.rd_repaired.value) == repaired, \
                f"cycle {cycle}: repaired {int(dut.rd_repaired.value)}, expected {repaired}"
            stats["repaired"] += repaired
            stats["reads"] += 1
        if read_address is not None:
            reads.append((read_address, model.entries[0].words[read_address]))
        else:
            reads.append(None)
        sampled = (write, int(dut.wr_ready.value), inject, pop, invalidate, abort)

        if cycle % 2000 == 1999:
            dut._log.info("cycle %d: %d committed, %d redone, %d dropped, %s", cycle + 1,
                          writer.committed, writer.redone, writer.dropped, stats)

    await RisingEdge(dut.clk)
    for name, value in IDLE.items():
        getattr(dut, name).value = value
    dut._log.info("done: %d committed, %d redone, %d dropped, %s", writer.committed, writer.redone,
                  writer.dropped, stats)
    assert writer.committed > 20 and stats["pops"] > 10 and stats["reads"] > 100, "too little traffic"
    assert stats["refused"] > 0, "the writer was never refused"
    if read_rate < 0.3:
        assert stats["full"] > 0, "the buffer never filled"
    assert stats["flips"] > 0 and stats["invalidates"] > 0 and writer.redone > 0, "error paths not exercised"
    if abort_rate > 0:
        assert stats["aborts"] > 5 and stats["flushed"] > 5, "aborts did not meet stored entries"


def writer_tail(model, writer):
    """The entry that new words go to, created on its first word."""
    if getattr(writer, "pending_entry", None) is None:
        writer.pending_entry = Entry()
    return writer.pending_entry


async def write_entry(dut, words):
    """Write one new entry word by word and commit it."""
    for address, data in words.items():
        dut.wr_valid.value = 1
        dut.wr_addr.value = address
        dut.wr_data.value = data
        await ReadOnly()
        assert int(dut.wr_ready.value), "writer refused while nothing reads"
        await RisingEdge(dut.clk)
    dut.wr_valid.value = 0
    dut.wr_commit.value = 1
    await RisingEdge(dut.clk)
    dut.wr_commit.value = 0


async def read_word(dut, address):
    """One read through the port, returned as (data, perr, repaired)."""
    dut.rd_en.value = 1
    dut.rd_addr.value = address
    await RisingEdge(dut.clk)
    dut.rd_en.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.rd_rvalid.value), f"no read data for word {address}"
    result = int(dut.rd_rdata.value), int(dut.rd_perr.value), int(dut.rd_repaired.value)
    await RisingEdge(dut.clk)
    return result


def flip_ram(dut, entry, address, bit, mask=None):
    """Flip one bit, or every bit of mask, in one deposit, because a second deposit in the same
    step would read the value from before the first."""
    cell = dut.u_dut.u_ram.g_model.storage[(entry << SADDR_BITS) + address]
    cell.value = int(cell.value) ^ (mask if mask is not None else 1 << bit)


def flip_copy(dut, entry, address, bit, mask=None):
    copy = dut.u_dut.header_copy
    mask = mask if mask is not None else 1 << bit
    copy.value = int(copy.value) ^ (mask << ((entry * HDR_WORDS + address) * WORD_BITS))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_header_copy(dut):
    """Every bit of every header word flipped in the RAM is repaired from the copy, and a copy
    that fails its own check leaves the word reported and unrepaired."""
    Clock(dut.clk, 2, unit="ns").start()
    for name, value in IDLE.items():
        getattr(dut, name).value = value
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    # Fill two entries and pop the first, so the head is entry 1
    rng = random.Random(77)
    entries = []
    for _ in range(2):
        words = {address: rng.getrandbits(36) for address in range(HDR_WORDS)}
        words.update({address: rng.getrandbits(36) for address in (16, 200, 383)})
        await write_entry(dut, words)
        entries.append(words)
    dut.rd_pop.value = 1
    await RisingEdge(dut.clk)
    dut.rd_pop.value = 0
    await RisingEdge(dut.clk)
    words = entries[1]
    head = 1

    # Flip every bit of every header word, parity bit included, one at a time
    repaired = 0
    for address in range(HDR_WORDS):
        for bit in range(WORD_BITS):
            flip_ram(dut, head, address, bit)
            await RisingEdge(dut.clk)
            got = await read_word(dut, address)
            assert got == (words[address], 1, 1), \
                f"header word {address} bit {bit}: read {got[0]:#x} perr {got[1]} repaired {got[2]}"
            flip_ram(dut, head, address, bit)
            await RisingEdge(dut.clk)
            repaired += 1
        dut._log.info("header word %d: all %d flips repaired", address, WORD_BITS)

    # A flipped data word is reported and never repaired
    for address in (16, 200, 383):
        flip_ram(dut, head, address, 5)
        await RisingEdge(dut.clk)
        got = await read_word(dut, address)
        assert got == (words[address] ^ (1 << 5), 1, 0), f"data word {address}: {got}"
        flip_ram(dut, head, address, 5)
        await RisingEdge(dut.clk)

    # Report a copy that fails its check, because the RAM word may hold two flips, and report
    # a failure in both stores too, neither of them repaired
    for address in range(HDR_WORDS):
        bit = rng.randrange(WORD_BITS)
        flip_copy(dut, head, address, bit)
        await RisingEdge(dut.clk)
        got = await read_word(dut, address)
        assert got == (words[address], 1, 0), f"header word {address} with a bad copy: {got}"
        flip_ram(dut, head, address, 3)
        await RisingEdge(dut.clk)
        got = await read_word(dut, address)
        assert got == (words[address] ^ (1 << 3), 1, 0), f"header word {address} with both bad: {got}"
        flip_ram(dut, head, address, 3)
        await RisingEdge(dut.clk)
        flip_copy(dut, head, address, bit)
        await RisingEdge(dut.clk)
    dut._log.info("%d header flips repaired, copy failures reported for all %d header words",
                  repaired, HDR_WORDS)

    # Two flips pass the parity check, so a header word that differs from its copy while both
    # pass is reported and not repaired, wherever the two flips are
    for address in range(HDR_WORDS):
        bits = rng.sample(range(WORD_BITS), 2)
        mask = sum(1 << bit for bit in bits)
        flip_ram(dut, head, address, None, mask)
        await RisingEdge(dut.clk)
        got = await read_word(dut, address)
        ram = words[address] ^ (mask & WORD_MASK)
        assert got == (ram, 1, 0), f"header word {address}, RAM bits {bits}: {got}"
        flip_ram(dut, head, address, None, mask)
        flip_copy(dut, head, address, None, mask)
        await RisingEdge(dut.clk)
        got = await read_word(dut, address)
        assert got == (words[address], 1, 0), f"header word {address}, copy bits {bits}: {got}"
        flip_copy(dut, head, address, None, mask)
        await RisingEdge(dut.clk)
    dut._log.info("double flips in the RAM or in the copy reported for all %d header words",
                  HDR_WORDS)

    # Every word reads back clean once the flips are undone
    for address, data in words.items():
        got = await read_word(dut, address)
        assert got == (data, 0, 0), f"word {address} after the flips: {got}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_abort_during_write(dut):
    """An entry whose writes began before an abort is not committed after it, and the next
    entry is."""
    Clock(dut.clk, 2, unit="ns").start()
    for name, value in IDLE.items():
        getattr(dut, name).value = value
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    rng = random.Random(78)
    for abort_at in (0, 2, 5):
        words = {address: rng.getrandbits(36) for address in range(8)}
        for index, (address, data) in enumerate(words.items()):
            dut.wr_valid.value = 1
            dut.wr_addr.value = address
            dut.wr_data.value = data
            dut.abort.value = int(index == abort_at)
            await RisingEdge(dut.clk)
        dut.abort.value = 0
        dut.wr_valid.value = 0
        dut.wr_commit.value = 1
        await RisingEdge(dut.clk)
        dut.wr_commit.value = 0
        await ClockCycles(dut.clk, 2)
        await ReadOnly()
        assert not int(dut.rd_avail.value), f"entry cut by an abort at word {abort_at} committed"
        await RisingEdge(dut.clk)
        dut._log.info("entry cut by an abort at word %d refused", abort_at)

    words = {address: rng.getrandbits(36) for address in range(8)}
    await write_entry(dut, words)
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert int(dut.rd_avail.value), "entry written after the abort not committed"
    await RisingEdge(dut.clk)
    for address, data in words.items():
        got = await read_word(dut, address)
        assert got == (data, 0, 0), f"word {address} of the entry after the abort: {got}"
    dut._log.info("entry written after the abort reads back clean")
