"""Search front end on the state buffer, with three flips in one header word split between
the RAM and the copy, so that the word that passes its parity check names the wrong PRB."""

import cocotb

from test_header_flips import run_patterns


def mixed(word, ram_bits, copy_bits, name, outcome="untrusted"):
    ram = sum(1 << bit for bit in ram_bits)
    copy = sum(1 << bit for bit in copy_bits)
    return (name, [(word, ram, copy)], outcome)


async def run_mixed(dut, seed, pattern):
    await run_patterns(dut, seed, [pattern])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_mixed_prb_copy(dut):
    """One flip of the PRB number in the RAM, two in the copy, which passes."""
    await run_mixed(dut, 70, mixed(1, [27], [27, 28], "PRB bit 0 in the RAM, PRB bits 0 and 1 in the copy"))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_mixed_chan_copy(dut):
    """One flip of the channel entry in the RAM, two in the copy, which passes. The header is
    repaired from the copy, and the request carries the oldest live channel entry instead of
    the flipped one."""
    await run_mixed(dut, 71, mixed(1, [24], [24, 25], "channel bit 0 in the RAM, bits 0 and 1 in the copy",
                                   "repaired"))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_mixed_prb_ram(dut):
    """Two flips of the PRB number in the RAM, which passes, one in the copy."""
    await run_mixed(dut, 72, mixed(1, [27, 28], [27], "PRB bits 0 and 1 in the RAM, bit 0 in the copy"))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_mixed_chan_ram(dut):
    """Two flips of the channel entry in the RAM, which passes, one in the copy."""
    await run_mixed(dut, 73, mixed(1, [24, 25], [25], "channel bits 0 and 1 in the RAM, bit 1 in the copy"))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_mixed_seq_copy(dut):
    """One flip of the sequence number in the RAM, two in the copy, which passes."""
    await run_mixed(dut, 74, mixed(4, [11], [11, 12], "seq bit 0 in the RAM, bits 0 and 1 in the copy"))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_mixed_tag_ram(dut):
    """Two flips of the job tag in the RAM, which passes, one in the copy."""
    await run_mixed(dut, 75, mixed(4, [3, 4], [3], "tag bits 0 and 1 in the RAM, bit 0 in the copy"))
