import cocotb
from cocotb.triggers import RisingEdge

from model.layout import SCAN_DIR, make_point
from test_scan_unit import ScanBench


@cocotb.test()
async def class_map_first_lanes(dut):
    """The first byte of each class-map word (0x00, 0x40, 0x80, 0xC0) keeps its own class: only
    the NUL completes rule 5, and the other three must not stand in for it."""
    bench = ScanBench(dut, 5)
    await bench.start()
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.cfg["start_state"], bench.cfg["generation"])))
    packets = [b"xx KILL@ yy @q", b"KILL\x80 and KILL\xc0 zz", b"then KILL\x00 it"]
    ctx, seq, expected = await bench.period(0, 3, ctx, packets, 7000)

    for _ in range(2000):
        if len(bench.verdicts) >= len(expected):
            break
        await RisingEdge(dut.clk)
    assert len(bench.verdicts) == len(expected), f"{len(bench.verdicts)} of {len(expected)} verdicts"
    for verdict, (job, result) in zip(bench.verdicts, expected):
        bench.check(verdict, job, result)
