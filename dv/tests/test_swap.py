import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from model import dfa as dfa_model
from model import frames, ndp
from tb import regs
from tb.env import IMAGE_BASE, SMALL, NdpTest, TestFailure, full_size_dfa
from tb.scoreboard import alert_key
from tb.traffic import Connection

PAUSE_LIMIT = 4300                          # cycles, the specification's swap pause
LINE_RATE = 10e9 if SMALL else 50e9
BEAT_RATE = 512 * 400e6                     # bits a cycle at the ingress port
IMIX = ((6, 7), (540, 4), (1460, 1))        # payload bytes and weight (60, 594, 1514-byte frames)
DIGITS = b"0123456789"                      # no rule of the basic set matches digits


def payload(rng, size):
    return bytes(rng.choice(DIGITS) for _ in range(size))


def imix_size(rng):
    sizes = [size for size, weight in IMIX for _ in range(weight)]
    return rng.choice(sizes)


class PauseMonitor:
    """Cycles in which the loader asserts its pause request, and the engines that hold a job
    taken during it when it falls."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.pauses = []              # (first cycle, last cycle, engines holding a job)
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        tab = self.dut.tab
        engines = self.dut.eng
        start = None
        holding = 0
        while True:
            await FallingEdge(self.dut.clk)
            requested = int(tab.pause_req.value)
            if requested and start is None:
                start = self.bench.cycle
                holding = 0
            elif not requested and start is not None:
                self.pauses.append((start, self.bench.cycle - 1, holding))
                start = None

            # A command is offered only to a ready engine, so a job waiting at an engine is
            # one it took during the pause and has not released.
            if start is not None:
                holding &= ~int(engines.release_dir.value)
                holding |= int(engines.cmd_valid.value) & int(engines.cmd_ready.value)

    def longest(self):
        return max((last - first + 1 for first, last, _ in self.pauses), default=0)


class SwapTest(NdpTest):
    tx_ready = 1.0
    dram_ready = 1.0
    watchdog_cycles = 600000
    flow_count = 32
    syn_share = 0.0
    window_cycles = 12000
    traffic_at_pause = False

    def line_rate_gaps(self):
        self.bench.rx_gaps(LINE_RATE / BEAT_RATE)

    async def establish(self, rng):
        self.flows = []
        for index in range(self.flow_count):
            connection = Connection(f"10.70.{index}.1", f"10.70.{index}.2", 45000 + index, 80,
                                    ingress=(2 * (index % 4), 2 * (index % 4) + 1), rng=rng)
            self.flows.append(connection)
            await self.send(connection.handshake()
                            + [(connection.data(0, payload(rng, 100)), connection.port_of(0)),
                               (connection.data(1, payload(rng, 100)), connection.port_of(1)),
                               (connection.ack(0), connection.port_of(0))])
        await self.drain()

    def background(self, rng, cycles):
        """Cached IMIX at line rate, with random-tuple SYNs as the given share of packets."""
        target = cycles * LINE_RATE / 400e6 / 8
        traffic, total, syns = [], 0, []
        while total < target:
            if rng.random() < self.syn_share:
                client = f"10.{128 + rng.randrange(64)}.{rng.randrange(256)}.{rng.randrange(1, 255)}"
                connection = Connection(client, "10.71.0.1", rng.randrange(1024, 65535), 443, rng=rng)
                frame = connection.syn()
                syns.append(len(traffic))
                traffic.append((frame, 0))
            else:
                connection = rng.choice(self.flows)
                end = rng.randrange(2)
                size = imix_size(rng)
                frame = connection.data(end, payload(rng, size), ack=connection.seq[1 - end])
                traffic.append((frame, connection.port_of(end)))
            total += len(frame) + 20
        # every stored direction gets one packet after the swap, so each restart alert is due
        for connection in self.flows:
            traffic += [(connection.ack(0), connection.port_of(0)), (connection.ack(1), connection.port_of(1))]
        return traffic, syns

    def predict(self, traffic, syns=()):
        """Outcomes of the frames sent while the swap runs, all taken as decided after it."""
        model = self.bench.model
        outcomes = [model.process(frame, port) for frame, port in traffic]
        # a SYN looked up before the generation advances stores the old one and restarts
        scoreboard = self.env.scoreboard
        for index in syns:
            outcome = outcomes[index]
            segment = outcome.segment
            if outcome.flow is None or segment is None:
                continue
            alert = ndp.Alert(kind=2, dir=segment.dir, port=segment.port,
                              gen=model.config.generation, flow_id=outcome.flow.flow_id)
            scoreboard.optional_alerts[alert_key(alert)] += 1
            self.optional_restarts += 1
        return [(frame, port, False, outcome) for (frame, port), outcome in zip(traffic, outcomes)]

    async def swap(self, planned, before=()):
        """Load the same image again while planned frames flow; the model already switched."""
        bench = self.bench
        dut = cocotb.top
        self.monitor = PauseMonitor(dut, bench)
        generation = await bench.read(regs.GENERATION)
        if before:
            bench.rx_gaps(1.0)
            await self.send(before)
            await bench.rx.wait()
        self.line_rate_gaps()
        stalls = []

        async def count_stalls():
            while True:
                await FallingEdge(dut.clk)
                if int(dut.s_axis_rx_tvalid.value) and not int(dut.s_axis_rx_tready.value):
                    stalls.append(bench.cycle)
        counter = cocotb.start_soon(count_stalls())
        self.load_cycle = bench.cycle
        await bench.write(regs.CMD, regs.CMD_LOAD)
        if self.traffic_at_pause:
            while not int(dut.tab.pause_req.value):
                await FallingEdge(dut.clk)
        sender = cocotb.start_soon(self.send(planned))
        status = await bench.wait_status_clear(regs.STATUS_LOAD_BUSY, limit=100000)
        if status & regs.STATUS_LOAD_ERROR or not status & regs.STATUS_IMAGE_VALID:
            raise TestFailure(f"image load under traffic failed, STATUS {status:#x}")
        if await bench.read(regs.GENERATION) != (generation + 1) & 0xFF:
            raise TestFailure("GENERATION did not advance by one")
        await sender
        await bench.rx.wait()
        counter.cancel()
        self.stalls = len(stalls)
        await self.drain()
        self.monitor.task.cancel()

    def reload_model(self):
        model = self.bench.model
        dfa = full_size_dfa(self.rules_file)
        loaded = dfa_model.read_image(dfa.image())
        loaded.source_rules = dfa.rules
        self.bench.dram.write(IMAGE_BASE, dfa.image())
        model.image_loaded(loaded)
        self.bench.dfa = loaded

    def report_pause(self):
        pauses = self.monitor.pauses
        if not pauses:
            raise TestFailure("no scan pause was seen on the table-write interface")
        first, last, waiting = pauses[0]
        length = self.monitor.longest()
        self.logger.info(f"swap pause: {length} cycles ({len(pauses)} pauses, first from cycle "
                         f"{first}, {first - self.load_cycle} cycles after the load command), "
                         f"ingress stall cycles {self.stalls}")
        return length

    def check_counters(self, observed):
        # restarts of SYNs looked up during the pause are allowed on top of the model's count
        expected = self.bench.model.counters
        extra = observed[ndp.CNT_RESTART] - expected[ndp.CNT_RESTART]
        if 0 <= extra <= self.optional_restarts:
            observed = list(observed)
            observed[ndp.CNT_RESTART] = expected[ndp.CNT_RESTART]
        super().check_counters(observed)

    async def body(self):
        self.optional_restarts = 0
        rng = random.Random(self.seed + 70)
        await self.establish(rng)
        await self.scenario(rng)

    async def scenario(self, rng):
        traffic, syns = self.background(rng, self.window_cycles)
        self.reload_model()
        planned = self.predict(traffic, syns)
        refused = [outcome.reason for *_, outcome in planned if outcome.action != "forward"]
        if refused:
            raise TestFailure(f"{len(refused)} frames of the swap traffic are not forwarded by the "
                              f"model (reasons {sorted(set(refused))}), so no drop is not shown")
        await self.swap(planned)

    async def check(self):
        await super().check()
        length = self.report_pause()
        if length > PAUSE_LIMIT:
            raise TestFailure(f"swap pause {length} cycles, over the specification's {PAUSE_LIMIT}")
        if self.stalls:
            raise TestFailure(f"ingress stalled {self.stalls} cycles at line rate during the swap")
        lost = self.results["counters"][ndp.CNT_ALERT_LOST]
        if lost:
            raise TestFailure(f"{lost} alerts lost with the alert sink at full rate")


@pyuvm.test()
class SwapPauseCachedTest(SwapTest):
    """Swap pause with cached IMIX traffic at line rate, restart alerts counted (B1, B4)."""


@pyuvm.test()
class SwapPauseRandomSynTest(SwapTest):
    """Swap pause with 30% random-tuple SYNs competing for DRAM reads (B1, C1)."""

    syn_share = 0.3
    bucket_log2 = 12


@pyuvm.test()
class SwapMidScanTest(SwapTest):
    """A swap while a long packet is scanned and a long retransmission is rescanned, with a job
    waiting at an engine as the pause ends, and records written before the swap resent after
    it (L3)."""

    flow_count = 8
    window_cycles = 9000

    # Hold the traffic until the pause starts. The loader stages rows for several hundred
    # cycles first, and traffic sent in that time keeps every engine of the small build busy
    # into the pause, so no engine is free to take a job while paused.
    traffic_at_pause = True

    async def scenario(self, rng):
        long_flow = Connection("10.72.0.1", "10.72.0.2", 45500, 80, rng=rng)
        resend_flow = Connection("10.72.1.1", "10.72.1.2", 45501, 80, rng=rng)
        record_flow = Connection("10.72.2.1", "10.72.2.2", 45502, 80, rng=rng)
        await self.send(long_flow.handshake() + resend_flow.handshake() + record_flow.handshake())
        first = resend_flow.seq[0]
        original = payload(rng, 8000)
        await self.send([(resend_flow.data(0, original), 0)])
        record_start = record_flow.seq[0]
        pieces = [payload(rng, 300), payload(rng, 500)]
        await self.send([(record_flow.data(0, piece), 0) for piece in pieces])
        await self.drain()

        # the long packet ends in a signature, so its alert shows which table scanned it
        self.long_frame = long_flow.data(0, payload(rng, 7990) + b"attack")
        before = [(self.long_frame, 0), (resend_flow.build(0, "PA", payload=original, seq=first), 0)]
        traffic, _ = self.background(rng, self.window_cycles)
        altered = bytearray(pieces[0] + pieces[1])
        altered[10] ^= 1
        traffic += [(record_flow.build(0, "PA", payload=pieces[0] + pieces[1], seq=record_start), 0),
                    (record_flow.build(0, "PA", payload=bytes(altered), seq=record_start), 0),
                    (record_flow.ack(1), 1)]
        self.reload_model()
        planned_before = self.predict(before)
        planned = self.predict(traffic)
        kinds = [entry[3].kind for entry in planned_before]
        if kinds != ["inorder", "retrans"]:
            raise TestFailure(f"model classes the packets in the swap as {kinds}")
        resent = [entry[3] for entry in planned[-3:-1]]
        if [outcome.action for outcome in resent] != ["forward", "drop"] or \
                not any(alert.kind == 2 for alert in resent[0].alerts):
            raise TestFailure("model does not rescan the old records as a flagged restart")
        await self.swap(planned, before=planned_before)

    async def check(self):
        if not self.monitor.pauses:
            raise TestFailure("no scan pause was seen on the table-write interface")
        first, last, holding = self.monitor.pauses[0]
        sent = [item for item in self.env.scoreboard.outcomes if item.frame == self.long_frame]
        left = [cycle for frame, _, _, cycle in self.env.scoreboard.egress_frames
                if frame == self.long_frame]
        self.logger.info(f"long packet in at cycle {sent[0].sent_cycle}, out at {left}, pause "
                         f"{first}..{last}, engines holding a job taken in the pause {holding:#x}")
        await super().check()
        if not left or left[0] <= last or sent[0].sent_cycle is None or sent[0].sent_cycle >= first:
            raise TestFailure("the long packet was not in the block across the pause")
        if not holding:
            raise TestFailure("no job was waiting at an engine as the pause ended")
