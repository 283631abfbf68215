import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from model import frames, ndp, rst
from model.frames import RSN_BLOCKED, RSN_CLOSED, RSN_NONE, RSN_RULE
from model.ndp import MASK32
from tb import regs
from tb.env import CELLS, NdpTest, TestFailure
from tb.traffic import Connection

RULE_ALERT = 1          # attack
RULE_DROP = 3           # evil[0-9]+x
RULE_BLOCK = 4          # BLOCKME
RULE_RESET = 5          # KILL\x00
RULE_RST_DROP = 3       # DROPTHIS, of rules_rst.txt
RULE_RST_BLOCK = 4      # BLOCKNOW
CLOSED_DROPS = ndp.CNT_DROP_BASE + RSN_CLOSED
RULE_DROPS = ndp.CNT_DROP_BASE + RSN_RULE
BLOCKED_DROPS = ndp.CNT_DROP_BASE + RSN_BLOCKED


def reset_frame(connection, end, payload=b"", seq=None):
    """An RST with ACK at the end's next sequence (or at seq), the connection's numbers kept."""
    seq = connection.seq[end] if seq is None else seq & MASK32
    return connection.build(end, "RA", payload=payload, seq=seq), connection.port_of(end)


def data_at(connection, end, payload, seq):
    return connection.build(end, "PA", payload=payload, seq=seq & MASK32), connection.port_of(end)


class RstDataTest(NdpTest):
    """Checks chosen frames, alerts and RSTs against values taken from the specification.

    The scoreboard compares every frame and alert with the model. The lists
    here give what the specification says of the RSTs under test, so the
    model's own prediction is checked too.
    """

    rules_file = "rules_basic.txt"

    def build_phase(self):
        super().build_phase()
        self.chosen = []            # (entry, action, reason)
        self.alerts = []            # (rule, offset, seq) of match alerts
        self.pairs = []             # (offender connection, offender end, Sr, Ss)
        self.counts = {}            # counter index -> value

    def expect_alert(self, rule, payload, ending, seq):
        """A match of rule completed by the last byte of ending, the first copy in payload."""
        offset = payload.index(ending) + len(ending) - 1
        self.alerts.append((rule, offset, seq & MASK32))

    def expect_reset(self, connection, end, offending, reverse):
        """The two RSTs of a reset verdict: their sequence and acknowledgment numbers."""
        outcome = self.env.scoreboard.outcomes[-1].outcome
        got = [(expected.seq, expected.ack) for expected in outcome.rsts]
        wanted = [(offending & MASK32, reverse & MASK32), (reverse & MASK32, offending & MASK32)]
        if got != wanted:
            raise TestFailure(f"model requests RSTs {got}, expected {wanted}")
        self.pairs.append((connection, end, offending & MASK32, reverse & MASK32))

    async def settle(self):
        await self.drain()
        await self.wait_cells()

    async def check(self):
        await super().check()
        scoreboard = self.env.scoreboard
        problems = scoreboard.chosen_problems(self.chosen)

        # match alerts
        observed = sorted((alert.rule, alert.offset, alert.seq) for alert in scoreboard.observed_alerts
                          if alert.kind == ndp.ALERT_MATCH)
        if observed != sorted(self.alerts):
            problems.append(f"match alerts (rule, offset, seq) {observed}, expected "
                            f"{sorted(self.alerts)}")

        # generated RSTs
        problems += self.pair_problems(self.pairs, self.counts)
        if problems:
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")


def opened(connection, words=b"opening words "):
    """Handshake and one acknowledged data segment of the client."""
    return connection.handshake() + [(connection.data(0, words), 0), (connection.ack(1), 1)]


# SIGNATURE WHOLLY IN THE RST

@pyuvm.test()
class RstDataAlertTest(RstDataTest):
    """An honoured RST whose data holds an alert signature is forwarded with the alert, and
    the flow is closed: later data takes CLOSED, and a SYN starts a new connection."""

    async def body(self):
        connection = Connection("10.70.0.1", "10.70.0.2", 47000, 80)
        await self.send(opened(connection))
        await self.settle()

        payload = b"an attack on the reset"
        reset = reset_frame(connection, 0, payload)
        self.expect_alert(RULE_ALERT, payload, b"attack", connection.seq[0])
        await self.send([reset])
        self.expect(reset, "forward")
        await self.settle()

        later = [(connection.data(1, b"server after reset"), 1), (connection.data(0, b"late"), 0)]
        await self.send(later)
        for entry in later:
            self.expect(entry, "drop", RSN_CLOSED)
        await self.settle()

        connection.seq = [random.Random(3).getrandbits(32), random.Random(4).getrandbits(32)]
        fresh = connection.handshake() + [(connection.data(0, b"clean after reconnect"), 0),
                                          (connection.ack(1), 1)]
        await self.send(fresh)
        for entry in fresh:
            self.expect(entry, "forward")
        self.counts = {CLOSED_DROPS: 2, RULE_DROPS: 0}


