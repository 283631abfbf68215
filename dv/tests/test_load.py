import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from tb.env import CACHE_SETS, CELLS, ENGINES, SMALL, NdpTest, TestFailure
from tb.traffic import Connection, v4_address

CELL_W = (CELLS - 1).bit_length()
ENTRY_W = (CACHE_SETS - 1).bit_length() + 2
LEN_W = 14
FRAME_CELLS_W = 6

# cycles the dispatcher may go without starting a service period while an
# engine is free and a direction is ready (one scan-part load)
DISPATCH_ALLOWANCE = 64

# payload of a backlogged direction over the run, far above any light one
BACKLOGGED_BYTES = 8192

# payload of each backlogged segment
SEGMENT_BYTES = 1460


def bits(handle):
    return str(handle.value)


def job_fields(text):
    """Buffer handle, frame length and direction (pseudo, entry, dir) of a job_t, MSB first."""
    handle = int(text[:CELL_W], 2)
    length = int(text[CELL_W:CELL_W + LEN_W], 2)
    position = CELL_W + LEN_W + FRAME_CELLS_W + 1
    entry = int(text[position:position + ENTRY_W], 2)
    pseudo = text[position + ENTRY_W] == "1"
    direction = text[position + ENTRY_W + 1] == "1"
    return handle, length, (pseudo, entry, direction)


def as_int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class DispatchMonitor:
    """Follows every direction through the dispatcher by the ports of ndp_disp in ndp_top.

    A direction is ready while it has queued packets and no engine holds it.
    An engine holds a direction from the command that starts a service period
    to its release strobe.
    """

    def __init__(self, dut):
        self.dut = dut
        self.eng = dut.eng
        self.job_width = len(dut.job.data)
        self.cmd_width = len(self.eng.cmd[0])
        self.start_bit = self.cmd_width - self.job_width - 1
        self.direction_of = {}
        self.queued = {}
        self.holder = {}
        self.bound = [None] * ENGINES
        self.busy = [0] * ENGINES
        self.backlogged_busy = [0] * ENGINES
        self.backlogged_cycles = 0
        self.served = [set() for _ in range(ENGINES)]
        self.engines_of = {}
        self.bytes = {}
        self.periods = {}
        self.period_jobs = [0] * ENGINES
        self.longest_period = {}
        self.cycles = 0
        self.depth_max = 0
        self.depth_sum = 0
        self.ready_max = 0
        self.starved = 0
        self.starved_run = 0
        self.starved_longest = 0
        self.errors = []
        self.running = True

    def enqueue(self, text):
        handle, length, direction = job_fields(text)
        self.direction_of[handle] = direction
        self.bytes[direction] = self.bytes.get(direction, 0) + length
        self.queued[direction] = self.queued.get(direction, 0) + 1

    def dequeue(self, handle):
        direction = self.direction_of.pop(handle, None)
        if direction is None:
            self.errors.append(f"cycle {self.cycles}: handle {handle} left the dispatcher unqueued")
            return None
        self.queued[direction] -= 1
        return direction

    async def run(self):
        dut = self.dut
        eng = self.eng
        depth = 0
        ready = 0
        while self.running:
            await RisingEdge(dut.clk)
            self.cycles += 1
            changed = False
            started = False

            # QUEUE IN
            if as_int(dut.job.valid) and as_int(dut.job.ready):
                self.enqueue(bits(dut.job.data))
                changed = True
            if as_int(dut.reentry.valid) and as_int(dut.reentry.ready):
                self.enqueue(bits(dut.reentry.data))
                changed = True

            # QUEUE OUT: to an engine or dropped by the dispatcher
            taken = as_int(eng.cmd_valid) & as_int(eng.cmd_ready)
            for engine in range(ENGINES):
                if taken >> engine & 1:
                    text = bits(eng.cmd[engine])
                    direction = self.dequeue(int(text[:CELL_W], 2))
                    if direction is not None and text[self.cmd_width - 1 - self.start_bit] == "1":
                        other = self.holder.get(direction)
                        if other is not None and other != engine:
                            self.errors.append(f"cycle {self.cycles}: engines {other} and {engine} "
                                               f"hold direction {direction}")
                        self.holder[direction] = engine
                        self.bound[engine] = direction
                        self.served[engine].add(direction)
                        self.engines_of.setdefault(direction, set()).add(engine)
                        self.periods[direction] = self.periods.get(direction, 0) + 1
                        self.period_jobs[engine] = 0
                        started = True
                    if direction is not None:
                        self.period_jobs[engine] += 1
                        self.longest_period[direction] = max(self.longest_period.get(direction, 0),
                                                             self.period_jobs[engine])
                    changed = True
            if as_int(dut.disp_cmd.valid) and as_int(dut.disp_cmd.ready):
                self.dequeue(int(bits(dut.disp_cmd.data)[:CELL_W], 2))
                changed = True
            released = as_int(eng.release_dir)
            for engine in range(ENGINES):
                if released >> engine & 1 and self.bound[engine] is not None:
                    self.holder[self.bound[engine]] = None
                    self.bound[engine] = None
                    changed = True

            # FIGURES
            if changed:
                depth = sum(self.queued.values())
                ready = sum(1 for direction, count in self.queued.items()
                            if count and self.holder.get(direction) is None)
            free = sum(1 for direction in self.bound if direction is None)
            self.depth_max = max(self.depth_max, depth)
            self.depth_sum += depth
            self.ready_max = max(self.ready_max, ready)
            for engine, direction in enumerate(self.bound):
                if direction is not None:
                    self.busy[engine] += 1
            if ready:
                self.backlogged_cycles += 1
                for engine, direction in enumerate(self.bound):
                    if direction is not None:
                        self.backlogged_busy[engine] += 1
            if free and ready:
                self.starved += 1
            if free and ready and not started:
                self.starved_run += 1
                self.starved_longest = max(self.starved_longest, self.starved_run)
            else:
                self.starved_run = 0


