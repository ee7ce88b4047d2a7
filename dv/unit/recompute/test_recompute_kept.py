"""Flushes while tdm_lll keeps a PRB, and a recompute result whose job has ended."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly

from test_recompute import Bench, Prb, make_job, draw_channels, decode_info


def build(bench, dead_seq, live_seq):
    dead_job = make_job(seq=dead_seq, tag=0x60 + dead_seq)
    live_job = make_job(seq=live_seq, tag=0x60 + live_seq)
    found = draw_channels(bench, live_job, 40)
    heavy = found[0]
    light = found[-4:]
    dead = bench.new_prbs(dead_job, 2)
    live = []
    for number, (_, H, nvar) in enumerate([light[0], light[1], heavy, light[2]]):
        live.append(Prb(live_job, number, bench.next_entry, H, nvar))
        bench.next_entry = (bench.next_entry + 1) % 8
    bench.dut._log.info("heavy PRB needs %d swaps", heavy[0])
    return dead_job, dead, live


def both_kept(bench, live):
    dut = bench.dut
    return (live[2].key in bench.lll_starts and int(dut.lll_reducing.value)
            and len(bench.writing) > 10 and not bench.writing_redo)


async def two_jobs(dut, seed, end_when):
    bench = Bench(dut, seed=seed)
    await bench.start()
    dead_job, dead, live = build(bench, 10, 11)
    bench.hits[dead[1].key] = lambda b: both_kept(b, live)
    bench.hits[live[0].key] = None
    bench.send(dead + live)

    await bench.wait_cycles_until(lambda: len(bench.flushes) == 1, 60000, "first flush")
    dut._log.info("flush 1 at %d: %s", bench.cycle,
                  {k: v for k, v in bench.flushes[0].items() if k != "uncommitted"})
    await bench.wait_cycles_until(lambda: end_when(bench), 60000, "end point")
    bench.end_job(dead_job.seq)
    dut._log.info("cycle %d: job %d ended", bench.cycle, dead_job.seq)
    await bench.wait_loaded(dead[:1] + live, 80000)
    for index, record in enumerate(bench.flushes):
        dut._log.info("flush %d at %d: kept %s candidates %s", index, record["cycle"],
                      record["kept"], record["candidates"])
    dut._log.info("replayed %s, qr_sent %s", sorted(bench.replayed), bench.qr_sent)
    bench.check(dead[:1] + live, {dead[1].key, live[0].key})
    await bench.check_idle()
    return bench, live


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_second_flush_kept(dut):
    bench, live = await two_jobs(dut, 801, lambda b: int(b.dut.qr_busy.value))
    assert len(bench.flushes) == 2, f"{len(bench.flushes)} flushes"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_dead_recompute_result(dut):
    def waiting(b):
        d = b.dut
        return int(d.qr_valid.value) and not int(d.qr_ready.value) and decode_info(int(d.qr_info.value))[2]
    bench, live = await two_jobs(dut, 802, waiting)
    dut._log.info("heavy PRB replayed: %s", live[2].key in bench.replayed)


async def near_full(dut, seed, condition, layers=8):
    bench = Bench(dut, seed=seed)
    await bench.start()
    job = make_job(seq=12, tag=0x7C, layers=layers)
    prbs = bench.new_prbs(job, 8)
    bench.hits[prbs[0].key] = condition
    bench.send(prbs)
    await bench.wait_loaded(prbs, 80000)
    record = bench.flushes[0]
    dut._log.info("flush: %s", {k: v for k, v in record.items() if k != "uncommitted"})
    dut._log.info("replayed %s", sorted(bench.replayed))
    bench.check(prbs, {prbs[0].key})
    await bench.check_idle()
    return record


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_three_taken_writer_kept(dut):
    def cond(b):
        d = b.dut
        return (int(d.state_count.value) == 3 and len(b.writing) > 10 and not b.writing_redo
                and int(d.lll_reducing.value))
    record = await near_full(dut, 803, cond)
    assert record["count"] == 3


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_three_taken_writer_idle(dut):
    def cond(b):
        d = b.dut
        return (int(d.state_count.value) == 3 and not int(d.wr_valid.value) and not b.writing
                and int(d.lll_reducing.value))
    record = await near_full(dut, 804, cond)
    assert record["count"] == 3


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_three_taken_writer_kept_engine_done(dut):
    def cond(b):
        d = b.dut
        return (int(d.state_count.value) == 3 and 10 < len(b.writing) < 300 and not b.writing_redo
                and not int(d.lll_reducing.value) and int(d.lll_busy.value)
                and int(d.qr_valid.value) and not int(d.qr_ready.value))
    record = await near_full(dut, 805, cond, layers=4)
    assert record["count"] == 3
