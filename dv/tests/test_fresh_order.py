import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from model import frames
from tb.env import CACHE_SETS, RECORD_BASE, NdpTest, TestFailure
from tb.traffic import aimed, bucket_of, key_of, one_bucket

JUMBO_PAYLOAD = 9216 - 54               # largest TCP payload of an untagged IPv4 frame
JUMBOS = 5                              # untracked jumbo scans queued ahead of A


def text(size, pattern=b"fresh entry order "):
    return (pattern * (size // len(pattern) + 1))[:size]


class FreshOrderTest(NdpTest):
    """Flow F of a full bucket sends A untracked behind jumbo frames of its bucket, then is
    installed while A is still queued. F's next tracked segment B must not leave before A.

    Every flow of F's cache set shares F's pseudo-direction, so a job of a flow installed
    there while A waits waits too and pins its entry. The set is therefore changed only by
    pickups that are dropped before they become jobs (SYN-ACKs, taken as SYN_EST)."""

    bucket_log2 = 14                    # sixteen buckets a cache set in the large build
    watchdog_cycles = 600000
    rx_valid = 1.0
    tx_ready = 1.0
    dram_ready = 1.0

    def outcome_of(self, entry):
        for item in reversed(self.env.scoreboard.outcomes):
            if item.frame == entry[0]:
                return item.outcome
        raise TestFailure("frame not sent")

    def leave_cycle(self, entry):
        cycles = [cycle for data, tdest, _, cycle in self.env.scoreboard.egress_frames
                  if data == entry[0]]
        return cycles[0] if cycles else None

    async def dropped_pickup(self, connection):
        """A SYN-ACK of an unknown flow picks it up, and the direction it synchronizes takes
        the SYN-ACK as SYN_EST, so the install queues no job and keeps no pin."""
        synack = (connection.build(0, "SA"), 0)
        await self.send([synack])
        outcome = self.outcome_of(synack)
        if not outcome.tracked or outcome.reason != frames.RSN_SYN_EST:
            kind = "tracked" if outcome.tracked else "untracked"
            raise TestFailure(f"model gives the SYN-ACK {frames.REASON_NAMES[outcome.reason]} "
                              f"({kind}), expected a pickup dropped as SYN_EST")

    async def untracked_backlog(self, pinned_push=False):
        """Fill F's bucket, queue A behind the jumbos and push the SYN-only way to DRAM, by a
        dropped pickup of the set or, with pinned_push, by a SYN whose job waits behind A."""
        model = self.bench.model
        bucket_flows = aimed(model, 6, one_bucket(), random.Random(61), net=64)
        self.established, syn_only = bucket_flows[:3], bucket_flows[3]
        self.slow, self.flow = bucket_flows[4:]
        self.bucket = bucket_of(model, self.flow)
        self.set_mates = aimed(model, 10, lambda b, chosen: b % CACHE_SETS == self.bucket % CACHE_SETS
                               and b != self.bucket and chosen.count(b) < 2,
                               random.Random(62), net=72)

        # three established ways and one SYN-only way fill the bucket, so F's pickup can
        # take only that way once it is held in DRAM alone
        traffic = []
        for connection in self.established:
            traffic += connection.handshake()
        await self.send(traffic)
        await self.send([(syn_only.syn(), 0)])
        await self.drain()

        # A waits behind untracked jumbos of its pseudo-direction
        self.jumbos = [(self.slow.data(0, text(JUMBO_PAYLOAD, b"%d" % index)), 0)
                       for index in range(JUMBOS)]
        self.first = (self.flow.data(0, text(4000)), 0)
        await self.send(self.jumbos + [self.first])
        if self.outcome_of(self.first).tracked:
            raise TestFailure("model tracks A, so F's bucket is not full")

        # the cached SYN-only way is the set's first victim, and its write-back ends
        if pinned_push:
            await self.send([(self.set_mates.pop(0).syn(), 0)])
        else:
            await self.dropped_pickup(self.set_mates.pop(0))
        await ClockCycles(cocotb.top.clk, 1000)

    async def send_second(self, frame=None):
        self.second = (frame or self.flow.data(0, b"short"), 0)
        self.second_sent = self.bench.cycle
        await self.send([self.second])
        outcome = self.outcome_of(self.second)
        if not outcome.tracked or outcome.action != "forward":
            raise TestFailure(f"model gives B {outcome.action} {frames.REASON_NAMES[outcome.reason]}, "
                              "expected a tracked forward")

    async def check(self):
        first, second = self.leave_cycle(self.first), self.leave_cycle(self.second)
        self.logger.info(f"A left at {first}, B sent at {self.second_sent} and left at {second}")
        if first is None or second is None:
            raise TestFailure("A or B did not leave")
        if first < self.second_sent:
            raise TestFailure("A left before B was sent, so the race was not built")
        if second < first:
            raise TestFailure("B left before A")
        await super().check()


@pyuvm.test()
class RstPickupOrderTest(FreshOrderTest):
    """B is an RST that picks F up. A picked-up direction takes N from it, so the RST is
    honoured and forwarded, and it must not leave before A."""

    async def body(self):
        await self.untracked_backlog()
        await self.send_second(self.flow.build(0, "R"))


@pyuvm.test()
class DroppedPickupOrderTest(FreshOrderTest):
    """F is picked up by a SYN-ACK dropped as SYN_EST, which queues no job. B then hits the
    entry and must still wait for A."""

    async def body(self):
        await self.untracked_backlog()
        await self.dropped_pickup(self.flow)
        await ClockCycles(cocotb.top.clk, 1000)
        await self.send_second()


@pyuvm.test()
class MergeOrderTest(FreshOrderTest):
    """F is picked up by a dropped SYN-ACK and evicted with its record write held open in
    DRAM, and B's miss takes the record back from the write-back buffer into an entry whose
    earlier flow had left its fresh state. B must still wait for A.

    The ways the merge may take are kept to established flows of F's bucket that were cached
    before A: the SYN that pushes the SYN-only way out and the refill that evicts F both wait
    behind A and pin their ways."""

    async def body(self):
        bench = self.bench
        model = bench.model
        await self.untracked_backlog(pinned_push=True)
        await self.dropped_pickup(self.flow)
        await ClockCycles(cocotb.top.clk, 1000)

        # F's record write is held open, so its next miss merges from the buffer
        flow = model.flows[key_of(self.flow)]
        record = RECORD_BASE + 128 * flow.flow_id
        write_side, read_side = bench.dram.write_if, bench.dram.read_if
        write_side.holds.append(lambda ident, address, beats: address == record)

        # F's pickup evicted one established flow. The other two hit and pass at once, so F
        # is the oldest unpinned way when the third refills.
        await self.send([(connection.data(0, b"still here"), 0) for connection in self.established])
        for _ in range(20):
            if write_side.held:
                break
            await ClockCycles(cocotb.top.clk, 100)
        if not write_side.held:
            raise TestFailure("F was not written back")
        held = write_side.held[0]
        entries = model._set_of(flow)
        if flow in entries:
            entries.remove(flow)

        # B must open its bucket's MSHR itself to merge, so the set's misses settle first
        await ClockCycles(cocotb.top.clk, 500)

        # A miss of F that is not a merge waits for the held write, so an install
        # notice from the flow unit while it is held can only be B's merge.
        reads, fills = [], []
        previous = read_side.observer

        def watch_reads(ident, address, beats):
            reads.append(address)
            if previous is not None:
                previous(ident, address, beats)

        async def watch_fills():
            while True:
                await FallingEdge(cocotb.top.clk)
                if int(cocotb.top.fill_valid.value):
                    fills.append(bench.cycle)

        read_side.observer = watch_reads
        watcher = cocotb.start_soon(watch_fills())
        await self.send_second()
        await ClockCycles(cocotb.top.clk, 1000)
        watcher.cancel()
        read_side.observer = previous
        if not fills or record in reads or held.done.is_set():
            raise TestFailure("no install of F while its write was held, so B did not merge")
        self.logger.info(f"B merged at cycle {fills[0]}")
        if self.leave_cycle(self.first) is not None:
            raise TestFailure("A left before B merged, so the race was not built")
        held.release()
