import random

import pyuvm

from model import frames, layout, ndp, rst
from model.frames import RSN_CLOSED, RSN_RESET_FLOW, RSN_RST_INEXACT, RSN_RULE
from model.ndp import MASK32
from tb.env import BUCKET_BASE, CACHE_SETS, RECORD_BASE, NdpTest, TestFailure
from tb.scoreboard import decode_alert
from tb.traffic import Connection, aimed, bucket_of, key_of, one_bucket

RULE_DROP = 3               # DROPTHIS, of rules_rst.txt
RULE_DROPS = ndp.CNT_DROP_BASE + RSN_RULE
RESET_FLOW_DROPS = ndp.CNT_DROP_BASE + RSN_RESET_FLOW
CLOSED_DROPS = ndp.CNT_DROP_BASE + RSN_CLOSED
SET_BITS = CACHE_SETS.bit_length() - 1
FILLERS = 4
END_CODE_LSB = 999          # two bits a direction in the record
CODE_AT_N = 0
LONG = 1400                 # payload whose scan outlasts the other direction's verdicts

DROP_PAYLOAD = b"ab DROPTHIS "          # 12 bytes
RESET_PAYLOAD = b"ab RESETNOW c"        # 13 bytes


def digits(size, first=0):
    return bytes(b"0123456789"[(first + index) % 10] for index in range(size))


def syn(connection, payload=b""):
    options = [("MSS", 1460), ("WScale", connection.wscale[0])]
    frame = connection.build(0, "S", payload=payload, options=options)
    connection._next(0, 1 + len(payload))
    return frame, connection.port_of(0)


def synack(connection, payload=b""):
    options = [("MSS", 1460), ("WScale", connection.wscale[1])]
    frame = connection.build(1, "SA", payload=payload, options=options)
    connection._next(1, 1 + len(payload))
    return frame, connection.port_of(1)


def data(connection, end, payload, **kwargs):
    return connection.data(end, payload, **kwargs), connection.port_of(end)


def direction_of(connection, end):
    return frames.decode(connection.build(end, "A")).segment.dir


class ReopenTest(NdpTest):
    """New connections whose two directions are decided out of ingress order.

    The RST numbers each test needs are worked out here from the sequence
    numbers sent, and the model's requests are checked against them.
    """

    rules_file = "rules_rst.txt"
    rx_valid = 1.0

    def build_phase(self):
        super().build_phase()
        self.chosen = []            # (entry, action, reason)
        self.pairs = []             # (connection, offending end, Sr, Ss)
        self.counts = {}            # counter index -> value
        self.problems = []
        self.alert_cycles = []      # (cycle, alert)

    def connect_phase(self):
        super().connect_phase()
        alerts = self.env.scoreboard.alert_input
        handler = alerts.handler

        def stamped(raw):
            self.alert_cycles.append((self.bench.cycle, decode_alert(raw)))
            handler(raw)

        alerts.handler = stamped

    async def settle(self):
        await self.drain()
        await self.wait_cells()

    async def reopen(self, connection, isn):
        """An old connection on the tuple closed by both FINs, then new initial numbers."""
        traffic = connection.handshake() + [data(connection, 0, digits(30)),
                                            data(connection, 1, digits(20, 3)),
                                            (connection.ack(0), connection.port_of(0))]
        await self.send(traffic + connection.close())
        await self.settle()
        connection.seq = list(isn)

    async def open_client(self, connection):
        entry = syn(connection)
        await self.send([entry])
        self.expect(entry, "forward")
        await self.settle()

    async def send_late(self, connection, end, entries):
        """Entries whose outcomes the model gives with the verdicts of end's direction
        decided after the flow's next reset verdict."""
        model = self.bench.model
        rst.late_verdicts(model, key_of(connection), direction_of(connection, end))
        outcomes = [model.process(frame, port) for frame, port in entries]
        rst.settle_late(model, outcomes)
        await self.send([(frame, port, False, outcome)
                         for (frame, port), outcome in zip(entries, outcomes)])

    def expect_pair(self, connection, end, entry, offending, reverse):
        """The two RSTs of entry: (Sr, Ss) to the receiver and (Ss, Sr) to the sender."""
        outcome = self.outcome_of(entry[0])
        got = [(expected.seq, expected.ack) for expected in getattr(outcome, "rsts", [])]
        wanted = [(offending & MASK32, reverse & MASK32), (reverse & MASK32, offending & MASK32)]
        if got != wanted:
            raise TestFailure(f"model requests RSTs {got}, expected {wanted}")
        self.pairs.append((connection, end, offending & MASK32, reverse & MASK32))

    # EGRESS TIMES
    def left(self, entry):
        cycles = [cycle for frame, tdest, tuser, cycle in self.env.scoreboard.egress_frames
                  if frame == entry[0]]
        return cycles[0] if cycles else None

    def rsts_left(self, connection):
        ports = set(connection.tcp_port)
        cycles = []
        for frame, tdest, tuser, cycle in self.env.scoreboard.egress_frames:
            segment = frames.decode(frame).segment
            if segment is not None and segment.has(frames.TCP_RST) and \
                    {segment.sport, segment.dport} == ports and segment.window == 0:
                cycles.append(cycle)
        return cycles

    def alert_left(self, rule):
        cycles = [cycle for cycle, alert in self.alert_cycles
                  if alert.kind == ndp.ALERT_MATCH and alert.rule == rule]
        return cycles[0] if cycles else None

    def report(self, text):
        self.logger.error(text)
        self.problems.append(text)

    async def check(self):
        await super().check()
        scoreboard = self.env.scoreboard
        problems = scoreboard.chosen_problems(self.chosen)
        problems += self.problems
        problems += self.pair_problems(self.pairs, self.counts)
        if problems:
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")