@pyuvm.test()
class LoadSpreadTest(NdpTest):
    """Backlogged flows at full ingress rate among light ones: every engine works, and each
    backlogged direction yields its engine after a quantum."""

    rx_valid = tx_ready = dram_ready = 1.0
    watchdog_cycles = 200000
    backlogged = 8 if SMALL else 32
    light = 8 if SMALL else 32
    segments = 8

    async def body(self):
        rng = random.Random(31)
        heavy = [Connection(v4_address(index + 1, (10, 90, 0, 0)),
                            v4_address(index + 1, (10, 91, 0, 0)), 5000 + index, 80, rng=rng)
                 for index in range(self.backlogged)]
        light = [Connection(v4_address(index + 1, (10, 92, 0, 0)),
                            v4_address(index + 1, (10, 93, 0, 0)), 6000 + index, 443, rng=rng)
                 for index in range(self.light)]
        handshakes = []
        for connection in heavy + light:
            handshakes += connection.handshake()
        await self.send(handshakes)
        await self.drain()

        # the backlogged flows send full segments back to back, the light ones a short
        # segment and its ACK now and then
        traffic = []
        for round_index in range(self.segments):
            for connection in heavy:
                payload = bytes(rng.choice(b"0123456789 ") for _ in range(1460))
                traffic.append((connection.data(0, payload), connection.port_of(0)))
                if rng.random() < 0.3:
                    other = rng.choice(light)
                    traffic.append((other.data(0, b"light %d" % round_index), other.port_of(0)))
                    traffic.append((other.ack(1), other.port_of(1)))
        for connection in heavy:
            traffic.append((connection.ack(1), connection.port_of(1)))

        self.monitor = DispatchMonitor(cocotb.top)
        watcher = cocotb.start_soon(self.monitor.run())
        await self.send(traffic)
        await self.drain()
        self.monitor.running = False
        await watcher
        self.report()

    def report(self):
        monitor = self.monitor
        cycles = monitor.cycles
        window = monitor.backlogged_cycles
        shares = [busy / window for busy in monitor.backlogged_busy] if window else []
        self.logger.info(f"engine load: busy cycles per engine {monitor.busy} over {cycles} cycles")
        if shares:
            self.logger.info(f"engine load: with a direction ready ({window} "
                             f"cycles) busy share min {min(shares):.3f}, "
                             f"max {max(shares):.3f}")
        self.logger.info(f"queue depth: packets queued in the dispatcher max {monitor.depth_max}, "
                         f"mean {monitor.depth_sum / max(cycles, 1):.1f}, ready directions max "
                         f"{monitor.ready_max}")
        self.logger.info(f"engine free while a direction was ready: {monitor.starved} cycles, "
                         f"longest stretch without a service start {monitor.starved_longest}")
        directions = [len(served) for served in monitor.served]
        self.logger.info(f"directions served per engine {directions}")

        heavy = {direction: engines for direction, engines in monitor.engines_of.items()
                 if monitor.bytes.get(direction, 0) >= BACKLOGGED_BYTES}
        moves = sorted(len(engines) for engines in heavy.values())
        periods = sorted(monitor.periods[direction] for direction in heavy)
        if heavy:
            self.logger.info(f"{len(heavy)} backlogged directions, each served in {periods[0]} to "
                             f"{periods[-1]} service periods on {moves[0]} to {moves[-1]} engines")

        failures = list(monitor.errors)
        if monitor.starved_longest > DISPATCH_ALLOWANCE:
            failures.append(f"no service period started for {monitor.starved_longest} cycles while "
                            f"an engine was free and a direction ready (allowance "
                            f"{DISPATCH_ALLOWANCE})")
        if window < 1000:
            failures.append(f"only {window} cycles with a direction ready")
        elif min(shares) < 0.9:
            failures.append(f"an engine was busy {min(shares):.3f} of the backlogged window")
        if len(heavy) != self.backlogged:
            failures.append(f"{len(heavy)} directions carried {BACKLOGGED_BYTES} bytes or more, "
                            f"expected the {self.backlogged} backlogged ones")
        if min(directions) < 2:
            failures.append(f"an engine served fewer than two directions: {directions}")
        # An engine yields a direction once it has served QUANTUM payload bytes, so a service
        # period of a backlogged direction holds at most this many full segments. Which engine
        # takes the direction next is not specified, so it may stay on one engine.
        quantum = self.bench.model.config.quantum
        longest = -(-quantum // SEGMENT_BYTES)
        if heavy:
            most = max(monitor.longest_period.get(direction, 0) for direction in heavy)
            self.logger.info(f"at most {most} segments in a service period of a backlogged "
                             f"direction (bound {longest})")
        for direction in heavy:
            jobs = monitor.longest_period.get(direction, 0)
            if jobs > longest:
                failures.append(f"direction {direction} took {jobs} segments in one service period, "
                                f"at most {longest} for a quantum of {quantum} bytes")
        if failures:
            raise TestFailure("; ".join(failures))
