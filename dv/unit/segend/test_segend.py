import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

MASK32 = 0xFFFFFFFF


def seq_lt(a, b):
    return ((a - b) & MASK32) >> 31 == 1


class Ends:
    """Segment ends of one cache entry as the specification gives them."""

    def __init__(self, valid=(False, False), seq=(0, 0)):
        self.valid = list(valid)
        self.seq = list(seq)
        self.changed = False

    def snapshot(self):
        return (self.changed, tuple(self.valid), tuple(self.seq))

    def opened(self):
        """The answer for an entry whose new connection has had no verdict: both ends cleared."""
        return (self.changed or any(self.valid), (False, False), tuple(self.seq))

    def update(self, op):
        old_valid, old_seq = list(self.valid), list(self.seq)
        d = op["dir"]
        if op["fresh"]:
            self.valid = [False, False]
        if not self.valid[d] and op["prior_valid"]:
            self.valid[d], self.seq[d] = True, op["prior_nxt"]
        if op["advance"] and (not self.valid[d] or seq_lt(self.seq[d], op["end"])):
            self.valid[d], self.seq[d] = True, op["end"]
        if self.valid != old_valid or (self.valid[d] and old_valid[d] and self.seq[d] != old_seq[d]):
            self.changed = True


class SegendBench:
    def __init__(self, dut, seed, entries):
        self.dut = dut
        self.rng = random.Random(seed)
        self.entries = entries
        self.model = {}
        self.open_queries = {entry: 0 for entry in entries}
        self.settled = {entry: False for entry in entries}   # answered since its last update
        self.query_expect = deque()
        self.read_expect = deque()
        self.cycle = 0
        self.answers = 0
        self.reads = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        for name in ("fill_valid", "upd_valid", "query_valid", "fill_entry", "fill_ends_valid",
                     "fill_end0", "fill_end1", "upd_entry", "upd_dir", "upd_end", "upd_prior_valid",
                     "upd_prior_nxt", "upd_advance", "upd_fresh", "upd_read", "query_entry",
                     "query_open"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # every entry starts from a fill, as after an install
        for entry in self.entries:
            await FallingEdge(dut.clk)
            self.fill(entry)
        await FallingEdge(dut.clk)
        dut.fill_valid.value = 0

    def value(self):
        base = self.rng.choice((1000, 0xFFFFFFF0))
        return (base + self.rng.randrange(40)) & MASK32

    def fill(self, entry):
        dut = self.dut
        valid = (self.rng.random() < 0.5, self.rng.random() < 0.5)
        seq = (self.value(), self.value())
        dut.fill_valid.value = 1
        dut.fill_entry.value = entry
        dut.fill_ends_valid.value = valid[0] | valid[1] << 1
        dut.fill_end0.value = seq[0]
        dut.fill_end1.value = seq[1]
        self.model[entry] = Ends(valid, seq)

    def check_outputs(self):
        dut = self.dut
        if int(dut.query_rsp_valid.value):
            assert self.query_expect, f"cycle {self.cycle}: answer without a query"
            entry, expected, settles = self.query_expect.popleft()
            seen = (bool(int(dut.query_changed.value)),
                    tuple(bool(int(dut.query_ends_valid.value) >> d & 1) for d in (0, 1)),
                    (int(dut.query_end0.value), int(dut.query_end1.value)))
            assert self.masked(seen) == self.masked(expected), \
                f"cycle {self.cycle}: entry {entry} answered {seen}, expected {expected}"
            self.open_queries[entry] -= 1
            self.settled[entry] |= settles[0]
            self.answers += 1
        if int(dut.ends_valid.value):
            assert self.read_expect, f"cycle {self.cycle}: read result without a reset request"
            entry, expected = self.read_expect.popleft()
            flags = int(dut.ends_flags.value)
            seq = int(dut.ends_seq.value)
            seen = (expected[0], tuple(bool(flags >> d & 1) for d in (0, 1)),
                    (seq & MASK32, seq >> 32))
            assert self.masked(seen) == self.masked(expected), \
                f"cycle {self.cycle}: entry {entry} read {seen}, expected {expected}"
            self.reads += 1

    @staticmethod
    def masked(snapshot):
        """An end that is not valid has no value."""
        changed, valid, seq = snapshot
        return changed, valid, tuple(s if v else None for v, s in zip(valid, seq))

    async def run(self, cycles, fill_rate, update_rate, query_rate, read_rate, entries=None,
                  open_rate=0.0):
        dut, rng = self.dut, self.rng
        entries = entries or self.entries
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.check_outputs()

            # A victim is filled only once a query taken after its last update has been
            # answered, as ndp_flow does.
            quiet = [entry for entry in entries
                     if self.settled[entry] and not self.open_queries[entry]]
            dut.fill_valid.value = 0
            filled = None
            if quiet and rng.random() < fill_rate:
                filled = rng.choice(quiet)
                self.fill(filled)
                self.settled[filled] = False
            await Timer(100, unit="ps")

            # update, applied in acceptance order
            busy = [entry for entry in entries if entry != filled]
            dut.upd_valid.value = 0
            if busy and rng.random() < update_rate and int(dut.upd_ready.value):
                entry = rng.choice(busy)
                op = {"dir": rng.randrange(2), "end": self.value(),
                      "prior_valid": rng.random() < 0.4, "prior_nxt": self.value(),
                      "advance": rng.random() < 0.6, "fresh": rng.random() < 0.1,
                      "read": rng.random() < read_rate}
                dut.upd_valid.value = 1
                dut.upd_entry.value = entry
                dut.upd_dir.value = op["dir"]
                dut.upd_end.value = op["end"]
                dut.upd_prior_valid.value = int(op["prior_valid"])
                dut.upd_prior_nxt.value = op["prior_nxt"]
                dut.upd_advance.value = int(op["advance"])
                dut.upd_fresh.value = int(op["fresh"])
                dut.upd_read.value = int(op["read"])
                self.model[entry].update(op)
                self.settled[entry] = False
                for waiting, _, settles in self.query_expect:
                    if waiting == entry:
                        settles[0] = False
                if op["read"]:
                    self.read_expect.append((entry, self.model[entry].snapshot()))

            # query, behind the update taken in the same cycle
            dut.query_valid.value = 0
            if busy and rng.random() < query_rate and int(dut.query_ready.value):
                entry = rng.choice(busy)
                marked = rng.random() < open_rate
                dut.query_valid.value = 1
                dut.query_entry.value = entry
                dut.query_open.value = int(marked)
                expected = self.model[entry].opened() if marked else self.model[entry].snapshot()
                self.query_expect.append((entry, expected, [True]))
                self.open_queries[entry] += 1

    async def drain(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        for name in ("fill_valid", "upd_valid", "query_valid"):
            getattr(dut, name).value = 0
        for _ in range(40):
            self.cycle += 1
            self.check_outputs()
            await FallingEdge(dut.clk)
        assert not self.query_expect, f"{len(self.query_expect)} queries not answered"
        assert not self.read_expect, f"{len(self.read_expect)} reset reads not answered"


@cocotb.test()
async def query_behind_updates(dut):
    """Queries of entries under steady updates, fills and reset reads."""
    bench = SegendBench(dut, 11, [0, 1, 2, 5, 64])
    await bench.start()
    await bench.run(20000, fill_rate=0.05, update_rate=0.7, query_rate=0.3, read_rate=0.1)
    await bench.drain()
    assert bench.answers > 3000 and bench.reads > 500, (bench.answers, bench.reads)


@cocotb.test()
async def query_one_entry(dut):
    """Every update and query on one entry, so each read needs the update just before it."""
    bench = SegendBench(dut, 12, [3, 7])
    await bench.start()
    await bench.run(10000, fill_rate=0.02, update_rate=0.9, query_rate=0.5, read_rate=0.05,
                    entries=[3])
    await bench.drain()
    assert bench.answers > 2000, bench.answers


@cocotb.test()
async def query_under_fills(dut):
    """Fills of other entries in most cycles hold the updates back but never the queries."""
    bench = SegendBench(dut, 13, [8, 9, 10, 11, 12, 13, 14, 15])
    await bench.start()
    await bench.run(10000, fill_rate=0.8, update_rate=0.6, query_rate=0.3, read_rate=0.1)
    await bench.drain()
    assert bench.answers > 1000, bench.answers


@cocotb.test()
async def query_of_open_entry(dut):
    """A query taken with the open mark set is answered with both ends cleared and the
    changed bit set when either was valid; the stored ends are left as they are."""
    bench = SegendBench(dut, 14, [4, 6, 21])
    await bench.start()
    await bench.run(10000, fill_rate=0.05, update_rate=0.6, query_rate=0.4, read_rate=0.1,
                    open_rate=0.5)
    await bench.drain()
    assert bench.answers > 2000 and bench.reads > 300, (bench.answers, bench.reads)
