import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory


def set_pauses(channel, generator):
    # Clearing a generator leaves the last pause value in place, so release it by hand.
    channel.set_pause_generator(generator)
    if generator is None:
        channel.pause = False


class DelayedRamRead(AxiRamRead):
    """AxiRam read side with a fixed read latency; bursts stay pipelined and in order."""

    def __init__(self, *args, latency=40, cycle=None, **kwargs):
        self.latency = latency
        self.cycle = cycle
        self.pending = deque()
        self.arrived = Event()
        self.responder = None
        self.reads = 0
        super().__init__(*args, **kwargs)

    def _handle_reset(self, state):
        if state and self.responder is not None:
            self.responder.cancel()
            self.responder = None
            self.pending.clear()
        super()._handle_reset(state)

    async def _process_read(self):
        self.responder = cocotb.start_soon(self._respond())
        while True:
            ar = await self.ar_channel.recv()
            self.pending.append((self.cycle() + self.latency, ar))
            self.arrived.set()

    async def _respond(self):
        while True:
            while not self.pending:
                self.arrived.clear()
                await self.arrived.wait()
            due, ar = self.pending.popleft()
            while self.cycle() < due:
                await RisingEdge(self.clock)
            self.reads += 1
            arid = int(ar.arid)
            address = int(ar.araddr)
            length = int(ar.arlen) + 1
            size = 1 << int(ar.arsize)
            assert size == self.byte_lanes, f"narrow read arsize {int(ar.arsize)}"
            assert int(ar.arburst) == 1, "non-INCR read burst"
            assert 0x1000 - (address & 0xFFF) >= size * length, f"read crosses 4 KB at {address:#x}"
            for beat in range(length):
                response = self.r_channel._transaction_obj()
                response.rid = arid
                response.rlast = beat == length - 1
                response.rresp = AxiResp.OKAY
                word = (address // self.byte_lanes + beat) * self.byte_lanes
                response.rdata = int.from_bytes(self.read(word % self.size, self.byte_lanes), "little")
                await self.r_channel.send(response)


class CountingRamWrite(AxiRamWrite):
    def __init__(self, *args, **kwargs):
        self.writes = 0
        super().__init__(*args, **kwargs)

    async def _write(self, address, data):
        self.writes += 1
        await super()._write(address, data)


class Dram(Memory):
    """DRAM behind the AXI4 master: AxiRam write side, delayed read side, random backpressure."""

    def __init__(self, dut, clock, reset, cycle, size=1 << 26, latency=40, seed=1):
        super().__init__(size)
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_if = CountingRamWrite(bus.write, clock, reset, reset_active_level=False, mem=self.mem)
        self.read_if = DelayedRamRead(bus.read, clock, reset, reset_active_level=False, mem=self.mem,
                                      latency=latency, cycle=cycle)
        self.rng = random.Random(seed)
        for handler in (self.write_if, self.read_if):
            handler.log.setLevel("WARNING")

    def summary(self):
        return (f"DRAM read bursts {self.read_if.reads}, write operations {self.write_if.writes}, "
                f"reads waiting {len(self.read_if.pending)}")

    def backpressure(self, ready_fraction):
        def pauses():
            while True:
                yield self.rng.random() > ready_fraction
        channels = (self.write_if.aw_channel, self.write_if.w_channel, self.write_if.b_channel,
                    self.read_if.ar_channel, self.read_if.r_channel)
        for channel in channels:
            set_pauses(channel, pauses() if ready_fraction < 1 else None)
