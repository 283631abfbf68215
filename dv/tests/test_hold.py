import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from model import frames
from model.frames import RSN_CLOSED, RSN_OOO_TABLE, RSN_OVERLAP
from tb import regs
from tb.env import NdpTest, TestFailure
from tb.traffic import Connection

CNT_HELD = 57


def segments(connection, end, chunks):
    """Data segments of one end, built in sequence order without sending them."""
    return [(connection.data(end, chunk), connection.port_of(end)) for chunk in chunks]


class HoldTest(NdpTest):
    async def held_counter(self):
        await self.bench.write(regs.CMD, regs.CMD_SNAPSHOT)
        low = await self.bench.read(regs.COUNTER + 8 * CNT_HELD)
        high = await self.bench.read(regs.COUNTER + 8 * CNT_HELD + 4)
        return high << 32 | low

    async def settle(self, limit=100000):
        # Segments that follow a gap filler may be classed before or after the
        # segments it releases, so the tests wait until every expected frame
        # has left.
        for _ in range(limit // 100):
            if self.env.scoreboard.outstanding() == 0:
                break
            await ClockCycles(cocotb.top.clk, 100)
        await ClockCycles(cocotb.top.clk, 200)

    def first_outcomes(self):
        outcome = {}
        for item in self.env.scoreboard.outcomes:
            outcome.setdefault(item.frame, item.outcome)
        return outcome

    async def check(self):
        await super().check()
        held = await self.held_counter()
        expected = self.bench.model.counters[CNT_HELD]
        if held != expected:
            raise TestFailure(f"held counter {held}, model {expected}")


@pyuvm.test()
class RstAfterHeldGapTest(HoldTest):
    """D1 late, D2 held and an RST at the end of D2: the RST is judged once D1 fills the gap."""

    async def body(self):
        for index, delay in enumerate((0, 3000)):
            connection = Connection("10.6.0.1", "10.6.0.2", 42000 + index, 80)
            await self.send(connection.handshake())
            first, second = segments(connection, 0, [b"first part ", b"second part"])
            reset = (connection.rst(0), connection.port_of(0))
            after = (connection.ack(0), connection.port_of(0))
            await self.send([second, reset])
            await ClockCycles(cocotb.top.clk, delay)
            await self.send([first])
            await self.settle()
            await self.send([after])
            outcome = self.first_outcomes()
            if outcome[reset[0]].action != "forward":
                raise TestFailure(f"delay {delay}: the held RST was not honoured by the model")
            if outcome[after[0]].reason != RSN_CLOSED:
                raise TestFailure(f"delay {delay}: the flow did not close at the RST")


@pyuvm.test()
class FullTableTest(HoldTest):
    """Eight held segments fill a direction; a ninth and an overlapping one are dropped."""

    async def body(self):
        connection = Connection("10.6.1.1", "10.6.1.2", 42100, 80)
        await self.send(connection.handshake())
        chunks = [bytes([0x61 + index]) * (40 + index) for index in range(10)]
        sent = segments(connection, 0, chunks)
        gap, held, ninth = sent[0], sent[1:9], sent[9]
        overlapping = (connection.build(0, "PA", payload=b"z" * 30,
                                        seq=frames.decode(held[2][0]).segment.seq + 5),
                       connection.port_of(0))
        await self.send(held[::-1] + [ninth, overlapping])
        await self.send([gap])
        await self.settle()
        # the ninth is sent again once in order, so nothing stays held
        await self.send([(connection.ack(0), connection.port_of(0)), ninth] + connection.close())
        outcome = self.first_outcomes()
        if outcome[ninth[0]].reason != RSN_OOO_TABLE:
            raise TestFailure("the model did not drop the ninth held segment")
        if outcome[overlapping[0]].reason != RSN_OVERLAP:
            raise TestFailure("the model did not drop the overlapping segment")
        if any(outcome[frame].action != "forward" for frame, _ in held):
            raise TestFailure("the model did not forward the held segments")


@pyuvm.test()
class CloseFreesHeldTest(HoldTest):
    """A server RST closes the flow and frees the client's held segments; the tuple reconnects."""

    async def body(self):
        connection = Connection("10.6.2.1", "10.6.2.2", 42200, 80)
        await self.send(connection.handshake())
        sent = segments(connection, 0, [b"lost one", b"held one", b"held two"])
        await self.send(sent[1:])
        await self.send([(connection.rst(1), connection.port_of(1))])
        await ClockCycles(cocotb.top.clk, 2000)
        again = Connection("10.6.2.1", "10.6.2.2", 42200, 80, isn=(0x1000, 0x2000))
        await self.send(again.handshake() + segments(again, 0, [b"new connection data"]))
        outcome = self.first_outcomes()
        if any(outcome[frame].reason != RSN_CLOSED for frame, _ in sent[1:]):
            raise TestFailure("the model did not free the held segments as closed")


@pyuvm.test()
class ThreeWaysTest(HoldTest):
    """Held segments of three flows pin three ways of a set; a fourth flow's is dropped (P2)."""

    async def body(self):
        model = self.bench.model
        connections = []
        bucket = None
        for client_port in range(43000, 48000):
            connection = Connection("10.6.3.1", "10.6.3.2", client_port, 80)
            key = frames.decode(connection.build(0, "S")).segment.key
            if bucket is None:
                bucket = model.bucket_of(key)
            if model.bucket_of(key) == bucket:
                connections.append(connection)
            if len(connections) == 4:
                break
        for connection in connections:
            await self.send(connection.handshake())
        pairs = [segments(connection, 0, [b"gap filler", b"held data"]) for connection in connections]
        await self.send([late for _, late in pairs])
        await self.settle()
        await self.send([first for first, _ in pairs])
        await self.settle()
        await self.send([pairs[3][1]])
        for connection in connections:
            await self.send(connection.close())
        outcome = self.first_outcomes()
        if outcome[pairs[3][1][0]].reason != RSN_OOO_TABLE:
            raise TestFailure("the model did not drop the segment that would pin a fourth way")


@pyuvm.test()
class PoolCapTest(HoldTest):
    """Held segments of five cells each until the pool cap: the next one is dropped."""

    async def body(self):
        model = self.bench.model
        per_segment = 5
        count = model.config.ooo_pool_cells // per_segment + 1
        connections = [Connection("10.6.4.1", "10.6.4.2", 44000 + index, 80)
                       for index in range((count + 7) // 8)]
        plans = []
        for index, connection in enumerate(connections):
            await self.send(connection.handshake())
            held = min(8, count - 8 * index)
            chunks = [bytes([0x41 + index % 26]) * 1200 for _ in range(held + 1)]
            plans.append(segments(connection, 0, chunks))
        for plan in plans:
            await self.send(plan[1:])
        last = plans[-1][-1]
        outcome = self.first_outcomes()
        if outcome[last[0]].reason != frames.RSN_OOO_POOL:
            raise TestFailure("the model did not drop the segment past the pool cap")
        await self.send([plan[0] for plan in plans])
        await self.settle()
        await self.send([last])
        for connection in connections:
            await self.send(connection.close())
