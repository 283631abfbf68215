import itertools
import logging
import random

import cocotb
import pyuvm
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

from model import ndp
from tb import regs
from tb.dram import Fault, set_pauses
from tb.env import (CACHE_SETS, CELLS, ENGINES, IMAGE_BASE, MSHRS, RECORD_BASE, SMALL, FrameItem, NdpTest,
                    TestFailure, full_size_dfa, new_model, stage_full_image)
from tb.fast_io import raw
from tb.reset_watch import ResetWatch
from tb.traffic import Connection, aimed, crowded_sets, distinct_sets, udp_frame

OKAY = 0
QUANTUM_WRITTEN = 0x0777


def reset_values():
    values = {offset: regs.reset_value(fields) for offset, _, access, fields in regs.REGISTERS
              if access != "WO"}
    values[regs.BUILD] = ENGINES | MSHRS << 8 | int(SMALL) << 16
    values[regs.FREE_CELLS] = CELLS
    return values


class ResetTest(NdpTest):
    """Checks every handshake output against rst_n for the whole test, and after each release
    the first-cycle register access, the ingress frames offered from cycle 1 and the register
    reset values."""

    reset_cycles = 10
    first_access = "read"               # or "write", offered in cycle 1 after reset

    async def run_phase(self):
        self.watch = ResetWatch(cocotb.top)
        self.problems = []
        await super().run_phase()

    def problem(self, text):
        self.logger.error(text)
        self.problems.append(text)

    # FIRST CYCLE AFTER RESET
    def offer_at_release(self, client_address):
        """Queues, while in reset, the register access and the ingress frames that the bench's
        models offer from the first cycle after reset."""
        bench = self.bench
        set_pauses(bench.rx, None)
        bench.dram.backpressure(1.0)
        for channel in (bench.ctl.read_if.r_channel, bench.ctl.write_if.b_channel):
            channel.pause = False
        if self.first_access == "read":
            self.access = cocotb.start_soon(regs.raw_read(bench.ctl, regs.INT_MASK))
        else:
            self.access = cocotb.start_soon(regs.raw_write(bench.ctl, regs.QUANTUM, QUANTUM_WRITTEN))

        self.connection = Connection(client_address, "10.77.0.2", 41000, 80, ingress=(2, 3))
        self.offered = [(udp_frame(port=4), 4), (self.connection.syn(), 2)]
        for frame, port in self.offered:
            bench.rx.send_nowait(AxiStreamFrame(frame, tuser=[port << 1] * len(frame)))

    async def reset_now(self, client_address):
        """rst_n low from right after a rising edge for reset_cycles rising edges, with the
        bench, model and scoreboard emptied and the first-cycle offers queued meanwhile."""
        bench = self.bench
        dut = cocotb.top
        dut.rst_n.value = 0
        fall = get_sim_time("ns")
        await Timer(100, unit="ps")
        bench.rx.clear()
        bench.tx.clear()
        bench.alert.clear()
        bench.sink_backpressure(1.0)
        self.env.scoreboard.clear()
        bench.rsts.expected.clear()
        config = bench.model.config
        bench.model = new_model(config.hash_key)
        bench.model.time_source = lambda: bench.cycle
        self.offer_at_release(client_address)
        await Timer(100, unit="ps")
        for _ in range(self.reset_cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.logger.info(f"rst_n low from {fall:.3f} ns to {get_sim_time('ns'):.3f} ns, "
                         f"{self.reset_cycles} rising edges")

    async def check_release(self):
        bench = self.bench
        result = await self.access
        release = self.watch.release
        if release is None:
            raise TestFailure("the reset watch saw no end of reset")
        if release.low_edges != self.reset_cycles:
            raise TestFailure(f"reset sampled low at {release.low_edges} rising edges, meant "
                              f"{self.reset_cycles}")

        # register access offered in cycle 1
        if self.first_access == "read":
            value, response = result
            channels = ("s_axil_ar",)
            if (value, response) != (0, OKAY):
                self.problem(f"INT_MASK read in the first cycle after reset gave {value:#x}, "
                             f"response {response}, expected 0 and OKAY")
        else:
            channels = ("s_axil_aw", "s_axil_w")
            if result != OKAY:
                self.problem(f"write in the first cycle after reset: response {result}")
            value = await bench.read(regs.QUANTUM)
            if value != QUANTUM_WRITTEN:
                self.problem(f"QUANTUM written in the first cycle after reset reads {value:#x}")
            await bench.write(regs.QUANTUM, 2048)
        for channel in channels:
            offers, taken = release.offers[channel], release.handshakes[channel]
            if not offers or offers[0] != 1:
                raise TestFailure(f"{channel} valid was not offered in cycle 1 after reset "
                                  f"(offered in {offers[:4]})")
            if not taken or taken[0] != 1:
                self.problem(f"{channel} offered from cycle 1 after reset, first taken in cycle "
                             f"{taken[0] if taken else 'none'}")
        self.logger.info(f"release after {release.low_edges} reset edges: "
                         + ", ".join(f"{name} offered {release.offers[name][:1]} taken "
                                     f"{release.handshakes[name][:1]}" for name in channels))
        if release.irq_first != 0:
            self.problem(f"irq {release.irq_first} in the first cycle after reset")

        # every register at its reset value, counters included
        for offset, expected in reset_values().items():
            observed = await bench.read(offset)
            if observed != expected:
                self.problem(f"register {offset:#05x} reads {observed:#x} after reset, "
                             f"expected {expected:#x}")
        await bench.write(regs.CMD, regs.CMD_SNAPSHOT)
        counts = [await bench.read(regs.COUNTER + 4 * index) for index in range(2 * ndp.COUNTERS)]
        if any(counts):
            index = next(index for index, value in enumerate(counts) if value)
            self.problem(f"counter word {index} is {counts[index]} in the first snapshot after reset")

        # nothing left the block and nothing was taken on ingress while nothing was commanded
        late = {name: cycle for name, cycle in release.first_valid.items()
                if name not in ("s_axil_bvalid", "s_axil_rvalid")}
        if late:
            self.problem(f"outputs valid after reset before any command or enable: {late}")
        rx = release.offers["s_axis_rx"]
        if not rx or rx[0] != 1:
            raise TestFailure(f"ingress frame not offered in cycle 1 after reset ({rx[:4]})")
        if release.handshakes["s_axis_rx"]:
            self.problem(f"ingress beat taken in cycle {release.handshakes['s_axis_rx'][0]} after "
                         f"reset, with enable clear")
        self.logger.info(f"reset values checked {release.cycle_now()} cycles after reset, "
                         f"ingress offered since cycle 1 and not taken")
        if self.problems:
            raise TestFailure(f"{len(self.problems)} problems after reset, first: {self.problems[0]}")

    async def recover(self, rng=None, connections=()):
        """After a reset in traffic: the release checks, bring-up, the test's own pacing again,
        the first connection, then checked traffic on the given connections."""
        bench = self.bench
        await self.check_release()
        await self.bring_up_offered()
        bench.rx_gaps(self.rx_valid)
        bench.sink_backpressure(self.tx_ready)
        bench.dram.backpressure(self.dram_ready)
        await self.finish_connection()
        for connection in connections:
            connection.seq = [rng.getrandbits(32), rng.getrandbits(32)]
            await self.send(connection.handshake() + [(connection.data(0, b"attack after reset"), 0)]
                            + connection.close())

    async def bring_up_offered(self):
        """Configuration, table clear and image load, then the frames waiting on ingress since
        the release are predicted and the block is enabled."""
        bench = self.bench
        await bench.configure(bucket_log2=self.bucket_log2, class_host=self.class_host,
                              policy=self.policy, ttl_floor=self.ttl_floor)
        await bench.table_clear()
        await bench.load_image(self.rules_file)
        driver = self.env.driver
        for frame, port in self.offered:
            item = FrameItem(frame=frame, port=port)
            item.index = driver.count
            driver.count += 1
            item.outcome = bench.model.process(frame, port, False)
            bench.rsts.expect(item.outcome)
            driver.expected.write(item)
        enabled_from = self.watch.release.cycle_now()
        await bench.enable()
        taken = self.watch.release.handshakes["s_axis_rx"]
        if taken and taken[0] < enabled_from:
            raise TestFailure(f"ingress beat taken in cycle {taken[0]} after reset, before the "
                              f"enable write of cycle {enabled_from}")

    async def finish_connection(self):
        connection = self.connection
        await self.send([(connection.synack(), 3), (connection.ack(0), 2),
                         (connection.data(0, b"first data after reset: attack"), 2),
                         (connection.ack(1), 3)] + connection.close())

    async def check(self, counters=True, cells=True):
        self.watch.stop()
        watch = self.watch
        self.logger.info(f"reset watch: {watch.reset_edges} edges in reset, {watch.ready_checks} "
                         f"ready checks, {watch.valid_checks} valid checks, "
                         f"{len(watch.violations)} violations")
        if not watch.ready_checks or not watch.valid_checks:
            raise TestFailure("the reset watch made no check")
        if watch.violations:
            raise TestFailure(f"{len(watch.violations)} handshake outputs not 0 in reset, first: "
                              f"{watch.violations[0]}")
        await super().check(counters, cells)


# RESET AT POWER-UP

@pyuvm.test()
class PowerUpResetTest(ResetTest):
    """The first reset from random initial state: readies 0 from the fall of rst_n, valids 0 from
    the first edge, a register read and ingress frames offered in cycle 1, then bring-up and
    traffic."""

    async def run_phase(self):
        cocotb.start_soon(self.offer_in_first_reset())
        await super().run_phase()

    async def offer_in_first_reset(self):
        for _ in range(3):
            await RisingEdge(cocotb.top.clk)
        self.offer_at_release("10.77.0.1")

    async def bring_up(self):
        await self.check_release()
        await self.bring_up_offered()

    async def body(self):
        await self.finish_connection()


# RESET IN MID-TRAFFIC

class BusyPorts:
    """Bursts open on each port, sampled in the middle of a cycle. A handshake seen there
    completes at the next rising edge. The alert stream is held once an alert is half taken,
    which drops later alerts but stops nothing else."""

    NAMES = ("DRAM write beats", "DRAM reads", "ingress", "egress", "alert", "register read")
    HELD = ("alert",)                   # the others would stop the traffic behind them

    def __init__(self, rng):
        self.rng = rng
        self.rx = self.tx = self.alert = self.register = False
        self.reads = 0
        self.write_beats = 0
        self.held = {name: [False] for name in self.NAMES}
        self.cycles = [0] * len(self.NAMES)

    def gated(self, name, ready_fraction):
        """Pauses at random until the port is held, then for good."""
        flag = self.held[name]
        while True:
            yield True if flag[0] else self.rng.random() > ready_fraction

    def sample(self, dut):
        def taken(valid, ready):
            return int(getattr(dut, valid).value) and int(getattr(dut, ready).value)

        def last(name):
            return int(getattr(dut, name).value)

        if taken("s_axis_rx_tvalid", "s_axis_rx_tready"):
            self.rx = not last("s_axis_rx_tlast")
        if taken("m_axis_tx_tvalid", "m_axis_tx_tready"):
            self.tx = not last("m_axis_tx_tlast")
        if taken("m_axis_alert_tvalid", "m_axis_alert_tready"):
            self.alert = not last("m_axis_alert_tlast")
        if taken("m_axi_arvalid", "m_axi_arready"):
            self.reads += 1
        if taken("m_axi_rvalid", "m_axi_rready") and last("m_axi_rlast"):
            self.reads -= 1
        if taken("m_axi_wvalid", "m_axi_wready"):
            self.write_beats = 0 if last("m_axi_wlast") else self.write_beats + 1
        self.register = bool(int(dut.s_axil_rvalid.value) and not int(dut.s_axil_rready.value))

        states = dict(zip(self.NAMES, (self.write_beats > 0, self.reads > 0, self.rx, self.tx,
                                       self.alert, self.register)))
        for index, state in enumerate(states.values()):
            self.cycles[index] += bool(state)
        for name in self.HELD:
            if states[name]:
                self.held[name][0] = True
        return all(states.values())

    def __str__(self):
        return ", ".join(f"{name} {self.cycles[index]} cycles" for index, name in enumerate(self.NAMES)) \
            + f" open; now reads {self.reads}, write beats {self.write_beats}"


class ResetBusyTest(ResetTest):
    bucket_log2 = 12
    watchdog_cycles = 900000
    seed = 31

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = random.Random(self.seed)

        # pending interrupts, so irq is high going into reset
        await bench.write(regs.INT_MASK, 0x1F)
        await ClockCycles(dut.clk, 2)
        if not int(dut.irq.value):
            status = await bench.read(regs.INT_STATUS)
            raise TestFailure(f"irq low with INT_STATUS {status:#x} masked in")

        # Ten flows on each of four cache sets keep the DRAM port busy with misses and
        # write-backs, and eight cached flows on other sets keep egress and alerts busy with
        # two segments to each crowded one. The write channel is slow, so that a write-back
        # burst stays half sent for several cycles.
        crowd = crowded_sets(CACHE_SETS, 4, 10, per_bucket=3)
        connections = aimed(bench.model, 40, crowd, rng)
        warm = aimed(bench.model, 8, distinct_sets(CACHE_SETS, avoid=list(crowd.sets)), rng, net=20)
        for connection in warm:
            await self.send(connection.handshake())
        await self.drain()
        traffic = []
        for connection in connections:
            traffic += connection.handshake()
        for _ in range(3):
            for connection in connections:
                payload = bytearray(rng.randrange(200, 1400))
                if rng.random() < 0.35:
                    at = rng.randrange(len(payload) - 8)
                    payload[at:at + 6] = b"attack"
                traffic.append((connection.data(0, bytes(payload)), 0))
                for _ in range(2):
                    other = rng.choice(warm)
                    traffic.append((other.data(0, b"attack " + bytes(rng.randrange(600, 1400))), 0))

        busy = BusyPorts(rng)
        dram = bench.dram
        set_pauses(dram.write_if.w_channel, busy.gated("DRAM write beats", 0.15))
        set_pauses(bench.tx, busy.gated("egress", 0.3))
        set_pauses(bench.alert, busy.gated("alert", 1.0))
        await self.send(traffic)

        # a register read and a register write whose responses wait
        bench.ctl.read_if.r_channel.pause = True
        bench.ctl.write_if.b_channel.pause = True
        pending_read = cocotb.start_soon(bench.read(regs.ID))
        pending_write = cocotb.start_soon(bench.write(regs.TTL_FLOOR, 0))

        found = False
        for _ in range(80000):
            await FallingEdge(dut.clk)
            if busy.sample(dut):
                found = True
                break
        self.logger.info(f"open at reset: {busy}, register write response waiting "
                         f"{int(dut.s_axil_bvalid.value)}")
        if not found:
            raise TestFailure(f"the ports never had every burst open at once: {busy}")

        # Reset right after the edge that leaves every burst open. The waiting register
        # accesses are flushed by the master's reset, so their tasks go first.
        await RisingEdge(dut.clk)
        for task in (pending_read, pending_write):
            task.cancel()
        await self.reset_now("10.78.0.1")

        await self.recover(rng, connections[:12])


@pyuvm.test()
class ResetBusyPortsTest(ResetBusyTest):
    """Reset of ten cycles while an ingress frame, an egress frame, an alert, DRAM reads, a DRAM
    write burst and a register read are all open, then a register read in the first cycle,
    ingress frames offered from it, reset values, bring-up and checked traffic."""


@pyuvm.test()
class ResetOneCycleIdleTest(ResetTest):
    """rst_n low at one rising edge only with the block idle after bring-up, then a register
    write in the first cycle, ingress frames offered from it, reset values, bring-up and
    traffic."""

    reset_cycles = 1
    first_access = "write"

    async def body(self):
        await RisingEdge(cocotb.top.clk)
        await self.reset_now("10.79.0.1")
        await self.check_release()
        await self.bring_up_offered()
        await self.finish_connection()


@pyuvm.test()
class ResetOneCycleTest(ResetBusyTest):
    """rst_n low at one rising edge only while every port has a burst open, as in
    ResetBusyPortsTest, and a register write in the first cycle after it."""

    reset_cycles = 1
    first_access = "write"
    seed = 37


# SIGNAL LEVELS

def high(signal, bit=0):
    """A bit that reads as a known 1."""
    text = str(signal.value)
    return text[len(text) - 1 - bit] == "1"


def known(signal):
    text = str(signal.value)
    return int(text, 2) if set(text) <= {"0", "1"} else None


def known_or_zero(signal):
    """The integer value of a signal, 0 while any bit is unknown."""
    value = known(signal)
    return 0 if value is None else value


# ONE-EDGE RESET IN THE FLOW TABLE

def install_walks(checker):
    mshr = known(checker.install_mshr)
    return high(checker.install_take) and mshr is not None and high(checker.miss_open, mshr)


# moment name: the flow checker's signals that hold in the cycle before the reset edge
FLOW_MOMENTS = {
    "DRAM read address held": lambda chk: high(chk.arvalid) and not high(chk.arready),
    "record read done": lambda chk: high(chk.miss_rec_done),
    "install of an open miss": install_walks,
    "DRAM read error": lambda chk: high(chk.read_error),
    "lookup result held": lambda chk: high(chk.lookup_valid) and not high(chk.lookup_ready),
    "write-back address held": lambda chk: high(chk.awvalid) and not high(chk.awready),
    "write-back data held": lambda chk: high(chk.wvalid) and not high(chk.wready),
}


class ResetFlowMomentTest(ResetTest):
    """Crowded cache sets keep the flow table missing and writing back. For each moment, rst_n
    falls in the middle of the cycle in which the flow checker sees it, so the next rising edge
    is the only one sampled low, then the release checks, bring-up and checked traffic."""

    reset_cycles = 1
    first_access = "write"
    bucket_log2 = 12
    watchdog_cycles = 1500000
    seed = 43
    moments = ()
    moment_cycles = 40000
    dram_ready_at = {"DRAM read address held": 0.1}   # the small build seldom fills the AR slice

    def flow_traffic(self, rng, warm):
        crowd = crowded_sets(CACHE_SETS, 4, 10, per_bucket=3)
        connections = aimed(self.bench.model, 40, crowd, rng)
        traffic = []
        for connection in connections:
            traffic += connection.handshake()
        for _ in range(3):
            for connection in connections:
                traffic.append((connection.data(0, bytes(rng.randrange(200, 1400))), 0))
                other = rng.choice(warm)
                traffic.append((other.data(0, b"attack " + bytes(rng.randrange(600, 1400))), 0))
        return traffic

    async def reset_at(self, moment, index):
        bench = self.bench
        dut = cocotb.top
        checker = dut.u_flow.u_flow_chk
        reached = FLOW_MOMENTS[moment]
        if moment == "DRAM read error":
            records = range(RECORD_BASE, RECORD_BASE + (512 << self.bucket_log2))
            bench.dram.read_if.faults.append(Fault(lambda ident, address, beats:
                                                   address in records))
        for cycle in range(self.moment_cycles):
            await FallingEdge(dut.clk)
            if reached(checker):
                self.logger.info(f"{moment} after {cycle} cycles of traffic")
                await self.reset_now(f"10.80.{index}.1")
                return
        raise TestFailure(f"the flow table never reached the moment {moment!r} in "
                          f"{self.moment_cycles} cycles")

    async def body(self):
        bench = self.bench
        rng = random.Random(self.seed)
        for index, moment in enumerate(self.moments):
            warm = aimed(bench.model, 8, distinct_sets(CACHE_SETS), rng, net=20 + index)
            for connection in warm:
                await self.send(connection.handshake())
            await self.drain()
            bench.dram.backpressure(self.dram_ready_at.get(moment, 0.4))
            bench.sink_backpressure(0.3)
            await self.send(self.flow_traffic(rng, warm))
            await self.reset_at(moment, index)
            await self.recover()


@pyuvm.test()
class ResetOneCycleMissTest(ResetFlowMomentTest):
    """One-edge resets with a miss walk of the flow table in flight: a DRAM read address waiting
    for its ready, the decoded last beat of a record read, the install of an open miss and a
    record read answered with an error."""

    moments = ("DRAM read address held", "record read done", "install of an open miss",
               "DRAM read error")


@pyuvm.test()
class ResetOneCycleFlowOutputTest(ResetFlowMomentTest):
    """One-edge resets with a flow table output waiting for its ready: a lookup result, a
    write-back address and a write-back data beat."""

    moments = ("lookup result held", "write-back address held", "write-back data held")

# RESET WITH THE INGRESS PATH BACKED UP

class IngressHolds:
    """Words the ingress path holds toward the next unit, read once an edge has settled."""

    NAMES = ("ingress beat", "packet buffer write", "descriptor", "frame command")

    def __init__(self, dut):
        self.dut = dut
        self.cycles = dict.fromkeys(self.NAMES, 0)

    def sample(self):
        dut = self.dut
        parse = dut.u_parse
        write = (high(parse.head_valid) and not high(parse.discard) and high(parse.credit_ok)
                 and not high(parse.take))
        states = {
            "ingress beat": high(dut.s_axis_rx_tvalid) and not high(dut.s_axis_rx_tready),
            "packet buffer write": write,
            "descriptor": high(parse.u_desc_fifo.out_valid) and not high(parse.u_desc_fifo.pop),
            "frame command": high(parse.u_cmd_fifo.out_valid) and not high(parse.u_cmd_fifo.pop),
        }
        for name, state in states.items():
            self.cycles[name] += state
        return states

    async def wait(self, wanted, cycles):
        """True at the first edge after which every wanted word is held."""
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await cocotb.triggers.ReadOnly()
            states = self.sample()
            if all(states[name] for name in wanted):
                return True
        return False

    def __str__(self):
        return ", ".join(f"{name} held {cycles} cycles" for name, cycles in self.cycles.items())


class ResetBackedUpTest(ResetTest):
    """Egress stopped until the ingress path holds the wanted words, then rst_n low at one
    rising edge. The ingress source holds its beat through the reset edge, as a source with a
    synchronous reset does."""

    reset_cycles = 1
    first_access = "write"
    wanted = IngressHolds.NAMES
    seed = 41

    async def back_up(self, holds, rng):
        raise NotImplementedError

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = random.Random(self.seed)

        holds = IngressHolds(dut)
        self.connections = []
        await self.back_up(holds, rng)
        found = await holds.wait(self.wanted, 60000)
        self.logger.info(f"at reset: {holds}")
        if not found:
            raise TestFailure(f"the ingress path never held {', '.join(self.wanted)} at once: "
                              f"{holds}")

        # The reset edge samples the state read above.
        self.held_beat = {name: getattr(dut, f"s_axis_rx_{name}").value
                          for name in ("tdata", "tkeep", "tlast", "tuser")}
        await Timer(1, unit="ps")
        holding = cocotb.start_soon(self.hold_ingress_beat())
        await self.reset_now("10.80.254.1")
        await holding

        await self.recover(rng, self.connections[:8])

    def stop_egress(self):
        stopped = iter(lambda: True, None)
        set_pauses(self.bench.tx, stopped)
        set_pauses(self.bench.alert, stopped)
        self.bench.rx_gaps(1.0)

    async def hold_ingress_beat(self):
        """The bench's source drops tvalid as rst_n falls, so the beat it held is driven again
        until the reset edge and dropped after it."""
        dut = cocotb.top
        await Timer(50, unit="ps")
        dut.s_axis_rx_tvalid.value = 1
        for name, value in self.held_beat.items():
            getattr(dut, f"s_axis_rx_{name}").value = value
        await RisingEdge(dut.clk)
        dut.s_axis_rx_tvalid.value = 0
        for name in self.held_beat:
            getattr(dut, f"s_axis_rx_{name}").value = 0


@pyuvm.test()
class ResetOneCycleBufferFullTest(ResetBackedUpTest):
    """rst_n low at one rising edge with egress stopped and the packet buffer full of segments
    waiting for their scan, so the parser holds a buffer write and the ingress source a beat,
    then the write of ResetOneCycleIdleTest in cycle 1, bring-up and checked traffic."""

    wanted = ("ingress beat", "packet buffer write")

    async def back_up(self, holds, rng):
        # Sixteen flows keep each below its cell limit while their segments fill every cell.
        self.connections = aimed(self.bench.model, 16, distinct_sets(CACHE_SETS), rng, net=80)
        for connection in self.connections:
            await self.send(connection.handshake())
        await self.drain()
        self.stop_egress()
        traffic = []
        for _ in range(CELLS // 96 + 1):
            for connection in self.connections:
                traffic.append((connection.data(0, bytes(1400)), 0))
        await self.send(traffic)


@pyuvm.test()
class ResetOneCycleResultsHeldTest(ResetBackedUpTest):
    """rst_n low at one rising edge with egress and DRAM stopped, so the parser holds a
    descriptor toward the flow table, a frame command toward the dispatcher and the ingress
    source a beat, then the write of ResetOneCycleIdleTest in cycle 1, bring-up and checked
    traffic."""

    wanted = ("ingress beat", "descriptor", "frame command")

    async def back_up(self, holds, rng):
        self.stop_egress()
        self.bench.dram.backpressure(0.0)
        connections = [Connection(f"10.80.{index >> 8}.{index & 0xFF}", "10.80.255.1",
                                  rng.randrange(1024, 65536), 80, ingress=(2, 3))
                       for index in range(CELLS // 4)]
        self.connections = connections

        # SYNs of new flows, a few at a time, until misses stop the flow table, so that the
        # result credits are not all spent on descriptors before any command is queued.
        sent = 0
        while not await holds.wait(("descriptor",), 200):
            if sent == len(connections):
                raise TestFailure(f"the flow table took every descriptor: {holds}")
            await Timer(1, unit="ps")
            await self.send([(connection.syn(), 2) for connection in connections[sent:sent + 4]])
            sent += 4
        self.logger.info(f"flow table stopped after {sent} SYNs")
        await Timer(1, unit="ps")
        traffic = []
        for connection in connections[sent:]:
            traffic += [(udp_frame(port=4), 4), (connection.syn(), 2)]
        await self.send(traffic)

# ONE-EDGE RESET IN THE OUT-OF-ORDER TABLE

class OooResetTest(ResetTest):
    """One-edge reset taken in the cycle in which the out-of-order table shows the state that
    reset_moment() looks for, then the checks of ResetOneCycleIdleTest and two segments held
    and released on a new connection."""

    reset_cycles = 1
    first_access = "write"
    search_cycles = 20000

    def reset_moment(self, table):
        raise NotImplementedError

    async def reset_at_moment(self, client_address):
        dut = cocotb.top
        table = dut.u_disp.u_ooo
        for _ in range(self.search_cycles):
            await RisingEdge(dut.clk)
            await Timer(100, unit="ps")
            if self.reset_moment(table):
                break
        else:
            raise TestFailure(f"the out-of-order table never reached the state for the reset in "
                              f"{self.search_cycles} cycles")
        self.logger.info(f"reset at cycle {self.bench.cycle} with directions "
                         f"{known_or_zero(table.dir_valid):#x} valid")
        await self.reset_now(client_address)

    async def gapped_segments(self, connection, count):
        """Opens the connection and builds a gap filler and the count segments behind it."""
        await self.send(connection.handshake())
        await self.drain()
        payloads = (b"gap before the held segments ", b"first held ", b"second held ")
        return [(connection.data(0, payload), connection.port_of(0))
                for payload in payloads[:count + 1]]

    async def held_after_reset(self):
        connection = Connection("10.79.2.1", "10.79.2.2", 41200, 80)
        segments = await self.gapped_segments(connection, 2)
        await self.send(segments[1:])
        await ClockCycles(cocotb.top.clk, 200)
        await self.send(segments[:1])
        await ClockCycles(cocotb.top.clk, 300)
        await self.send([(connection.ack(1), connection.port_of(1))] + connection.close())

    async def after_reset(self):
        await self.recover()
        await self.held_after_reset()


@pyuvm.test()
class ResetOneCycleHoldOpenTest(OooResetTest):
    """One-edge reset at the update cycle of a held segment that opens a direction of the
    out-of-order table."""

    def reset_moment(self, table):
        return known_or_zero(table.upd_opens) != 0

    async def body(self):
        connection = Connection("10.79.1.1", "10.79.1.2", 41100, 80)
        segments = await self.gapped_segments(connection, 1)
        watch = cocotb.start_soon(self.reset_at_moment("10.79.1.3"))
        await self.send(segments[1:])
        await watch
        await self.after_reset()


@pyuvm.test()
class ResetOneCycleReleaseTest(OooResetTest):
    """One-edge reset at the edge at which the first of two held segments is released, with
    the second one still held."""

    def reset_moment(self, table):
        return known_or_zero(table.release_take) == 1 and known_or_zero(table.release_last) == 0

    async def body(self):
        connection = Connection("10.79.3.1", "10.79.3.2", 41300, 80)
        segments = await self.gapped_segments(connection, 2)
        await self.send(segments[1:])
        await ClockCycles(cocotb.top.clk, 200)
        watch = cocotb.start_soon(self.reset_at_moment("10.79.3.3"))
        await self.send(segments[:1])
        await watch
        await self.after_reset()


# RESET IN AN IMAGE LOAD

class ResetLoadTest(ResetTest):
    """Bring-up without an image, then a one-edge reset taken while a full-size image loads.
    No image is loaded before, so the generation and start state are 0 on both sides of the
    reset."""

    reset_cycles = 1
    first_access = "write"
    search_cycles = 40000
    client_address = "10.80.0.1"

    async def bring_up(self):
        bench = self.bench
        await bench.configure(bucket_log2=self.bucket_log2, class_host=self.class_host,
                              policy=self.policy, ttl_floor=self.ttl_floor)
        await bench.table_clear()

    def at_reset_point(self, dut):
        raise NotImplementedError

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        stage_full_image(bench)
        await bench.write(regs.CMD, regs.CMD_LOAD)

        # The values of a cycle are read just after its rising edge, so a reset asserted
        # there is sampled by the next edge with exactly these values.
        for _ in range(self.search_cycles):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ps")
            if self.at_reset_point(dut):
                break
        else:
            raise TestFailure(f"the load never reached the reset point in {self.search_cycles} "
                              f"cycles")
        self.logger.info(f"reset point reached in cycle {bench.cycle}")
        await self.reset_now(self.client_address)

        await self.check_release()
        await self.bring_up_offered()
        await self.finish_connection()


@pyuvm.test()
class ResetOneCycleLoadTest(ResetLoadTest):
    """rst_n low at one rising edge while an image load has the engines paused for its rows
    and a loader read request waits on the DRAM port, then the checks of ResetOneCycleIdleTest,
    bring-up and traffic."""

    held = False

    def at_reset_point(self, dut):
        tab = dut.tab
        loader = dut.axi_loader
        paused = int(tab.pause_req.value) and int(tab.paused.value)

        # Once paused, the DRAM model stops taking read requests until the reset.
        if paused and not self.held:
            set_pauses(self.bench.dram.read_if.ar_channel, itertools.repeat(True))
            self.held = True
        return paused and int(loader.arvalid.value) and not int(loader.arready.value)


@pyuvm.test()
class ResetOneCycleSwapTest(ResetLoadTest):
    """rst_n low at the rising edge that ends an image load, sampled with the swap and the
    pause request high, then the checks of ResetOneCycleIdleTest, bring-up and traffic."""

    client_address = "10.81.0.1"

    def at_reset_point(self, dut):
        return bool(int(dut.tab.swap.value))


# RESET WITH A DISPATCHER REQUEST HELD

class ResetContextHeldTest(ResetTest):
    """One-edge reset at an edge where the dispatcher offers a request that its channel does not
    take. rst_n falls in the middle of the cycle once the request is seen held, and the held
    state is read again just before the reset edge."""

    reset_cycles = 1
    first_access = "write"
    bucket_log2 = 12
    watchdog_cycles = 900000
    search_cycles = 80000

    def held(self, dut):
        raise NotImplementedError

    async def held_before_edge(self):
        await Timer(1000, unit="ps")
        return self.held(cocotb.top)

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = random.Random(self.seed)

        # misses and fills on four crowded sets
        crowd = crowded_sets(CACHE_SETS, 4, 10, per_bucket=3)
        connections = aimed(bench.model, 40, crowd, rng)
        traffic = []
        for connection in connections:
            traffic += connection.handshake()
        for _ in range(3):
            for connection in connections:
                payload = bytearray(rng.randrange(64, 900))
                if rng.random() < 0.3:
                    at = rng.randrange(len(payload) - 8)
                    payload[at:at + 6] = b"attack"
                traffic.append((connection.data(0, bytes(payload)), 0))
        await self.send(traffic)

        found = False
        for cycle in range(self.search_cycles):
            await FallingEdge(dut.clk)
            if self.held(dut):
                found = True
                break
        if not found:
            raise TestFailure(f"no request held in {self.search_cycles} cycles")
        self.logger.info(f"request held {cycle} cycles into the traffic, resetting")

        confirm = cocotb.start_soon(self.held_before_edge())
        await self.reset_now("10.80.0.1")
        if not await confirm:
            raise TestFailure("the request was no longer held at the reset edge")

        await self.recover(rng, connections[:8])


@pyuvm.test()
class ResetOneCycleLoadHeldTest(ResetContextHeldTest):
    """rst_n low at one rising edge while a scan-context load waits on the record store, then
    the checks of ResetOneCycleIdleTest and checked traffic."""

    seed = 43

    def held(self, dut):
        return high(dut.sctx.ld_valid) and not high(dut.sctx.ld_ready)


@pyuvm.test()
class ResetOneCycleStoreHeldTest(ResetContextHeldTest):
    """rst_n low at one rising edge while a scan-context store waits for a fill to write the
    record store, then the checks of ResetOneCycleIdleTest and checked traffic."""

    seed = 47

    def held(self, dut):
        return high(dut.sctx.st_valid) and not high(dut.sctx.st_ready)


# ONE-EDGE RESET IN A CHOSEN STATE

class OneEdgeStateTest(ResetTest):
    """A one-edge reset taken in the first cycle in which the chosen state holds, then the
    release checks, bring-up and traffic of the other one-edge tests."""

    reset_cycles = 1
    first_access = "write"
    search_cycles = 40000

    def tcp_level(self, name):
        text = str(getattr(cocotb.top.u_tcp.u_ndp_tcp_chk, name).value)
        return int(text, 2) if all(bit in "01" for bit in text) else 0

    def chosen(self):
        return False

    async def reset_in_state(self, client_address):
        # The state is read just after a rising edge, and rst_n falls then, so the next edge
        # is the reset edge and samples that state.
        dut = cocotb.top
        for _ in range(self.search_cycles):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ps")
            if self.chosen():
                self.logger.info(f"one-edge reset in cycle {self.bench.cycle}: {self.state_text()}")
                await self.reset_now(client_address)
                return
        raise TestFailure(f"the state for the reset was not reached in {self.search_cycles} cycles")

    def state_text(self):
        return ""

    async def traffic(self, rng):
        pass

    async def body(self):
        rng = random.Random(self.seed)
        await self.traffic(rng)
        await self.reset_in_state(self.client_address)
        await self.recover()


@pyuvm.test()
class ResetOneCycleReopenTest(OneEdgeStateTest):
    """One-edge reset while a SYN that reopens a closed flow leaves the third stage of ndp_tcp,
    so that its open notice is due at the first edge after the reset."""

    client_address = "10.80.0.1"
    seed = 41

    def chosen(self):
        return self.tcp_level("s3_go") and self.tcp_level("s3_reopened")

    def state_text(self):
        return "reopening SYN moves on from S3"

    async def traffic(self, rng):
        connections = [Connection(f"10.80.1.{index + 1}", "10.80.2.1", 43000 + index, 80,
                                  ingress=(0, 1), rng=rng) for index in range(4)]
        closing = []
        for connection in connections:
            closing += connection.handshake() + [(connection.data(0, b"before the close"), 0),
                                                 (connection.ack(1), 1)] + connection.close()
        await self.send(closing)
        await self.drain()
        for connection in connections:
            connection.seq = [rng.getrandbits(32), rng.getrandbits(32)]
        await self.send([(connection.syn(), 0) for connection in connections])


@pyuvm.test()
class ResetOneCycleHeldTest(OneEdgeStateTest):
    """One-edge reset while the job output of ndp_tcp is held by its ready, with egress slowed
    so that the dispatcher backs up."""

    client_address = "10.81.0.1"
    seed = 43

    def held(self, channel):
        return self.tcp_level(f"{channel}_valid") and not self.tcp_level(f"{channel}_ready")

    def chosen(self):
        return self.held("job")

    def state_text(self):
        return ", ".join(f"{channel} held" for channel in ("job", "cmd", "wr") if self.held(channel))

    async def traffic(self, rng):
        connections = [Connection(f"10.81.1.{index + 1}", "10.81.2.1", 44000 + index, 80,
                                  ingress=(0, 1), rng=rng) for index in range(8)]
        opening = []
        for connection in connections:
            opening += connection.handshake()
        await self.send(opening)
        await self.drain()
        self.bench.sink_backpressure(0.05)
        burst = []
        for _ in range(6):
            for connection in connections:
                burst.append((connection.data(0, bytes(rng.randrange(64, 400))), 0))
        await self.send(burst)


@pyuvm.test()
class ResetOneCycleCommandTest(OneEdgeStateTest):
    """One-edge reset while a frame command of ndp_tcp waits for ndp_act, for data sent on
    closed flows."""

    client_address = "10.82.0.1"
    seed = 47

    def chosen(self):
        return self.tcp_level("cmd_valid") and not self.tcp_level("cmd_ready")

    def state_text(self):
        return "frame command held"

    async def traffic(self, rng):
        connections = [Connection(f"10.82.1.{index + 1}", "10.82.2.1", 45000 + index, 80,
                                  ingress=(0, 1), rng=rng) for index in range(4)]
        closing = []
        for connection in connections:
            closing += connection.handshake() + connection.close()
        await self.send(closing)
        await self.drain()
        await self.send([(connection.data(0, b"after the close"), 0) for connection in connections])


@pyuvm.test()
class ResetOneCycleWriteTest(OneEdgeStateTest):
    """One-edge reset while a TCP write of ndp_tcp waits behind a fill of the context cache,
    with data on flows that crowd a few cache sets."""

    client_address = "10.83.0.1"
    bucket_log2 = 12
    seed = 53
    search_cycles = 60000

    def chosen(self):
        return self.tcp_level("wr_valid") and not self.tcp_level("wr_ready")

    def state_text(self):
        return "TCP write held"

    async def traffic(self, rng):
        crowd = crowded_sets(CACHE_SETS, 4, 10, per_bucket=3)
        connections = aimed(self.bench.model, 40, crowd, rng)
        opening = []
        for connection in connections:
            opening += connection.handshake()
        await self.send(opening)
        await self.drain()
        burst = []
        for _ in range(8):
            for connection in connections:
                burst.append((connection.data(0, bytes(rng.randrange(64, 300))), 0))
        await self.send(burst)


@pyuvm.test()
class ResetOneCycleRstTest(OneEdgeStateTest):
    """One-edge reset between the two beats of an IPv6 RST on egress, then an IPv6 reset
    verdict whose RSTs are the first frames of their kind after the reset."""

    client_address = "10.84.0.1"
    rules_file = "rules_rst.txt"
    seed = 59

    def chosen(self):
        text = str(cocotb.top.u_act.u_act_chk.rst_second_beat.value)
        return text == "1"

    def state_text(self):
        return "second beat of an RST pending"

    def v6_connection(self, index, rng):
        return Connection(f"2001:db8:84::{index + 1}", "2001:db8:84::ff", 46000 + index, 80,
                          ingress=(0, 1), v6=True, rng=rng)

    async def traffic(self, rng):
        connections = [self.v6_connection(index, rng) for index in range(4)]
        opening = []
        for connection in connections:
            opening += connection.handshake()
        await self.send(opening)
        await self.drain()
        self.bench.sink_backpressure(0.1)
        await self.send([(connection.data(0, b"ab RESETNOW c"), 0) for connection in connections])

    async def finish_connection(self):
        await super().finish_connection()
        connection = self.v6_connection(9, random.Random(self.seed + 1))
        await self.send(connection.handshake() + [(connection.data(0, b"ab RESETNOW c"), 0)])


# RESET OF ONE EDGE IN A CHOSEN SCAN STATE

JM_RETRANS = 2                          # job_mode of ndp_scan_engine


def engine_scope(index):
    return getattr(cocotb.top.u_scan, f"g_engine[{index}]").u_engine


class ResetInScanTest(ResetTest):
    """A one-edge reset at the first edge whose sampled values satisfy reached(), then the
    release checks, bring-up and checked traffic of ResetTest."""

    reset_cycles = 1
    first_access = "write"
    watchdog_cycles = 900000
    limit = 60000                       # cycles to wait for the chosen state

    def reached(self):
        raise NotImplementedError

    async def prepare(self, rng):
        raise NotImplementedError

    async def body(self):
        dut = cocotb.top
        rng = random.Random(self.seed)
        await self.prepare(rng)

        # The values settled after an edge are the ones the next edge samples, so rst_n
        # falls just after the edge at which the state is seen and is low at the next one.
        found = False
        for _ in range(self.limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.reached():
                found = True
                break
        if not found:
            raise TestFailure(f"the chosen state was not reached in {self.limit} cycles: "
                              f"{self.describe()}")
        self.logger.info(f"at reset: {self.describe()}")
        await Timer(1, unit="ps")
        await self.reset_now(self.client)

        await self.recover()


@pyuvm.test()
class ResetOneCycleVerdictTest(ResetInScanTest):
    """rst_n low at one rising edge while the verdict queue offers a verdict that is not taken
    from a slot other than its first, engines hold verdicts in their slots and an engine waits
    for a packet buffer read, with egress and alerts stopped and long segments still being
    scanned."""

    seed = 41
    client = "10.80.0.1"

    async def prepare(self, rng):
        connections = [Connection(f"10.80.{index}.2", f"10.80.{index}.3", 43000 + index, 80,
                                  ingress=(index % 4, 4 + index % 4), rng=rng)
                       for index in range(2 * ENGINES)]
        # One verdict more than a multiple of the queue depth, so that the queue head stops
        # away from its first slot.
        for connection in connections:
            await self.send(connection.handshake())
        await self.send([(connections[0].data(0, b"first"), connections[0].port_of(0))])
        await self.drain()

        # more segments than the egress queue of ndp_act holds, so verdicts back up
        traffic = []
        for _ in range(max(3, 96 // len(connections))):
            for connection in connections:
                payload = bytearray(rng.randrange(800, 1400))
                if rng.random() < 0.3:
                    at = rng.randrange(len(payload) - 8)
                    payload[at:at + 6] = b"attack"
                traffic.append((connection.data(0, bytes(payload)), connection.port_of(0)))
        self.bench.sink_backpressure(0.0)
        await self.send(traffic)

    def reached(self):
        dut = cocotb.top
        scan = dut.u_scan
        self.queue_held = known_or_zero(dut.verdict.valid) and not known_or_zero(dut.verdict.ready)
        self.slots_held = known_or_zero(scan.out_valid) & ~known_or_zero(scan.out_ready)
        self.reads_waiting = known_or_zero(scan.rd_req_valid) & ~known_or_zero(scan.rd_req_ready)
        self.head_slot = known_or_zero(scan.u_verdicts.rd_ptr)
        return bool(self.queue_held and self.slots_held and self.reads_waiting and self.head_slot)

    def describe(self):
        dut = cocotb.top
        buffer_held = known_or_zero(dut.scan_rd.req_valid) and not known_or_zero(dut.scan_rd.req_ready)
        hand_back = known_or_zero(dut.eng.done_valid) & ~known_or_zero(dut.eng.done_ready)
        return (f"verdict queue held {bool(self.queue_held)} at slot {self.head_slot}, slots held "
                f"{bin(self.slots_held).count('1')}, reads waiting "
                f"{bin(self.reads_waiting).count('1')}, buffer read held {bool(buffer_held)}, "
                f"hand-backs waiting {bin(hand_back).count('1')}")


@pyuvm.test()
class ResetOneCycleRetransTest(ResetInScanTest):
    """rst_n low at one rising edge while engines are in retransmission mode, after
    retransmissions of scanned segments were rescanned and before their engines take another
    job."""

    seed = 43
    client = "10.81.0.1"

    async def prepare(self, rng):
        connections = [Connection(f"10.81.{index}.2", f"10.81.{index}.3", 44000 + index, 80,
                                  ingress=(index % 4, 4 + index % 4), rng=rng)
                       for index in range(ENGINES)]
        for connection in connections:
            await self.send(connection.handshake())
        traffic, retransmissions = [], []
        for connection in connections:
            payload = bytes(rng.randrange(32, 127) for _ in range(rng.randrange(300, 900)))
            seq = connection.seq[0]
            traffic.append((connection.data(0, payload), connection.port_of(0)))
            frame = connection.build(0, "PA", payload=payload, seq=seq)
            retransmissions.append((frame, connection.port_of(0)))
        await self.send(traffic)
        await self.drain()
        await self.send(retransmissions)
        await self.drain()

    def reached(self):
        self.retrans = [index for index in range(ENGINES)
                        if known_or_zero(engine_scope(index).job_mode) == JM_RETRANS
                        and known_or_zero(engine_scope(index).ctx)]
        return bool(self.retrans)

    def describe(self):
        return f"engines in retransmission mode: {self.retrans}"


@pyuvm.test()
class ResetOneCycleHandBackTest(ResetInScanTest):
    """rst_n low at one rising edge while an engine offers the direction context of a finished
    service period to the dispatcher, which has not yet stored it."""

    seed = 47
    client = "10.82.0.1"

    async def prepare(self, rng):
        connections = [Connection(f"10.82.{index}.2", f"10.82.{index}.3", 45000 + index, 80,
                                  ingress=(index % 4, 4 + index % 4), rng=rng)
                       for index in range(ENGINES)]
        for connection in connections:
            await self.send(connection.handshake())
        await self.drain()
        traffic = []
        for connection in connections:
            payload = bytes(rng.randrange(32, 127) for _ in range(rng.randrange(100, 600)))
            traffic.append((connection.data(0, payload), connection.port_of(0)))
        await self.send(traffic)

    def reached(self):
        eng = cocotb.top.eng
        self.waiting = known_or_zero(eng.done_valid) & ~known_or_zero(eng.done_ready)
        return bool(self.waiting)

    def describe(self):
        engines = [index for index in range(ENGINES) if self.waiting >> index & 1]
        return f"engines offering a hand-back: {engines}"


# RESETS OF ONE EDGE IN A MIXED WORKLOAD

class InFlight:
    """Port state at the last mid-cycle sample, as BusyPorts keeps it, and the last register
    polls, for the record of a reset."""

    def __init__(self):
        self.rx = self.tx = self.alert = False
        self.loader_reads = self.table_reads = 0
        self.write_bursts = 0           # write bursts whose response is not in
        self.write_beats = 0
        self.tx_held = self.alert_held = False
        self.read_waiting = self.write_waiting = False
        self.irq = 0
        self.status = self.generation = None
        self.commands = []              # (name, cycle written)
        self.cleared_at = None

    def sample(self, dut):
        def taken(valid, ready):
            return raw(getattr(dut, valid)) and raw(getattr(dut, ready))

        def held(valid, ready):
            return bool(raw(getattr(dut, valid)) and not raw(getattr(dut, ready)))

        if taken("s_axis_rx_tvalid", "s_axis_rx_tready"):
            self.rx = not raw(dut.s_axis_rx_tlast)
        if taken("m_axis_tx_tvalid", "m_axis_tx_tready"):
            self.tx = not raw(dut.m_axis_tx_tlast)
        if taken("m_axis_alert_tvalid", "m_axis_alert_tready"):
            self.alert = not raw(dut.m_axis_alert_tlast)
        if taken("m_axi_arvalid", "m_axi_arready"):
            if raw(dut.m_axi_arid) & 0x20:
                self.loader_reads += 1
            else:
                self.table_reads += 1
        if taken("m_axi_rvalid", "m_axi_rready") and raw(dut.m_axi_rlast):
            if raw(dut.m_axi_rid) & 0x20:
                self.loader_reads -= 1
            else:
                self.table_reads -= 1
        if taken("m_axi_awvalid", "m_axi_awready"):
            self.write_bursts += 1
        if taken("m_axi_bvalid", "m_axi_bready"):
            self.write_bursts -= 1
        if taken("m_axi_wvalid", "m_axi_wready"):
            self.write_beats = 0 if raw(dut.m_axi_wlast) else self.write_beats + 1
        self.tx_held = held("m_axis_tx_tvalid", "m_axis_tx_tready")
        self.alert_held = held("m_axis_alert_tvalid", "m_axis_alert_tready")
        self.read_waiting = held("s_axil_rvalid", "s_axil_rready")
        self.write_waiting = held("s_axil_bvalid", "s_axil_bready")
        self.irq = raw(dut.irq)

    def describe(self, now):
        parts = [name for name, state in (("ingress frame open", self.rx),
                                          ("egress frame open", self.tx),
                                          ("alert open", self.alert),
                                          ("egress valid held", self.tx_held),
                                          ("alert valid held", self.alert_held),
                                          ("register read response waiting", self.read_waiting),
                                          ("register write response waiting", self.write_waiting),
                                          ("irq high", self.irq)) if state]
        parts.append(f"DRAM reads {self.table_reads} flow table and {self.loader_reads} loader")
        parts.append(f"write bursts {self.write_bursts} without response"
                     + (f", beat {self.write_beats} of one sent" if self.write_beats else ""))
        for name, cycle in self.commands:
            parts.append(f"{name} {now - cycle} cycles before")
        if self.status is not None:
            bits = [name for name, bit in (("clear busy", regs.STATUS_CLEAR_BUSY),
                                           ("load busy", regs.STATUS_LOAD_BUSY),
                                           ("scan halted", regs.STATUS_SCAN_HALTED))
                    if self.status & bit]
            parts.append(f"last STATUS {self.status:#x} ({', '.join(bits) or 'idle'})")
        if self.generation is not None:
            parts.append(f"last GENERATION {self.generation}")
        return ", ".join(parts)


@pyuvm.test()
class ResetOneCycleRandomTest(ResetTest):
    """Five resets of one edge, each at a random cycle of a workload that mixes traffic with
    misses and write-backs, an image load, a table clear, register accesses and egress and
    alert backpressure. After each reset the release checks, a bring-up and checked traffic."""

    reset_cycles = 1
    resets = 5
    bucket_log2 = 9 if SMALL else 11     # two buckets a cache set
    watchdog_cycles = 900000
    seed = 41

    async def body(self):
        bench = self.bench
        rng = random.Random(self.seed)
        self.records = []

        # Eight flows on each of five cache sets miss and write back, eight flows on other sets
        # stay cached for egress and alerts.
        crowd = crowded_sets(CACHE_SETS, 5, 8, per_bucket=4)
        self.crowd = aimed(bench.model, 40, crowd, rng)
        self.warm = aimed(bench.model, 8, distinct_sets(CACHE_SETS, avoid=list(crowd.sets)), rng,
                          net=20)
        self.full_image = full_size_dfa("rules_wide.txt").image()

        await self.checked_traffic(rng)
        for index in range(self.resets):
            await self.drain()
            await NdpTest.check(self)
            self.first_access = "write" if index % 2 == 0 else "read"
            await self.reset_in_workload(index, rng)

            await self.check_release()
            await self.bring_up_offered()
            bench.rx_gaps(self.rx_valid)
            bench.sink_backpressure(self.tx_ready)
            bench.dram.backpressure(self.dram_ready)
            await self.finish_connection()
            await self.checked_traffic(rng)
        for record in self.records:
            self.logger.info(record)

    def fresh(self, connection, rng):
        connection.seq = [rng.getrandbits(32), rng.getrandbits(32)]
        return connection

    def payload(self, rng, low, high):
        payload = bytearray(rng.randrange(low, high))
        if rng.random() < 0.35:
            at = rng.randrange(len(payload) - 8)
            payload[at:at + 6] = b"attack"
        return bytes(payload)

    async def checked_traffic(self, rng):
        traffic = []
        for connection in self.warm:
            traffic += self.fresh(connection, rng).handshake()
        for connection in self.crowd[:12]:
            self.fresh(connection, rng)
            traffic += connection.handshake() + [(connection.data(0, self.payload(rng, 40, 600)), 0)]
            traffic += connection.close()
        await self.send(traffic)

    # WORKLOAD AND RESET
    async def reset_in_workload(self, index, rng):
        bench = self.bench
        dut = cocotb.top
        reset_at = rng.randrange(300, 9000)
        load_at = rng.randrange(1, 6000)
        clear_at = rng.randrange(1, 3000)
        in_clear = rng.random() < 0.5
        clear_offset = rng.randrange(1, 1500)
        egress_ready = rng.uniform(0.2, 0.8)
        alert_ready = rng.uniform(0.05, 0.6)
        write_ready = rng.uniform(0.1, 0.6)
        register_rng = random.Random(rng.getrandbits(32))
        pause_rng = random.Random(rng.getrandbits(32))

        traffic = []
        for connection in self.crowd:
            traffic += self.fresh(connection, rng).handshake()
        for _ in range(3):
            for connection in self.crowd:
                traffic.append((connection.data(0, self.payload(rng, 200, 1400)), 0))
                other = rng.choice(self.warm)
                traffic.append((other.data(0, b"attack " + bytes(rng.randrange(600, 1400))), 0))

        # The image load and the table clear change outcomes that the model does not follow,
        # so the scoreboard is quiet until the reset empties it.
        scoreboard = self.env.scoreboard
        level = scoreboard.logger.level
        scoreboard.logger.setLevel(logging.CRITICAL)

        def pauses(ready_fraction):
            while True:
                yield pause_rng.random() > ready_fraction
        bench.sink_backpressure(egress_ready, alert_ready)
        set_pauses(bench.dram.write_if.w_channel, pauses(write_ready))
        responses = (bench.ctl.read_if.r_channel, bench.ctl.write_if.b_channel)
        for channel in responses:
            channel.set_pause_generator(pauses(0.7))
        await self.send(traffic)

        flight = InFlight()
        start = bench.cycle
        tasks = [cocotb.start_soon(self.poll_registers(register_rng, flight)),
                 cocotb.start_soon(self.image_load(load_at, flight)),
                 cocotb.start_soon(self.table_clear(clear_at, flight))]
        while bench.cycle - start < reset_at:
            await FallingEdge(dut.clk)
            flight.sample(dut)

        # Draining for the clear can outlast the window, so half of the resets are drawn from
        # the clear write instead.
        if in_clear:
            while not flight.cleared_at:
                if bench.cycle - start > 100000:
                    raise TestFailure("the table clear of the workload was never written")
                await FallingEdge(dut.clk)
                flight.sample(dut)
            while bench.cycle < flight.cleared_at + clear_offset:
                await FallingEdge(dut.clk)
                flight.sample(dut)

        # The waiting register accesses are flushed by the master's reset, so their tasks go
        # first.
        await RisingEdge(dut.clk)
        for task in tasks:
            task.cancel()
        for channel in responses:
            set_pauses(channel, None)
        cycle = bench.cycle
        record = (f"reset {index + 1} at cycle {cycle} ({get_sim_time('ns'):.3f} ns), "
                  f"{cycle - start} cycles into the workload: {flight.describe(cycle)}")
        self.records.append(record)
        self.logger.info(record + f"; {len(scoreboard.errors)} scoreboard mismatches dropped")
        await self.reset_now(f"10.80.{index}.1")
        scoreboard.logger.setLevel(level)

    async def image_load(self, at, flight):
        bench = self.bench
        await ClockCycles(cocotb.top.clk, at)
        bench.dram.write(IMAGE_BASE, self.full_image)
        await bench.write(regs.CMD, regs.CMD_LOAD)
        flight.commands.append(("image load", bench.cycle))

    async def table_clear(self, at, flight):
        bench = self.bench
        clk = cocotb.top.clk
        await ClockCycles(clk, at)

        # disable and wait for idle, as the clear requires
        await bench.enable(False)
        await bench.write(regs.TIMEOUT_HOLD, 0)
        flight.commands.append(("enable cleared", bench.cycle))
        while await bench.read(regs.FREE_CELLS) & 0xFFF != CELLS:
            await ClockCycles(clk, 50)

        await bench.write(regs.CMD, regs.CMD_CLEAR)
        flight.commands.append(("table clear", bench.cycle))
        flight.cleared_at = bench.cycle
        await bench.wait_status_clear(regs.STATUS_CLEAR_BUSY)
        await bench.enable()
        flight.commands.append(("enable set", bench.cycle))

    async def poll_registers(self, rng, flight):
        bench = self.bench
        while True:
            choice = rng.random()
            if choice < 0.35:
                flight.status = await bench.read(regs.STATUS)
            elif choice < 0.5:
                flight.generation = await bench.read(regs.GENERATION)
            elif choice < 0.6:
                await bench.read(regs.FREE_CELLS)
            elif choice < 0.7:
                await bench.read(regs.COUNTER + 4 * rng.randrange(2 * ndp.COUNTERS))
            elif choice < 0.8:
                await bench.write(regs.INT_MASK, rng.getrandbits(5))
            elif choice < 0.9:
                await bench.write(regs.INT_STATUS, rng.getrandbits(5))
            else:
                await bench.write(regs.CMD, regs.CMD_SNAPSHOT)
            await ClockCycles(cocotb.top.clk, rng.randrange(1, 40))