@pyuvm.test()
class LateSynAckDropTest(ReopenTest):
    """On a tuple closed by FINs, the client's SYN is decided first. A SYN-ACK with 1,400
    bytes is then decided after the client's ACK, 40 bytes and 12 bytes dropped by a rule,
    and leaves the client's end at the first dropped byte. A reset match of the client at
    its N, with an ACK field that lags the server's N, sends RSTs with the first dropped
    byte as the client's end and the server's end after the SYN-ACK's data."""

    async def body(self):
        connection = Connection("10.81.0.1", "10.81.0.2", 43100, 80, rng=random.Random(81))
        await self.reopen(connection, (0x1000_0000, 0x7000_0000))
        await self.open_client(connection)

        answer = synack(connection, digits(LONG))
        server_end = connection.seq[1]
        forwarded = [answer, (connection.ack(0), connection.port_of(0)),
                     data(connection, 0, digits(40, 5))]
        dropped = connection.seq[0]
        drop = data(connection, 0, DROP_PAYLOAD)
        await self.send(forwarded + [drop])
        await self.settle()
        for entry in forwarded:
            self.expect(entry, "forward")
        self.expect(drop, "drop", RSN_RULE)

        # the drop's verdict must come before the SYN-ACK's
        match, answered = self.alert_left(RULE_DROP), self.left(answer)
        if match is not None and answered is not None and answered < match:
            self.report(f"drop alert at cycle {match}, SYN-ACK left at {answered}: the "
                        "SYN-ACK was not decided after the client's drop")

        lagging = (server_end - LONG) & MASK32
        reset = data(connection, 0, RESET_PAYLOAD, ack=lagging)
        await self.send([reset])
        self.expect(reset, "drop", RSN_RULE)
        self.expect_pair(connection, 0, reset, dropped, server_end)
        await self.settle()
        self.counts = {RULE_DROPS: 2, RESET_FLOW_DROPS: 0}


@pyuvm.test()
class ResetBeforeSynAckTest(ReopenTest):
    """On a tuple closed by FINs, the client's SYN is decided first. A SYN-ACK with 1,400
    bytes and a short server segment behind it are still queued when the client's ACK and
    a reset match right after it are decided. The two RSTs carry the client's N and the
    reset segment's lagging ACK field (the server's end is not valid yet), and the SYN-ACK
    and the server segment are dropped with RESET_FLOW rather than forwarded behind the
    RSTs."""

    async def body(self):
        connection = Connection("10.82.0.1", "10.82.0.2", 43200, 80, rng=random.Random(82))
        await self.reopen(connection, (0x2000_0000, 0x8000_0000))
        await self.open_client(connection)

        client_end = connection.seq[0]
        answer = synack(connection, digits(LONG))
        lagging = (connection.seq[1] - LONG) & MASK32
        queued = data(connection, 1, digits(20, 7))
        acknowledge = (connection.ack(0), connection.port_of(0))
        reset = data(connection, 0, RESET_PAYLOAD, ack=lagging)
        await self.send_late(connection, 1, [answer, queued, acknowledge, reset])
        self.expect(answer, "drop", RSN_RESET_FLOW)
        self.expect(queued, "drop", RSN_RESET_FLOW)
        self.expect(acknowledge, "forward")
        self.expect(reset, "drop", RSN_RULE)
        self.expect_pair(connection, 0, reset, client_end, lagging)
        await self.settle()

        answered, resets = self.left(answer), self.rsts_left(connection)
        if answered is not None and resets and answered < resets[0]:
            self.report(f"SYN-ACK left at cycle {answered}, ahead of the RSTs at "
                        f"{resets[0]}: it was not decided after the reset verdict")
        self.counts = {RULE_DROPS: 1, RESET_FLOW_DROPS: 2}


