"""Delay that a parity hit adds to a heavy PRB while its entry is written."""

import cocotb

import test_recompute as base


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_heavy_replay_writing(dut):
    """A hit on the second-last PRB while the entry of the heavy last PRB is being written."""
    points = [lambda engine, clean: (engine + clean) // 2, lambda engine, clean: clean - 30]
    results = await base.heavy_replay(dut, 708, points)
    assert all(fate == "kept" for _, _, fate in results), f"the last PRB's entry was not kept: {results}"
    worst = max(added for _, added, _ in results)
    dut._log.info("worst delay added by a hit while the last PRB's entry is written: %d cycles", worst)
    assert worst <= 2000, f"a parity hit added {worst} cycles"
