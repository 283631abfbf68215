from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

import ndp_types as T
from model.dfa import build_dfa, load_rules
from model.layout import SCAN_DIR, make_point
from test_scan_unit import RULES, ScanBench, payload

WIDE = RULES.parent / "rules_wide.txt"
PAUSE_LIMIT = 4300            # cycles, Requirements section Targets
TEXT = [b"attack", b"lorem ipsum magna", b"dolor sit", b"555-1234", b"evil42x", b"Zq"]


class SwapBench(ScanBench):
    """Scan unit bench that swaps images under traffic and checks each verdict against
    the image of the generation it carries."""

    async def start(self):
        self.images = {self.cfg["generation"]: self.dfa}
        self.wide = build_dfa(load_rules(WIDE))
        self.images[(self.cfg["generation"] + 1) & 0xFF] = self.wide
        self.restarts = 0
        await super().start()
        cocotb.start_soon(self.count_restarts())

    async def count_restarts(self):
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.rst_n.value):
                self.restarts += int(self.dut.restart_evt.value)

    def under(self, gen, action):
        """Run action with the bench's image and configuration of generation gen."""
        saved = self.dfa, dict(self.cfg)
        self.dfa = self.images[gen]
        self.cfg.update(generation=gen, start_state=self.dfa.start)
        try:
            return action()
        finally:
            self.dfa, self.cfg = saved

    def frame(self, data):
        header = bytes(self.rng.getrandbits(8) for _ in range(54))
        return self.pbuf.store(header + data)

    def job(self, entry, data, seq, slot, **fields):
        job = dict(handle=self.frame(data), frame_len=54 + len(data), cells=1, entry=entry,
                   dir=0, pay_off=54, pay_len=len(data), seq=seq, kind=T.SK_INORDER,
                   rec_write=1, rec_slot=slot)
        job.update(fields)
        return job

    async def send(self, engine, ctx, jobs):
        """Drive one service period's commands into an engine. The command vectors are
        kept here, because a write made in this cycle is not yet seen by a read."""
        dut, width = self.dut, T.ENG_CMD.width
        if not hasattr(self, "cmd_bits"):
            self.cmd_bits, self.cmd_word = 0, 0
        for index, job in enumerate(jobs):
            word = T.ENG_CMD.pack(dict(job=T.JOB.pack(job), start=int(index == 0), ctx=ctx,
                                       last=int(index == len(jobs) - 1)))
            mask = ((1 << width) - 1) << (engine * width)
            self.cmd_word = self.cmd_word & ~mask | word << (engine * width)
            self.cmd_bits |= 1 << engine
            dut.cmd_data.value = self.cmd_word
            dut.cmd_valid.value = self.cmd_bits
            while True:
                await RisingEdge(dut.clk)
                if int(dut.cmd_ready.value) >> engine & 1:
                    break
            self.cmd_bits &= ~(1 << engine)
            dut.cmd_valid.value = self.cmd_bits

    async def done(self, engine, limit=40000):
        dut = self.dut
        for _ in range(limit):
            if int(dut.done_valid.value) >> engine & 1:
                break
            await RisingEdge(dut.clk)
        assert int(dut.done_valid.value) >> engine & 1, f"engine {engine}: no done"
        ctx = int(dut.done_ctx.value) >> (engine * SCAN_DIR.width) & ((1 << SCAN_DIR.width) - 1)
        dut.done_ready.value = 1 << engine
        await RisingEdge(dut.clk)
        dut.done_ready.value = 0
        return ctx

    async def verdicts_of(self, entry, count, limit=40000):
        for _ in range(limit):
            mine = [v for v in self.verdicts if T.JOB.unpack(v["job"])["entry"] == entry]
            if len(mine) >= count:
                return mine
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"entry {entry}: {len(mine)} of {count} verdicts")

    def check_period(self, ctx, jobs, datas, verdicts):
        """Chain the expected scan part through a period, each job under the image of the
        generation its verdict carries. Once one job is decided after the swap, so is
        every later one. Returns the expected stored scan part and the generations."""
        gens = []
        for job, data, verdict in zip(jobs, datas, verdicts):
            gen = verdict["gen"]
            assert gen in self.images, f"verdict seq {job['seq']:#x}: generation {gen}"
            assert not gens or gens[-1] == gen or gens[-1] + 1 == gen, \
                f"verdict seq {job['seq']:#x}: generation {gen} after {gens[-1]}"
            gens.append(gen)

            def expect_and_check(ctx=ctx, job=job, data=data, verdict=verdict):
                state, result = self.expect(ctx, job, data)
                self.check(verdict, job, result)
                return state

            ctx = self.under(gen, expect_and_check)
        return ctx, gens