@pyuvm.test()
class SynAckBeforeSynTest(ReopenTest):
    """The client's SYN carries 1,400 bytes and the server's SYN-ACK none, so the SYN-ACK is
    decided first, then a reset match of the server at its N. The SYN, decided last, is
    dropped with RESET_FLOW, and the RSTs carry the server's end after its SYN and the
    reset segment's ACK field (the client's end is not valid yet). Once on a new flow and
    once on a tuple closed by FINs."""

    async def body(self):
        for index, reopened in enumerate((False, True)):
            connection = Connection(f"10.83.{index}.1", f"10.83.{index}.2", 43300 + index, 80,
                                    rng=random.Random(83 + index))
            if reopened:
                await self.reopen(connection, (0x3000_0000, 0x9000_0000))
            opening = syn(connection, digits(LONG))
            answer = synack(connection)
            server_end, client_end = connection.seq[1], connection.seq[0]
            reset = data(connection, 1, RESET_PAYLOAD)
            await self.send_late(connection, 0, [opening, answer, reset])
            self.expect(opening, "drop", RSN_RESET_FLOW)
            self.expect(answer, "forward")
            self.expect(reset, "drop", RSN_RULE)
            self.expect_pair(connection, 1, reset, server_end, client_end)
            await self.settle()

            opened, answered = self.left(opening), self.left(answer)
            resets = self.rsts_left(connection)
            if answered is not None and resets and resets[0] < answered:
                self.report(f"SYN-ACK left at cycle {answered}, RSTs at {resets}: the "
                            "SYN-ACK was not decided ahead of the reset verdict")
            if opened is not None and resets and opened < resets[0]:
                self.report(f"SYN left at cycle {opened}, ahead of the RSTs at "
                            f"{resets[0]}: it was not decided after the reset verdict")
        self.counts = {RULE_DROPS: 2, RESET_FLOW_DROPS: 2}


@pyuvm.test()
class ReopenAfterResetTest(ReopenTest):
    """A connection ends with a reset match of the client, and a new SYN with 1,400 bytes
    follows on the same tuple. The server's first segment, decided before the SYN, is
    forwarded because the new connection's first verdict clears the old reset bit: on one
    flow a SYN-ACK followed by data, on another an honoured RST. The SYN and the later
    segments are forwarded too."""

    async def body(self):
        for index, first in enumerate(("answer", "rst")):
            connection = Connection(f"10.84.{index}.1", f"10.84.{index}.2", 43400 + index, 80,
                                    rng=random.Random(84 + index))
            await self.end_with_reset(connection)
            connection.seq = [0x4000_0000 + index, 0xA000_0000 + index]
            opening = syn(connection, digits(LONG))
            if first == "answer":
                reply = synack(connection)
                traffic = [opening, reply, data(connection, 1, digits(25, 1)),
                           (connection.ack(0), connection.port_of(0)),
                           data(connection, 0, digits(15, 2)),
                           (connection.ack(1), connection.port_of(1))]
            else:
                reply = (connection.build(1, "RA", seq=connection.seq[1]), connection.port_of(1))
                traffic = [opening, reply]
            await self.send(traffic)
            for entry in traffic:
                self.expect(entry, "forward")
            await self.settle()

            opened, answered = self.left(opening), self.left(reply)
            if opened is not None and answered is not None and opened < answered:
                self.report(f"SYN left at cycle {opened}, the server's first segment at "
                            f"{answered}: the server's segment was not decided first")
        self.counts = {RULE_DROPS: 2, RESET_FLOW_DROPS: 0, CLOSED_DROPS: 2}

    async def end_with_reset(self, connection):
        old = connection.handshake() + [data(connection, 0, digits(30)),
                                        data(connection, 1, digits(20, 3)),
                                        (connection.ack(0), connection.port_of(0))]
        await self.send(old)
        client_end, server_end = connection.seq
        reset = data(connection, 0, RESET_PAYLOAD)
        await self.send([reset])
        self.expect(reset, "drop", RSN_RULE)
        self.expect_pair(connection, 0, reset, client_end, server_end)
        await self.settle()

        late = data(connection, 1, digits(10))
        await self.send([late])
        self.expect(late, "drop", RSN_CLOSED)
        await self.settle()


