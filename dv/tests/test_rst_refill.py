import random

import pyuvm

from model import frames, layout, ndp
from model.frames import RSN_BLOCKED, RSN_CLOSED, RSN_NONE, RSN_RULE, RSN_TABLE_FULL
from model.ndp import MASK32
from tb import regs
from tb.env import BUCKET_BASE, CACHE_SETS, END_BASE, RECORD_BASE, NdpTest, TestFailure
from tb.traffic import aimed, bucket_of, key_of, one_bucket

SET_BITS = CACHE_SETS.bit_length() - 1
FILLERS = 4
RULE_DROPS = ndp.CNT_DROP_BASE + RSN_RULE
BLOCKED_DROPS = ndp.CNT_DROP_BASE + RSN_BLOCKED
END_CODE_LSB = 999          # two bits a direction in the record
CODE_AT_N, CODE_IN_TABLE = 0, 2


def digits(size, first=0):
    return bytes(b"0123456789"[(first + index) % 10] for index in range(size))


def carrying(signature, size):
    """size digits with signature in their middle."""
    payload = bytearray(digits(size))
    position = (size - len(signature)) // 2
    payload[position:position + len(signature)] = signature
    return bytes(payload)


DROP_PAYLOAD = carrying(b"evil42x", 12)
BLOCK_PAYLOAD = carrying(b"BLOCKME", 12)
RESET_PAYLOAD = carrying(b"KILL\x00", 17)


class RefillTest(NdpTest):
    """Flows evicted and refilled between the segments under test.

    Each flow under test sits alone in a bucket below the cache set count,
    and four new flows of the bucket one set count above it, which shares its
    cache set, evict it. The numbers that the RSTs must carry are worked out
    here from the sequence numbers sent, and the model's requests are checked
    against them.
    """

    bucket_log2 = SET_BITS + 1

    def build_phase(self):
        super().build_phase()
        self.chosen = []            # (entry, action, reason)
        self.pairs = []             # (connection, offending end, Sr, Ss)
        self.counts = {}            # counter index -> value
        self.stored = []            # problems of the ends written back to DRAM

    def place(self, count, net):
        """count flows in buckets of their own below the set count, each with the four flows
        of the bucket above it that will evict it."""
        rng = random.Random(net)
        model = self.bench.model
        used = set()
        placed = []

        def lower_half(bucket, buckets):
            return bucket < CACHE_SETS and bucket not in used

        for _ in range(count):
            victim = aimed(model, 1, lower_half, rng, net=net)[0]
            bucket = bucket_of(model, victim)
            used.add(bucket)
            fillers = aimed(model, FILLERS, one_bucket(bucket + CACHE_SETS), rng, net=net + 1)
            placed.append((victim, bucket, fillers))
        return placed

    async def settle(self):
        await self.drain()
        await self.wait_cells()

    async def open(self, connection):
        """Handshake, 300 bytes from the client and 200 from the server, all acknowledged."""
        traffic = connection.handshake() + [(connection.data(0, digits(300)), 0),
                                            (connection.data(1, digits(200, 3)), 1),
                                            (connection.ack(0), 0)]
        await self.send(traffic)
        for entry in traffic:
            self.expect(entry, "forward")

    async def evict(self, victim, bucket, fillers):
        """Four new flows of the victim's cache set, which must write its record back."""
        writes = self.bench.dram.watch(RECORD_BASE + 512 * bucket, RECORD_BASE + 512 * (bucket + 1))
        for filler in fillers:
            await self.send(filler.handshake() + [(filler.data(0, digits(10)), 0),
                                                  (filler.ack(1), 1)])
            await self.settle()
        if not any(kind == "write" for _, kind, _, _, _ in writes):
            raise TestFailure(f"{len(fillers)} new flows of its cache set did not evict the flow "
                              f"of bucket {bucket}")
        model = self.bench.model
        model.uncache(model.flows[key_of(victim)])

    def check_stored(self, victim, bucket, moved=None, moved_end=0):
        """The end codes of the written-back record and, where the end of connection end moved
        is off its N, its end table entry. Only the victim lives in its bucket."""
        dram = self.bench.dram
        blob = dram.read(BUCKET_BASE + 128 * bucket, 128)
        ways = [way for way in range(4)
                if layout.unpack_tag(blob[32 * way:32 * way + 32])["state"] != layout.FS_FREE]
        if len(ways) != 1:
            self.stored_problem(f"bucket {bucket} holds {len(ways)} ways in DRAM, expected 1")
            return
        flow_id = 4 * bucket + ways[0]
        record = int.from_bytes(dram.read(RECORD_BASE + 128 * flow_id, 128), "little")
        codes = [(record >> (END_CODE_LSB + 2 * direction)) & 3 for direction in (0, 1)]
        wanted = [CODE_AT_N, CODE_AT_N]
        if moved is not None:
            direction = frames.decode(victim.build(moved, "A")).segment.dir
            wanted[direction] = CODE_IN_TABLE
            entry = int.from_bytes(dram.read(END_BASE + 8 * flow_id, 8), "little")
            stored = (entry >> (32 * direction)) & MASK32
            if stored != moved_end & MASK32:
                self.stored_problem(f"flow {flow_id}: end {stored:#010x} of direction {direction} "
                                    f"in the end table, expected {moved_end & MASK32:#010x}")
        if codes != wanted:
            self.stored_problem(f"flow {flow_id}: end codes {codes} in its record, expected "
                                f"{wanted}")

    def stored_problem(self, text):
        self.logger.error(text)
        self.stored.append(text)

    async def send_one(self, connection, end, frame, action, reason=RSN_NONE):
        entry = (frame, connection.port_of(end))
        await self.send([entry])
        self.expect(entry, action, reason)
        return entry

    def expect_pair(self, connection, end, entry, offending, reverse):
        """The two RSTs that follow entry: (Sr, Ss) to the receiver and (Ss, Sr) to the sender."""
        outcome = self.outcome_of(entry[0])
        got = [(expected.seq, expected.ack) for expected in getattr(outcome, "rsts", [])]
        wanted = [(offending & MASK32, reverse & MASK32), (reverse & MASK32, offending & MASK32)]
        if got != wanted:
            raise TestFailure(f"model requests RSTs {got}, expected {wanted}")
        self.pairs.append((connection, end, offending & MASK32, reverse & MASK32))

    async def drop_and_evict(self, victim, bucket, fillers, end):
        """One end's segment dropped by a rule, the other end's acknowledging its first byte,
        then an eviction; returns the first dropped byte."""
        dropped = victim.seq[end]
        await self.send_one(victim, end, victim.data(end, DROP_PAYLOAD), "drop", RSN_RULE)
        await self.send_one(victim, 1 - end, victim.data(1 - end, digits(30), ack=dropped),
                            "forward")
        await self.settle()
        await self.evict(victim, bucket, fillers)
        self.check_stored(victim, bucket, end, dropped)
        return dropped

    async def check(self):
        await super().check()
        scoreboard = self.env.scoreboard
        problems = scoreboard.chosen_problems(self.chosen)
        problems += self.stored
        problems += self.pair_problems(self.pairs, self.counts)
        if problems:
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")


