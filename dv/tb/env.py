import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSink, AxiStreamSource)
from pyuvm import (uvm_analysis_port, uvm_component, uvm_driver, uvm_env, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer, uvm_test)

from model import dfa as dfa_model
from model import frames, ndp
from . import cycles, regs
from .cycles import CLOCK_PS  # the period tests import from here
from .dram import Dram, set_pauses
from .fast_io import quicken, quicken_source
from .rst_check import RstChecker
from .scoreboard import Scoreboard

SMALL = os.environ.get("NDP_BUILD", "large") == "small"
CELLS = 512 if SMALL else 2048
ENGINES = 4 if SMALL else 20
CACHE_SETS = 256 if SMALL else 1024
MSHRS = 8 if SMALL else 32
OOO_DIRECTIONS = 16 if SMALL else 64
CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases")

IMAGE_BASE = 0x0010_0000


def full_size_dfa(rules_file):
    """A rule set's DFA padded with unreachable states to 4,096 rows, the size the pause
    target is given for."""
    dfa = dfa_model.build_dfa(dfa_model.load_rules(os.path.join(CASES, rules_file)))
    while dfa.n_states < dfa_model.STATES:
        dfa.next_state.append([dfa.start] * dfa.n_classes)
        dfa.accept_rules.append([])
        dfa.mlist_first.append(0)
    return dfa


def stage_full_image(bench, rules_file="rules_wide.txt"):
    """A 4,096-state image written to DRAM, so the loader stages 640 rows before it pauses."""
    dfa = full_size_dfa(rules_file)
    bench.dram.write(IMAGE_BASE, dfa.image())
    loaded = dfa_model.read_image(dfa.image())
    loaded.source_rules = dfa.rules
    return loaded
BUCKET_BASE = 0x0100_0000
RECORD_BASE = 0x0200_0000
END_BASE = 0x0300_0000
IMAGE_BYTES = 64 * (165 + dfa_model.STATES)


def dram_regions(bucket_log2):
    """(name, first byte, end) of each table in the DRAM model for a bucket count."""
    return [("image", IMAGE_BASE, IMAGE_BASE + IMAGE_BYTES),
            ("buckets", BUCKET_BASE, BUCKET_BASE + (128 << bucket_log2)),
            ("records", RECORD_BASE, RECORD_BASE + (512 << bucket_log2)),
            ("end table", END_BASE, END_BASE + (32 << bucket_log2))]


def end_entry(flow_id):
    return END_BASE + 8 * flow_id


class TestFailure(AssertionError):
    pass