@pyuvm.test()
class LateSynAckEvictTest(ReopenTest):
    """On a tuple closed by FINs, the client's SYN is decided first, and a SYN-ACK with 1,400
    bytes after the client's ACK and 40 bytes. Four new flows of its cache set then evict
    the flow: the written-back record carries end code 0 for both directions. After the
    refill a reset match of the server, whose ACK field lags the client's N, sends RSTs
    with the client's N and the server's N."""

    bucket_log2 = SET_BITS + 1

    async def body(self):
        model = self.bench.model
        rng = random.Random(85)
        victim = aimed(model, 1, lambda bucket, buckets: bucket < CACHE_SETS, rng, net=88)[0]
        bucket = bucket_of(model, victim)
        fillers = aimed(model, FILLERS, one_bucket(bucket + CACHE_SETS), rng, net=89)
        await self.reopen(victim, (0x5000_0000, 0xB000_0000))
        await self.open_client(victim)

        lagging = victim.seq[0]
        answer = synack(victim, digits(LONG))
        client = data(victim, 0, digits(40, 5))
        traffic = [answer, (victim.ack(0), victim.port_of(0)), client]
        await self.send(traffic)
        for entry in traffic:
            self.expect(entry, "forward")
        await self.settle()
        answered, sent = self.left(answer), self.left(client)
        if answered is not None and sent is not None and answered < sent:
            self.report(f"SYN-ACK left at cycle {answered}, the client's data at {sent}: the "
                        "SYN-ACK was not decided last")

        await self.evict(victim, bucket, fillers)
        self.check_codes(bucket)

        client_end, server_end = victim.seq
        reset = data(victim, 1, RESET_PAYLOAD, ack=lagging)
        await self.send([reset])
        self.expect(reset, "drop", RSN_RULE)
        self.expect_pair(victim, 1, reset, server_end, client_end)
        await self.settle()
        self.counts = {RULE_DROPS: 1, RESET_FLOW_DROPS: 0}

    async def evict(self, victim, bucket, fillers):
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

    def check_codes(self, bucket):
        """End codes of the written-back record; the flow is alone in its bucket."""
        dram = self.bench.dram
        blob = dram.read(BUCKET_BASE + 128 * bucket, 128)
        ways = [way for way in range(4)
                if layout.unpack_tag(blob[32 * way:32 * way + 32])["state"] != layout.FS_FREE]
        if len(ways) != 1:
            self.report(f"bucket {bucket} holds {len(ways)} ways in DRAM, expected 1")
            return
        flow_id = 4 * bucket + ways[0]
        record = int.from_bytes(dram.read(RECORD_BASE + 128 * flow_id, 128), "little")
        codes = [(record >> (END_CODE_LSB + 2 * direction)) & 3 for direction in (0, 1)]
        if codes != [CODE_AT_N, CODE_AT_N]:
            self.report(f"flow {flow_id}: end codes {codes} in its record, expected "
                        f"{[CODE_AT_N, CODE_AT_N]}")


@pyuvm.test()
class SynRstReopenTest(ReopenTest):
    """A connection ends with a reset match of the client. The client then sends a SYN with
    RST and without ACK on the closed tuple, which is dropped as RST_INEXACT and leaves an
    open notice with no job behind it, and then a plain SYN. The new connection's SYN,
    SYN-ACK and ACK are forwarded, so the old reset bit was cleared by its first verdict,
    and a reset match of the client sends RSTs with both new ends."""

    async def body(self):
        connection = Connection("10.86.0.1", "10.86.0.2", 43600, 80, rng=random.Random(86))
        opening = connection.handshake()
        await self.send(opening)
        await self.settle()
        for entry in opening:
            self.expect(entry, "forward")
        client_end, server_end = connection.seq
        first = data(connection, 0, RESET_PAYLOAD)
        await self.send([first])
        self.expect(first, "drop", RSN_RULE)
        self.expect_pair(connection, 0, first, client_end, server_end)
        await self.settle()

        connection.seq = [0x3000_0000, 0x9000_0000]
        refused = (connection.build(0, "SR"), connection.port_of(0))
        await self.send([refused])
        self.expect(refused, "drop", RSN_RST_INEXACT)
        await self.settle()

        await self.open_client(connection)
        answer = synack(connection)
        acknowledge = (connection.ack(0), connection.port_of(0))
        await self.send([answer, acknowledge])
        self.expect(answer, "forward")
        self.expect(acknowledge, "forward")
        await self.settle()

        client_end, server_end = connection.seq
        reset = data(connection, 0, RESET_PAYLOAD)
        await self.send([reset])
        self.expect(reset, "drop", RSN_RULE)
        self.expect_pair(connection, 0, reset, client_end, server_end)
        await self.settle()
        self.counts = {RULE_DROPS: 2, RESET_FLOW_DROPS: 0,
                       ndp.CNT_DROP_BASE + RSN_RST_INEXACT: 1}
