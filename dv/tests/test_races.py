import copy
import ipaddress
from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, Lock

from model import dfa as dfa_model
from model import frames, ndp
from model.frames import RSN_OOO_POOL, RSN_OOO_TABLE
from tb import regs
from tb.dram import Fault
from tb.env import (BUCKET_BASE, CACHE_SETS, CELLS, IMAGE_BASE, MSHRS, RECORD_BASE, SMALL,
                    NdpTest, TestFailure, stage_full_image)
from tb.scoreboard import alert_key
from tb.traffic import Connection

DIGITS = b"0123456789"                  # no rule of either rule set matches digits
PAUSE_LIMIT = 4300                      # cycles, the specification's swap pause
JUMBO_PAYLOAD = 9216 - 54               # largest TCP payload of an untagged IPv4 frame


def digits(size, offset=0):
    return bytes(DIGITS[(offset + index) % 10] for index in range(size))


def flow_key(connection):
    """Canonical key of a connection, as the parser forms it."""
    addresses = [frames.mapped_v4(int(ipaddress.IPv4Address(address))) for address in connection.addr]
    ends = [(addresses[end], connection.tcp_port[end]) for end in (0, 1)]
    source, dest = ends
    if source[0] << 16 | source[1] <= dest[0] << 16 | dest[1]:
        return (source[0], dest[0], source[1], dest[1])
    return (dest[0], source[0], dest[1], source[1])


def find_flows(model, count, accept, network, first_port=20000, limit=200000, per_bucket=1):
    """Connections of one server whose buckets accept() takes, at most per_bucket a bucket."""
    found, used = [], Counter()
    for index in range(limit):
        port = first_port + index % 40000
        client = f"10.{network}.{index // 40000}.1"
        connection = Connection(client, f"10.{network}.200.2", port, 80, isn=(index * 7919, index * 104729))
        bucket = model.bucket_of(flow_key(connection))
        if used[bucket] >= per_bucket or not accept(bucket, len(found)):
            continue
        used[bucket] += 1
        connection.bucket = bucket
        found.append(connection)
        if len(found) == count:
            return found
    raise TestFailure(f"only {len(found)} of {count} flows found for the hash layout")


def record_range(bucket):
    """DRAM bytes of the four records of a bucket."""
    return RECORD_BASE + 512 * bucket, RECORD_BASE + 512 * (bucket + 1)


def in_records(bucket):
    low, high = record_range(bucket)
    return lambda ident, address, beats: low <= address < high


def bucket_address(bucket):
    return BUCKET_BASE + 128 * bucket


class PauseWatch:
    """Scan pauses seen on the table-write interface, as (first cycle, last cycle)."""

    def __init__(self, bench):
        self.bench = bench
        self.pauses = []
        self.start = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        tab = cocotb.top.tab
        while True:
            await FallingEdge(cocotb.top.clk)
            paused = int(tab.paused.value) and int(tab.pause_req.value)
            if paused and self.start is None:
                self.start = self.bench.cycle
            elif not paused and self.start is not None:
                self.pauses.append((self.start, self.bench.cycle - 1))
                self.start = None


class RaceTest(NdpTest):
    """Deterministic port timing, so a race set up in one place lands there."""

    rx_valid = 1.0
    tx_ready = 1.0
    dram_ready = 1.0
    skipped_counters = ()       # counter indices whose value the model cannot give here

    async def wait_until(self, condition, limit, what):
        start = self.bench.cycle
        while not condition():
            if self.bench.cycle - start > limit:
                raise TestFailure(f"{what} not seen within {limit} cycles")
            await ClockCycles(cocotb.top.clk, 1)
        return self.bench.cycle

    def egress_cycles(self, frame):
        return [cycle for data, tdest, _, cycle in self.env.scoreboard.egress_frames
                if data == frame and tdest == 0]

    def check_order(self, sent, what):
        """Forwarded frames of one flow direction leave in the order they came in."""
        wanted = set(sent)
        left = [data for data, tdest, _, _ in self.env.scoreboard.egress_frames
                if tdest == 0 and data in wanted]
        expected = [frame for frame in sent if frame in left]
        if left != expected:
            positions = [sent.index(frame) for frame in left]
            self.env.scoreboard.error(f"{what}: frames left in the order {positions}")

    def taken(self, outcome):
        """Count a frame whose outcome the test hands in, as the model counts its own."""
        model = self.bench.model
        model.counters[ndp.CNT_RX] += 1
        model.lookups_free += 1
        model._count(outcome)
        return outcome

    async def held_cells(self):
        return CELLS - (await self.bench.read(regs.FREE_CELLS) & 0xFFF)

    def check_counters(self, observed):
        observed = list(observed)
        for index in self.skipped_counters:
            observed[index] = self.bench.model.counters[index]
        super().check_counters(observed)

    async def set_timers(self, prescale=0, established=0xFFFF, syn=0xFFFF, closed=0xFFFF,
                         hold=0xFFFF, sweep=0):
        bench = self.bench
        await bench.write(regs.TIME_PRESCALE, prescale)
        await bench.write(regs.TIMEOUT_EST, established)
        await bench.write(regs.TIMEOUT_SYN, syn)
        await bench.write(regs.TIMEOUT_CLOSED, closed)
        await bench.write(regs.TIMEOUT_HOLD, hold)
        await bench.write(regs.SWEEP_INTERVAL, sweep)

    async def establish_set(self, owner, others, owner_data=None):
        """The set's other flows first, then owner, cached and dirty."""
        for other in others:
            await self.send(other.handshake() + [(other.data(0, digits(40)), 0)])
        await self.send(owner.handshake() + [(owner.data(0, owner_data or digits(100)), 0)])
        await self.drain()

    async def evict(self, owner, others, require=True, limit=8):
        """Open new flows of owner's set until owner's record is written back.

        New flows rather than refills, because a refilled way can be the victim of every later
        miss of its set. The replacement order is the design's own, so the test waits for the
        write-back and then takes owner out of the model's cache to match."""
        bench = self.bench
        write_side = bench.dram.write_if
        low, high = record_range(owner.bucket)
        seen = []
        previous = write_side.observer

        def watch(ident, address, beats):
            if low <= address < high:
                seen.append(bench.cycle)
            if previous is not None:
                previous(ident, address, beats)
        write_side.observer = watch
        for _ in range(limit):
            if not others:
                raise TestFailure("no new flow of the set left to evict with")
            other = others.pop(0)
            await self.send(other.handshake() + [(other.data(0, digits(40)), 0)])
            await ClockCycles(cocotb.top.clk, 300)
            if seen:
                break
        write_side.observer = previous
        if require and not seen:
            raise TestFailure(f"no write-back of the flow in bucket {owner.bucket} after {limit} "
                              f"misses in its set")
        await self.drain()
        flow = bench.model.flows[flow_key(owner)]
        entries = bench.model._set_of(flow)
        if seen and flow in entries:
            entries.remove(flow)
        return seen


