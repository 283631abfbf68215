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

A miss whose flow's record waits in the write-back buffer takes the record
from there when it opens its MSHR (a merge). It reads nothing from DRAM,
installs the flow at its old way with the buffered state and marks the entry
dirty, while the buffered write still goes out.

A sweep visit takes the bucket's MSHR as a miss does and reads the bucket
once no write-back of that bucket is queued or in flight. It then judges the
ways one after another. Time is left out, so any way that is not free may be
retired or skipped, except that a pinned way and a way that was cached at the
read and has been evicted since are always skipped. Retiring a way
invalidates its cache entry without write-back and sends a free tag through a
write-back slot, waiting for a slot if none is free. The MSHR is freed after
the last way, before the B responses, and the next read of the bucket waits
for those tag writes.

The model checks that:

- two cache entries never hold one flow or one way,
- two live flows never own one way,
- a cached flow is live at its way and holds its newest data,
- a record read from DRAM or taken from the write-back buffer is current,
- at most one MSHR works on a bucket,
- no bucket read is issued while a retire write of that bucket is in flight,
  and a retire write never frees the way of a live flow,
- from every state all MSHRs and write-back slots can drain (liveness).

The constant ``MERGE`` set to false gives the behaviour before the merge,
where a miss reads its bucket and takes the buffered copy at the response.

Left out: the lookup pipeline and parked packets (next model), the hash,
IPv6 key_rest mismatches, time and LRU (every choice among eligible
victims and ways is explored instead), the two-beat split of bursts, table
clear, reset, table errors, the sweep's interval and its wait for
``CTRL.enable``, and the limit of two SYN-only ways a bucket, which needs
three ways.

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
step), and so the merge, whose parked packets of other flows are resolved
afterwards from a new bucket read, the aging sweep, whose misses park behind
its MSHR, new flows and table full, the scan context, and TCP content.

Results
-------

The figures below are from one run of ``make model`` on an 8-core machine
shared with other jobs. The time is the checker's own wall time, without
the rumur and C compile.

.. list-table::
   :header-rows: 1

   * - run
     - configuration
     - states
     - time
     - result
   * - protocol
     - default (sweep and merge on)
     - 917,724
     - 104 s
     - pass
   * - protocol_wb2
     - two write-back slots, one MSHR
     - 1,311,803
     - 142 s
     - pass
   * - protocol_ways2
     - two DRAM ways a bucket, sweep off, one MSHR
     - 2,356,413
     - 249 s
     - pass
   * - protocol_sweep2
     - two DRAM ways, sweep on, one bucket of three flows, one MSHR
     - 390,344
     - 32 s
     - pass
   * - pipeline_holds
     - holds and re-entries, no reset commands
     - 517,667
     - 69 s
     - pass
   * - pipeline_resets
     - reset commands, no holds, no liveness
     - 2,826,627
     - 165 s
     - pass

With the merge and the sweep's visits the protocol model grew, and three
runs ran past five minutes at the default size of two MSHRs: two write-back
slots, two DRAM ways with the sweep off, and two DRAM ways with the sweep
on. Each now runs with one MSHR, and the last also with one bucket. With one
MSHR no miss or visit of another bucket runs while a bucket read or install
is in flight, so the race of counterexample P1 arises only in the default run,
which has one DRAM way. The pipeline with holds and resets together also ran
past five minutes and is left out. The liveness proof of the resets run
takes far longer than its state search, so that run checks safety only.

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