@pyuvm.test()
class RstDataDropTest(RstDataTest):
    """An honoured RST whose data holds a drop signature is dropped with RULE, and two RSTs
    leave with the ends of the last forwarded segments, as the flow closes all the same."""

    async def body(self):
        connection = Connection("10.70.1.1", "10.70.1.2", 47001, 80)
        await self.send(opened(connection))
        await self.settle()

        payload = b"from the server evil42x"
        reset = reset_frame(connection, 1, payload)
        self.expect_alert(RULE_DROP, payload, b"evil42x", connection.seq[1])
        await self.send([reset])
        self.expect(reset, "drop", RSN_RULE)
        self.expect_reset(connection, 1, connection.seq[1], connection.seq[0])
        await self.settle()

        later = [(connection.data(0, b"client after reset"), 0), (connection.ack(1), 1)]
        await self.send(later)
        for entry in later:
            self.expect(entry, "drop", RSN_CLOSED)
        self.counts = {CLOSED_DROPS: 2, RULE_DROPS: 1}


@pyuvm.test()
class RstDataResetTest(RstDataTest):
    """An honoured RST whose data holds a reset signature is dropped with RULE, and two RSTs
    leave with the ends of the last forwarded segments. The tuple reconnects afterwards."""

    async def body(self):
        connection = Connection("10.70.2.1", "10.70.2.2", 47002, 80)
        await self.send(opened(connection) + [(connection.data(1, b"server words"), 1),
                                              (connection.ack(0), 0)])
        await self.settle()

        client_end, server_end = connection.seq
        payload = b"xxKILL\x00yy"
        reset = reset_frame(connection, 0, payload)
        self.expect_alert(RULE_RESET, payload, b"KILL\x00", client_end)
        await self.send([reset])
        self.expect(reset, "drop", RSN_RULE)
        self.expect_reset(connection, 0, client_end, server_end)
        await self.settle()

        later = [(connection.data(1, b"server after reset"), 1)]
        await self.send(later)
        self.expect(later[0], "drop", RSN_CLOSED)
        await self.settle()

        connection.seq = [random.Random(5).getrandbits(32), random.Random(6).getrandbits(32)]
        fresh = connection.handshake() + [(connection.data(0, b"clean after reconnect"), 0),
                                          (connection.ack(1), 1)]
        await self.send(fresh)
        for entry in fresh:
            self.expect(entry, "forward")
        self.counts = {CLOSED_DROPS: 1, RULE_DROPS: 1}


# RST DROPPED BY ITS VERDICT

@pyuvm.test()
class RstDataRefusedTest(RstDataTest):
    """An honoured RST that its verdict drops tells both ends: a drop match and a block match
    in its data, and the data of a blocked direction's RST, each send the two RSTs of a reset
    verdict, and the other end's later segments take CLOSED."""

    rules_file = "rules_rst.txt"

    async def body(self):
        cases = (("10.70.10.1", "10.70.10.2", 47010, 0, b"the client says DROPTHIS", False),
                 ("10.70.11.1", "10.70.11.2", 47011, 1, b"BLOCKNOW from the server", False),
                 ("10.70.12.1", "10.70.12.2", 47012, 0, b"words on the reset", True))
        for client, server, port, end, payload, blocked in cases:
            connection = Connection(client, server, port, 80)
            await self.send(opened(connection) + [(connection.data(1, b"server words"), 1),
                                                  (connection.ack(0), 0)])
            await self.settle()

            # a blocked direction's end stays at its block segment, which never left
            offending = connection.seq[end]
            if blocked:
                block_payload = b"a BLOCKNOW b"
                block = data_at(connection, end, block_payload, offending)
                connection.seq[end] = (offending + len(block_payload)) & MASK32
                self.expect_alert(RULE_RST_BLOCK, block_payload, b"BLOCKNOW", offending)
                await self.send([block])
                self.expect(block, "drop", RSN_RULE)
                await self.settle()
            reverse = connection.seq[1 - end]

            reset = reset_frame(connection, end, payload)
            await self.send([reset])
            if blocked:
                self.expect(reset, "drop", RSN_BLOCKED)
            else:
                rule, signature = ((RULE_RST_DROP, b"DROPTHIS") if b"DROPTHIS" in payload
                                   else (RULE_RST_BLOCK, b"BLOCKNOW"))
                self.expect_alert(rule, payload, signature, connection.seq[end])
                self.expect(reset, "drop", RSN_RULE)
            self.expect_reset(connection, end, offending, reverse)
            await self.settle()

            other = 1 - end
            later = [(connection.data(other, b"the other end goes on"), connection.port_of(other)),
                     (connection.ack(other), connection.port_of(other))]
            await self.send(later)
            for entry in later:
                self.expect(entry, "drop", RSN_CLOSED)
            await self.settle()
        self.counts = {CLOSED_DROPS: 6, RULE_DROPS: 3, BLOCKED_DROPS: 1}


