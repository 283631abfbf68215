import random
import time

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from model import frames, ndp
from model.layout import FS_SYN_ONLY
from tb import regs
from tb.env import (CACHE_SETS, CELLS, ENGINES, SMALL, NdpTest, TestFailure,
                    TimedSequence)
from tb.fast_io import quicken, raw
from tb.traffic import (SYN_SERVER, Imix, aimed_fast, beats_of, crowded_sets, distinct_sets,
                        spread, v4_key)

LINE_RATE = 10e9 if SMALL else 50e9
FLOWS = 256 if SMALL else 1024
BACKLOGGED = 8 if SMALL else 32
LATENCY_ALLOWANCE = 96          # cycles over the payload bytes
POLL_CYCLES = 256               # FREE_CELLS sampling period

CELL_W = (CELLS - 1).bit_length()
ENTRY_W = (CACHE_SETS - 1).bit_length() + 2
LEN_W = 14
FRAME_CELLS_W = 6


# MONITORS

class TargetMonitor:
    """Per-cycle figures from the ingress and DRAM ports and the ports of ndp_disp in ndp_top.

    An engine is busy from the command that starts a service period to its
    release. Misses in flight are the flow-table read IDs (ID bit 5 clear) with
    a read burst between its address handshake and its last data beat.
    """

    def __init__(self, dut):
        self.dut = dut
        self.eng = dut.eng
        self.job_width = len(dut.job.data)
        self.cycles = 0
        self.stalls = 0
        self.queued = 0
        self.depth_max = 0
        self.depth_sum = 0
        self.direction_of = {}
        self.holder = {}
        self.bound = [None] * ENGINES
        self.since = [0] * ENGINES
        self.busy = [0] * ENGINES
        self.jobs = [0] * ENGINES
        self.services = 0
        self.reads = {}
        self.in_flight_max = 0
        self.in_flight_sum = 0
        self.errors = []
        self.running = True

    def enqueue(self, handle):
        text = handle._handle.get_signal_val_binstr()
        cell = int(text[:CELL_W], 2)
        position = CELL_W + LEN_W + FRAME_CELLS_W + 1
        entry = int(text[position:position + ENTRY_W], 2)
        self.direction_of[cell] = (text[position + ENTRY_W], entry, text[position + ENTRY_W + 1])
        self.queued += 1

    def dequeue(self, cell):
        self.queued -= 1
        direction = self.direction_of.pop(cell, None)
        if direction is None:
            self.errors.append(f"cycle {self.cycles}: cell {cell} left the dispatcher unqueued")
        return direction

    async def run(self):
        dut = self.dut
        eng = self.eng
        edge = RisingEdge(dut.clk)
        rx_valid, rx_ready = dut.s_axis_rx_tvalid, dut.s_axis_rx_tready
        job, reentry, drop = dut.job, dut.reentry, dut.disp_cmd
        job_valid, job_ready, reentry_valid, reentry_ready = job.valid, job.ready, reentry.valid, reentry.ready
        drop_valid, drop_ready = drop.valid, drop.ready
        cmd_valid, cmd_ready, release = eng.cmd_valid, eng.cmd_ready, eng.release_dir
        commands = [eng.cmd[engine] for engine in range(ENGINES)]
        ar_valid, ar_ready, ar_id = dut.m_axi_arvalid, dut.m_axi_arready, dut.m_axi_arid
        r_valid, r_ready, r_last, r_id = dut.m_axi_rvalid, dut.m_axi_rready, dut.m_axi_rlast, dut.m_axi_rid
        reads = self.reads
        while self.running:
            await edge
            self.cycles += 1

            # INGRESS
            if raw(rx_valid) and not raw(rx_ready):
                self.stalls += 1

            # DISPATCHER QUEUES
            if raw(job_valid) and raw(job_ready):
                self.enqueue(job.data)
            if raw(reentry_valid) and raw(reentry_ready):
                self.enqueue(reentry.data)
            if raw(drop_valid) and raw(drop_ready):
                self.dequeue(int(drop.data._handle.get_signal_val_binstr()[:CELL_W], 2))
            offered = raw(cmd_valid)
            taken = offered & raw(cmd_ready) if offered else 0
            engine = 0
            while taken:
                if taken & 1:
                    self.start(engine, commands[engine]._handle.get_signal_val_binstr())
                taken >>= 1
                engine += 1
            released = raw(release)
            engine = 0
            while released:
                if released & 1 and self.bound[engine] is not None:
                    self.holder[self.bound[engine]] = None
                    self.bound[engine] = None
                    self.busy[engine] += self.cycles - self.since[engine]
                released >>= 1
                engine += 1
            if self.queued > self.depth_max:
                self.depth_max = self.queued
            self.depth_sum += self.queued

            # FLOW-TABLE READS
            if raw(ar_valid) and raw(ar_ready):
                ident = raw(ar_id)
                if not ident & 0x20:
                    reads[ident] = reads.get(ident, 0) + 1
            if raw(r_valid) and raw(r_ready) and raw(r_last):
                ident = raw(r_id)
                if not ident & 0x20 and reads.get(ident):
                    reads[ident] -= 1
                    if not reads[ident]:
                        del reads[ident]
            if len(reads) > self.in_flight_max:
                self.in_flight_max = len(reads)
            self.in_flight_sum += len(reads)

        for engine, direction in enumerate(self.bound):
            if direction is not None:
                self.busy[engine] += self.cycles - self.since[engine]

    def start(self, engine, text):
        direction = self.dequeue(int(text[:CELL_W], 2))
        self.jobs[engine] += 1
        if direction is None or text[self.job_width] != "1":
            return
        other = self.holder.get(direction)
        if other is not None and other != engine:
            self.errors.append(f"cycle {self.cycles}: engines {other} and {engine} hold "
                               f"direction {direction}")
        self.holder[direction] = engine
        if self.bound[engine] is None:
            self.since[engine] = self.cycles
        self.bound[engine] = direction
        self.services += 1


