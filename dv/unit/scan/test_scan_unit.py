import pathlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import ndp_types as T
from model.dfa import IMG_ROW_BASE, build_dfa, load_rules
from model.layout import SCAN_DIR, make_point, point_fields
from model.ndp import crc32c
from unit_bench import Cycles, Sink, seeded, start, watchdog

RULES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "rules_basic.txt"
RSN_NO_IMAGE = 23
RA_RESET = 3
STRENGTH = {3: 4, 2: 3, 1: 2, 0: 1}


class PacketBuffer:
    """Cells of four 64-byte beats; responses in request order after a random latency."""

    def __init__(self, dut, rng, cycles):
        self.dut, self.rng, self.cycles = dut, rng, cycles
        self.cells = {}
        self.next = {}
        self.free = list(range(1, T.CELLS))
        self.rng.shuffle(self.free)
        self.pending = deque()
        self.ready = 0

    def store(self, frame):
        chain = [self.free.pop() for _ in range(max(1, -(-len(frame) // 256)))]
        for index, cell in enumerate(chain):
            self.cells[cell] = frame[256 * index:256 * index + 256].ljust(256, b"\0")
            self.next[cell] = chain[index + 1] if index + 1 < len(chain) else 0
        return chain[0]

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if self.ready and int(dut.rd_req_valid.value):
                cell, beat = int(dut.rd_req_cell.value), int(dut.rd_req_beat.value)
                due = max(self.cycles.now + self.rng.randint(2, 12),
                          self.pending[-1][0] if self.pending else 0)
                self.pending.append((due, cell, beat, int(dut.rd_req_tag.value)))
            dut.rd_rsp_valid.value = 0
            if self.pending and self.pending[0][0] <= self.cycles.now:
                _, cell, beat, tag = self.pending.popleft()
                assert cell in self.cells, f"read of cell {cell} outside any frame"
                data = self.cells[cell][64 * beat:64 * beat + 64]
                dut.rd_rsp_data.value = int.from_bytes(data, "little")
                dut.rd_rsp_next.value = self.next[cell]
                dut.rd_rsp_tag.value = tag
                dut.rd_rsp_valid.value = 1
            self.ready = int(self.rng.random() < 0.7)
            dut.rd_req_ready.value = self.ready


class ScanBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = seeded(seed, "scan")
        self.dfa = build_dfa(load_rules(RULES))
        self.cfg = dict(enable=1, bucket_log2=8, quantum=2048, generation=3,
                        start_state=self.dfa.start)
        self.verdicts = deque()
        self.events = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
        self.cycles = Cycles(dut.clk)
        dut.cfg.value = T.CFG.pack(self.cfg)
        dut.cmd_valid.value = 0
        dut.done_ready.value = 0
        dut.tab_wr_valid.value = 0
        dut.tab_pause_req.value = 0
        dut.tab_swap.value = 0
        dut.rd_rsp_valid.value = 0
        self.pbuf = PacketBuffer(dut, seeded(self.rng.random(), "pbuf"), self.cycles)
        self.verdict = Sink(dut.clk, dut.verdict_valid, dut.verdict_ready, dut.verdict_data,
                            seeded(self.rng.random(), "verdict"), 0.7, self.on_verdict)
        self.verdict.active = lambda: int(dut.rst_n.value) == 1
        start(self.cycles.run(), self.pbuf.run(), self.verdict.run(), self.watch_release(),
              watchdog(dut.clk, 300000, "scan"))
        for _ in range(10):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.load_tables()

    async def load_tables(self, dfa=None, rows=None):
        """Loader protocol: small tables into the idle bank, rows in a pause, swap, resume.

        Returns the cycles from the pause request to its end."""
        dfa = dfa or self.dfa
        await self.write_small(dfa)
        requested = await self.pause()
        await self.swap(dfa, rows)
        return self.cycles.now - 1 - requested

    def beats(self, dfa):
        image = dfa.image()
        return [int.from_bytes(image[64 * i:64 * i + 64], "little") for i in range(len(image) // 64)]

    async def write_small(self, dfa):
        beats = self.beats(dfa)
        small = [(T.TW_CMAP, i, beats[1 + i]) for i in range(4)]
        small += [(T.TW_ACCEPT, i, beats[5 + i]) for i in range(128)]
        small += [(T.TW_MLIST, i, beats[133 + i]) for i in range(32)]
        await self.write_tables(small)

    async def pause(self):
        dut = self.dut
        requested = self.cycles.now
        dut.tab_pause_req.value = 1
        for _ in range(1000):
            await RisingEdge(dut.clk)
            if int(dut.tab_paused.value):
                break
        assert int(dut.tab_paused.value), "tab.paused never rose"
        self.pause_entry = self.cycles.now - requested
        return requested

    async def swap(self, dfa, rows=None):
        """Rows one a cycle, the swap pulse, then the new generation and start state in the
        cycle the pause request falls, as the loader does."""
        dut = self.dut
        beats = self.beats(dfa)
        count = rows or dfa.n_states
        await self.write_tables([(T.TW_ROW, s, beats[IMG_ROW_BASE + s] if s < dfa.n_states else 0)
                                 for s in range(count)])
        dut.tab_swap.value = 1
        await RisingEdge(dut.clk)
        dut.tab_swap.value = 0
        if dfa is not self.dfa:
            self.dfa = dfa
            self.cfg["generation"] = (self.cfg["generation"] + 1) & 0xFF
            self.cfg["start_state"] = dfa.start
            dut.cfg.value = T.CFG.pack(self.cfg)
        dut.tab_pause_req.value = 0
        await RisingEdge(dut.clk)

    async def write_tables(self, writes):
        dut = self.dut
        for select, index, data in writes:
            dut.tab_wr_valid.value = 1
            dut.tab_wr_sel.value = select
            dut.tab_wr_index.value = index
            dut.tab_wr_data.value = data
            await RisingEdge(dut.clk)
        dut.tab_wr_valid.value = 0

    def on_verdict(self, word):
        verdict = T.VERDICT.unpack(word)
        self.verdicts.append(verdict)
        self.events.append(("verdict", T.JOB.unpack(verdict["job"])["entry"], self.cycles.now))

    async def watch_release(self):
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.rst_n.value):
                released = int(self.dut.release_dir.value)
                for engine in range(T.ENGINES):
                    if released >> engine & 1:
                        self.events.append(("release", engine, self.cycles.now))

    # EXPECTED RESULT OF ONE JOB
    def expect(self, ctx, job, payload):
        scan = SCAN_DIR.unpack(ctx)
        result = dict(matches=[], overflow=0, action=0, strongest=0, block=None, restarted=0)
        if not scan["blocked"]:
            state, gen, restarted = point_fields(scan["point"])
            if gen != self.cfg["generation"]:
                state, gen, restarted = self.cfg["start_state"], self.cfg["generation"], 1
                for record in scan["rec"]:
                    record["cur_gen"] = 0
            result["restarted"] = restarted
            start_state = state
            state, matches = self.dfa.scan(state, payload)
            for offset, rule, action in matches:
                if len(result["matches"]) < 4:
                    result["matches"].append((rule, action, offset))
                else:
                    result["overflow"] = 1
                if STRENGTH[action] > result["strongest"]:
                    result["strongest"] = STRENGTH[action]
                    result["action"] = action
                if action >= 2 and result["block"] is None:
                    result["block"] = (job["seq"] + offset) & 0xFFFFFFFF
            if job["rec_write"]:
                scan["rec"][job["rec_slot"]] = dict(crc=crc32c(payload), start_state=start_state,
                                                    cur_gen=1)
            if result["block"] is not None:
                scan["blocked"] = 1
                scan["point"] = result["block"]
                for record in scan["rec"]:
                    record["cur_gen"] = 0
            else:
                scan["point"] = make_point(state, gen, 0)
            result["verdict"] = T.VD_DROP if result["action"] >= 1 and matches else T.VD_FORWARD
            result["reason"] = T.RSN_RULE if result["verdict"] == T.VD_DROP else 0
        else:
            drop = bool(payload) or bool(job.get("flags", 0) & 1)
            result["verdict"] = T.VD_DROP if drop else T.VD_FORWARD
            result["reason"] = T.RSN_BLOCKED if drop else 0
        return SCAN_DIR.pack(scan), result

    # ONE SERVICE PERIOD ON ONE ENGINE
    async def period(self, engine, entry, ctx, packets, seq):
        dut = self.dut
        jobs = []
        for index, payload in enumerate(packets):
            header = bytes(self.rng.getrandbits(8) for _ in range(54))
            frame = header + payload
            handle = self.pbuf.store(frame)
            job = dict(handle=handle, frame_len=len(frame), cells=1, entry=entry, dir=0,
                       pay_off=54, pay_len=len(payload), seq=seq, kind=T.SK_INORDER,
                       rec_write=1, rec_slot=index % 4)
            seq = (seq + len(payload)) & 0xFFFFFFFF
            jobs.append(job)
        expected = []
        state = ctx
        for job, payload in zip(jobs, packets):
            state, result = self.expect(state, job, payload)
            expected.append((job, result))
        width = T.ENG_CMD.width
        for index, job in enumerate(jobs):
            word = T.ENG_CMD.pack(dict(job=T.JOB.pack(job), start=int(index == 0), ctx=ctx,
                                       last=int(index == len(jobs) - 1)))
            mask = ((1 << width) - 1) << (engine * width)
            current = int(dut.cmd_data.value) if dut.cmd_data.value.is_resolvable else 0
            dut.cmd_data.value = current & ~mask | word << (engine * width)
            dut.cmd_valid.value = int(dut.cmd_valid.value) | 1 << engine
            while True:
                await RisingEdge(dut.clk)
                if int(dut.cmd_ready.value) >> engine & 1:
                    break
            dut.cmd_valid.value = int(dut.cmd_valid.value) & ~(1 << engine)
        while not int(dut.done_valid.value) >> engine & 1:
            await RisingEdge(dut.clk)
        done = int(dut.done_ctx.value) >> (engine * SCAN_DIR.width) & ((1 << SCAN_DIR.width) - 1)
        assert done == state, f"engine {engine} done ctx {SCAN_DIR.unpack(done)} != {SCAN_DIR.unpack(state)}"
        self.events.append(("done", entry, self.cycles.now))
        dut.done_ready.value = int(dut.done_ready.value) | 1 << engine
        await RisingEdge(dut.clk)
        dut.done_ready.value = int(dut.done_ready.value) & ~(1 << engine)
        return state, seq, expected

    def check(self, verdict, job, result):
        label = f"verdict seq {job['seq']:#x}"
        assert verdict["job"] == T.JOB.pack(job), f"{label}: job differs"
        assert verdict["verdict"] == result["verdict"], f"{label}: verdict {verdict['verdict']}"
        assert verdict["reason"] == result["reason"], f"{label}: reason {verdict['reason']}"
        if result["reason"] == T.RSN_BLOCKED or "matches" not in result:
            return
        matches = [(m["rule"], m["action"], m["offset"])
                   for m in map(T.MATCH.unpack, verdict["match"][:verdict["n_match"]])]
        assert matches == result["matches"], f"{label}: matches {matches} != {result['matches']}"
        assert verdict["overflow"] == result["overflow"], f"{label}: overflow"
        assert verdict["matched"] == int(bool(result["matches"])), f"{label}: matched"
        if result["matches"]:
            assert verdict["action"] == result["action"], f"{label}: action"
        if result["block"] is not None:
            assert verdict["block_point"] == result["block"], f"{label}: block point"
        assert verdict["gen"] == self.cfg["generation"], f"{label}: generation"
        assert verdict["restarted"] == result["restarted"], f"{label}: restarted"


WORDS = [b"attack", b"GET /ad", b"evil42x", b"foobaz", b"abc", b"Zq", b"BLOCKME", b"KILL\x00"]


def payload(rng, length, quiet=False):
    data = bytearray(rng.choice(b"xyzXYZ ./-") for _ in range(length))
    if not quiet and length > 10:
        for _ in range(rng.randint(0, 3)):
            word = rng.choice(WORDS[:6])
            position = rng.randrange(max(1, length - len(word)))
            data[position:position + len(word)] = word[:length - position]
    return bytes(data)


@cocotb.test()
async def dfa_across_packets(dut):
    bench = ScanBench(dut, 1)
    await bench.start()
    rng = bench.rng
    ctx = SCAN_DIR.pack(dict(point=make_point(bench.cfg["start_state"], bench.cfg["generation"])))
    seq = 1000
    expected = []
    for _ in range(6):
        packets = [payload(rng, rng.randint(1, 300)) for _ in range(rng.randint(1, 3))]
        # split a pattern across the packet boundary
        packets[0] = packets[0] + b"att"
        packets.append(b"ack" + payload(rng, 20, quiet=True))
        ctx, seq, more = await bench.period(0, 7, ctx, packets, seq)
        expected += more
    for _ in range(2000):
        if len(bench.verdicts) >= len(expected):
            break
        await RisingEdge(dut.clk)
    assert len(bench.verdicts) == len(expected), f"{len(bench.verdicts)} of {len(expected)} verdicts"
    for verdict, (job, result) in zip(bench.verdicts, expected):
        bench.check(verdict, job, result)


@cocotb.test()
async def generation_restart_and_block(dut):
    bench = ScanBench(dut, 2)
    await bench.start()
    rng = bench.rng
    old = SCAN_DIR.pack(dict(point=make_point(9, bench.cfg["generation"] - 1)))
    packets = [payload(rng, 40, quiet=True) + b"BLOCKME" + payload(rng, 30, quiet=True),
               payload(rng, 50, quiet=True)]
    ctx, seq, expected = await bench.period(1 % T.ENGINES, 3, old, packets, 500)
    assert SCAN_DIR.unpack(ctx)["blocked"] == 1
    for _ in range(2000):
        if len(bench.verdicts) >= len(expected):
            break
        await RisingEdge(dut.clk)
    for verdict, (job, result) in zip(bench.verdicts, expected):
        bench.check(verdict, job, result)
    assert bench.verdicts[1]["reason"] == T.RSN_BLOCKED


class EngineDriver:
    """Owns the command and done vectors of every engine, with random gaps and ready."""

    def __init__(self, bench, rng, gap=0.3, done_ready=0.5):
        self.bench, self.rng, self.gap, self.done_fraction = bench, rng, gap, done_ready
        self.queue = [deque() for _ in range(T.ENGINES)]
        self.current = [None] * T.ENGINES
        self.done_driven = 0
        self.done = [deque() for _ in range(T.ENGINES)]
        self.released = [0] * T.ENGINES

    async def run(self):
        dut, width = self.bench.dut, T.ENG_CMD.width
        data = valid = 0
        while True:
            await RisingEdge(dut.clk)
            now = self.bench.cycles.now
            ready = int(dut.cmd_ready.value)
            done_valid = int(dut.done_valid.value)
            for engine in range(T.ENGINES):
                bit = 1 << engine
                if self.current[engine] is not None and valid & ready & bit:
                    self.current[engine] = None
                if self.done_driven & done_valid & bit:
                    ctx = int(dut.done_ctx.value) >> (engine * SCAN_DIR.width)
                    self.done[engine].append((ctx & ((1 << SCAN_DIR.width) - 1), now))
                if self.current[engine] is None and self.queue[engine] and self.rng.random() >= self.gap:
                    self.current[engine] = self.queue[engine].popleft()
                    mask = ((1 << width) - 1) << (engine * width)
                    data = data & ~mask | self.current[engine] << (engine * width)
            valid = sum(1 << engine for engine in range(T.ENGINES) if self.current[engine] is not None)
            dut.cmd_data.value = data
            dut.cmd_valid.value = valid
            self.done_driven = sum(int(self.rng.random() < self.done_fraction) << engine
                                   for engine in range(T.ENGINES))
            dut.done_ready.value = self.done_driven
            if int(dut.rst_n.value):
                released = int(dut.release_dir.value)
                for engine in range(T.ENGINES):
                    if released >> engine & 1:
                        self.released[engine] += 1
                        self.bench.release_log[engine].append(now)


class ArrayBench(ScanBench):
    def __init__(self, dut, seed, verdict_ready=0.6):
        super().__init__(dut, seed)
        self.verdict_ready = verdict_ready
        self.pending = [deque() for _ in range(T.ENGINES)]
        self.release_log = [[] for _ in range(T.ENGINES)]
        self.restart_events = 0
        self.expected_restarts = 0
        self.checked = 0
        self.halted_verdicts = 0
        self.direction_order = {}

    async def start(self):
        await super().start()
        self.verdict.ready_fraction = self.verdict_ready
        self.driver = EngineDriver(self, seeded(self.rng.random(), "driver"))
        start(self.driver.run(), self.count_restarts())

    async def count_restarts(self):
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.rst_n.value):
                self.restart_events += int(self.dut.restart_evt.value)

    def on_verdict(self, word):
        verdict = T.VERDICT.unpack(word)
        owner = [engine for engine in range(T.ENGINES)
                 if self.pending[engine] and self.pending[engine][0][0] == verdict["job"]]
        assert owner, f"verdict of job {T.JOB.unpack(verdict['job'])} is no engine's next"
        engine = owner[0]
        _, job, result, handles = self.pending[engine].popleft()
        order = self.direction_order[result["direction"]]
        if order[0] != verdict["job"]:
            earlier = T.JOB.unpack(order[0])
            holders = [(other, [item[0] for item in self.pending[other]].index(order[0]),
                        len(self.pending[other]), list(self.driver.done[other]))
                       for other in range(T.ENGINES)
                       if order[0] in [item[0] for item in self.pending[other]]]
            raise AssertionError(
                f"engine {engine}: verdict of seq {job['seq']:#x} kind {job['kind']} left ahead of "
                f"seq {earlier['seq']:#x} kind {earlier['kind']} of direction {result['direction']}, "
                f"held by engines {holders}, releases {self.release_log}")
        order.popleft()
        self.check(verdict, job, result)
        assert verdict["halted"] == int(result["reason"] == RSN_NO_IMAGE), \
            f"verdict seq {job['seq']:#x}: halted {verdict['halted']}"
        if verdict["halted"]:
            self.halted_verdicts += 1
            assert verdict["action"] == RA_RESET and verdict["restarted"] == 0 and \
                verdict["n_match"] == 0 and verdict["block_point"] == job["seq"], \
                f"verdict seq {job['seq']:#x}: NO_IMAGE fields {verdict}"
        if "blocked_point" in result:
            assert verdict["block_point"] == result["blocked_point"], \
                f"verdict seq {job['seq']:#x}: blocked direction's block point"
        for handle in handles:
            self.pbuf.release(handle)
        result["taken"] = self.cycles.now
        self.checked += 1

    # EXPECTED RESULT OF ANY JOB KIND
    def expect_any(self, ctx, job, payload):
        kind = job["kind"]
        no_image = dict(verdict=T.VD_DROP, reason=RSN_NO_IMAGE)
        if job["pseudo"] and self.cfg.get("scan_halted") and payload:
            return ctx, no_image
        if job["pseudo"]:
            scan = dict(point=make_point(self.cfg["start_state"], self.cfg["generation"], 1))
            _, result = self.expect(SCAN_DIR.pack(scan), dict(job, rec_write=0), payload)
            result["restarted"] = 1
            return ctx, result
        scan = SCAN_DIR.unpack(ctx)
        if self.cfg.get("scan_halted") and payload and not scan["blocked"]:
            scan.update(blocked=1, point=job["seq"], rec=[dict(r, cur_gen=0) for r in scan["rec"]])
            return SCAN_DIR.pack(scan), no_image
        if kind == T.SK_RETRANS and not scan["blocked"]:
            return ctx, dict(verdict=T.VD_CLASS, reason=T.RSN_OVERLAP)
        if scan["blocked"]:
            ctx, result = self.expect(ctx, job, payload)
            result["blocked_point"] = scan["point"]
            return ctx, result
        return self.expect(ctx, job, payload)

    def period_start(self, ctx):
        """Generation restart applied at the start of a service period."""
        scan = SCAN_DIR.unpack(ctx)
        if scan["blocked"]:
            return ctx
        state, gen, restarted = point_fields(scan["point"])
        if gen == self.cfg["generation"]:
            return ctx
        self.expected_restarts += 1
        return SCAN_DIR.pack(dict(scan, point=make_point(self.cfg["start_state"],
                                                         self.cfg["generation"], 1),
                                  rec=[dict(r, cur_gen=0) for r in scan["rec"]]))

    async def service(self, engine, entry, direction, ctx, jobs, pseudo=False):
        """One service period: jobs are (kind, payload, fin); returns the stored ctx."""
        state = ctx if pseudo else self.period_start(ctx)
        seq = self.seq.setdefault((entry, direction, pseudo), self.rng.getrandbits(32))
        words, last_result = [], None
        for index, (kind, data, fin) in enumerate(jobs):
            header = bytes(self.rng.getrandbits(8) for _ in range(54))
            handle = self.pbuf.store(header + data)
            job = dict(handle=handle, frame_len=54 + len(data), cells=1, entry=entry,
                       pseudo=int(pseudo), dir=direction, pay_off=54, pay_len=len(data), seq=seq,
                       flags=fin, kind=kind, rec_write=int(kind == T.SK_INORDER and bool(data)),
                       rec_slot=index % 4)
            if kind in (T.SK_INORDER, T.SK_EMPTY):
                seq = (seq + len(data) + fin) & 0xFFFFFFFF
            state, result = self.expect_any(state, job, data)
            result["direction"] = (entry, direction, pseudo)
            self.direction_order.setdefault(result["direction"], deque()).append(T.JOB.pack(job))
            self.pending[engine].append((T.JOB.pack(job), job, result, self.pbuf.chain(handle)))
            words.append(T.ENG_CMD.pack(dict(job=T.JOB.pack(job), start=int(index == 0), ctx=ctx,
                                             last=int(index == len(jobs) - 1))))
            last_result = result
        if not pseudo:
            self.seq[(entry, direction, pseudo)] = seq
        releases = self.driver.released[engine]
        self.driver.queue[engine].extend(words)
        while self.driver.released[engine] == releases:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        assert self.driver.released[engine] == releases + 1, f"engine {engine}: two releases"
        assert len(self.driver.done[engine]) == 1, \
            f"engine {engine}: {len(self.driver.done[engine])} done handshakes in one period"
        done, done_time = self.driver.done[engine].popleft()
        assert done == state, \
            f"engine {engine} done ctx {SCAN_DIR.unpack(done)} != {SCAN_DIR.unpack(state)}"
        # the last verdict may still sit in the output queue after the release
        for _ in range(20000):
            if "taken" in last_result:
                break
            await RisingEdge(self.dut.clk)
        assert done_time <= last_result["taken"], \
            f"engine {engine}: last verdict at {last_result['taken']} before the done handshake at {done_time}"
        return state


def chain(self, handle):
    cells = [handle]
    while self.next[cells[-1]]:
        cells.append(self.next[cells[-1]])
    return cells


def release(self, handle):
    del self.cells[handle]
    self.free.insert(0, handle)
    del self.next[handle]


PacketBuffer.chain = chain
PacketBuffer.release = release


def random_jobs(rng, count, blocked=False, pseudo=False):
    jobs = []
    for index in range(count):
        roll = rng.random()
        data = payload(rng, rng.randint(1, 400))
        # block and reset words only in the last job, so no retransmission meets a blocked direction
        if rng.random() < 0.15 and (pseudo or index == count - 1):
            data += rng.choice([b"BLOCKME", b"evil7x", b"KILL\x00"])
        if pseudo:
            jobs.append((T.SK_RESTART, data, 0))
        elif roll < 0.15 and not blocked and index > 0:
            jobs.append((T.SK_RETRANS, data[:80], 0))
        elif roll < 0.3 and not blocked:
            jobs.append((T.SK_EMPTY, b"", 0))
        else:
            jobs.append((T.SK_INORDER, data, 0))
    return jobs


async def array_traffic(dut, seed, directions, periods, verdict_ready=0.6, halted=False):
    bench = ArrayBench(dut, seed, verdict_ready)
    bench.seq = {}
    await bench.start()
    if halted:
        # a load that failed in its pause: no swap, and the generation stays
        await bench.pause()
        bench.cfg["scan_halted"] = 1
        dut.cfg.value = T.CFG.pack(bench.cfg)
        dut.tab_pause_req.value = 0
        await RisingEdge(dut.clk)
    rng = bench.rng
    old_gen = (bench.cfg["generation"] - 1) & 0xFF
    contexts = {}
    for index in range(directions):
        # a stale direction's restart is not counted when its first job takes NO_IMAGE
        gen = old_gen if rng.random() < 0.3 and not halted else bench.cfg["generation"]
        contexts[(index, index % 2)] = SCAN_DIR.pack(dict(point=make_point(
            rng.randrange(bench.dfa.n_states), gen, int(rng.random() < 0.2))))
    free = list(range(T.ENGINES))
    busy = set()

    async def worker(engine, direction_key, pseudo):
        ctx = contexts.get(direction_key, rng.getrandbits(SCAN_DIR.width))
        blocked = not pseudo and SCAN_DIR.unpack(ctx)["blocked"]
        jobs = random_jobs(rng, rng.randint(1, 5), blocked, pseudo)
        stored = await bench.service(engine, direction_key[0], direction_key[1], ctx, jobs, pseudo)
        if not pseudo:
            contexts[direction_key] = stored
        busy.discard(direction_key)
        free.append(engine)

    tasks = []
    for _ in range(periods):
        while not free:
            await RisingEdge(dut.clk)
        idle = [key for key in contexts if key not in busy]
        if not idle:
            await RisingEdge(dut.clk)
            continue
        engine = free.pop(rng.randrange(len(free)))
        pseudo_idle = [(index, 0, "pseudo") for index in range(8) if (index, 0, "pseudo") not in busy]
        if rng.random() < 0.15 and pseudo_idle:
            key = rng.choice(pseudo_idle)
            tasks.append(cocotb.start_soon(worker(engine, key, True)))
            busy.add(key)
        else:
            key = rng.choice(idle)
            busy.add(key)
            tasks.append(cocotb.start_soon(worker(engine, key, False)))
        for _ in range(rng.randint(0, 20)):
            await RisingEdge(dut.clk)
    for task in tasks:
        await task
    await RisingEdge(dut.clk)
    assert all(not queue for queue in bench.pending), "verdicts missing"
    assert bench.restart_events == bench.expected_restarts, \
        f"restart_evt pulsed {bench.restart_events} times, {bench.expected_restarts} restarts"
    dut._log.info(f"{bench.checked} verdicts checked, {bench.expected_restarts} restarts")
    return bench


@cocotb.test()
async def engines_random_backpressure(dut):
    await array_traffic(dut, 11, directions=3 * T.ENGINES, periods=12 * T.ENGINES)


@cocotb.test()
async def engines_slow_verdicts(dut):
    await array_traffic(dut, 12, directions=2 * T.ENGINES, periods=6 * T.ENGINES, verdict_ready=0.1)


@cocotb.test()
async def engines_scan_halted(dut):
    bench = await array_traffic(dut, 13, directions=2 * T.ENGINES, periods=8 * T.ENGINES,
                                halted=True)
    assert bench.halted_verdicts, "no NO_IMAGE verdict"
