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
        self.fault = None           # fault(kind, address) is true for a burst to answer SLVERR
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
            failed = self.fault is not None and self.fault("read", address, length)
            for beat in range(length):
                response = self.r_channel._transaction_obj()
                response.rid = arid
                response.rlast = beat == length - 1
                response.rresp = AxiResp.SLVERR if failed else AxiResp.OKAY
                word = (address // self.byte_lanes + beat) * self.byte_lanes
                response.rdata = int.from_bytes(self.read(word % self.size, self.byte_lanes), "little")
                await self.r_channel.send(response)


class CountingRamWrite(AxiRamWrite):
    def __init__(self, *args, **kwargs):
        self.writes = 0
        self.fault = None
        super().__init__(*args, **kwargs)

    async def _write(self, address, data):
        self.writes += 1
        # the slave model answers SLVERR for a burst in which a write raised
        if self.fault is not None and self.fault("write", address, 1, data):
            raise IOError(f"injected write error at {address:#x}")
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
        self.cycle = cycle
        self.armed = []             # [kind, low, high] waiting for their first access
        self.failing = []           # (kind, low, high, until cycle) of bursts being failed
        self.failures = []          # (kind, address, beats or data) of every failed access
        self.write_if.fault = self._fault
        self.read_if.fault = self._fault
        for handler in (self.write_if, self.read_if):
            handler.log.setLevel("ERROR")

    def fail_next(self, kind, low, high):
        """Answer SLVERR to the next read or write burst that starts in [low, high)."""
        self.armed.append([kind, low, high])

    def _fault(self, kind, address, beats, data=None):
        now = self.cycle()
        for failing_kind, low, high, until in self.failing:
            if failing_kind == kind and low <= address < high and now <= until:
                return True
        for entry in self.armed:
            if entry[0] == kind and entry[1] <= address < entry[2]:
                self.armed.remove(entry)
                # the rest of the burst fails too: the same 128-byte block, a few cycles
                block = address & ~0x7F
                self.failing.append((kind, block, block + 128, now + 8))
                self.failures.append((kind, address, data if data is not None else beats))
                return True
        return False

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