@pyuvm.test()
class DropRefillResetTest(RefillTest):
    """A client segment dropped by a rule, a server segment that acknowledges its first byte,
    an eviction and a refill, then a reset match: from the client at its new N on one flow,
    from the server at its N on another. The RSTs carry the first dropped byte as the
    client's end, as they would without the refill."""

    async def body(self):
        for offender, (victim, bucket, fillers) in zip((0, 1), self.place(2, net=80)):
            await self.open(victim)
            dropped = await self.drop_and_evict(victim, bucket, fillers, 0)

            server_end = victim.seq[1]
            reset = await self.send_one(victim, offender, victim.data(offender, RESET_PAYLOAD),
                                        "drop", RSN_RULE)
            ends = (dropped, server_end) if offender == 0 else (server_end, dropped)
            self.expect_pair(victim, offender, reset, *ends)
            await self.settle()

            await self.send_one(victim, 1 - offender, victim.data(1 - offender, digits(5)),
                                        "drop", RSN_CLOSED)
            await self.settle()
        self.counts = {RULE_DROPS: 4}


@pyuvm.test()
class DropRefillRstTest(RefillTest):
    """After a server segment dropped by a rule, a client segment that acknowledges its first
    byte, an eviction and a refill, the server's RST at its new N is honoured and forwarded,
    and the two RSTs follow it with the first dropped byte, because the receiver still
    expects that byte."""

    async def body(self):
        [(victim, bucket, fillers)] = self.place(1, net=84)
        await self.open(victim)
        dropped = await self.drop_and_evict(victim, bucket, fillers, 1)

        reset = await self.send_one(victim, 1, victim.rst(1), "forward")
        self.expect_pair(victim, 1, reset, dropped, victim.seq[0])
        await self.settle()
        self.counts = {RULE_DROPS: 1}


