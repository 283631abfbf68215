import cocotb
from cocotb.triggers import RisingEdge

import ndp_types as T
from model.dfa import IMG_ROW_BASE
from model.layout import SCAN_DIR, make_point
from test_scan_swap import SwapBench, wait_cycles
from test_scan_unit import payload

RA_RESET = 3
RSN_NO_IMAGE = 23
FIN = 0x01


class RulesBench(SwapBench):
    """Scan unit bench for the blocked rule and for scanning halted without an image."""

    async def end_pause(self, halted, swap=False):
        """Pause the engines, then end the pause with scan_halted set or clear. A good load
        swaps the tables and clears the flag; a failed one ends the pause without a swap."""
        dut = self.dut
        if swap:
            await self.write_small(self.dfa)
        await self.pause()
        if swap:
            beats = self.beats(self.dfa)
            await self.write_tables([(T.TW_ROW, state, beats[IMG_ROW_BASE + state])
                                     for state in range(self.dfa.n_states)])
            dut.tab_swap.value = 1
            await RisingEdge(dut.clk)
            dut.tab_swap.value = 0
        self.cfg["scan_halted"] = int(halted)
        dut.cfg.value = T.CFG.pack(self.cfg)
        dut.tab_pause_req.value = 0
        await RisingEdge(dut.clk)

    async def period(self, engine, entry, ctx, jobs):
        """One service period; returns the stored scan part and the period's verdicts."""
        await self.send(engine, ctx, jobs)
        stored = await self.done(engine)
        verdicts = await self.verdicts_of(entry, len(jobs))
        return stored, verdicts[-len(jobs):]

    def retrans(self, entry, data, seq):
        return self.job(entry, data, seq, 0, kind=T.SK_RETRANS, rec_write=0, rec_count=1,
                        rec_order=0, rec_lens=len(data), rec_at_n=1)

    def empty(self, entry, seq, flags=0):
        return self.job(entry, b"", seq, 0, kind=T.SK_EMPTY, rec_write=0, flags=flags)


def blocked_ctx(point):
    return SCAN_DIR.pack(dict(blocked=1, point=point))


def check_blocked(verdict, job, drop, point):
    label = f"seq {job['seq']:#x}"
    assert verdict["job"] == T.JOB.pack(job), f"{label}: job differs"
    if drop:
        assert (verdict["verdict"], verdict["reason"]) == (T.VD_DROP, T.RSN_BLOCKED), \
            f"{label}: verdict {verdict['verdict']} reason {verdict['reason']}, not BLOCKED"
    else:
        assert (verdict["verdict"], verdict["reason"]) == (T.VD_FORWARD, T.RSN_NONE), \
            f"{label}: verdict {verdict['verdict']} reason {verdict['reason']}, not forwarded"
    assert verdict["block_point"] == point, f"{label}: block point {verdict['block_point']:#x}"
    assert verdict["n_match"] == 0 and not verdict["halted"] and not verdict["restarted"], \
        f"{label}: blocked verdict with matches, halt or restart"


def check_no_image(verdict, job):
    label = f"seq {job['seq']:#x}"
    assert verdict["job"] == T.JOB.pack(job), f"{label}: job differs"
    assert verdict["verdict"] == T.VD_DROP, f"{label}: verdict {verdict['verdict']}"
    assert verdict["reason"] == RSN_NO_IMAGE, f"{label}: reason {verdict['reason']}"
    assert verdict["halted"] == 1, f"{label}: halted clear"
    assert verdict["action"] == RA_RESET, f"{label}: action {verdict['action']}"
    assert verdict["block_point"] == job["seq"], \
        f"{label}: block point {verdict['block_point']:#x}, not the first payload byte"
    assert verdict["restarted"] == 0, f"{label}: restarted"
    assert verdict["n_match"] == 0 and verdict["matched"] == 0, f"{label}: matches without a scan"


def halted_ctx(ctx, point):
    """The scan part a NO_IMAGE verdict leaves: blocked at the first payload byte."""
    scan = SCAN_DIR.unpack(ctx)
    scan.update(blocked=1, point=point, rec=[dict(r, cur_gen=0) for r in scan["rec"]])
    return SCAN_DIR.pack(scan)


@cocotb.test()
async def blocked_rule(dut):
    """A blocked direction drops every job with payload or a FIN, wherever its bytes lie,
    forwards a pure ACK, and keeps its block point in every verdict."""
    bench = RulesBench(dut, 31)
    await bench.start()
    rng = bench.rng
    point = 50000
    ctx = blocked_ctx(point)
    clean = payload(rng, 100, quiet=True)
    jobs = [bench.job(11, clean, 1000, 0),
            bench.empty(11, 1100),
            bench.empty(11, 1100, FIN),
            bench.retrans(11, clean, 1000),
            bench.job(11, payload(rng, 60, quiet=True), point - 20, 1),
            bench.job(11, payload(rng, 60), point + 500, 2)]
    drops = [True, False, True, True, True, True]
    stored, verdicts = await bench.period(0, 11, ctx, jobs)
    for verdict, job, drop in zip(verdicts, jobs, drops):
        check_blocked(verdict, job, drop, point)
    assert stored == ctx, f"blocked scan part changed to {SCAN_DIR.unpack(stored)}"