async def wait_cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


def long_payload(rng, length, words=TEXT):
    data = bytearray(payload(rng, length, quiet=True))
    for word in words:
        position = rng.randrange(len(data) - len(word))
        data[position:position + len(word)] = word
    return bytes(data)


@cocotb.test()
async def swap_mid_packet_rescan(dut):
    """A pause in mid-packet abandons the packet, which is rescanned from its first byte
    in the new image as a generation restart, with its record rewritten."""
    bench = SwapBench(dut, 21)
    await bench.start()
    old = bench.cfg["generation"]
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, old)))
    datas = [long_payload(bench.rng, 1400), long_payload(bench.rng, 300)]
    jobs = [bench.job(5, datas[0], 7000, 0), bench.job(5, datas[1], 8400, 1)]
    cocotb.start_soon(bench.send(0, ctx, jobs))
    await wait_cycles(dut, 400)
    assert not bench.verdicts, "the first packet finished before the pause"
    await bench.write_small(bench.wide)
    await bench.pause()
    await bench.swap(bench.wide)
    stored = await bench.done(0)
    verdicts = await bench.verdicts_of(5, 2)
    expected, gens = bench.check_period(ctx, jobs, datas, verdicts)
    assert gens == [old + 1, old + 1], f"generations {gens}"
    assert verdicts[0]["restarted"] == 1
    assert stored == expected, f"stored {SCAN_DIR.unpack(stored)} != {SCAN_DIR.unpack(expected)}"
    await wait_cycles(dut, 20)
    assert bench.restarts == 1, f"{bench.restarts} restart events"


@cocotb.test()
async def swap_during_retrans_rescan(dut):
    """A retransmission abandoned by a pause is rescanned from the start state of the new
    image as a flagged restart with only its CRC compared, and stores nothing."""
    bench = SwapBench(dut, 22)
    await bench.start()
    old = bench.cfg["generation"]
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, old)))
    data = long_payload(bench.rng, 1200)
    first = bench.job(6, data, 90000, 0)
    await bench.send(1 % T.ENGINES, ctx, [first])
    recorded = await bench.done(1 % T.ENGINES)
    await bench.verdicts_of(6, 1)

    resend = bench.job(6, data, 90000, 0, kind=T.SK_RETRANS, rec_write=0, rec_count=1,
                       rec_order=0, rec_lens=len(data), rec_at_n=1)
    cocotb.start_soon(bench.send(1 % T.ENGINES, recorded, [resend]))
    await wait_cycles(dut, 300)
    assert len(bench.verdicts) == 1, "the rescan finished before the pause"
    await bench.write_small(bench.wide)
    await bench.pause()
    await bench.swap(bench.wide)
    stored = await bench.done(1 % T.ENGINES)
    verdict = (await bench.verdicts_of(6, 2))[1]
    assert stored == recorded, "a rescan stored its scan part"
    assert verdict["gen"] == old + 1
    assert verdict["reason"] != T.RSN_OVERLAP, "the rescan failed its CRC compare"
    restart = SCAN_DIR.pack(dict(point=make_point(bench.wide.start, old + 1, 1)))
    _, result = bench.expect(restart, dict(resend, rec_write=0), data)
    bench.check(verdict, resend, result)
    assert verdict["restarted"] == 1