@pyuvm.test()
class BlockRefillTest(RefillTest):
    """A client block match, then client data dropped as BLOCKED and a server segment, an
    eviction and a refill. On one flow the client's RST at N is forwarded with two RSTs
    behind it, on another a reset match from the server sends two RSTs. Both carry the
    blocking segment's sequence number as the client's end."""

    async def body(self):
        for closing, (victim, bucket, fillers) in zip(("rst", "reset"), self.place(2, net=88)):
            await self.open(victim)
            blocking = victim.seq[0]
            await self.send_one(victim, 0, victim.data(0, BLOCK_PAYLOAD), "drop", RSN_RULE)
            await self.send_one(victim, 0, victim.data(0, digits(20)), "drop", RSN_BLOCKED)
            await self.send_one(victim, 1, victim.data(1, digits(30), ack=blocking), "forward")
            await self.settle()
            await self.evict(victim, bucket, fillers)
            self.check_stored(victim, bucket, 0, blocking)

            if closing == "rst":
                reset = await self.send_one(victim, 0, victim.rst(0), "forward")
                self.expect_pair(victim, 0, reset, blocking, victim.seq[1])
            else:
                server_end = victim.seq[1]
                reset = await self.send_one(victim, 1, victim.data(1, RESET_PAYLOAD), "drop",
                                            RSN_RULE)
                self.expect_pair(victim, 1, reset, server_end, blocking)
            await self.settle()
        self.counts = {RULE_DROPS: 3, BLOCKED_DROPS: 2}


@pyuvm.test()
class CleanRefillResetTest(RefillTest):
    """With every segment forwarded, an eviction and a refill, a reset match from the client
    sends two RSTs with both ends at N, and on another flow an RST at N is forwarded with
    none behind it. Neither flow needs its end table entry, so the end table is neither
    read nor written."""

    async def body(self):
        end_table = self.bench.dram.watch(END_BASE, END_BASE + (32 << self.bucket_log2))
        for closing, (victim, bucket, fillers) in zip(("reset", "rst"), self.place(2, net=92)):
            await self.open(victim)
            await self.send_one(victim, 1, victim.data(1, digits(30)), "forward")
            await self.settle()
            await self.evict(victim, bucket, fillers)
            self.check_stored(victim, bucket)

            if closing == "reset":
                client_end = victim.seq[0]
                reset = await self.send_one(victim, 0, victim.data(0, RESET_PAYLOAD), "drop",
                                            RSN_RULE)
                self.expect_pair(victim, 0, reset, client_end, victim.seq[1])
            else:
                reset = await self.send_one(victim, 0, victim.rst(0), "forward")
                if getattr(self.outcome_of(reset[0]), "rsts", None):
                    raise TestFailure("model sends RSTs after an RST at the end of the last "
                                      "forwarded segment")
            await self.settle()
        if end_table:
            cycle, kind, ident, address, beats = end_table[0]
            raise TestFailure(f"{len(end_table)} accesses to the end table, the first a {kind} "
                              f"at {address:#x} in cycle {cycle}")
        self.counts = {RULE_DROPS: 1}


@pyuvm.test()
class EndReadErrorTest(RefillTest):
    """SLVERR on the end table read of a refill, after a client segment dropped by a rule and
    an eviction, with fail closed: the table error is set and counted, the refilling segment
    takes TABLE_FULL like one whose record read failed, and a table clear ends the error."""

    policy = 1

    async def body(self):
        bench = self.bench
        model = bench.model
        [(victim, bucket, fillers)] = self.place(1, net=96)
        await self.open(victim)
        dropped = await self.drop_and_evict(victim, bucket, fillers, 0)

        bench.dram.fail_next("read", END_BASE, END_BASE + (32 << self.bucket_log2))
        model.flow_table_error()
        await self.send_one(victim, 0, victim.data(0, digits(10)), "drop", RSN_TABLE_FULL)
        await self.settle()
        if not bench.dram.failures:
            raise TestFailure("the refill read no end table entry, so no read was failed")
        status = await bench.read(regs.STATUS)
        pending = await bench.read(regs.INT_STATUS)
        if not status & regs.STATUS_TABLE_ERROR or not pending & regs.INT_TABLE_ERROR:
            raise TestFailure(f"table error not flagged: STATUS {status:#x}, INT_STATUS "
                              f"{pending:#x}")

        await bench.enable(False)
        await bench.table_clear()
        if await bench.read(regs.STATUS) & regs.STATUS_TABLE_ERROR:
            raise TestFailure("STATUS.table_error still set after a table clear")
        await bench.enable()
        await self.send(victim.handshake())
        self.counts = {RULE_DROPS: 1}
