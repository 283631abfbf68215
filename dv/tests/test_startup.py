import os
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiResp

from model import dfa as dfa_model
from model import frames, ndp
from tb import regs
from tb.env import CACHE_SETS, CASES, CELLS, ENGINES, IMAGE_BASE, MSHRS, SMALL, NdpTest, TestFailure
from tb.traffic import Connection


async def first_cycle_read(test, address=regs.ID):
    """Queue a register read while in reset, so its AR valid rises in the first cycle after it."""
    bench = test.bench
    dut = cocotb.top
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    read = cocotb.start_soon(bench.read(address))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    released = bench.cycle
    value = await read
    return value, bench.cycle - released


@pyuvm.test()
class StartupTest(NdpTest):
    async def bring_up(self):
        bench = self.bench
        dut = cocotb.top

        # register access right after reset
        value, cycles = await first_cycle_read(self)
        if value != regs.ID_VALUE:
            raise TestFailure(f"ID read in the first cycle after reset gave {value:#x}")
        self.logger.info(f"first-cycle ID read completed {cycles} cycles after reset release")

        # reset values
        build = await bench.read(regs.BUILD)
        expected_build = ENGINES | MSHRS << 8 | int(SMALL) << 16
        if build != expected_build:
            raise TestFailure(f"BUILD {build:#x}, expected {expected_build:#x}")
        for address, value in regs.RESET_VALUES.items():
            observed = await bench.read(address)
            if observed != value:
                raise TestFailure(f"register {address:#05x} reset value {observed:#x}, expected {value:#x}")
        if await bench.read(regs.FREE_CELLS) & 0xFFF != CELLS:
            raise TestFailure("FREE_CELLS after reset")
        status = await bench.read(regs.STATUS)
        if status != regs.STATUS_SCAN_HALTED:
            raise TestFailure(f"STATUS {status:#x} after reset, expected scan halted alone")
        if await bench.read(0x1F0) != 0:
            raise TestFailure("unmapped register does not read 0")

        # read-write registers hold what was written
        await bench.write(regs.QUANTUM, 0x1234)
        if await bench.read(regs.QUANTUM) != 0x1234:
            raise TestFailure("QUANTUM write")

        # ingress stays closed until enabled
        if int(dut.s_axis_rx_tready.value) != 0:
            raise TestFailure("s_axis_rx_tready high before enable")
        await super().bring_up()

    async def body(self):
        connection = Connection("10.1.0.1", "10.1.0.2", 40000, 80)
        await self.send(connection.handshake() + [(connection.data(0, b"GET /ad"), 0)]
                        + connection.close())


@pyuvm.test()
class BadImageTest(NdpTest):
    async def bring_up(self):
        bench = self.bench
        await bench.configure()
        await bench.table_clear()
        bench.dram.write(0x0010_0000, bytes(64))
        await bench.write(regs.CMD, regs.CMD_LOAD)
        status = await bench.wait_status_clear(regs.STATUS_LOAD_BUSY)
        if not status & regs.STATUS_LOAD_ERROR:
            raise TestFailure(f"bad magic did not set load error, STATUS {status:#x}")
        if not status & regs.STATUS_SCAN_HALTED or status & regs.STATUS_IMAGE_VALID:
            raise TestFailure(f"STATUS {status:#x}: a load stopped at its header changed the halt "
                              f"that reset set")
        if not await bench.read(regs.INT_STATUS) & regs.INT_LOAD_ERROR:
            raise TestFailure("INT_STATUS load error not set")
        await bench.write(regs.INT_MASK, regs.INT_LOAD_ERROR)
        await ClockCycles(cocotb.top.clk, 2)
        if int(cocotb.top.irq.value) != 1:
            raise TestFailure("irq low with a masked-in load error")
        await bench.write(regs.INT_STATUS, regs.INT_LOAD_ERROR)
        await ClockCycles(cocotb.top.clk, 2)
        if int(cocotb.top.irq.value) != 0:
            raise TestFailure("irq still high after W1C")
        await bench.load_image()
        await bench.enable()


@pyuvm.test()
class EnableMidFrameTest(NdpTest):
    """Clearing enable during a frame takes that frame whole and closes ingress after it."""

    rx_valid = 0.25

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        connection = Connection("10.1.1.1", "10.1.1.2", 40001, 80)
        await self.send(connection.handshake())
        await self.drain()

        await self.send([(connection.data(0, bytes(1800)), 0)])
        while not int(dut.s_axis_rx_tvalid.value):
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 20)
        await bench.enable(False)
        await bench.rx.wait()

        # the next frame must wait while disabled
        await self.send([(connection.data(0, b"after enable"), 0)])
        await ClockCycles(dut.clk, 300)
        if bench.rx.idle():
            raise TestFailure("a frame was taken while disabled")
        await bench.enable(True)
        await self.send(connection.close())


# STREAM PORTS AT FRAME BOUNDARIES

def handshake(dut, prefix):
    """(beat taken, it was the last) on a stream port, sampled in mid-cycle."""
    taken = int(getattr(dut, f"{prefix}_tvalid").value) and int(getattr(dut, f"{prefix}_tready").value)
    return taken, taken and int(getattr(dut, f"{prefix}_tlast").value)