@pyuvm.test()
class RstDataPastWindowTest(RstDataTest):
    """The data of an honoured RST is not checked against the window: an RST whose data runs
    past W with a signature beyond W is forwarded with the alert, and the flow closes."""

    async def body(self):
        connection = Connection("10.70.9.1", "10.70.9.2", 47009, 80, wscale=(None, None), window=64)
        await self.send(opened(connection, b"short"))
        await self.settle()

        payload = bytes(200) + b"an attack past the window"
        reset = reset_frame(connection, 0, payload)
        self.expect_alert(RULE_ALERT, payload, b"attack", connection.seq[0])
        await self.send([reset])
        self.expect(reset, "forward")
        await self.settle()

        later = [(connection.data(1, b"server after reset"), 1)]
        await self.send(later)
        self.expect(later[0], "drop", RSN_CLOSED)
        self.counts = {CLOSED_DROPS: 1, RULE_DROPS: 0}


# SIGNATURE FROM THE SEGMENT BEFORE INTO THE RST

@pyuvm.test()
class RstDataSpanTest(RstDataTest):
    """A signature that starts in the last in-order segment and ends in the RST's data is
    found: once for an alert rule (the RST is forwarded) and once for a reset rule (the RST
    is dropped and two RSTs leave)."""

    async def body(self):
        alerting = Connection("10.70.3.1", "10.70.3.2", 47003, 80)
        await self.send(opened(alerting))
        before = alerting.data(0, b"the start of an att")
        await self.send([(before, 0)])
        await self.settle()
        payload = b"ack and then the end"
        reset = reset_frame(alerting, 0, payload)
        self.expect_alert(RULE_ALERT, payload, b"ack", alerting.seq[0])
        await self.send([reset])
        self.expect((before, 0), "forward")
        self.expect(reset, "forward")
        await self.settle()

        resetting = Connection("10.70.4.1", "10.70.4.2", 47004, 80)
        await self.send(opened(resetting))
        before = resetting.data(1, b"the server says KI", ack=resetting.seq[0])
        await self.send([(before, 1), (resetting.ack(0), 0)])
        await self.settle()
        client_end, server_end = resetting.seq
        payload = b"LL\x00 and more"
        reset = reset_frame(resetting, 1, payload)
        self.expect_alert(RULE_RESET, payload, b"LL\x00", server_end)
        await self.send([reset])
        self.expect((before, 1), "forward")
        self.expect(reset, "drop", RSN_RULE)
        self.expect_reset(resetting, 1, server_end, client_end)
        self.counts = {CLOSED_DROPS: 0, RULE_DROPS: 1}


# ZERO-LENGTH RST

