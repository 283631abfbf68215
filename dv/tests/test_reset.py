import logging
import random

import cocotb
import pyuvm
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

from model import ndp
from tb import regs
from tb.dram import set_pauses
from tb.env import (CACHE_SETS, CELLS, ENGINES, IMAGE_BASE, MSHRS, SMALL, FrameItem, NdpTest,
                    TestFailure, full_size_dfa, new_model)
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

        await self.check_release()
        await self.bring_up_offered()
        bench.rx_gaps(self.rx_valid)
        bench.sink_backpressure(self.tx_ready)
        bench.dram.backpressure(self.dram_ready)
        await self.finish_connection()
        for connection in connections[:12]:
            connection.seq = [rng.getrandbits(32), rng.getrandbits(32)]
            await self.send(connection.handshake() + [(connection.data(0, b"attack after reset"), 0)]
                            + connection.close())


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