def new_model(hash_key=regs.HASH_KEY_DEFAULT):
    return ndp.Model(ndp.Config(hash_key=hash_key, cache_sets=CACHE_SETS,
                                ooo_directions=OOO_DIRECTIONS, ooo_pool_cells=CELLS // 4))


# SEQUENCE ITEMS

class FrameItem(uvm_sequence_item):
    def __init__(self, name="frame", frame=b"", port=0, mac_error=False, outcome=None):
        super().__init__(name)
        self.frame = bytes(frame)
        self.port = port
        self.mac_error = mac_error
        self.outcome = outcome
        self.index = None
        self.sent_cycle = None

    def __str__(self):
        return f"frame {self.index} port {self.port} {len(self.frame)} bytes"


class FrameSequence(uvm_sequence):
    def __init__(self, name="frames", frames=()):
        super().__init__(name)
        self.frames = list(frames)

    async def body(self):
        for entry in self.frames:
            entry = tuple(entry)
            frame, port = entry[:2]
            mac_error = entry[2] if len(entry) > 2 else False
            outcome = entry[3] if len(entry) > 3 else None
            item = FrameItem(frame=frame, port=port, mac_error=mac_error, outcome=outcome)
            await self.start_item(item)
            await self.finish_item(item)


class TimedSequence(uvm_sequence):
    """Hands each frame to the driver at its start cycle, with its outcome already predicted."""

    def __init__(self, name, entries, bench):
        super().__init__(name)
        self.entries = entries
        self.bench = bench

    async def body(self):
        bench = self.bench
        for frame, port, start, outcome in self.entries:
            ahead = start - bench.cycle
            if ahead > 0:
                await Timer(ahead * CLOCK_PS, unit="ps")
            item = FrameItem(frame=frame, port=port, outcome=outcome)
            await self.start_item(item)
            await self.finish_item(item)


# COMPONENTS

class IngressDriver(uvm_driver):
    """Predicts each frame with the model, then sends it on the ingress stream."""

    def build_phase(self):
        self.expected = uvm_analysis_port("expected", self)
        self.bench = None
        self.count = 0

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            item.index = self.count
            self.count += 1
            # a test that orders verdicts itself hands in the outcome
            if item.outcome is None:
                item.outcome = self.bench.model.process(item.frame, item.port, item.mac_error)
            self.bench.rsts.expect(item.outcome)
            self.expected.write(item)
            tuser = item.port << 1
            tuser_list = [tuser] * (len(item.frame) - 1) + [tuser | int(item.mac_error)]

            def sent(frame, item=item):
                item.sent_cycle = self.bench.cycle

            await self.bench.rx.send(AxiStreamFrame(item.frame, tuser=tuser_list, tx_complete=sent))
            self.seq_item_port.item_done()


class EgressMonitor(uvm_component):
    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.bench = None

    async def run_phase(self):
        while True:
            frame = await self.bench.tx.recv()
            tdest = frame.tdest[0] if isinstance(frame.tdest, list) else int(frame.tdest or 0)
            tuser = frame.tuser[0] if isinstance(frame.tuser, list) else int(frame.tuser or 0)
            self.bench.last_activity = self.bench.cycle
            if self.bench.rsts.claims(bytes(frame.tdata), int(tdest), int(tuser), self.scoreboard):
                # generated RSTs are checked by the RST checker; kept here for order and tshark
                self.scoreboard.egress_frames.append((bytes(frame.tdata), int(tdest), int(tuser),
                                                      self.bench.cycle))
                continue
            self.ap.write((bytes(frame.tdata), int(tdest), int(tuser), self.bench.cycle))


class AlertMonitor(uvm_component):
    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.bench = None

    async def run_phase(self):
        while True:
            frame = await self.bench.alert.recv()
            self.bench.last_activity = self.bench.cycle
            self.ap.write(bytes(frame.tdata))


class Bench:
    """Clock, reset, the AXI models of every port, and register-level helpers."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.last_activity = 0
        self.model = new_model()
        self.model.time_source = lambda: self.cycle
        self.rx = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_rx"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.tx = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_tx"), dut.clk, dut.rst_n,
                                reset_active_level=False)
        self.alert = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_alert"), dut.clk,
                                   dut.rst_n, reset_active_level=False)
        self.ctl = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                 reset_active_level=False)
        self.dram = Dram(dut, dut.clk, dut.rst_n, lambda: self.cycle)
        for model in (self.rx, self.tx, self.alert, self.ctl.write_if, self.ctl.read_if):
            model.log.setLevel("WARNING")
        quicken_source(self.rx)
        quicken(self.tx)
        quicken(self.alert)
        self.rsts = RstChecker()
        self.dfa = None
        self.image = None

    @property
    def cycle(self):
        return cycles.count()

    async def start(self):
        # Reset low before the first edge, so no checker samples rst_n at its random initial
        # value. It is driven high for a moment first, because the stream models start their
        # own loops only on a reset edge, which a random initial 0 would not give.
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        cycles.start(self.dut.clk)
        await self.reset()

    async def reset(self, cycles=10):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    # backpressure and gaps
    def rx_gaps(self, valid_fraction):
        def pauses():
            while True:
                yield self.rng.random() > valid_fraction
        set_pauses(self.rx, pauses() if valid_fraction < 1 else None)

    def rx_pattern(self, pattern):
        def pauses():
            while True:
                yield from pattern
        self.rx.set_pause_generator(pauses())

    def sink_backpressure(self, ready_fraction, alert_fraction=None):
        def pauses(fraction):
            while True:
                yield self.rng.random() > fraction
        for sink, fraction in ((self.tx, ready_fraction),
                               (self.alert, ready_fraction if alert_fraction is None else alert_fraction)):
            set_pauses(sink, pauses(fraction) if fraction < 1 else None)

    # registers
    async def write(self, address, value):
        await self.ctl.write_dword(address, value & 0xFFFFFFFF)

    async def read(self, address):
        return await self.ctl.read_dword(address)

    async def write64(self, address, value):
        await self.write(address, value & 0xFFFFFFFF)
        await self.write(address + 4, value >> 32)

    async def wait_status_clear(self, mask, limit=200000):
        start = self.cycle
        while True:
            status = await self.read(regs.STATUS)
            if not status & mask:
                return status
            if self.cycle - start > limit:
                raise TestFailure(f"STATUS {status:#x} still busy ({mask:#x}) after {limit} cycles")
            await ClockCycles(self.dut.clk, 20)

    async def configure(self, bucket_log2=8, class_host=0, policy=0, ttl_floor=0, quantum=2048):
        regions = dram_regions(bucket_log2)
        for index, (name, low, high) in enumerate(regions):
            if high > self.dram.size:
                raise TestFailure(f"the region of the {name} ends past the DRAM model")
            for other, other_low, other_high in regions[index + 1:]:
                if low < other_high and other_low < high:
                    raise TestFailure(f"the regions of the {name} and the {other} overlap")
        config = self.model.config
        config.bucket_log2, config.class_host, config.ttl_floor = bucket_log2, class_host, ttl_floor
        config.fail_closed = bool(policy & 1)
        config.midstream = policy >> 1 & 3
        config.quantum = quantum
        await self.write(regs.BUCKET_LOG2, bucket_log2)
        await self.write(regs.CLASS_HOST, class_host)
        await self.write(regs.POLICY, policy)
        await self.write(regs.TTL_FLOOR, ttl_floor)
        await self.write(regs.QUANTUM, quantum)
        await self.write64(regs.BUCKET_BASE, BUCKET_BASE)
        await self.write64(regs.RECORD_BASE, RECORD_BASE)
        await self.write64(regs.IMAGE_BASE, IMAGE_BASE)
        await self.write64(regs.END_BASE, END_BASE)
        for index in range(10):
            word = config.hash_key >> (288 - 32 * index) & 0xFFFFFFFF
            await self.write(regs.HASH_KEY + 4 * index, word)

    async def table_clear(self, dirty=True):
        # junk in the bucket array first, so a clear that misses a bucket shows up
        buckets = 1 << self.model.config.bucket_log2
        if dirty:
            self.dram.write(BUCKET_BASE, bytes([0xA5]) * (128 * buckets))
        await self.write(regs.CMD, regs.CMD_CLEAR)
        await self.wait_status_clear(regs.STATUS_CLEAR_BUSY)
        self.model.table_clear()
        leftover = self.dram.read(BUCKET_BASE, 128 * buckets)
        if any(leftover):
            raise TestFailure("table clear left a bucket not zero")

    async def load_image(self, rules_file="rules_basic.txt", dfa=None):
        if dfa is None:
            rules = dfa_model.load_rules(os.path.join(CASES, rules_file))
            dfa = dfa_model.build_dfa(rules)
        self.image = dfa.image()
        self.dram.write(IMAGE_BASE, self.image)
        generation = await self.read(regs.GENERATION)
        await self.write(regs.CMD, regs.CMD_LOAD)
        status = await self.wait_status_clear(regs.STATUS_LOAD_BUSY)
        if status & (regs.STATUS_LOAD_ERROR | regs.STATUS_SCAN_HALTED) or \
                not status & regs.STATUS_IMAGE_VALID:
            raise TestFailure(f"image load failed, STATUS {status:#x}")
        loaded = dfa_model.read_image(self.image)
        loaded.source_rules = dfa.rules
        self.dfa = loaded
        self.model.image_loaded(loaded)
        if await self.read(regs.GENERATION) != (generation + 1) & 0xFF:
            raise TestFailure("GENERATION did not advance by one")
        if await self.read(regs.START_STATE) != dfa.start:
            raise TestFailure("START_STATE differs from the image header")
        return dfa

    async def enable(self, on=True):
        await self.write(regs.CTRL, 1 if on else 0)

    async def counters(self):
        await self.write(regs.CMD, regs.CMD_SNAPSHOT)
        values = []
        for index in range(ndp.COUNTERS):
            low = await self.read(regs.COUNTER + 8 * index)
            high = await self.read(regs.COUNTER + 8 * index + 4)
            values.append(high << 32 | low)
        return values


class NdpEnv(uvm_env):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = IngressDriver("driver", self)
        self.egress_monitor = EgressMonitor("egress_monitor", self)
        self.alert_monitor = AlertMonitor("alert_monitor", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.driver.expected.connect(self.scoreboard.expected_input.analysis_export)
        self.egress_monitor.ap.connect(self.scoreboard.egress_input.analysis_export)
        self.alert_monitor.ap.connect(self.scoreboard.alert_input.analysis_export)

    def attach(self, bench):
        self.bench = bench
        for component in (self.driver, self.egress_monitor, self.alert_monitor):
            component.bench = bench
        self.egress_monitor.scoreboard = self.scoreboard


class NdpTest(uvm_test):
    """Brings the block up, runs body(), drains and checks. Tests override body()."""

    seed = 1
    watchdog_cycles = 400000
    rules_file = "rules_basic.txt"
    bucket_log2 = 8
    class_host = 0
    policy = 0
    ttl_floor = 0
    rx_valid = 0.9          # share of cycles with ingress tvalid offered
    tx_ready = 0.8          # share of cycles with egress and alert tready
    dram_ready = 0.9        # share of cycles each DRAM channel is ready

    def build_phase(self):
        self.env = NdpEnv("env", self)
        self.bench = Bench(cocotb.top, seed=self.seed)

    def connect_phase(self):
        self.env.attach(self.bench)

    async def run_phase(self):
        self.raise_objection()
        self.results = {}
        watchdog = cocotb.start_soon(self.watchdog())
        await self.bench.start()
        await self.bring_up()
        self.bench.rx_gaps(self.rx_valid)
        self.bench.sink_backpressure(self.tx_ready)
        self.bench.dram.backpressure(self.dram_ready)
        await self.body()
        await self.drain()
        await self.check()
        watchdog.cancel()
        self.drop_objection()

    async def watchdog(self):
        await ClockCycles(cocotb.top.clk, self.watchdog_cycles)
        raise TestFailure(f"watchdog: test still running after {self.watchdog_cycles} cycles")

    async def bring_up(self):
        bench = self.bench
        if await bench.read(regs.ID) != regs.ID_VALUE:
            raise TestFailure("ID register")
        await bench.configure(bucket_log2=self.bucket_log2, class_host=self.class_host,
                              policy=self.policy, ttl_floor=self.ttl_floor)
        await bench.table_clear()
        await bench.load_image(self.rules_file)
        await bench.enable()

    async def body(self):
        pass

    # EXPECTED OUTCOMES
    def outcome_of(self, frame):
        for item in reversed(self.env.scoreboard.outcomes):
            if item.frame == frame:
                return item.outcome
        raise TestFailure("frame not sent")

    def expect(self, entry, action, reason=frames.RSN_NONE):
        """The model's outcome of a sent entry, which must be the one the specification gives."""
        outcome = self.outcome_of(entry[0])
        if outcome.action != action or outcome.reason != reason:
            raise TestFailure(f"model gives {outcome.action} {frames.REASON_NAMES[outcome.reason]}, "
                              f"expected {action} {frames.REASON_NAMES[reason]}")
        self.chosen.append((entry, action, reason))
        return outcome

    async def send(self, frames):
        """frames: (bytes, port) or (bytes, port, mac_error) tuples, sent in order."""
        sequence = FrameSequence("frames", frames)
        await sequence.start(self.env.sequencer)

    async def drain(self, idle_cycles=3000, limit=200000):
        bench = self.bench
        scoreboard = self.env.scoreboard
        start = bench.cycle
        while True:
            await ClockCycles(cocotb.top.clk, 100)
            if bench.rx.idle() and scoreboard.outstanding() == 0:
                # frames that may have been dropped get time to show up all the same
                await ClockCycles(cocotb.top.clk, 1500 if scoreboard.optional_pending() else 200)
                return

            # an engine scans one byte a cycle, so a long segment is silent for that long
            allowance = idle_cycles + scoreboard.pending_bytes()
            if bench.cycle - max(bench.last_activity, start) > allowance and bench.rx.idle():
                return
            if bench.cycle - start > limit:
                return

    async def wait_cells(self, limit=40000):
        """Dropped frames leave no trace on egress, so wait for their cells instead."""
        start = self.bench.cycle
        while await self.bench.read(regs.FREE_CELLS) & 0xFFF != CELLS:
            if self.bench.cycle - start > limit:
                raise TestFailure(f"buffer cells not all free after {limit} cycles")
            await ClockCycles(cocotb.top.clk, 200)

    async def check(self, counters=True, cells=True):
        bench = self.bench
        scoreboard = self.env.scoreboard
        observed = await bench.counters() if counters else None
        scoreboard.final_check(bench.model, observed[ndp.CNT_ALERT_LOST] if observed else 0)
        self.logger.info(bench.dram.summary())
        scoreboard.tshark_check(os.path.join(os.getcwd(), f"{type(self).__name__}.pcap"))
        for text in bench.rsts.final(os.path.join(os.getcwd(), f"{type(self).__name__}-rst.pcap")):
            scoreboard.error(text)
        if cells:
            free = await bench.read(regs.FREE_CELLS) & 0xFFF
            expected = CELLS - bench.model.held_cells()
            if free != expected:
                scoreboard.error(f"FREE_CELLS {free} when idle, expected {expected}")
        if counters:
            self.check_counters(observed)
        if scoreboard.errors:
            raise TestFailure(f"{len(scoreboard.errors)} errors, first: {scoreboard.errors[0]}")

    def pair_problems(self, pairs, counts):
        """Problems of the RST pairs worked out by a test and of the counters it expects; the RST
        counter is two a pair unless the test set it."""
        problems = self.env.scoreboard.rst_pair_problems(pairs)
        counters = self.results["counters"]
        counts.setdefault(ndp.CNT_RST, 2 * len(pairs))
        for index, value in counts.items():
            if counters[index] != value:
                problems.append(f"counter {index} is {counters[index]}, expected {value}")
        return problems

    def check_counters(self, observed):
        scoreboard = self.env.scoreboard
        expected, flexible = scoreboard.expected_counters(self.bench.model)
        names = {ndp.CNT_RX: "rx", ndp.CNT_TX: "tx", ndp.CNT_HOST: "host", ndp.CNT_ALERT: "alerts",
                 ndp.CNT_ALERT_LOST: "alerts lost", ndp.CNT_RESTART: "restarts",
                 ndp.CNT_HIT: "hits", ndp.CNT_MISS: "misses", ndp.CNT_TABLE_ERROR: "table errors",
                 ndp.CNT_HELD: "held", ndp.CNT_AGED: "aged", ndp.CNT_RST: "RSTs"}

        def name_of(index):
            if index in names:
                return names[index]
            if index < ndp.CNT_HOST_BASE:
                return f"drop {frames.REASON_NAMES.get(index - 8)}"
            return f"host {frames.REASON_NAMES.get(index - 32)}"

        summary = [f"{name_of(index)} {value}/{expected[index]}" for index, value in enumerate(observed)
                   if value or expected[index]]
        self.logger.info("counters (block/model): " + ", ".join(summary)
                         + (f", {len(flexible)} free events" if flexible else ""))
        self.results["counters"] = observed

        # RSTs are predicted by the RST model, not here
        lost = observed[ndp.CNT_ALERT_LOST]
        indices = [index for index in list(names)[:6] + list(range(ndp.CNT_DROP_BASE, ndp.CNT_RST))
                   if index != ndp.CNT_ALERT_LOST
                   and not (index == ndp.CNT_ALERT and (scoreboard.optional_alerts or lost))]
        for index, value, predicted in scoreboard.counter_mismatches(observed, self.bench.model, indices):
            scoreboard.error(f"counter {index} ({name_of(index)}) {value}, expected {predicted}")
