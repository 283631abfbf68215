import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from tb.env import CACHE_SETS, NdpTest, TestFailure
from tb.traffic import Connection, v4_key


def pick_flows(model, rng, accept, count, subnet):
    """Connections whose bucket passes accept(bucket), in the order found."""
    chosen = []
    while len(chosen) < count:
        index = rng.getrandbits(16)
        client, client_port = f"10.{subnet}.{index >> 8 & 0x3F}.{index & 0xFF}", rng.randrange(1024, 65535)
        connection = Connection(client, "10.99.3.1", client_port, 443, rng=rng)
        bucket = model.bucket_of(v4_key(client, "10.99.3.1", client_port, 443))
        if accept(bucket):
            chosen.append((connection, bucket))
    return chosen


@pyuvm.test()
class UntrackedThenTrackedTest(NdpTest):
    """A flow's untracked SYN waits behind a backlog on its pseudo-direction; its
    resent SYN is tracked after a way frees and must still leave second."""

    bucket_log2 = 12

    async def body(self):
        model = self.bench.model
        rng = random.Random(31)
        first, target = pick_flows(model, rng, lambda bucket: True, 1, 120)[0]
        same_bucket = [connection for connection, _ in
                       pick_flows(model, rng, lambda bucket: bucket == target, 4, 121)]
        same_set = [connection for connection, _ in
                    pick_flows(model, rng, lambda bucket: bucket != target
                               and bucket % CACHE_SETS == target % CACHE_SETS, 2, 122)]
        established = [first, same_bucket[0]]
        syn_only = same_bucket[1]
        hog, late = same_bucket[2], same_bucket[3]

        # Two established ways and two cached SYN-only ways fill the bucket.
        for connection in established:
            await self.send(connection.handshake())
        syn_only_second = pick_flows(model, rng, lambda bucket: bucket == target, 1, 123)[0][0]
        await self.send([(syn_only.syn(), syn_only.port_of(0)),
                         (syn_only_second.syn(), syn_only_second.port_of(0))])
        await self.drain()

        # Untracked backlog, then the flow's first SYN behind it.
        backlog = [(hog.syn(), hog.port_of(0))]
        for _ in range(10):
            backlog.append((hog.data(0, bytes(rng.getrandbits(8) | 0x80 for _ in range(1400))),
                            hog.port_of(0)))
        isn = late.seq[0]
        untracked_syn = late.syn()
        await self.send(backlog + [(untracked_syn, late.port_of(0))])

        # SYNs in the same cache set push the SYN-only ways out to DRAM.
        await self.send([(connection.syn(), connection.port_of(0)) for connection in same_set])
        await ClockCycles(cocotb.top.clk, 3000)

        # The resent SYN takes over a SYN-only way and is tracked.
        tracked_syn = late.build(0, "S", seq=isn, options=[("MSS", 1460), ("WScale", 7)])
        await self.send([(tracked_syn, late.port_of(0))])
        self.frames_of_late = (untracked_syn, tracked_syn)

    async def check(self):
        await super().check()
        untracked_syn, tracked_syn = self.frames_of_late
        kinds = [item.outcome.kind for item in self.env.scoreboard.outcomes
                 if item.frame in (untracked_syn, tracked_syn)]
        if kinds[:1] != ["restart"] or len(kinds) != 2 or kinds[1] == "restart":
            raise TestFailure(f"model classes the two SYNs as {kinds}, expected untracked then "
                              "tracked")
        egress = [frame for frame, _, _, _ in self.env.scoreboard.egress_frames]
        if egress.index(tracked_syn) < egress.index(untracked_syn):
            raise TestFailure("the tracked SYN left before the untracked SYN of its flow")
