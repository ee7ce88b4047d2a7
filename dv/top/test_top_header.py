"""Top-level tests of state header words corrupted in the RAM and both copies."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, ReadWrite, RisingEdge
from cocotb.types import LogicArray

import tdm_regs as regs
import tdm_words as words
from tdm_model.job import Job
from tdm_top_env import RE_PER_PRB, U_RANK_DEF, CheckError, allow_replays, make_stimulus, setup
from test_top_errors import RECOVERY_LIMIT, clear_events, read_events, report_recovery
from test_top_recovery import read_log

HEADER_WORDS = 5
WORD_BITS = 37
DATA_BITS = 36
ENTRY_SHIFT = 9

# Give up on a job that is not idle this long after its data, then abort it
HANG_LIMIT = 10000

# Outcomes of the corrupted PRB
ERASED = "erased"
RECOMPUTED = "recomputed"

# First flipped bit per header word, on the PRB and channel entry in word 1 and the tag and
# sequence number in word 4
FIRST_BIT = {0: 0, 1: 24, 2: 8, 3: 16, 4: 3}


class StateStore:
    """Hierarchical access to the state RAM, the header copy and the identity copy."""

    def __init__(self, dut):
        buffer = dut.u_state_buf
        self.clk = dut.clk
        self.log = dut._log
        self.ram = buffer.u_ram.g_model.storage
        self.commit = buffer.commit_new
        self.write_entry = buffer.write_entry
        self.copies = {"header copy": buffer.header_copy}
        try:
            self.copies["identity copy"] = buffer.identity_copy
        except AttributeError:
            self.log.info("the state buffer has no identity copy, so the RAM and the header "
                          "copy are corrupted")

    def copy_word(self, name, entry, word):
        # Take the word from the bit string, because entries never written read as X
        bits = str(self.copies[name].value)
        low = len(bits) - (entry * HEADER_WORDS + word + 1) * WORD_BITS
        return int(bits[low:low + WORD_BITS], 2)

    def header_of(self, entry):
        # Decode the entry's identity from the header copy, which holds the true words
        header = 0
        for word in range(HEADER_WORDS):
            header |= (self.copy_word("header copy", entry, word) & ((1 << DATA_BITS) - 1)) \
                << (DATA_BITS * word)
        info = words.unpack(words.STATE_HDR, header)["info"]
        return info["job"]["tag"], info["prb"]

    async def wait_commit(self, tag, prb, limit):
        """Return the entry of (tag, prb) in the cycle after its commit edge."""
        for _ in range(limit):
            await RisingEdge(self.clk)
            await ReadOnly()
            if int(self.commit.value):
                entry = int(self.write_entry.value)
                await RisingEdge(self.clk)
                if self.header_of(entry) == (tag, prb):
                    return entry
        raise CheckError(f"the state entry of tag {tag} PRB {prb} was not committed within "
                         f"{limit} cycles")

    async def corrupt(self, entry, flips):
        """Flip bits of header words in every store, in the step of the commit edge."""
        await ReadWrite()
        wanted = {}
        for word, masks in flips.items():
            address = (entry << ENTRY_SHIFT) + word
            wanted[("RAM", word)] = int(self.ram[address].value) ^ masks[0]
            self.ram[address].value = wanted[("RAM", word)]
        for index, name in enumerate(self.copies, start=1):
            bits = str(self.copies[name].value)
            for word, masks in flips.items():
                wanted[(name, word)] = self.copy_word(name, entry, word) ^ masks[index]
                low = len(bits) - (entry * HEADER_WORDS + word + 1) * WORD_BITS
                bits = bits[:low] + f"{wanted[(name, word)]:0{WORD_BITS}b}" + bits[low + WORD_BITS:]
            self.copies[name].value = LogicArray(bits)

        # Read every corrupted word back before the search can load the entry
        await ReadOnly()
        for (name, word), value in wanted.items():
            if name == "RAM":
                seen = int(self.ram[(entry << ENTRY_SHIFT) + word].value)
            else:
                seen = self.copy_word(name, entry, word)
            if seen != value:
                raise CheckError(f"{name} word {word} of entry {entry} reads {seen:#x} after "
                                 f"the deposit of {value:#x}")
        return len(self.copies) + 1


def flip_masks(word, count):
    """Masks for the RAM and the two copies, each with `count` bits flipped or all bits.

    An even count gives each store other bits, so that the RAM word and its copy differ
    although both pass their parity check.
    """
    if count == "all":
        return [(1 << WORD_BITS) - 1] * 3
    masks = []
    for store in range(3):
        first = FIRST_BIT[word] + 4 * store
        masks.append(sum(1 << ((first + bit) % DATA_BITS) for bit in range(count)))
    return masks


def hit_job(tag, first_prb, prb_count=2):
    return Job(layers=4, mods=(1, 2, 3, 0) + (0,) * 4, m=4, c=48, adaptive_en=1, lll_en=1,
               delta=90, swap_cap=255, llr_scale=24, tag=tag, first_prb=first_prb,
               prb_count=prb_count)


async def run_hit(env, store, stim, flips, channel=None):
    """Run a job whose PRB 1 has its header corrupted. Return (data to idle, hit to idle)."""
    dut = env.dut
    job = stim.job
    target = job.first_prb + 1
    await clear_events(env)
    await env.push(job)
    job_expect = env.expect(stim)
    corrupted = cocotb.start_soon(corrupt_when_committed(store, job.tag, target, flips))
    start = env.cycle
    env.send(stim, channel)

    # Poll the parity event and STATUS until idle, with a cycle watchdog
    hit_cycle = None
    while True:
        if hit_cycle is None and await env.read(regs.event_count(regs.EV_PARITY_STATE)):
            hit_cycle = env.cycle
            dut._log.info("state parity event seen %d cycles after the data started",
                          hit_cycle - start)
        status = await env.status()
        if status["idle"]:
            break
        if env.cycle - start > HANG_LIMIT:
            return job_expect, None, hit_cycle, status, start
    if not corrupted.done():
        raise CheckError(f"idle before the entry of PRB {target} was corrupted")
    return job_expect, env.cycle, hit_cycle, None, start


async def corrupt_when_committed(store, tag, prb, flips):
    entry = await store.wait_commit(tag, prb, HANG_LIMIT)
    stores = await store.corrupt(entry, flips)
    store.log.info("entry %d of tag %d PRB %d: header words %s corrupted in %d stores", entry,
                   tag, prb, sorted(flips), stores)


async def abort_hung(env, job_expect, status):
    """Abort a job that did not go idle, so that the remaining words can still be tried."""
    # A job whose record is written already keeps it, and the abort only clears the block
    if status["running"]:
        job_expect.aborted = True
    start = env.cycle
    await env.write(regs.CONTROL, regs.CONTROL_ABORT)
    await env.wait_idle()
    await env.check_record(job_expect)
    env.ch_source.clear()
    env.re_source.clear()
    await ClockCycles(env.dut.clk, 10)
    env.log.info("abort written, idle after %d cycles, %d REs of the job left", env.cycle - start,
                 job_expect.seen)


def counted_cases(count):
    """Each header word alone, then all five, with `count` bits flipped in every store."""
    cases = []
    for corrupted_words in [(word,) for word in range(HEADER_WORDS)] + [tuple(range(HEADER_WORDS))]:
        plural = "" if count == 1 else "s"
        name = f"header word{'s' if len(corrupted_words) > 1 else ''} " \
               f"{', '.join(map(str, corrupted_words))} with {count} bit{plural} flipped"
        cases.append((name, {word: flip_masks(word, count) for word in corrupted_words}, ERASED))
    return cases


def field_bit(path, index=0, element=None):
    """Header word and bit of bit `index` of a field, or of one element of an array field."""
    values = {"info": {}}
    inner = values["info"]
    for name in path[:-1]:
        inner[name] = {}
        inner = inner[name]
    if element is None:
        inner[path[-1]] = 1 << index
    else:
        inner[path[-1]] = [1 << index if position == element else 0
                           for position in range(element + 1)]
    position = words.pack(words.STATE_HDR, values).bit_length() - 1
    return divmod(position, DATA_BITS)


def mixed_masks(ram_bits, copy_bits):
    # Flip the named (word, bit) pairs, leaving any identity copy untouched
    masks = {}
    for store, bits in enumerate((ram_bits, copy_bits)):
        for word, bit in bits:
            masks.setdefault(word, [0, 0, 0])[store] |= 1 << bit
    return masks


def mixed_cases():
    """One flip in one store and two in the other, on the PRB, channel entry, seq and tag."""
    prb = [field_bit(("prb",), bit) for bit in (0, 1)]
    channel = [field_bit(("chan_entry",), bit) for bit in (0, 1)]
    seq = [field_bit(("job", "seq"), bit) for bit in (0, 1)]
    tag = [field_bit(("job", "tag"), bit) for bit in (0, 1)]
    return [
        ("one RAM flip and two copy flips in the PRB", mixed_masks(prb[:1], prb), ERASED),
        ("one RAM flip and two copy flips in the channel entry", mixed_masks(channel[:1], channel),
         RECOMPUTED),
        ("two RAM flips in the PRB and one copy flip", mixed_masks(prb, prb[:1]), ERASED),
        ("two RAM flips in the channel entry and one copy flip", mixed_masks(channel, channel[1:]),
         ERASED),
        ("one RAM flip and two copy flips in the sequence number", mixed_masks(seq[:1], seq),
         ERASED),
        ("two RAM flips in the tag and one copy flip", mixed_masks(tag, tag[:1]), ERASED),
    ]


def same_masks(bits):
    # Flip the named (word, bit) pairs alike in every store
    masks = {}
    for word, bit in bits:
        masks.setdefault(word, [0, 0, 0])
        masks[word] = [mask | 1 << bit for mask in masks[word]]
    return masks


def same_cases():
    """Two flips of the sequence number, of the PRB and of both, alike in every store."""
    seq = [field_bit(("job", "seq"), bit) for bit in (0, 1)]
    prb = [field_bit(("prb",), bit) for bit in (0, 1)]
    return [
        ("two flips in the sequence number of every store", same_masks(seq), ERASED),
        ("two flips in the PRB of every store", same_masks(prb), ERASED),
        ("two flips in the sequence number and two in the PRB of every store",
         same_masks(seq + prb), ERASED),
    ]


def copy_job_cases():
    """One RAM flip and two copy flips in one job field, in the same header word."""
    fields = [
        ("the layer count", [field_bit(("job", "layers"), bit) for bit in (0, 1)]),
        ("the modulation of layer 0", [field_bit(("job", "mods"), bit, 0) for bit in (0, 1)]),
        ("C", [field_bit(("job", "c"), bit) for bit in (0, 1)]),
        ("the tag", [field_bit(("job", "tag"), bit) for bit in (0, 1)]),
    ]
    cases = []
    for name, bits in fields:
        if bits[0][0] != bits[1][0]:
            raise CheckError(f"the two flipped bits of {name} lie in different header words")
        cases.append((f"one RAM flip and two copy flips in {name}", mixed_masks(bits[:1], bits),
                      RECOMPUTED))
    return cases


async def give_up(env, failures, name, job_expect, hit_cycle, status):
    """Record a case that hangs and abort its job, so that the next case can run."""
    failures.append(f"{name}: not idle {HANG_LIMIT} cycles after the data started "
                    f"(parity event {'seen' if hit_cycle else 'not seen'}, STATUS {status})")
    env.log.error(failures[-1])
    await abort_hung(env, job_expect, status)


def hold_from_hit(env, failures, name, from_hit):
    env.log.info("%s: idle %d cycles after the parity event (limit %d)", name, from_hit,
                 RECOVERY_LIMIT)
    if from_hit > RECOVERY_LIMIT:
        failures.append(f"{name}: idle {from_hit} cycles after the parity event")


def hold_added(env, failures, name, added):
    try:
        report_recovery(env, name, added)
    except CheckError as error:
        failures.append(str(error))


async def run_traffic_after(env, seed, failures, summary):
    """Run the traffic after the hits bit-exact with pauses and backpressure, then fail with
    every failure of the cases."""
    env.set_pauses(0.2, 0.3)
    await env.run_job(make_stimulus(hit_job(40, 200).with_(layers=8, mods=(2,) * 8), seed + 1,
                                    ebn0_db=23.0))
    await env.finish()
    if failures:
        raise CheckError(f"{len(failures)} {summary}: " + "; ".join(failures))


async def check_state_hits(env, failures, name, want_hits, erased_prbs):
    """Check the state parity log entries, as (PRB, tag), and the two event counts."""
    events = await read_events(env)
    hits = [entry for entry in await read_log(env) if entry[0] >> regs.EV_PARITY_STATE & 1]
    env.log.info("%s: events %s, state parity log entries (events, PRB, tag) %s", name, events,
                 hits)
    if [(prb, job_tag) for _, prb, job_tag in hits] != want_hits:
        failures.append(f"{name}: state parity log entries {hits}, expected "
                        f"{want_hits or 'none'} as (PRB, tag)")
    if events[regs.EV_PARITY_STATE] != len(want_hits) or events[regs.EV_PRB_ERASED] != erased_prbs:
        failures.append(f"{name}: PARITY_STATE count {events[regs.EV_PARITY_STATE]} and "
                        f"PRB_ERASED count {events[regs.EV_PRB_ERASED]}, expected "
                        f"{len(want_hits)} and {erased_prbs}")


async def run_header_cases(dut, seed, cases, prb_count=2):
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(400000)
    store = StateStore(dut)

    # Time the clean job, which is the traffic before the hits
    reference_stim = make_stimulus(hit_job(1, 30, prb_count), seed, ebn0_db=20.0)
    start = env.cycle
    await env.run_job(reference_stim)
    await env.wait_idle()
    reference = env.cycle - start
    dut._log.info("clean job: idle after %d cycles", reference)

    failures = []
    for index, (name, flips, outcome) in enumerate(cases):
        tag = 10 + index
        stim = make_stimulus(hit_job(tag, 30, prb_count), seed, ebn0_db=20.0)
        target = stim.job.first_prb + 1
        erased_prbs = int(outcome == ERASED)
        if outcome == ERASED:
            stim.prbs[1].erased = True
        else:
            stim.prbs[1].recomputed = True
            allow_replays([stim], 0, 1)
        stores = ["RAM"] + list(store.copies)
        dut._log.info("%s: masks %s, PRB %d expected %s", name,
                      {word: dict(zip(stores, map(hex, masks))) for word, masks in flips.items()},
                      target, outcome)
        job_expect, idle_cycle, hit_cycle, status, start = await run_hit(env, store, stim, flips)
        if idle_cycle is None:
            await give_up(env, failures, name, job_expect, hit_cycle, status)
            continue
        await env.check_record(job_expect)

        # Check the events and the log entry of the hit
        await check_state_hits(env, failures, name, [(target, tag)], erased_prbs)

        # Time the recovery from the hit and against the clean job
        if hit_cycle is None:
            failures.append(f"{name}: no state parity event")
        elif prb_count > 2:
            # The PRBs behind the hit are still in flight, so only the added time is held to
            # the limit
            dut._log.info("%s: idle %d cycles after the parity event, with %d PRBs behind it",
                          name, idle_cycle - hit_cycle, prb_count - 2)
        else:
            hold_from_hit(env, failures, name, idle_cycle - hit_cycle)
        hold_added(env, failures, name, idle_cycle - start - reference)

    await run_traffic_after(env, seed, failures, f"of {len(cases)} corruptions failed")


@cocotb.test()
async def test_header_one_bit(dut):
    await run_header_cases(dut, 121, counted_cases(1))


@cocotb.test()
async def test_header_two_bits(dut):
    await run_header_cases(dut, 122, counted_cases(2))


@cocotb.test()
async def test_header_three_bits(dut):
    await run_header_cases(dut, 123, counted_cases(3))


@cocotb.test()
async def test_header_all_bits(dut):
    await run_header_cases(dut, 124, counted_cases("all"))


@cocotb.test()
async def test_header_mixed(dut):
    await run_header_cases(dut, 125, mixed_cases())


@cocotb.test()
async def test_header_same_flips(dut):
    await run_header_cases(dut, 126, same_cases())


@cocotb.test()
async def test_header_copy_job(dut):
    await run_header_cases(dut, 127, copy_job_cases())


@cocotb.test()
async def test_header_traffic_behind(dut):
    cases = same_cases() + [mixed_cases()[1], copy_job_cases()[0]]
    await run_header_cases(dut, 128, cases, prb_count=4)


# Jobs of the erased-flag cases: PRB 1 is left out of the channel stream, PRB 2 follows it
ERASED_COPY_PRBS = 3


def erased_copy_cases():
    """flags.erased of a PRB whose channel was erased, cleared in one store or in both.

    Each case gives the number of state parity events and the flags read from the header. A
    repaired header of such a PRB is not recomputed, because it has no channel, so the PRB is
    erased with one parity event. The same flips in both stores pass as a clean header, whose
    rank_def is used as it reads.
    """
    erased = field_bit(("flags", "erased"))
    rank_def = field_bit(("flags", "rank_def"))
    return [
        ("one RAM flip on the erased flag and two copy flips on it and rank_def",
         mixed_masks([erased], [erased, rank_def]), 1, {}),
        ("the same flips on the erased flag and rank_def in the RAM and the copy",
         mixed_masks([erased, rank_def], [erased, rank_def]), 0, {U_RANK_DEF: 1}),
    ]


def skip_channel(env, stim):
    # Leave PRB 1 out of the channel stream, so that PRB 2 arrives in its place
    channel, _ = env.job_beats(stim)
    channel[1] = []
    stim.prbs[1].erased = True
    return channel


async def check_erased_log(env, name, tag, target, parity_hits):
    """Check the counts and log entries of a skipped PRB, with or without a state parity hit."""
    failures = []
    events = await read_events(env)
    entries = await read_log(env)
    env.log.info("%s: events %s, log entries (events, PRB, tag) %s", name, events, entries)
    seen = (events[regs.EV_FRAMING_CH], events[regs.EV_PARITY_STATE], events[regs.EV_PRB_ERASED])
    if seen != (1, parity_hits, 1):
        failures.append(f"{name}: FRAMING_CH, PARITY_STATE and PRB_ERASED counts {seen}, "
                        f"expected (1, {parity_hits}, 1)")

    # The framing entry names the job, the others the erased PRB
    framing = [entry for entry in entries if entry[0] >> regs.EV_FRAMING_CH & 1]
    if [job_tag for _, _, job_tag in framing] != [tag]:
        failures.append(f"{name}: FRAMING_CH log entries {framing}, expected one for tag {tag}")
    for event_class, count in ((regs.EV_PARITY_STATE, parity_hits), (regs.EV_PRB_ERASED, 1)):
        named = [(prb, job_tag) for bits, prb, job_tag in entries if bits >> event_class & 1]
        if named != [(target, tag)] * count:
            failures.append(f"{name}: log entries of event class {event_class} {named}, "
                            f"expected {[(target, tag)] * count}")
    return failures


async def run_erased_copy(dut, seed, cases):
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(400000)
    store = StateStore(dut)

    # Time the job with the skipped PRB and no corruption, which is the reference
    stim = make_stimulus(hit_job(1, 30, ERASED_COPY_PRBS), seed, ebn0_db=20.0)
    channel = skip_channel(env, stim)
    await clear_events(env)
    await env.push(stim.job)
    job_expect = env.expect(stim)
    start = env.cycle
    env.send(stim, channel)
    await env.wait_idle(limit=HANG_LIMIT)
    reference = env.cycle - start
    await env.check_record(job_expect)
    failures = await check_erased_log(env, "skipped PRB alone", 1, stim.job.first_prb + 1, 0)
    dut._log.info("skipped PRB alone: idle after %d cycles", reference)

    for index, (name, flips, parity_hits, header_flags) in enumerate(cases):
        tag = 10 + index
        stim = make_stimulus(hit_job(tag, 30, ERASED_COPY_PRBS), seed, ebn0_db=20.0)
        channel = skip_channel(env, stim)
        stim.prbs[1].header_flags = header_flags
        target = stim.job.first_prb + 1
        stores = ["RAM"] + list(store.copies)
        dut._log.info("%s: masks %s, PRB %d expected erased with %d state parity events", name,
                      {word: dict(zip(stores, map(hex, masks))) for word, masks in flips.items()},
                      target, parity_hits)
        job_expect, idle_cycle, hit_cycle, status, start = await run_hit(env, store, stim, flips,
                                                                         channel)
        if idle_cycle is None:
            await give_up(env, failures, name, job_expect, hit_cycle, status)
            continue
        await env.check_record(job_expect)
        failures += await check_erased_log(env, name, tag, target, parity_hits)

        # Time the recovery from the hit and against the reference
        if parity_hits and hit_cycle is not None:
            hold_from_hit(env, failures, name, idle_cycle - hit_cycle)
        hold_added(env, failures, name, idle_cycle - start - reference)

    await run_traffic_after(env, seed, failures, "checks failed")


@cocotb.test()
async def test_header_erased_copy(dut):
    await run_erased_copy(dut, 129, erased_copy_cases())


# Cycles for which the REs of the corrupted PRB are held back once every RE of the PRB before
# it has left, polling the state parity count throughout
HELD_CYCLES = 1500
HELD_POLL = 50


def held_cases():
    """A repaired and an untrusted header of PRB 31, each named late and each aborted unnamed.

    Each case gives its name, the masks, the outcome and whether the job is aborted while the
    REs of PRB 31 are held back.
    """
    repaired = {0: [1 << FIRST_BIT[0], 0, 0]}
    untrusted = {4: flip_masks(4, 1)}
    return [
        ("repaired header word 0, REs held", repaired, RECOMPUTED, False),
        ("untrusted header word 4, REs held", untrusted, ERASED, False),
        ("repaired header word 0, aborted with the REs held", repaired, RECOMPUTED, True),
        ("untrusted header word 4, aborted with the REs held", untrusted, ERASED, True),
    ]


async def hold_res(env, failures, name, job_expect, corrupted):
    """Wait until PRB 30 has left and the entry of PRB 31 is corrupted, then hold its REs.

    A header hit is reported only once the front end names the PRB from its first RE, so the
    state parity count must stay zero throughout the hold.
    """
    start = env.cycle
    while not (corrupted.done() and job_expect.seen >= RE_PER_PRB):
        if env.cycle - start > HANG_LIMIT:
            raise CheckError(f"{name}: PRB 30 did not leave or the entry of PRB 31 was not "
                             f"corrupted within {HANG_LIMIT} cycles")
        await ClockCycles(env.dut.clk, HELD_POLL)
    # Raise the corruption's own failure, if any
    corrupted.result()
    held = env.cycle
    counts = []
    while env.cycle - held < HELD_CYCLES:
        counts.append(await env.read(regs.event_count(regs.EV_PARITY_STATE)))
        await ClockCycles(env.dut.clk, HELD_POLL)
    env.log.info("%s: REs of PRB 31 held for %d cycles, state parity count read %d times, "
                 "from %d to %d", name, env.cycle - held, len(counts), min(counts), max(counts))
    if max(counts) != 0:
        failures.append(f"{name}: state parity count read from {min(counts)} to {max(counts)} "
                        f"while the REs of the corrupted PRB were held back, expected 0 until "
                        f"its first RE")


@cocotb.test()
async def test_header_res_held(dut):
    """Header hits whose PRB is named long after its entry is read, or never."""
    seed = 130
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(400000)
    store = StateStore(dut)
    failures = []
    for index, (name, flips, outcome, abort) in enumerate(held_cases()):
        tag = 10 + index
        stim = make_stimulus(hit_job(tag, 30), seed, ebn0_db=20.0)
        target = stim.job.first_prb + 1
        if outcome == ERASED:
            stim.prbs[1].erased = True
        else:
            stim.prbs[1].recomputed = True
            allow_replays([stim], 0, 1)
        dut._log.info("%s: masks %s", name,
                      {word: [hex(mask) for mask in masks] for word, masks in flips.items()})
        await clear_events(env)
        await env.push(stim.job)
        job_expect = env.expect(stim)
        corrupted = cocotb.start_soon(corrupt_when_committed(store, tag, target, flips))
        channel, received = env.job_beats(stim)
        env.send(stim, channel, received[:1])
        await hold_res(env, failures, name, job_expect, corrupted)

        if abort:
            # The PRB is never named, so no event and no log entry may name it
            job_expect.aborted = True
            abort_cycle = env.cycle
            await env.write(regs.CONTROL, regs.CONTROL_ABORT)
            await env.wait_idle(limit=HANG_LIMIT)
            from_abort = env.cycle - abort_cycle
            env.log.info("%s: idle %d cycles after the abort (limit %d)", name, from_abort,
                         RECOVERY_LIMIT)
            if from_abort > RECOVERY_LIMIT:
                failures.append(f"{name}: idle {from_abort} cycles after the abort")
            await env.check_record(job_expect)
            want_hits = []
            want_erased = 0
        else:
            env.send_beats(env.re_source, received[1:])
            await env.wait_idle(limit=HANG_LIMIT)
            await env.check_record(job_expect)
            want_hits = [(target, tag)]
            want_erased = int(outcome == ERASED)

        await check_state_hits(env, failures, name, want_hits, want_erased)

    await run_traffic_after(env, seed, failures, "checks of late-named headers failed")