async def wait_inside(dut, prefix, limit=20000):
    """Returns once a beat that is not the last of its frame has been taken."""
    for _ in range(limit):
        await FallingEdge(dut.clk)
        taken, last = handshake(dut, prefix)
        if taken and not last:
            return
    raise TestFailure(f"no frame was in flight on {prefix} within {limit} cycles")


async def frame_ends_within(dut, prefix, cycles):
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        if handshake(dut, prefix)[1]:
            return True
    return False


@pyuvm.test()
class EnableMidFrameAllPortsTest(NdpTest):
    """Enable cleared and set again while a frame is half through each stream port: ingress
    takes the frame whole, egress and alerts drain while disabled (L2)."""

    rx_valid = 0.3
    tx_ready = 0.15

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        connection = Connection("10.1.2.1", "10.1.2.2", 40002, 80)
        await self.send(connection.handshake())
        await self.drain()

        # egress: a long forwarded frame under backpressure, enable cleared then set inside it
        await self.send([(connection.data(0, bytes(3000)), 0), (connection.data(0, bytes(3000)), 0)])
        await wait_inside(dut, "m_axis_tx")
        await bench.enable(False)
        if await frame_ends_within(dut, "m_axis_tx", 30):
            raise TestFailure("egress frame ended within 30 cycles; backpressure too light to test")
        await bench.enable(True)
        await self.drain()

        # alerts: one packet with several matches, enable cleared inside an alert
        bench.sink_backpressure(1.0, alert_fraction=0.1)
        await self.send([(connection.data(0, b"attack GET /ad foobaz"), 0), (connection.ack(1), 1)])
        await wait_inside(dut, "m_axis_alert")
        await bench.enable(False)
        if not await frame_ends_within(dut, "m_axis_alert", 2000):
            raise TestFailure("alert stream stopped inside an alert while disabled")
        await self.drain()

        # ingress: clear and set enable while a frame is half taken
        await bench.enable(True)
        bench.sink_backpressure(self.tx_ready)
        await self.send([(connection.data(0, bytes(4000)), 0)])
        await wait_inside(dut, "s_axis_rx")
        await bench.enable(False)
        await ClockCycles(dut.clk, 5)
        await bench.enable(True)
        await self.send([(connection.data(0, b"after the toggle"), 0)] + connection.close())
        await self.drain()


# RESET WITH BURSTS OPEN

class OpenBursts:
    """Frames and bursts part done on the ingress, egress and DRAM ports, updated once a cycle
    in mid-cycle by the caller."""

    def __init__(self, dut):
        self.dut = dut
        self.rx_inside = self.tx_inside = False
        self.reads = 0
        self.write_beats = 0

    def sample(self):
        dut = self.dut
        if int(dut.s_axis_rx_tvalid.value) and int(dut.s_axis_rx_tready.value):
            self.rx_inside = not int(dut.s_axis_rx_tlast.value)
        if int(dut.m_axis_tx_tvalid.value) and int(dut.m_axis_tx_tready.value):
            self.tx_inside = not int(dut.m_axis_tx_tlast.value)
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            self.reads += 1
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
            self.reads -= 1
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.write_beats = 0 if int(dut.m_axi_wlast.value) else self.write_beats + 1
        return self.rx_inside and self.tx_inside and self.reads > 0 and self.write_beats > 0


def crowded_flows(model, count, rng, sets=4):
    chosen, per_bucket, targets = [], {}, []
    server = frames.mapped_v4(0x0A03C801) << 16 | 80
    while len(chosen) < count:
        number = rng.getrandbits(20)
        address = 0x0A000000 | (3 + (number >> 16)) << 16 | (number & 0xFFFF)
        port = rng.randrange(1024, 65535)
        client = frames.mapped_v4(address) << 16 | port
        low, high = sorted((client, server))
        bucket = model.bucket_of((low >> 16, high >> 16, low & 0xFFFF, high & 0xFFFF))
        cache_set = bucket % CACHE_SETS
        if len(targets) < sets and cache_set not in targets:
            targets.append(cache_set)
        if cache_set in targets and per_bucket.get(bucket, 0) < 3:
            per_bucket[bucket] = per_bucket.get(bucket, 0) + 1
            dotted = ".".join(str(address >> shift & 0xFF) for shift in (24, 16, 8, 0))
            chosen.append(Connection(dotted, "10.3.200.1", port, 80, rng=rng))
    return chosen