@cocotb.test()
async def small_tables_double_buffered(dut):
    """Small tables written while scanning goes on change no verdict until the swap."""
    bench = SwapBench(dut, 23)
    await bench.start()
    old = bench.cfg["generation"]
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, old)))
    datas = [long_payload(bench.rng, 600) for _ in range(4)]
    jobs = [bench.job(7, data, 1000 + 600 * index, index) for index, data in enumerate(datas)]
    cocotb.start_soon(bench.send(0, ctx, jobs))
    await wait_cycles(dut, 100)
    await bench.write_small(bench.wide)
    stored = await bench.done(0)
    verdicts = await bench.verdicts_of(7, 4)
    expected, gens = bench.check_period(ctx, jobs, datas, verdicts)
    assert gens == [old] * 4 and stored == expected

    await bench.load_tables(bench.wide)
    more = [long_payload(bench.rng, 500) for _ in range(2)]
    jobs = [bench.job(8, data, 5000 + 500 * index, index) for index, data in enumerate(more)]
    await bench.send(0, stored, jobs)
    stored_new = await bench.done(0)
    verdicts = await bench.verdicts_of(8, 2)
    expected, gens = bench.check_period(stored, jobs, more, verdicts)
    assert gens == [old + 1] * 2 and stored_new == expected
    assert verdicts[0]["restarted"] == 1
    assert any(verdict["n_match"] for verdict in verdicts), "no match under the new image"


@cocotb.test()
async def job_waiting_at_pause_end(dut):
    """A job taken during a pause is decided in the first cycle after it, with the new
    generation and start state, which change in the cycle the pause request falls."""
    bench = SwapBench(dut, 24)
    await bench.start()
    old = bench.cfg["generation"]
    ctx = SCAN_DIR.pack(dict(point=make_point(3, old)))
    data = long_payload(bench.rng, 200)
    jobs = [bench.job(9, data, 300, 0)]
    await bench.write_small(bench.wide)
    await bench.pause()
    await bench.send(0, ctx, jobs)
    await wait_cycles(dut, 50)
    assert not bench.verdicts, "a job was decided during the pause"
    await bench.swap(bench.wide)
    stored = await bench.done(0)
    verdicts = await bench.verdicts_of(9, 1)
    expected, gens = bench.check_period(ctx, jobs, [data], verdicts)
    assert gens == [old + 1] and verdicts[0]["restarted"] == 1 and stored == expected


@cocotb.test()
async def pause_length(dut):
    """Every engine busy with long packets: the engines' share of the pause and the pause
    for 4,096 rows written one a cycle."""
    bench = SwapBench(dut, 25)
    await bench.start()
    old = bench.cfg["generation"]
    periods = []
    for engine in range(T.ENGINES):
        ctx = SCAN_DIR.pack(dict(point=make_point(bench.dfa.start, old)))
        datas = [long_payload(bench.rng, 1460) for _ in range(3)]
        jobs = [bench.job(20 + engine, data, 1460 * index, index)
                for index, data in enumerate(datas)]
        periods.append((engine, ctx, jobs, datas))
        await bench.send(engine, ctx, jobs)
    await bench.write_small(bench.wide)
    await wait_cycles(dut, 700)
    requested = await bench.pause()
    await bench.swap(bench.wide, rows=4096)
    length = bench.cycles.now - 1 - requested
    dut._log.info(f"pause: {length} cycles, {bench.pause_entry} to stop every engine")
    for engine, ctx, jobs, datas in periods:
        stored = await bench.done(engine)
        verdicts = await bench.verdicts_of(20 + engine, len(jobs))
        expected, gens = bench.check_period(ctx, jobs, datas, verdicts)
        assert stored == expected, f"engine {engine}: stored scan part"
        assert old + 1 in gens, f"engine {engine}: nothing scanned after the swap"
    assert length <= PAUSE_LIMIT, f"pause of {length} cycles"