class FreeCellPoller:
    """Lowest FREE_CELLS seen, read every POLL_CYCLES cycles."""

    def __init__(self, bench):
        self.bench = bench
        self.lowest = CELLS
        self.samples = 0
        self.running = True

    async def run(self):
        while self.running:
            free = await self.bench.read(regs.FREE_CELLS) & 0xFFF
            self.lowest = min(self.lowest, free)
            self.samples += 1
            await ClockCycles(cocotb.top.clk, POLL_CYCLES)


# LINE-RATE TARGETS

class TargetTest(NdpTest):
    """Established flows, then a line-rate IMIX, with every frame forwarded."""

    rx_valid = tx_ready = dram_ready = 1.0
    bucket_log2 = 12
    run_cycles = 200000
    syn_share = 0.0
    quiet_share = 0.0           # light flows kept silent for the context probe
    watchdog_cycles = 900000
    seed = 41

    def build_phase(self):
        super().build_phase()
        quicken(self.bench.tx)
        quicken(self.bench.alert)

    async def body(self):
        self.wall_start = time.monotonic()
        rng = random.Random(self.seed)
        light_count = FLOWS - BACKLOGGED
        light, backlogged = self.place(rng, light_count)
        self.flows = backlogged + light
        self.quiet = light[:int(light_count * self.quiet_share)]
        talking = light[len(self.quiet):]

        # handshakes at the full ingress rate
        handshakes = []
        for connection in backlogged + light:
            handshakes += connection.handshake()
        await self.send(handshakes)
        await self.drain()
        await self.before_run(rng)
        setup_wall = time.monotonic() - self.wall_start

        before = await self.bench.counters()
        generator = Imix(rng, backlogged, talking, LINE_RATE, syn_share=self.syn_share,
                         syn_bucket=self.syn_bucket(backlogged + light))
        start = self.bench.cycle + 200
        schedule = generator.schedule(self.run_cycles, start)
        entries = self.predict(schedule, generator.syn_frames)
        self.counts = generator.counts
        self.frames_run = len(entries)
        self.first_cycle = start
        self.last_start = schedule[-1][2]
        self.bytes_run = sum(len(frame) for frame, _, _ in schedule)

        self.monitor = TargetMonitor(cocotb.top)
        self.poller = FreeCellPoller(self.bench)
        watcher = cocotb.start_soon(self.monitor.run())
        polling = cocotb.start_soon(self.poller.run())
        run_wall = time.monotonic()
        await TimedSequence("imix", entries, self.bench).start(self.env.sequencer)
        await self.bench.rx.wait()
        await self.drain()
        self.monitor.running = False
        self.poller.running = False
        await watcher
        await polling
        self.run_wall = time.monotonic() - run_wall
        after = await self.bench.counters()
        self.delta = [late - early for late, early in zip(after, before)]
        await self.after_run(rng)
        self.logger.info(f"wall time: set-up {setup_wall:.0f} s, run {self.run_wall:.0f} s")

    def place(self, rng, light_count):
        """Light flows crowded eight to a cache set, backlogged flows one to a set of their own."""
        model = self.bench.model
        crowd = crowded_sets(CACHE_SETS, light_count // 8, 8)
        light = aimed_fast(model, light_count, crowd, rng, net=16)
        backlogged = aimed_fast(model, BACKLOGGED, distinct_sets(CACHE_SETS, set(crowd.sets)), rng,
                                net=32)
        return light, backlogged

    def syn_bucket(self, flows):
        return None

    async def before_run(self, rng):
        pass

    async def after_run(self, rng):
        pass

    def predict(self, schedule, syn_indices):
        """Outcomes of the run; every frame must be forwarded by the model, or the traffic is
        not what the target describes."""
        model = self.bench.model
        entries, refused = [], []
        syns = set(syn_indices)
        for index, (frame, port, start) in enumerate(schedule):
            outcome = model.process(frame, port)
            if outcome.action != "forward":
                refused.append((index, outcome.action, frames.REASON_NAMES[outcome.reason]))
            elif index not in syns and outcome.kind not in ("inorder", "empty"):
                refused.append((index, outcome.kind, "not in order"))
            entries.append((frame, port, start, outcome))
        if refused:
            raise TestFailure(f"the model does not forward {len(refused)} frames of the run in "
                              f"order, first {refused[:3]}")
        return entries

    def figures(self):
        monitor = self.monitor
        build = "small" if SMALL else "large"
        cycles = max(monitor.cycles, 1)
        span = self.last_start - self.first_cycle
        offered = self.bytes_run * 8 * 400e6 / max(span, 1) / 1e9
        latencies = [latency for item, latency in self.env.scoreboard.latencies]
        shares = [busy / cycles for busy in monitor.busy]
        self.logger.info(
            f"imix: {build} build, {self.frames_run} frames ({self.counts}) over {span} cycles, "
            f"{offered:.1f} Gb/s of frames without overhead, {LINE_RATE / 1e9:.0f} Gb/s with it, "
            f"{monitor.stalls} ingress stall cycles, "
            f"{self.delta[ndp.CNT_TX]} forwarded, {self.dropped()} dropped")
        self.logger.info(
            f"imix: DRAM read latency {self.bench.dram.read_if.latency} cycles, misses "
            f"{self.delta[ndp.CNT_MISS]}, hits {self.delta[ndp.CNT_HIT]}, misses in "
            f"flight max {monitor.in_flight_max} mean {monitor.in_flight_sum / cycles:.2f}, "
            f"packet buffer high-water {CELLS - self.poller.lowest} of {CELLS} cells "
            f"({self.poller.samples} samples), ingress to last egress beat max "
            f"{max(latencies, default=0)} cycles")
        self.logger.info("engine load: busy share per engine "
                         + " ".join(f"{share:.2f}" for share in shares))
        self.logger.info(
            f"engine load: busy share per engine min {min(shares):.3f} mean "
            f"{sum(shares) / len(shares):.3f} max {max(shares):.3f} over {cycles} cycles, "
            f"jobs per engine {min(monitor.jobs)} to {max(monitor.jobs)}, "
            f"{monitor.services} service periods")
        self.logger.info(f"queue depth: packets queued in the dispatcher max {monitor.depth_max}, "
                         f"mean {monitor.depth_sum / cycles:.1f}")

    def dropped(self):
        return sum(self.delta[ndp.CNT_DROP_BASE:ndp.CNT_DROP_BASE + frames.REASONS])

    async def check(self):
        await super().check()
        self.figures()
        self.logger.info(f"wall time: {time.monotonic() - self.wall_start:.0f} s in all")
        failures = list(self.monitor.errors)
        if self.monitor.stalls:
            failures.append(f"ingress stalled {self.monitor.stalls} cycles at the line rate")
        if self.dropped() or self.delta[ndp.CNT_HOST]:
            failures.append(f"{self.dropped()} frames dropped and {self.delta[ndp.CNT_HOST]} sent "
                            f"to the host during the run")
        if self.delta[ndp.CNT_TX] != self.frames_run:
            failures.append(f"{self.delta[ndp.CNT_TX]} frames forwarded of {self.frames_run}")
        if not self.monitor.services or not min(self.monitor.jobs):
            failures.append(f"an engine took no job: jobs per engine {self.monitor.jobs}")
        if not self.poller.samples:
            failures.append("FREE_CELLS was never read during the run")
        failures += self.target_failures()
        if failures:
            raise TestFailure("; ".join(failures))

    def target_failures(self):
        failures = []
        if not self.delta[ndp.CNT_MISS]:
            failures.append("no cache miss during the run")
        return failures


@pyuvm.test()
class ImixLineRateTest(TargetTest):
    """The line-rate IMIX of 1,024 flows (small build: 256), 32 (8) backlogged, over 200,000
    cycles, with misses of flows crowded into cache sets of a table larger than the cache."""


@pyuvm.test()
class RandomSynLineRateTest(TargetTest):
    """30% random-tuple SYNs among the line-rate IMIX: no established flow loses its context
    or a packet. Quiet flows carry a signature across the run."""

    run_cycles = 60000
    bucket_log2 = 9 if SMALL else 11      # two buckets a cache set
    syn_share = 0.3
    quiet_share = 0.125

    def place(self, rng, light_count):
        """Every flow in a bucket with one other, four to a cache set, and both buckets of the
        set in use."""
        flows = aimed_fast(self.bench.model, FLOWS, crowded_sets(CACHE_SETS, FLOWS // 4, 4), rng,
                           net=16)
        return flows[:light_count], flows[light_count:]

    def syn_bucket(self, flows):
        # Only tuples that land in a bucket of an established flow are drawn, so that
        # every SYN competes with established flows for its bucket.
        model = self.bench.model
        buckets = {model.bucket_of(v4_key(*connection.addr, *connection.tcp_port))
                   for connection in flows}

        def accept(client, client_port):
            return model.bucket_of(v4_key(client, SYN_SERVER, client_port, 443)) in buckets
        return accept

    async def before_run(self, rng):
        await self.send([(connection.data(0, b"01234att"), connection.port_of(0))
                         for connection in self.quiet])
        await self.drain()

    async def after_run(self, rng):
        # Every other flow sends once more too, so a flow that lost its context late in the
        # run still shows it as a pickup with a restart alert.
        quiet = set(map(id, self.quiet))
        await self.send([(connection.data(0, b"ack56789"), connection.port_of(0))
                         for connection in self.quiet]
                        + [(connection.data(0, b"012345"), connection.port_of(0))
                           for connection in self.flows if id(connection) not in quiet])
        await self.drain()
        probes = self.env.scoreboard.outcomes[-len(self.flows):][:len(self.quiet)]
        self.probe_alerts = sum(1 for item in probes
                                for alert in item.outcome.alerts if alert.kind == 1)

    def target_failures(self):
        failures = []
        model = self.bench.model
        lost = [victim for victim, key in model.taken_over if victim.state != FS_SYN_ONLY]
        if lost:
            failures.append(f"the model took over {len(lost)} ways that were not SYN-only")
        restarts = [alert for alert in self.env.scoreboard.observed_alerts if alert.kind == 2]
        if restarts:
            failures.append(f"{len(restarts)} restart alerts: an established flow lost its context")
        if self.probe_alerts != len(self.quiet):
            failures.append(f"{self.probe_alerts} of {len(self.quiet)} quiet flows predicted to "
                            f"match across the run")
        if not self.delta[ndp.CNT_MISS]:
            failures.append("no cache miss during the run")
        self.logger.info(f"imix: {self.counts['syn']} random SYNs of {self.frames_run} frames, "
                         f"{len(model.taken_over)} SYN-only ways taken over by the model, "
                         f"{self.probe_alerts} of {len(self.quiet)} quiet flows matched across "
                         f"the run, {len(self.flows)} flows sent after it")
        return failures


# CACHED SEGMENT LATENCY

class HandshakeClock:
    """Cycle of each ingress last-beat handshake and each egress first-beat handshake."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.last_in = []
        self.first_out = []
        self.running = True

    async def run(self):
        dut = self.dut
        inside = False
        while self.running:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if raw(dut.s_axis_rx_tvalid) and raw(dut.s_axis_rx_tready) \
                    and raw(dut.s_axis_rx_tlast):
                self.last_in.append(self.cycle)
            if raw(dut.m_axis_tx_tvalid) and raw(dut.m_axis_tx_tready):
                if not inside:
                    self.first_out.append(self.cycle)
                inside = not raw(dut.m_axis_tx_tlast)


@pyuvm.test()
class CachedLatencyTest(NdpTest):
    """An in-order 1,460-byte segment of a cached flow on an idle block, from the ingress
    handshake of its last beat to the egress handshake of its first beat."""

    rx_valid = tx_ready = dram_ready = 1.0
    samples = 3

    async def body(self):
        bench = self.bench
        rng = random.Random(3)
        connection = aimed_fast(bench.model, 1, spread(1), rng, net=80)[0]
        await self.send(connection.handshake() + [(connection.data(0, b"0123456789" * 10), 0)])
        await self.drain()
        target = 1460 + LATENCY_ALLOWANCE
        self.latencies = []
        self.failures = []
        for _ in range(self.samples):
            frame = connection.data(0, bytes(rng.choice(b"0123456789") for _ in range(1460)))
            before = await bench.counters()
            clock = HandshakeClock(cocotb.top)
            watcher = cocotb.start_soon(clock.run())
            await self.send([(frame, 0)])
            await self.drain()
            clock.running = False
            await watcher
            after = await bench.counters()
            if (after[ndp.CNT_HIT] - before[ndp.CNT_HIT], after[ndp.CNT_MISS] - before[ndp.CNT_MISS]) \
                    != (1, 0):
                self.failures.append("the segment did not hit the cache")
            if len(clock.last_in) != 1 or len(clock.first_out) != 1:
                self.failures.append(f"{len(clock.last_in)} frames in and {len(clock.first_out)} "
                                     f"out while one segment was measured")
                continue
            self.latencies.append(clock.first_out[0] - clock.last_in[0])
        self.logger.info(f"1,460-byte segment of {beats_of(frame)} beats, last beat in to first "
                         f"beat out {self.latencies} cycles, target {target}")
        if self.latencies:
            self.logger.info(f"latency: {max(self.latencies)} cycles")
        if not self.latencies or max(self.latencies) > target:
            self.failures.append(f"latency {self.latencies} cycles over the target {target}")

    async def check(self):
        await super().check()
        if self.failures:
            raise TestFailure("; ".join(self.failures))