@pyuvm.test()
class RstEmptyTest(RstDataTest):
    """An honoured RST without data is forwarded unscanned and raises no alert, also halfway
    through a signature and on a blocked direction. The new connection that follows starts
    its scan afresh, so the rest of the signature does not match. On the blocked direction
    the receiver still expects the dropped segment, so two RSTs follow the forwarded one."""

    async def body(self):
        halfway = Connection("10.70.5.1", "10.70.5.2", 47005, 80)
        await self.send(opened(halfway) + [(halfway.data(0, b"half an att"), 0)])
        await self.settle()
        reset = reset_frame(halfway, 0)
        await self.send([reset])
        self.expect(reset, "forward")
        await self.settle()
        halfway.seq = [random.Random(7).getrandbits(32), random.Random(8).getrandbits(32)]
        fresh = halfway.handshake() + [(halfway.data(0, b"ack, nothing to see"), 0),
                                       (halfway.ack(1), 1)]
        await self.send(fresh)
        for entry in fresh:
            self.expect(entry, "forward")
        await self.settle()

        blocked = Connection("10.70.6.1", "10.70.6.2", 47006, 80)
        await self.send(opened(blocked))
        client_end, server_end = blocked.seq
        payload = b"a BLOCKME here"
        self.expect_alert(RULE_BLOCK, payload, b"BLOCKME", blocked.seq[0])
        block = blocked.data(0, payload)
        await self.send([(block, 0)])
        self.expect((block, 0), "drop", RSN_RULE)
        await self.settle()
        reset = reset_frame(blocked, 0)
        await self.send([reset])
        self.expect(reset, "forward")
        self.expect_reset(blocked, 0, client_end, server_end)
        await self.settle()
        later = [(blocked.data(1, b"server after reset"), 1)]
        await self.send(later)
        self.expect(later[0], "drop", RSN_CLOSED)
        self.counts = {CLOSED_DROPS: 1, RULE_DROPS: 1}


# RST RELEASED FROM THE OUT-OF-ORDER TABLE

@pyuvm.test()
class RstDataReleasedTest(RstDataTest):
    """An RST with data held behind a gap is honoured when the gap fills, and its data is
    scanned from the state the gap filler left: an alert signature across the two (the RST
    is forwarded), then a reset signature across the two (the RST is dropped and two RSTs
    leave). A segment held behind the RST is freed with CLOSED."""

    async def body(self):
        model = self.bench.model
        cases = (("10.70.7.1", "10.70.7.2", 47007, b"gap filler of an att", b"ack in the reset",
                  RULE_ALERT, b"ack"),
                 ("10.70.8.1", "10.70.8.2", 47008, b"gap filler, then KI", b"LL\x00 in the reset",
                  RULE_RESET, b"LL\x00"))
        for client, server, port, filler_words, reset_words, rule, ending in cases:
            connection = Connection(client, server, port, 80)
            await self.send(opened(connection) + [(connection.data(1, b"server words"), 1),
                                                  (connection.ack(0), 0)])
            await self.settle()

            # the RST and a segment behind it arrive ahead of the gap filler
            start, server_end = connection.seq
            reset_seq = start + len(filler_words)
            reset = reset_frame(connection, 0, reset_words, seq=reset_seq)
            behind = data_at(connection, 0, b"behind the reset", reset_seq + len(reset_words))
            await self.send([reset, behind])
            for entry in (reset, behind):
                if self.outcome_of(entry[0]).action != "held":
                    raise TestFailure("model does not hold a segment past the gap")
            await ClockCycles(cocotb.top.clk, 400)
            held = CELLS - (await self.bench.read(regs.FREE_CELLS) & 0xFFF)
            if held != model.held_cells():
                raise TestFailure(f"{held} cells held before the gap fills, expected "
                                  f"{model.held_cells()}")

            # The driver registers only the reset requests of the frame it sends, so those of
            # the released RST are registered here, ahead of its verdict.
            filler = connection.data(0, filler_words)
            await self.send([(filler, 0)])
            self.bench.rsts.expect(self.outcome_of(reset[0]))
            self.expect((filler, 0), "forward")
            self.expect(behind, "drop", RSN_CLOSED)
            self.expect_alert(rule, reset_words, ending, reset_seq)
            if rule == RULE_ALERT:
                self.expect(reset, "forward")
            else:
                self.expect(reset, "drop", RSN_RULE)
                outcome = self.outcome_of(reset[0])
                got = [(expected.seq, expected.ack) for expected in outcome.rsts]
                wanted = [(reset_seq & MASK32, server_end), (server_end, reset_seq & MASK32)]
                if got != wanted:
                    raise TestFailure(f"model requests RSTs {got}, expected {wanted}")
                self.pairs.append((connection, 0, reset_seq & MASK32, server_end))
            await self.settle()

            later = [(connection.data(1, b"server after reset"), 1)]
            await self.send(later)
            self.expect(later[0], "drop", RSN_CLOSED)
            await self.settle()
        self.counts = {CLOSED_DROPS: 4, RULE_DROPS: 1, ndp.CNT_HELD: 4}