@pyuvm.test()
class ResetOpenBurstsTest(NdpTest):
    """Reset while an ingress frame, an egress frame, DRAM reads and a write burst are all half
    done, with every AXI model reset by rst_n; then a register access in the first cycle, table
    clear, image load and checked traffic (L2)."""

    bucket_log2 = 12
    watchdog_cycles = 800000

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        bursts = OpenBursts(dut)
        bench.sink_backpressure(0.3)
        bench.dram.backpressure(0.5)
        rng = random.Random(23)

        # many flows on four cache sets, so misses and write-backs keep the DRAM port busy
        connections = crowded_flows(bench.model, 40, rng)
        traffic = []
        for connection in connections:
            traffic += connection.handshake()
        for round_index in range(3):
            for connection in connections:
                traffic.append((connection.data(0, bytes(rng.randrange(200, 1400))), 0))
        await self.send(traffic)

        found = False
        for _ in range(60000):
            await FallingEdge(dut.clk)
            if bursts.sample():
                found = True
                break
        self.logger.info(f"open at reset: ingress {bursts.rx_inside}, egress {bursts.tx_inside}, "
                         f"reads {bursts.reads}, write beats {bursts.write_beats}")
        if not found:
            raise TestFailure("never had every port inside a burst at once")

        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        bench.rx.clear()
        bench.tx.clear()
        bench.alert.clear()
        self.env.scoreboard.clear()
        bench.rsts.expected.clear()
        config = bench.model.config
        bench.model = ndp.Model(ndp.Config(hash_key=config.hash_key, cache_sets=config.cache_sets))
        await ClockCycles(dut.clk, 8)
        read = cocotb.start_soon(bench.read(regs.CTRL))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        if await read != 0:
            raise TestFailure("CTRL read in the first cycle after reset")

        bench.sink_backpressure(self.tx_ready)
        bench.dram.backpressure(self.dram_ready)
        await self.bring_up()
        if await bench.read(regs.FREE_CELLS) & 0xFFF != CELLS:
            raise TestFailure("buffer cells not all free after reset")
        for connection in connections[:16]:
            connection.seq = [rng.getrandbits(32), rng.getrandbits(32)]
            await self.send(connection.handshake() + [(connection.data(0, b"attack after reset"), 0)]
                            + connection.close())


# IMAGE LOAD WITH AN ERROR RESPONSE

def inject_read_error(bench, beat_index):
    """SLVERR on one beat of the loader's reads (ID 6'h20), counted from the load start."""
    channel = bench.dram.read_if.r_channel
    original = channel.send
    state = {"beats": 0, "armed": True}

    async def send(response):
        if state["armed"] and int(response.rid) == 0x20:
            if state["beats"] == beat_index:
                response.rresp = AxiResp.SLVERR
                state["armed"] = False
            state["beats"] += 1
        await original(response)
    channel.send = send
    return state


@pyuvm.test()
class LoadErrorResponseTest(NdpTest):
    """An error response on the image read sets the load error and its interrupt, writes no
    table, and leaves the old image in use."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        connection = Connection("10.4.0.1", "10.4.0.2", 40100, 80)
        await self.send(connection.handshake() + [(connection.data(0, b"attack"), 0), (connection.ack(1), 1)])
        await self.drain()
        generation = await bench.read(regs.GENERATION)
        start_state = await bench.read(regs.START_STATE)
        writes = []

        async def count_writes():
            while True:
                await FallingEdge(dut.clk)
                if int(dut.tab.wr_valid.value):
                    writes.append(bench.cycle)
        counter = cocotb.start_soon(count_writes())

        # header beat in error, then a transition row in error, each with a new rule set in DRAM
        other = dfa_model.build_dfa(dfa_model.load_rules(os.path.join(CASES, "rules_wide.txt")))
        bench.dram.write(IMAGE_BASE, other.image())
        await bench.write(regs.INT_MASK, regs.INT_LOAD_ERROR)
        for beat_index, check_writes in ((0, True), (200, False)):
            state = inject_read_error(bench, beat_index)
            writes.clear()
            await bench.write(regs.CMD, regs.CMD_LOAD)
            status = await bench.wait_status_clear(regs.STATUS_LOAD_BUSY)
            if state["armed"]:
                raise TestFailure(f"the load never read beat {beat_index}")
            if not status & regs.STATUS_LOAD_ERROR:
                raise TestFailure(f"error on beat {beat_index}: STATUS {status:#x} without load error")
            if status & regs.STATUS_SCAN_HALTED or not status & regs.STATUS_IMAGE_VALID:
                raise TestFailure(f"error on beat {beat_index} before the pause: STATUS {status:#x} "
                                  f"with scanning halted")
            if not await bench.read(regs.INT_STATUS) & regs.INT_LOAD_ERROR or not int(dut.irq.value):
                raise TestFailure(f"error on beat {beat_index}: no load-error interrupt")
            if check_writes and writes:
                raise TestFailure(f"{len(writes)} table writes after an error on the header")
            if await bench.read(regs.GENERATION) != generation or \
                    await bench.read(regs.START_STATE) != start_state:
                raise TestFailure(f"error on beat {beat_index}: generation or start state moved")
            await bench.write(regs.INT_STATUS, regs.INT_LOAD_ERROR)
        counter.cancel()
        await bench.write(regs.INT_MASK, 0)

        # the old rules still scan: the model keeps the first image
        await self.send([(connection.data(0, b"GET /ad and attack"), 0), (connection.ack(1), 1)])
        await self.drain()
        await bench.enable(False)
        await bench.load_image("rules_wide.txt")
        await bench.enable(True)
        await self.send([(connection.data(0, b"user=abc&pass"), 0), (connection.ack(1), 1)]
                        + connection.close())
