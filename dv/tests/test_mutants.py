import itertools

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import uvm_subscriber

from model import frames, ndp
from tb import regs
from tb.dram import set_pauses
from tb.env import SMALL, NdpTest, TestFailure
from tb.traffic import Connection

# bits of an alert's first beat below the timestamp that carry a field
MATCH_FIELDS = 0x0000_FFFF_FFFF_3FFF
RESTART_FIELDS = 0xFFFF_FFFF_00FF_01EF


@pyuvm.test()
class SynAckAckCheckTest(NdpTest):
    """A SYN-ACK acknowledging past the client SYN is OUT_WINDOW; the right one opens the flow."""

    async def body(self):
        connection = Connection("10.40.0.1", "10.40.0.2", 43000, 80)
        syn = (connection.syn(), 0)
        wrong = (connection.build(1, "SA", ack=(connection.seq[0] + 5) & 0xFFFFFFFF,
                                  options=[("MSS", 1460), ("WScale", 7)]), 1)
        traffic = [syn, wrong, (connection.synack(), 1), (connection.ack(0), 0),
                   (connection.data(0, b"GET /ad after the handshake"), 0),
                   (connection.ack(1), 1)]
        await self.send(traffic)

        outcome = next(item.outcome for item in self.env.scoreboard.outcomes
                       if item.frame == wrong[0])
        if outcome.action != "drop" or outcome.reason != frames.RSN_OUT_WINDOW:
            raise TestFailure(f"model gives {outcome.action} {outcome.reason} for the wrong SYN-ACK")


class AlertRecorder(uvm_subscriber):
    """Raw alert beats with the cycle each alert was taken."""

    def __init__(self, name, parent, bench, store):
        super().__init__(name, parent)
        self.bench = bench
        self.store = store

    def write(self, data):
        self.store.append((self.bench.cycle, data))


@pyuvm.test()
class AlertTimestampTest(NdpTest):
    """Alert timestamps count cycles since reset and unused alert bits are zero."""

    def build_phase(self):
        super().build_phase()
        self.raw = []
        self.recorder = AlertRecorder("recorder", self, self.bench, self.raw)

    def connect_phase(self):
        super().connect_phase()
        self.env.alert_monitor.ap.connect(self.recorder.analysis_export)

    async def body(self):
        # the bench holds reset for ten cycles from the first edge
        self.released = 11
        self.begin = self.bench.cycle
        for index in range(4):
            connection = Connection(f"10.41.0.{index + 1}", "10.41.1.1", 43100 + index, 80)
            await self.send(connection.handshake() + [(connection.data(0, b"xx attack yy"), 0)])
            await ClockCycles(cocotb.top.clk, 500)

    async def check(self):
        await super().check()

        # the alerts are far apart, so none may be lost
        lost = self.results["counters"][ndp.CNT_ALERT_LOST]
        expected = self.bench.model.counters[ndp.CNT_ALERT]
        if lost or len(self.raw) != expected:
            raise TestFailure(f"{len(self.raw)} alerts taken, {lost} lost, "
                              f"model expects {expected}")
        previous = 0
        for taken, data in self.raw:
            first = int.from_bytes(data[:16], "little")
            stamp = first >> 64
            kind = first & 0xF
            used = MATCH_FIELDS if kind == 1 else RESTART_FIELDS
            unused = first & ((1 << 64) - 1) & ~used
            if unused:
                raise TestFailure(f"alert type {kind} has unused bits set: {unused:#x}")
            if not self.begin - self.released <= stamp <= taken - self.released + 2:
                raise TestFailure(f"alert taken at cycle {taken - self.released} after reset has "
                                  f"timestamp {stamp}, traffic began at "
                                  f"{self.begin - self.released}")
            if stamp < previous:
                raise TestFailure(f"alert timestamp {stamp} after {previous}")
            previous = stamp
        self.logger.info(f"{len(self.raw)} alert timestamps checked")