def set_mates(model, count, network, bucket_log2, low_half=False):
    """count flows in one cache set, the first alone in its bucket and, unless low_half, in the
    upper half of the table."""
    buckets = 1 << bucket_log2
    anchor = find_flows(model, 1, lambda bucket, _: bucket >= buckets // 2 or low_half, network)[0]
    target = anchor.bucket % CACHE_SETS
    rest = find_flows(model, count - 1,
                      lambda bucket, _: bucket % CACHE_SETS == target and bucket != anchor.bucket,
                      network + 1, per_bucket=4)
    return [anchor] + rest


# D1: A FAILED MISS HOLDS ITS BUCKET

@pyuvm.test()
class FailedMissOrderTest(RaceTest):
    """D1. F is evicted, then ten packets of F park on the miss of F's bucket and the record
    read returns SLVERR. Packets of F that arrive while the parked ones are leaving for the
    untracked path must not overtake them: F's frames leave in arrival order. The fix (a
    failed MSHR stays held until every parked packet has its outcome, newer misses to that
    bucket park behind it) is not yet in the specification, so the test is written against
    the requirements' per-flow egress order."""

    bucket_log2 = 12

    async def body(self):
        bench = self.bench
        flows = set_mates(bench.model, 12, 80, self.bucket_log2)
        owner, others = flows[0], flows[1:]
        await self.establish_set(owner, others[:3])
        others = others[3:]
        await self.evict(owner, others)

        fault = Fault(in_records(owner.bucket))
        bench.dram.read_if.faults.append(fault)
        bench.model.error_response()
        sent = [owner.data(0, digits(300, index)) for index in range(10)]
        await self.send([(frame, 0) for frame in sent])
        await self.wait_until(lambda: fault.hits, 5000, "the record read of F")

        # newer packets of F while the parked ones go untracked
        later = [owner.data(0, digits(300, 10 + index)) for index in range(6)]
        for frame in later:
            await self.send([(frame, 0)])
            await ClockCycles(cocotb.top.clk, 3)
        self.owner_frames = sent + later

    async def check(self):
        status = await self.bench.read(regs.STATUS)
        if not status & regs.STATUS_TABLE_ERROR:
            self.env.scoreboard.error(f"STATUS {status:#x} without table error after SLVERR")
        self.check_order(self.owner_frames, "flow F")
        await super().check()


# D2: THE ERROR STATE LASTS UNTIL THE CLEAR HAS FINISHED

@pyuvm.test()
class ClearAfterWritebackErrorTest(RaceTest):
    """D2. F's newer record is evicted and its write-back gets BRESP SLVERR, so DRAM keeps the
    older record. A table clear is then started with traffic on, and F misses before the
    clear reaches its bucket (F's bucket is in the upper half, cleared last). The table error
    must stay set while the clear runs, so F's packet is untracked and never resumes from the
    old record. The fix (the error ends only when the clear has finished) is not yet in the
    specification; the test holds to the requirements' rule that every forwarded byte is
    scanned on a continuous path or a flagged restart."""

    bucket_log2 = 12

    async def body(self):
        bench = self.bench
        flows = set_mates(bench.model, 12, 81, self.bucket_log2)
        owner, others = flows[0], flows[1:]
        await self.establish_set(owner, others[:3], digits(100) + b"xxat")
        others = others[3:]
        await self.evict(owner, others)

        # refill, advance and evict again with the write-back in error
        await self.send([(owner.data(0, digits(64)), 0)])
        await self.drain()
        fault = Fault(in_records(owner.bucket))
        bench.dram.write_if.faults.append(fault)
        await self.evict(owner, others)
        await self.wait_until(lambda: fault.hits, 5000, "the write-back of F")
        bench.model.error_response()
        status = await bench.read(regs.STATUS)
        if not status & regs.STATUS_TABLE_ERROR:
            raise TestFailure(f"STATUS {status:#x} without table error after BRESP SLVERR")

        # clear with traffic on, F's miss racing it. A lookup held back until the clear ends is
        # a pickup, also a flagged restart, so its restart alert is allowed.
        racing = owner.data(0, b"tack")
        segment = frames.decode(racing).segment
        restart = ndp.Alert(kind=2, dir=segment.dir, port=0, gen=bench.model.config.generation,
                            flow_id=owner.bucket * 4)
        self.env.scoreboard.optional_alerts[alert_key(restart)] += 1
        await bench.write(regs.CMD, regs.CMD_CLEAR)
        await self.send([(racing, 0)])
        start = bench.cycle
        while True:
            status = await bench.read(regs.STATUS)
            if not status & regs.STATUS_CLEAR_BUSY:
                break
            if not status & regs.STATUS_TABLE_ERROR:
                raise TestFailure(f"table error ended while the clear was still running, STATUS "
                                  f"{status:#x}")
            if bench.cycle - start > 100000:
                raise TestFailure("table clear still busy after 100,000 cycles")
        await self.drain()

        # a proper clear, then F comes back as a pickup
        await bench.enable(False)
        await bench.table_clear()
        await bench.enable(True)
        await self.send([(owner.data(0, b"after the clear"), 0)])


# D3: A TRACKED FLOW BEHIND A BUSY UNTRACKED PSEUDO-DIRECTION

@pyuvm.test()
class UntrackedWaitTest(RaceTest):
    """D3. Fail-open flow U of a full bucket sends 9,216-byte frames, untracked on one
    pseudo-direction. Cached flow T of another bucket with the same low three bits sends a
    short segment each time its direction is empty. T was cached before U's traffic began, so
    it must not wait for U's scans: each latency of T with U busy must stay within a tenth of
    one jumbo scan of its slowest idle latency. U's frames must leave in order."""

    watchdog_cycles = 600000

    async def latency(self, connection, offset):
        frame = connection.data(0, digits(200, offset))
        await self.send([(frame, 0)])
        sent = self.bench.cycle
        await self.wait_until(lambda: self.egress_cycles(frame), 30000, "T's segment on egress")
        return self.egress_cycles(frame)[0] - sent

    async def body(self):
        bench = self.bench
        full = find_flows(bench.model, 1, lambda bucket, _: True, 82)[0]
        mates = find_flows(bench.model, 5, lambda bucket, _: bucket == full.bucket, 83,
                           per_bucket=5)
        crowd, untracked = mates[:4], mates[4]
        tracked = find_flows(bench.model, 1, lambda bucket, _: bucket != full.bucket
                             and bucket & 7 == full.bucket & 7, 84)[0]
        for connection in crowd:
            await self.send(connection.handshake())
        await self.send(tracked.handshake() + untracked.handshake())
        await self.drain()
        if bench.model.flows.get(flow_key(untracked)) is not None:
            raise TestFailure("the model tracks U, so its bucket is not full")

        idle = [await self.latency(tracked, index) for index in range(3)]

        # one jumbo frame of U at a time keeps its pseudo-direction busy as T's direction fills
        jumbo, busy = [], []
        for index in range(3):
            frame = untracked.data(0, digits(JUMBO_PAYLOAD, index))
            jumbo.append(frame)
            await self.send([(frame, 0)])
            await ClockCycles(cocotb.top.clk, 300)
            busy.append(await self.latency(tracked, 10 + index))
            await self.wait_until(lambda: self.egress_cycles(frame), 20000, "U's frame on egress")
        self.jumbo = jumbo
        extra = sum(busy) / len(busy) - sum(idle) / len(idle)
        self.results["extra_wait"] = extra
        self.logger.info(f"T latency idle {idle}, with U busy {busy}: extra wait {extra:.0f} cycles "
                         f"on average, {max(busy) - min(idle)} at most")
        if max(busy) - max(idle) > JUMBO_PAYLOAD // 10:
            raise TestFailure(f"T waited behind U's untracked scans: {max(busy) - max(idle)} "
                              f"cycles over its slowest idle latency")

    async def check(self):
        self.check_order(self.jumbo, "flow U")
        await super().check()


# D4: ONE WRITE-BACK PER RECORD AT A TIME

@pyuvm.test()
class WritebackReorderTest(RaceTest):
    """D4. F's write-back (v1) is held with its response open. F misses, takes v1 from the
    write-back buffer, advances to v2 and new flows of its set then try to evict it again. No
    second write of F's record may start while the first is open, and no read of it either;
    the DRAM model commits a second write at once and the held one on its release, as AXI
    allows for different IDs, so a violation also leaves v1 in DRAM. Once the held write has
    its response F is evicted again, and its next miss must read v2."""

    bucket_log2 = 12 if SMALL else 14
    held_tries = 6

    async def body(self):
        bench = self.bench
        write_side = bench.dram.write_if
        read_side = bench.dram.read_if
        self.reads_into_open = []
        self.writes_while_held = []

        def watch_read(ident, address, beats):
            if write_side.is_open(address, 64 * beats):
                self.reads_into_open.append((bench.cycle, ident, address))
        read_side.observer = watch_read

        flows = set_mates(bench.model, 4 + 2 * 8 + self.held_tries, 85, self.bucket_log2)
        owner, others = flows[0], flows[1:]
        await self.establish_set(owner, others[:3])
        others = others[3:]

        write_side.holds.append(in_records(owner.bucket))
        await self.evict(owner, others)
        await self.wait_until(lambda: write_side.held, 5000, "the write-back of F")
        first = write_side.held[0]

        # v2 while v1 is open
        frame = owner.data(0, b"version two")
        await self.send([(frame, 0)])
        try:
            await self.wait_until(lambda: self.egress_cycles(frame), 2000, "F's miss")
        except TestFailure:
            self.logger.info("F's miss waited for the held write-back")
            first.release()
            await self.wait_until(lambda: self.egress_cycles(frame), 5000, "F after the release")

        # F must not be a victim while v1 is open
        if not first.done.is_set():
            low, high = record_range(owner.bucket)
            previous = write_side.observer

            def watch_write(ident, address, beats):
                if low <= address < high and not first.done.is_set():
                    self.writes_while_held.append((bench.cycle, ident, address))
                if previous is not None:
                    previous(ident, address, beats)
            write_side.observer = watch_write
            seen = await self.evict(owner, others, require=False, limit=self.held_tries)
            await ClockCycles(cocotb.top.clk, 500)
            write_side.observer = previous
            self.logger.info(f"{len(seen)} writes of F's record in {self.held_tries} misses of its "
                             f"set while v1 was held")
        first.release()
        await self.wait_until(lambda: first.done.is_set(), 5000, "the held write's response")
        await self.drain()

        # v2 written back, then read by F's next miss
        seen = await self.evict(owner, others)
        self.logger.info(f"v2 written back at cycle {seen[0]}")
        await self.send([(owner.data(0, b"version three attack"), 0), (owner.ack(1), 1)])

    async def check(self):
        scoreboard = self.env.scoreboard
        for cycle, ident, address in self.bench.dram.write_if.overlaps:
            scoreboard.error(f"cycle {cycle}: write ID {ident:#x} to {address:#x} while an earlier "
                             f"write of those bytes was open")
        for cycle, ident, address in self.writes_while_held:
            scoreboard.error(f"cycle {cycle}: write ID {ident:#x} of F's record at {address:#x} "
                             f"while its held write-back was open")
        for cycle, ident, address in self.reads_into_open:
            scoreboard.error(f"cycle {cycle}: read ID {ident:#x} of {address:#x} while a write of "
                             f"those bytes was open")
        await super().check()


# D5: THE AGING SWEEP RETIRES A WAY AS ONE SET OPERATION

@pyuvm.test()
class SweepRetireRaceTest(RaceTest):
    """D5. Flow G sits idle in a full cache set whose other ways are kept busy. Each time the
    aging sweep reads G's bucket, a packet is timed against the returning read: a data
    packet of G that hits G's way (i), or a SYN of a new flow of another bucket of the same
    set whose miss takes G's way as victim (ii). Whichever comes first, G's signature split
    over two packets must still match once and the new flow must keep its state. The fix
    (retire as one operation in the set pipeline, rechecking key, pin, eviction and
    idleness) is not yet in the specification. The model has no aging sweep, so G's restart
    alerts are optional and the restart and retire counters are not compared."""

    bucket_log2 = 11 if SMALL else 13     # eight buckets a cache set
    watchdog_cycles = 300000
    skipped_counters = (ndp.CNT_RESTART, 58)
    idle_ticks = 600
    delays = (0, 12, 24, 36)

    async def send(self, frames_out):
        # the keep-alive task and the race share the sequencer
        if not hasattr(self, "sending"):
            self.sending = Lock()
        async with self.sending:
            await super().send(frames_out)

    async def body(self):
        bench = self.bench
        model = bench.model
        await self.set_timers(prescale=0, established=self.idle_ticks, syn=self.idle_ticks,
                              closed=self.idle_ticks)
        flows = set_mates(model, 4, 86, self.bucket_log2, low_half=True)
        target, busy = flows[0], flows[1:]
        used = {flow.bucket for flow in flows}
        newcomers = find_flows(model, len(self.delays),
                               lambda bucket, _: bucket % CACHE_SETS == target.bucket % CACHE_SETS
                               and bucket not in used, 88)
        self.sweep_reads = []
        last_target = [0]

        def watch_read(ident, address, beats):
            if address == bucket_address(target.bucket) and \
                    bench.cycle - last_target[0] > self.idle_ticks + 100:
                self.sweep_reads.append(bench.cycle)
        bench.dram.read_if.observer = watch_read

        await self.send(target.handshake())
        for flow in busy:
            await self.send(flow.handshake())
        await self.drain()
        flow_id = model.flows[flow_key(target)].flow_id
        for direction in (0, 1):
            for port in (0, 1):
                key = alert_key(ndp.Alert(kind=2, dir=direction, port=port,
                                          gen=model.config.generation, flow_id=flow_id))
                self.env.scoreboard.optional_alerts[key] += 2 * len(self.delays) + 2

        async def keep_busy():
            while True:
                await self.send([(flow.ack(0), 0) for flow in busy])
                await ClockCycles(cocotb.top.clk, 200)
        keeper = cocotb.start_soon(keep_busy())
        # A visit holds an MSHR for its bucket read, so the sweep starts at most MSHRS visits
        # per MSHR hold. Three read latencies bound the hold.
        interval = 1
        await bench.write(regs.SWEEP_INTERVAL, interval)
        visit_cycles = max(interval, 3 * bench.dram.read_if.latency / MSHRS)
        round_cycles = int(visit_cycles * (1 << self.bucket_log2))

        for index, delay in enumerate(self.delays * 2):
            # G becomes the set's idle LRU way, then the sweep's read of its bucket starts the race
            await self.send([(target.ack(0), 0)])
            last_target[0] = bench.cycle
            seen = len(self.sweep_reads)
            await self.wait_until(lambda: len(self.sweep_reads) > seen, 3 * round_cycles,
                                  "an aging sweep read of G's bucket")
            await ClockCycles(cocotb.top.clk, delay)
            if index < len(self.delays):
                await self.send([(target.data(0, b"xxat"), 0)])
                await ClockCycles(cocotb.top.clk, 100)
                await self.send([(target.data(0, b"tack"), 0)])
            else:
                newcomer = newcomers[index - len(self.delays)]
                await self.send([(newcomer.syn(), 0)])
                await ClockCycles(cocotb.top.clk, 100)
                await self.send([(newcomer.synack(), 1), (newcomer.ack(0), 0),
                                 (newcomer.data(0, b"new flow attack"), 0), (newcomer.ack(1), 1)])
            last_target[0] = bench.cycle
        keeper.cancel()
        await bench.write(regs.SWEEP_INTERVAL, 0)
        gaps = [later - earlier for earlier, later in zip(self.sweep_reads, self.sweep_reads[1:])]
        self.logger.info(f"sweep reads of G's bucket {gaps} cycles apart, round allowed "
                         f"{round_cycles} cycles")


# D7: AN IN-ORDER SEGMENT OVER HELD SEGMENTS

@pyuvm.test()
class CoalescedOverHeldTest(RaceTest):
    """D7. (i) D lost, H after it held, and the sender resends D and H coalesced as one in-order
    segment: it must be forwarded at once, not wait for the hold timeout, and H is freed as
    covered with OVERLAP. (ii) 9,000-byte segments, S0 lost and S1-S7 sent: held cells of
    the entry stop at 220, so S7 is refused with OOO_TABLE (in the small build the 128-cell
    pool refuses S4-S7 with OOO_POOL first). S0's resend must not be refused by the per-flow
    cap, it releases the held segments in order, and the refused ones are sent again."""

    async def body(self):
        bench = self.bench
        model = bench.model
        await self.set_timers(prescale=0xFFFF, hold=0xFFFF)

        # (i) coalesced resend over a held segment
        first = Connection("10.90.0.1", "10.90.0.2", 46000, 80)
        await self.send(first.handshake() + [(first.data(0, digits(100)), 0)])
        await self.drain()
        base = first.seq[0]
        lost, held = digits(100, 1), digits(300, 2)
        held_frame = first.build(0, "PA", payload=held, seq=(base + 100) & 0xFFFFFFFF)
        await self.send([(held_frame, 0)])
        await ClockCycles(cocotb.top.clk, 300)
        if not await self.held_cells():
            raise TestFailure("the segment past the gap was not held")
        resend = first.data(0, lost + held)
        await self.send([(resend, 0)])
        sent = bench.cycle
        await self.wait_until(lambda: self.egress_cycles(resend), 3000,
                              "the coalesced resend on egress")
        self.logger.info(f"coalesced resend left after {self.egress_cycles(resend)[0] - sent} cycles")
        await self.send([(first.data(0, digits(100, 3)), 0), (first.ack(1), 1)])
        await self.drain()

        # (ii) jumbo segments against the per-flow cap
        second = Connection("10.90.1.1", "10.90.1.2", 46001, 80)
        await self.send(second.handshake() + [(second.ack(1), 1)])
        await self.drain()
        start = second.seq[0]
        segments = [second.data(0, digits(9000, index)) for index in range(8)]
        await self.send([(frame, 0) for frame in segments[1:]])
        await bench.rx.wait()
        await ClockCycles(cocotb.top.clk, 400)
        cells = await self.held_cells()
        held_now = model.held_cells()
        self.logger.info(f"{cells} cells held with S1-S7 sent, {held_now} by the model")
        if cells != held_now:
            raise TestFailure(f"{cells} cells held with S1-S7 sent, expected {held_now}")
        await self.send([(segments[0], 0)])
        await self.wait_until(lambda: self.egress_cycles(segments[0]), 20000, "S0's resend on egress")
        await self.drain()

        # the sender resends what the table refused, in order
        refused = [index for index, item in enumerate(self.env.scoreboard.outcomes[-8:])
                   if item.outcome.reason in (RSN_OOO_TABLE, RSN_OOO_POOL)]
        expected = [7] if not SMALL else [4, 5, 6, 7]
        if [index + 1 for index in refused] != expected:
            raise TestFailure(f"the model refuses S{[index + 1 for index in refused]}, "
                              f"expected S{expected}")
        resends = [second.build(0, "PA", payload=digits(9000, index),
                                seq=(start + 9000 * index) & 0xFFFFFFFF) for index in expected]
        await self.send([(frame, 0) for frame in resends] + [(second.ack(1), 1)])
        self.jumbo = segments[:7] + resends

    async def check(self):
        self.check_order(self.jumbo, "the jumbo flow")
        await super().check()


# D8: A HELD HEAD RELEASED IN THE CYCLE ITS HOLD TIMES OUT

@pyuvm.test()
class HeldTimeoutReleaseTest(RaceTest):
    """D8. For each of a row of delays around TIMEOUT_HOLD, a held segment H waits for its gap
    filler, which arrives so that H's release and its timeout fall in or near one cycle. H
    may leave (after the filler) or be freed by the timeout, but never both: it leaves at
    most once, the sender's resend of H is forwarded either way, and every cell is free at
    the end. The fix (a segment leaves the table in the cycle it is released; timeout and
    close free only segments still in the table) is not yet in the specification."""

    hold_ticks = 300
    skipped_counters = (ndp.CNT_DROP_BASE + RSN_OOO_TABLE, 57)
    delays = range(-24, 25, 3)

    async def body(self):
        bench = self.bench
        model = bench.model
        await self.set_timers(prescale=0, hold=self.hold_ticks)
        connections = [Connection(f"10.91.{index}.1", f"10.91.{index}.2", 46100 + index, 80)
                       for index in range(len(self.delays))]
        for connection in connections:
            await self.send(connection.handshake())
        await self.drain()
        self.races = []
        for index, (connection, delay) in enumerate(zip(connections, self.delays)):
            base = connection.seq[0]
            filler = digits(200, index)
            head = digits(200, index + 1)
            head_seq = (base + 200) & 0xFFFFFFFF
            first_copy = connection.build(0, "PA", payload=head, seq=head_seq)
            optional = ndp.Outcome("forward", 0, 1)
            optional.segment = frames.decode(first_copy).segment
            model.counters[ndp.CNT_RX] += 1
            model.counters[ndp.CNT_HIT] += 1
            await self.send([(first_copy, 0, False, optional)])
            if index == 0:
                await ClockCycles(cocotb.top.clk, 100)
                if not await self.held_cells():
                    raise TestFailure("the segment past the gap was not held")
                await ClockCycles(cocotb.top.clk, self.hold_ticks - 100 + delay)
            else:
                await ClockCycles(cocotb.top.clk, self.hold_ticks + delay)
            filler_frame = connection.data(0, filler)
            await self.send([(filler_frame, 0)])
            connection._next(0, len(head))
            await ClockCycles(cocotb.top.clk, 2 * self.hold_ticks)
            second_copy = connection.build(0, "PA", payload=head, seq=head_seq)
            await self.send([(second_copy, 0), (connection.ack(1), 1)])
            self.races.append((delay, first_copy, filler_frame))
            await ClockCycles(cocotb.top.clk, 800)

    async def check(self):
        scoreboard = self.env.scoreboard
        released = []
        for delay, first_copy, filler_frame in self.races:
            left = self.egress_cycles(first_copy)
            filler_left = self.egress_cycles(filler_frame)
            if len(left) > 1:
                scoreboard.error(f"delay {delay}: the held segment left {len(left)} times")
            if left and (not filler_left or left[0] < filler_left[0]):
                scoreboard.error(f"delay {delay}: the held segment left ahead of its gap filler")
            if not left:
                queue = scoreboard.pending.get(first_copy)
                if queue:
                    queue.popleft()
                    if not queue:
                        del scoreboard.pending[first_copy]
            released.append(bool(left))
        self.released = sum(released)
        self.logger.info(f"held segment released at delays "
                         f"{[delay for (delay, _, _), out in zip(self.races, released) if out]}")
        await super().check()
        if self.released in (0, len(self.races)):
            raise TestFailure(f"{self.released} of {len(self.races)} held segments released: the "
                              f"delays did not straddle the hold timeout")

    def check_counters(self, observed):
        expected = self.bench.model.counters
        expected[ndp.CNT_TX] += self.released
        super().check_counters(observed)


# D9: RST SEQUENCE AFTER A RULE DROP ON A PICKED-UP FLOW

@pyuvm.test()
class PickupDropThenResetTest(RaceTest):
    """D9. A flow is picked up midstream by S1, which a drop rule drops, and S2 hits a reset
    rule. S1's verdict loads the direction's end from the N its job carries, S1's own
    sequence, and the rule drop leaves it there, so the RST to the receiver carries the
    receiver's next expected byte and an RFC 5961 receiver accepts it."""

    async def body(self):
        for index, v6 in enumerate((False, True)):
            addresses = ("2001:db8::91", "2001:db8::92") if v6 else ("10.92.0.1", "10.92.0.2")
            connection = Connection(*addresses, 46200 + index, 80, v6=v6)
            receiver_next = connection.seq[0]
            dropped = connection.data(0, b"xx evil42x yy")
            reset = connection.data(0, b"then KILL\x00 here")
            await self.send([(dropped, 0), (reset, 0)])
            first, second = [item.outcome for item in self.env.scoreboard.outcomes[-2:]]
            if first.reason != frames.RSN_RULE or not second.rsts:
                raise TestFailure("model does not drop S1 by rule and reset on S2")
            to_receiver, to_sender = second.rsts
            if (to_receiver.seq, to_sender.ack) != (receiver_next, receiver_next):
                raise TestFailure(f"model RSTs carry {to_receiver.seq:#010x}, expected the "
                                  f"dropped segment's {receiver_next:#010x}")
            await self.drain()


# A RECONNECTING SYN AGAINST THE OLD CONNECTION'S PINS

@pyuvm.test()
class ReconnectPinRaceTest(RaceTest):
    """A connection ends with an exact RST and its tuple reconnects with a SYN sent a row of
    delays after the RST. The SYN opens the new connection only when it holds the entry's
    only pin, else it is dropped as CLOSED, and it is sent again once the block is quiet.
    Either way the new connection then runs, and the delays must reach both outcomes."""

    delays = (0, 10, 20, 40, 60, 80, 100, 150, 200, 300, 500, 800, 1200)

    async def body(self):
        bench = self.bench
        model = bench.model
        model.pin_races = True
        connections = [Connection(f"10.96.{index}.1", f"10.96.{index}.2", 46600 + index, 80)
                       for index in range(len(self.delays))]
        for connection in connections:
            await self.send(connection.handshake() + [(connection.data(0, digits(300)), 0),
                                                      (connection.data(1, digits(200, 1)), 1),
                                                      (connection.ack(0), 0)])
        await self.drain()
        model.quiet()

        self.first_syns = []
        for connection, delay in zip(connections, self.delays):
            await self.send([(connection.rst(0), 0)])
            await bench.rx.wait()
            await ClockCycles(cocotb.top.clk, delay)
            connection.seq = [(connection.seq[0] + 0x10000000) & 0xFFFFFFFF, connection.seq[1]]
            syn = connection.syn()
            self.first_syns.append(syn)
            await self.send([(syn, 0)])
            await self.drain()
        model.quiet()

        # the sender's resend, with another window so that it differs from the first SYN
        for connection in connections:
            resend = connection.build(0, "S", options=[("MSS", 1460), ("WScale", 7)],
                                      seq=(connection.seq[0] - 1) & 0xFFFFFFFF,
                                      window=connection.window - 1)
            connection.seq[1] = (connection.seq[1] + 0x10000000) & 0xFFFFFFFF
            await self.send([(resend, 0), (connection.synack(), 1), (connection.ack(0), 0),
                             (connection.data(0, b"an attack on the new connection"), 0),
                             (connection.ack(1), 1)])
        await self.drain()

    async def check(self):
        opened = [delay for delay, syn in zip(self.delays, self.first_syns) if self.egress_cycles(syn)]
        self.logger.info(f"the first SYN opened the new connection at delays {opened}, "
                         f"met the old pins at the others")
        await super().check()
        if not opened or len(opened) == len(self.delays):
            raise TestFailure(f"the first SYN opened {len(opened)} of {len(self.delays)} new "
                              f"connections: the delays did not reach both outcomes")


# D10 TO D12: TABLE SWAP UNDER TRAFFIC

class SwapRaceTest(RaceTest):
    watchdog_cycles = 400000

    def stage_image(self, rules_file="rules_wide.txt"):
        return stage_full_image(self.bench, rules_file)

    async def start_load(self):
        self.watch = PauseWatch(self.bench)
        self.generation = await self.bench.read(regs.GENERATION)
        await self.bench.write(regs.CMD, regs.CMD_LOAD)

    async def finish_load(self, limit=100000):
        status = await self.bench.wait_status_clear(regs.STATUS_LOAD_BUSY, limit=limit)
        return status

    def engine_taken(self):
        engines = cocotb.top.eng
        return int(engines.cmd_valid.value) & int(engines.cmd_ready.value)


@pyuvm.test()
class SwapMidPacketTest(SwapRaceTest):
    """D10. A long in-order packet P continues a signature from the old table's state and is in
    scan when the swap pauses, a few hundred bytes in. After the pause P must restart from
    the new start state with a restart alert, not rescan from its old-table state, and the
    record it leaves must let its resend verify from the new start state. The fix (at the
    pause end every direction an engine holds or has prefetched is old generation) is not
    yet in the specification."""

    async def body(self):
        bench = self.bench
        model = bench.model
        flow = Connection("10.93.0.1", "10.93.0.2", 46300, 80)
        await self.send(flow.handshake() + [(flow.data(0, b"xxat"), 0), (flow.ack(1), 1)])
        await self.drain()
        loaded = self.stage_image()
        start = flow.seq[0]
        body_bytes = b"tack" + digits(7990) + b"attack"
        self.long_frame = flow.data(0, body_bytes)
        model.image_loaded(loaded)
        bench.dfa = loaded
        outcome = model.process(self.long_frame, 0)
        if not any(alert.kind == 2 for alert in outcome.alerts):
            raise TestFailure("model gives no restart alert for the packet across the swap")

        # the load starts as P reaches an engine, so the pause falls early in P
        await self.send([(self.long_frame, 0, False, outcome)])
        self.taken = await self.wait_until(self.engine_taken, 5000, "P at an engine")
        await self.start_load()
        status = await self.finish_load()
        if status & regs.STATUS_LOAD_ERROR or not status & regs.STATUS_IMAGE_VALID:
            raise TestFailure(f"image load under traffic failed, STATUS {status:#x}")
        await self.drain()
        self.watch.task.cancel()

        # the resend checks the record's start state
        resend = flow.build(0, "PA", payload=body_bytes, seq=start)
        await self.send([(resend, 0), (flow.ack(1), 1)])

    async def check(self):
        pauses = self.watch.pauses
        if not pauses:
            raise TestFailure("no scan pause was seen on the table-write interface")
        first, last = pauses[0]
        left = self.egress_cycles(self.long_frame)
        self.logger.info(f"P at an engine at cycle {self.taken}, pause {first}..{last} "
                         f"({first - self.taken} bytes into P), P out at {left}")
        if not left or left[0] <= last or first - self.taken > 7000:
            raise TestFailure("P was not in scan across the pause")
        await super().check()


@pyuvm.test()
class SwapQueuedMatchTest(SwapRaceTest):
    """D11. Packets with a signature finish scanning around the swap pause while the egress sink
    is stopped, so their verdicts wait. Each packet must resolve
    wholly with the old table (old rule and generation) or wholly as a restart with the new
    one: no rule of the other table, and no alert twice. The fix (flush the abandoned
    packets' queued matches, switch the small tables only with every match queue and the
    resolver empty) is not yet in the specification."""

    def prepare(self, connections):
        """Old-table and new-table outcome of each packet, from two copies of the model."""
        bench = self.bench
        old_model = copy.deepcopy(bench.model)
        loaded = self.stage_image()
        bench.model.image_loaded(loaded)
        bench.dfa = loaded
        planned, self.candidates = [], []
        for index, connection in enumerate(connections):
            frame = connection.data(0, digits(500, index) + b"attack" + digits(20))
            old = old_model.process(frame, 0)
            new = bench.model.process(frame, 0)
            self.candidates.append((connection, [alert_key(alert) for alert in old.alerts],
                                    [alert_key(alert) for alert in new.alerts]))
            for alert in old.alerts + new.alerts:
                self.env.scoreboard.optional_alerts[alert_key(alert)] += 1
            new.alerts = []
            planned.append((frame, 0, False, new))
        return planned

    async def body(self):
        bench = self.bench
        connections = [Connection(f"10.94.{index}.1", f"10.94.{index}.2", 46400 + index, 80)
                       for index in range(24)]
        for connection in connections:
            await self.send(connection.handshake())
        await self.drain()
        planned = self.prepare(connections)

        bench.sink_backpressure(0.0, alert_fraction=1.0)
        await self.start_load()
        for entry in planned:
            await self.send([entry])
            await ClockCycles(cocotb.top.clk, 150)
        status = await self.finish_load()
        if status & regs.STATUS_LOAD_ERROR or not status & regs.STATUS_IMAGE_VALID:
            raise TestFailure(f"image load under traffic failed, STATUS {status:#x}")
        await ClockCycles(cocotb.top.clk, 300)
        bench.sink_backpressure(1.0)
        await self.drain()
        self.watch.task.cancel()

    async def check(self):
        scoreboard = self.env.scoreboard
        if not self.watch.pauses:
            raise TestFailure("no scan pause was seen on the table-write interface")
        lost = (await self.bench.counters())[ndp.CNT_ALERT_LOST]
        observed = [alert_key(alert) for alert in scoreboard.observed_alerts]
        old_count = new_count = missing = 0
        for connection, old, new in self.candidates:
            bucket = self.bench.model.flows[flow_key(connection)].flow_id >> 2
            seen = sorted(key for key in observed if key[-1 if key[0] == 2 else 13] == bucket)

            # alerts dropped for want of room are counted, so a set may be short by that many
            fits = [candidate for candidate in (sorted(old), sorted(new))
                    if not (Counter(seen) - Counter(candidate))]
            if not fits:
                scoreboard.error(f"flow {connection.tcp_port[0]}: alerts {seen} are neither the old "
                                 f"table's {old} nor the new table's {new}")
                continue
            short = min(len(candidate) - len(seen) for candidate in fits)
            missing += short
            if seen == sorted(old):
                old_count += 1
            elif seen == sorted(new):
                new_count += 1
        if missing > lost:
            scoreboard.error(f"{missing} alerts missing, {lost} counted lost")
        self.undecided = len(self.candidates) - old_count - new_count
        self.logger.info(f"{old_count} packets resolved with the old table, {new_count} restarted, "
                         f"{self.undecided} undecided after {lost} alerts lost")
        self.new_count = new_count
        await super().check()

    def check_counters(self, observed):
        # a packet whose alerts were all lost may have gone either way
        expected = self.bench.model.counters
        restarts = observed[ndp.CNT_RESTART]
        if self.new_count <= restarts <= self.new_count + self.undecided:
            expected[ndp.CNT_RESTART] = restarts
        else:
            expected[ndp.CNT_RESTART] = self.new_count
        super().check_counters(observed)


@pyuvm.test()
class SwapRowErrorTest(SwapRaceTest):
    """D12. The image read of transition row 2,000 returns SLVERR while the engines are paused,
    with a long packet in scan. The pause ends as any pause does and scanning is halted: the
    load error and its interrupt are raised, GENERATION and START_STATE stay, and the long
    packet, decided again after the pause, is dropped with NO_IMAGE, its flow reset with two
    RSTs and one halt alert. Later packets of the flow are CLOSED, and a flow opened while
    halted is reset at its first data. A good load ends the halt, and both flows reconnect and
    scan with it."""

    async def body(self):
        bench = self.bench
        model = bench.model
        dut = cocotb.top
        flow = Connection("10.95.0.1", "10.95.0.2", 46500, 80)
        await self.send(flow.handshake())
        await self.drain()
        self.stage_image()
        row = IMAGE_BASE + 64 * (dfa_model.IMG_ROW_BASE + 2000)
        fault = Fault(lambda ident, address, beats: ident == 0x20 and
                      address <= row < address + 64 * beats)
        bench.dram.read_if.faults.append(fault)
        await bench.write(regs.INT_MASK, regs.INT_LOAD_ERROR)
        start_state = await bench.read(regs.START_STATE)

        # the long packet is abandoned at the pause and decided after it, while halted
        self.long_frame = flow.data(0, digits(8000))
        model.image_load_failed(in_pause=True)
        outcome = model.process(self.long_frame, 0)
        if outcome.reason != frames.RSN_NO_IMAGE or len(outcome.rsts) != 2:
            raise TestFailure("model does not reset the flow of the long packet while halted")
        await self.send([(self.long_frame, 0, False, outcome)])
        await self.wait_until(self.engine_taken, 5000, "the long packet at an engine")
        await self.start_load()
        status = await self.finish_load(limit=50000)
        self.watch.task.cancel()
        if not fault.hits:
            raise TestFailure("the load never read row 2,000")
        if not status & regs.STATUS_LOAD_ERROR:
            raise TestFailure(f"STATUS {status:#x} without load error after SLVERR on row 2,000")
        if not status & regs.STATUS_SCAN_HALTED or status & regs.STATUS_IMAGE_VALID:
            raise TestFailure(f"STATUS {status:#x}: scanning not halted after an error in the pause")
        if not await bench.read(regs.INT_STATUS) & regs.INT_LOAD_ERROR or not int(dut.irq.value):
            raise TestFailure("no load-error interrupt")
        if await bench.read(regs.GENERATION) != self.generation or \
                await bench.read(regs.START_STATE) != start_state:
            raise TestFailure("GENERATION or START_STATE moved after an error in the pause")
        await bench.write(regs.INT_STATUS, regs.INT_LOAD_ERROR)
        await bench.write(regs.INT_MASK, 0)
        await self.drain()

        # the reset flow is closed; a flow opened while halted is reset at its first data
        opened = Connection("10.95.2.1", "10.95.2.2", 46502, 80)
        await self.send([(flow.data(0, digits(300, index)), 0) for index in range(4)]
                        + [(flow.data(1, digits(200)), 1)] + opened.handshake())
        await self.drain()
        await self.send([(opened.data(1, b"a reply while halted"), 1)])
        await self.drain()

        # a good image, then both flows reconnect
        await bench.load_image("rules_basic.txt")
        for connection in (flow, opened):
            connection.seq = [(value + 0x10000) & 0xFFFFFFFF for value in connection.seq]
            await self.send(connection.handshake() + [(connection.data(0, b"an attack after the reload"), 0),
                                                      (connection.ack(1), 1)])

    async def check(self):
        pauses = self.watch.pauses
        left = [cycle for frame, _, _, cycle in self.env.scoreboard.egress_frames
                if frames.decode(frame).segment is not None
                and frames.decode(frame).segment.has(frames.TCP_RST)]
        if not pauses:
            raise TestFailure("no scan pause was seen on the table-write interface")
        if not left or left[0] <= pauses[0][1]:
            raise TestFailure(f"the long packet's RSTs left at {left[:2]}, not after the pause "
                              f"{pauses[0]}")
        await super().check()
