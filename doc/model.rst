Flow cache models
=================

The flow cache and the read-modify-write pipeline around it are checked in
two Murphi models under ``dv/model/murphi``. ``make model`` runs
``dv/model/murphi/run.sh``, which builds every configuration with rumur,
compiles the C output with ``-O2 -mcx16`` and fails on any error or on a run
that does not finish within five minutes. The models are small on purpose:
they use the smallest sizes at which requests meet on one set, bucket or way.

Protocol model
--------------

``flow_protocol.m`` holds the messages among the context cache, the MSHRs,
the write-back buffer, the aging sweep and DRAM. AXI reads and writes are
unordered against each other. A write is applied to DRAM at any time after
it is issued and its B response follows later, and a read is served from
DRAM at any time and its data delivered later. Each MSHR has one read
outstanding, and a response that its state does not expect is an error.

The default size is two buckets of one DRAM way, one cache set of two ways,
three flows (two in bucket 0, one in bucket 1), two MSHRs and one write-back
slot. Every copy of a flow's record carries one bit that is set while the
copy holds the newest TCP write, so a stale read or install is caught.

The model checks that:

- two cache entries never hold one flow or one way,
- two live flows never own one way,
- a cached flow is live at its way and holds its newest data,
- a record read from DRAM or taken from the write-back buffer is current,
- at most one MSHR works on a bucket,
- from every state all MSHRs and write-back slots can drain (liveness).

The RTL differs from the model in two places that keep the same ordering.
A sweep visit judges every way of its bucket, one after another, where the
model retires at most one. Its tag write goes through a write-back slot and
the MSHR is freed before the B, where the model holds the MSHR until the B.
In both cases the next read of the bucket waits for that write. These
changes have not been run through the model.

Left out: the lookup pipeline and parked packets (next model), the hash,
IPv6 key_rest mismatches, time and LRU (every choice among eligible
victims and ways is explored instead), the two-beat split of bursts, table
clear, reset, and the limit of two SYN-only ways a bucket, which needs three
ways.

Pipeline model
--------------

``flow_pipeline.m`` steps the ndp_flow lookup and the ndp_tcp
read-modify-write one clock at a time. L0 reads the set tags, L1 compares,
takes the pin and reads the TCP part, T is ndp_tcp and W applies the
tcp_wr (TCP part and cell count). The tables are the tags with a replay bit,
the pin and cell counts, one MSHR, a park store of one descriptor and the
forwarding history of ndp_tcp. Arrivals, fill latency, pin releases, holds,
re-entries of held segments and reset commands come from the environment
between any two clocks. Replays have priority at the lookup input, then
reset commands, then re-entries, then new descriptors.

The size is one set of two ways, three flows, at most two packets a flow
and three packets in the block. The TCP part is a count of operations
modulo 2, which is enough to show a swap or a stale read at that size.

The model checks that:

- no operation reads or writes another flow's entry,
- ndp_tcp never uses a stale TCP part,
- packets of one flow reach ndp_tcp in arrival order through a miss,
- a pinned entry is never evicted, and pins and cells never underflow,
- a refilled entry starts with no cells,
- from every state every packet can leave (liveness).

Left out: DRAM and the write-back buffer (a fill and a write-back are one
step), new flows and table full, the scan context, and TCP content.

Results
-------

.. list-table::
   :header-rows: 1

   * - run
     - configuration
     - states
     - result
   * - protocol
     - default (sweep on)
     - 590,641
     - pass
   * - protocol_wb2
     - two write-back slots
     - 1,711,280
     - pass
   * - protocol_ways2
     - two DRAM ways a bucket, sweep off
     - 1,547,885
     - pass
   * - pipeline_holds
     - holds and re-entries, no reset commands
     - 517,667
     - pass
   * - pipeline_resets
     - reset commands, no holds, no liveness
     - 2,826,627
     - pass

Two DRAM ways with the sweep on, and the pipeline with holds and resets
together, ran past five minutes and are left out. The liveness proof of the
resets run also takes far longer than its state search, so that run checks
safety only.

Findings
--------

Each fix below is a constant in the model. Setting it to the other value
reproduces the counterexample. Q1 and Q2 also need a park store of two,
because with the park credit of Q7 and one slot a second packet never
enters the lookup while one is parked.

.. list-table::
   :header-rows: 1

   * - id
     - counterexample
     - rule adopted
   * - P0
     - The oldest SYN-only way is cached. The MSHR's overlaid copy says
       SYN-only, a TCP write makes the flow established, and the MSHR takes
       the way for a new SYN, dropping an established flow.
     - A new flow takes a free way, else a SYN-only way held in DRAM alone
       (not cached, not in the write-back buffer). Otherwise the table is
       full. Cached SYN-only entries are the first victims instead.
   * - P1
     - A bucket read is served from DRAM, then a victim of that bucket is
       written back and its B returns, then the read data arrives. The way
       looks free and is given to a second flow.
     - A way entering the write-back buffer marks every outstanding read of
       its bucket stale, and a stale read is issued again after that B.
   * - P2
     - A flow is taken from the write-back buffer, written and evicted
       again while its first copy is still in flight. A later miss takes the
       older copy, and the two writes to one address are unordered.
     - A dirty entry whose way still has a copy in the write-back buffer is
       not chosen as a victim until that copy's B responses return.
   * - Q1
     - L0 reads a hit on entry v, an install replaces v in the same cycle,
       and L1 uses v for the old flow.
     - L1 compares against the tags as written by the install of the cycle
       before.
   * - Q2
     - A packet of a just-filled flow hits at L1 in the cycle its parked
       predecessor's replay enters L0, and overtakes it.
     - An install sets the entry's replay bit until the last parked packet
       of the flow has been issued. A hit on an entry with the bit set parks.
   * - Q3
     - A reset command waits for the lookup input while the packet's pin
       release is applied. The entry is refilled and the reset closes the
       new flow.
     - ndp_flow takes a pin for the reset command when the port accepts it
       and releases it when the command's tcp_wr is applied.
   * - Q4
     - An operation two slots behind another on the same entry reads the
       store before the first write is visible, and a one-deep history has
       already moved on.
     - ndp_tcp forwards from its last two writes.
   * - Q5
     - A pin release applied before the same packet's tcp_wr lets the entry
       be refilled with the cell add still pending.
     - tcp_wr is handed over no later than the job or frame command of the
       same lookup, and ndp_flow applies tcp_wr before a pin release of the
       same cycle.
   * - Q7
     - The park store is full, a miss stalls in L1, and the replay that
       would empty the store cannot enter the stalled stage.
     - New descriptors enter the lookup only while the park store has a
       free slot for them, so the stall happens at the input. Replays,
       re-entries and reset commands need no slot.

One further case is argued by hand because the model cannot build it at its
size. When held segments pin every way of a set and the park store is full
of misses to that set, the gap-filling hits wait at the descriptor input
and only the hold timeout frees the set.