@pyuvm.test()
class RegisterWriteTest(NdpTest):
    """Register writes complete and read back, with AW and W offered together or apart."""

    watchdog_cycles = 20000

    async def bring_up(self):
        bench = self.bench
        values = {regs.QUANTUM: 0x0C00, regs.TTL_FLOOR: 3, regs.CLASS_HOST: 0x5A5A, regs.POLICY: 2}
        for address, value in values.items():
            await bench.write(address, value)
            observed = await bench.read(address)
            if observed != value:
                raise TestFailure(f"register {address:#05x} reads {observed:#x}, wrote {value:#x}")

        # write data a few cycles ahead of its address
        bench.ctl.write_if.aw_channel.set_pause_generator(
            itertools.chain(itertools.repeat(True, 4), itertools.repeat(False)))
        await bench.write(regs.QUANTUM, 0x0800)
        bench.ctl.write_if.aw_channel.set_pause_generator(None)
        bench.ctl.write_if.aw_channel.pause = False
        if await bench.read(regs.QUANTUM) != 0x0800:
            raise TestFailure("QUANTUM write with its data ahead of its address")
        await super().bring_up()


@pyuvm.test()
class BufferFullTest(NdpTest):
    """Egress held until the packet buffer fills and ingress stalls at every kind of beat."""

    rx_valid = dram_ready = 1.0
    watchdog_cycles = 300000

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        connections = [Connection(f"10.42.0.{index + 1}", "10.42.1.1", 43200 + index, 80)
                       for index in range(16 if SMALL else 32)]
        for connection in connections:
            await self.send(connection.handshake())
        await self.drain()

        # three-cell frames, more of them than the buffer holds, at most 72 cells a flow
        frames_out = []
        for round_index in range(12 if SMALL else 24):
            for connection in connections:
                payload = bytes([0x30 + round_index % 10]) * 700
                frames_out.append((connection.data(0, payload), connection.port_of(0)))
        set_pauses(bench.tx, itertools.repeat(True))
        sender = cocotb.start_soon(self.send(frames_out))

        stalled = 0
        while stalled < 500:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_rx_tvalid.value) and not int(dut.s_axis_rx_tready.value):
                stalled += 1
            if bench.cycle > self.watchdog_cycles // 2:
                raise TestFailure("the packet buffer never filled")
        free = await bench.read(regs.FREE_CELLS) & 0xFFF
        self.logger.info(f"ingress stalled with {free} free cells")
        set_pauses(bench.tx, None)
        await sender


@pyuvm.test()
class LastBeatWaitTest(NdpTest):
    """Last beats that wait for a cell right after the previous frame has ended."""

    rx_valid = dram_ready = 1.0
    watchdog_cycles = 400000

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        connections = [Connection(f"10.43.0.{index + 1}", "10.43.1.1", 44100 + index, 80)
                       for index in range(8 if SMALL else 24)]
        for connection in connections:
            await self.send(connection.handshake())
        await self.drain()

        # one-beat frames of differing lengths, with a five-beat frame every fourth round
        frames_out = []
        for round_index in range(64):
            for index, connection in enumerate(connections):
                length = 1 + (round_index + index) % 10
                if round_index % 4 == 3:
                    length = 260 + (round_index + index) % 60
                payload = bytes(0x30 + (round_index + index + k) % 10 for k in range(length))
                frames_out.append((connection.data(0, payload), connection.port_of(0)))

        # Egress is held until ingress stalls. A one-beat frame needs a cell for
        # its last beat, so once egress runs again each freed cell lets a waiting
        # last beat in right behind the frame before it.
        set_pauses(bench.tx, itertools.repeat(True))
        sender = cocotb.start_soon(self.send(frames_out))
        stalled = 0
        while stalled < 500:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_rx_tvalid.value) and not int(dut.s_axis_rx_tready.value):
                stalled += 1
            if bench.cycle > self.watchdog_cycles // 2:
                raise TestFailure("the packet buffer never filled")
        free = await bench.read(regs.FREE_CELLS) & 0xFFF
        self.logger.info(f"ingress stalled with {free} free cells")

        set_pauses(bench.tx, None)
        await sender