@cocotb.test()
async def new_connection_clears_block(dut):
    """The first job of a new connection resets the whole scan part, block included, before
    the blocked rule, and is scanned from the start state."""
    bench = RulesBench(dut, 32)
    await bench.start()
    rng = bench.rng
    ctx = blocked_ctx(90000)
    datas = [b"attack " + payload(rng, 80, quiet=True), payload(rng, 120)]
    jobs = [bench.job(12, datas[0], 1000, 0, fresh=1),
            bench.job(12, datas[1], 1000 + len(datas[0]), 1)]
    stored, verdicts = await bench.period(1 % T.ENGINES, 12, ctx, jobs)
    expected = SCAN_DIR.pack(dict(point=make_point(bench.cfg["start_state"],
                                                   bench.cfg["generation"], 0)))
    for verdict, job, data in zip(verdicts, jobs, datas):
        expected, result = bench.expect(expected, job, data)
        bench.check(verdict, job, result)
    assert verdicts[0]["n_match"] >= 1, "the new connection's first job was not scanned"
    assert stored == expected, f"stored {SCAN_DIR.unpack(stored)} != {SCAN_DIR.unpack(expected)}"


@cocotb.test()
async def scan_halted(dut):
    """Without an image a job with payload is dropped with NO_IMAGE and blocks its direction
    at its first byte, a job without payload is decided as usual, and BLOCKED comes first.
    A good load then resumes scanning."""
    bench = RulesBench(dut, 33)
    await bench.start()
    rng = bench.rng
    gen = bench.cfg["generation"]
    await bench.end_pause(halted=True)

    # A tracked direction in use, then its ACK and one more segment
    records = [dict(crc=rng.getrandbits(32), start_state=rng.randrange(bench.dfa.n_states),
                    cur_gen=1) for _ in range(4)]
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, gen), rec=records))
    first = b"attack" + payload(rng, 200)
    jobs = [bench.job(13, first, 4000, 0),
            bench.empty(13, 4000 + len(first)),
            bench.job(13, payload(rng, 90), 4000 + len(first), 1)]
    stored, verdicts = await bench.period(0, 13, ctx, jobs)
    check_no_image(verdicts[0], jobs[0])
    check_blocked(verdicts[1], jobs[1], False, 4000)
    check_blocked(verdicts[2], jobs[2], True, 4000)
    assert stored == halted_ctx(ctx, 4000), f"stored {SCAN_DIR.unpack(stored)}"

    # A stale direction with a flagged restart: no restart verdict and no restart event
    stale = SCAN_DIR.pack(dict(point=make_point(7, (gen - 1) & 0xFF, 1)))
    job = bench.job(14, payload(rng, 300), 777, 0, restart=1)
    stored, verdicts = await bench.period(1 % T.ENGINES, 14, stale, [job])
    check_no_image(verdicts[0], job)
    assert SCAN_DIR.unpack(stored)["blocked"] == 1 and SCAN_DIR.unpack(stored)["point"] == 777

    # Jobs without payload are decided as when scanning runs
    ctx = SCAN_DIR.pack(dict(point=make_point(5, gen)))
    jobs = [bench.empty(15, 100), bench.empty(15, 100, FIN)]
    stored, verdicts = await bench.period(2 % T.ENGINES, 15, ctx, jobs)
    for verdict, job in zip(verdicts, jobs):
        assert (verdict["verdict"], verdict["reason"], verdict["halted"]) == (T.VD_FORWARD, 0, 0), \
            f"empty job seq {job['seq']:#x}: {verdict['verdict']} {verdict['reason']}"
    assert stored == ctx, "an empty job changed the scan part"

    # A blocked direction takes BLOCKED, not NO_IMAGE
    ctx = blocked_ctx(60000)
    job = bench.job(16, payload(rng, 50), 1000, 0)
    stored, verdicts = await bench.period(3 % T.ENGINES, 16, ctx, [job])
    check_blocked(verdicts[0], job, True, 60000)
    assert stored == ctx

    # A retransmission and an untracked job
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, gen), rec=records))
    job = bench.retrans(17, payload(rng, 70), 2000)
    stored, verdicts = await bench.period(0, 17, ctx, [job])
    check_no_image(verdicts[0], job)
    assert stored == halted_ctx(ctx, 2000), f"stored {SCAN_DIR.unpack(stored)}"
    pseudo = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, gen)))
    job = bench.job(3, b"KILL\x00" + payload(rng, 40), 5000, 0, pseudo=1, kind=T.SK_RESTART,
                    restart=1, rec_write=0)
    stored, verdicts = await bench.period(1 % T.ENGINES, 3, pseudo, [job])
    check_no_image(verdicts[0], job)
    assert stored == pseudo, "an untracked job changed the scan part"

    await wait_cycles(dut, 20)
    assert bench.restarts == 0, f"{bench.restarts} restart events while halted"

    # A good load clears the halt, and scanning resumes in the same generation
    await bench.end_pause(halted=False, swap=True)
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, gen)))
    data = b"attack" + payload(rng, 100)
    job = bench.job(18, data, 9000, 0)
    stored, verdicts = await bench.period(2 % T.ENGINES, 18, ctx, [job])
    expected, result = bench.expect(ctx, job, data)
    bench.check(verdicts[0], job, result)
    assert verdicts[0]["halted"] == 0 and verdicts[0]["n_match"] >= 1
    assert stored == expected
