Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A later read of the plan added cases
P1 to P4, and the change of the bucket tag to 32 bytes (P1) was reviewed
again the same way. Each row names the test or run that covers it. "Not
built yet" means the part of the design that the case needs is listed in the
known issues, and the test is in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A held segment gave up its pin while held. After the gap filled it
       re-entered with no pin, the gap filler's verdict took the count to
       zero, the entry was refilled with another flow, and the held
       segment's scan-part store then wrote that flow's record.
     - critical
     - A held segment keeps its pin from lookup through hold, re-entry and
       verdict.
     - ``a_pin_underflow`` in the ndp_flow checker, the flow-pipeline
       Murphi model (holds kept through re-entry), unit test
       ``test_park_full_held``; held segments not built yet (test plan).
   * - R2
     - Records kept the newest four segments, so with ten in flight and the
       first lost, its fast retransmit had no record and the flow stalled.
       Pure ACKs also took records.
     - critical
     - Records are the oldest recorded unacknowledged data segments: a new
       segment takes a free slot only, ACKs alone retire them, zero-payload
       segments take none.
     - ``test_retrans.LostSegmentTest`` (ten in flight, first lost, fast
       retransmit verified; pure ACKs take no record; an unrecorded segment
       is ``OVERLAP``).
   * - R3
     - A reset verdict sent the other end an RST carrying the reverse
       direction's N, which counted reverse segments still queued for
       scanning; those segments were then forwarded after the RST.
     - major
     - ndp_act keeps the end of the last forwarded segment per entry and
       direction and a reset bit; every later verdict of both directions of
       a reset flow is dropped.
     - Reset bit in ndp_act; RST generation not built yet.
   * - R4
     - D1 late, D2 held, then an RST at the end of D2: the RST was judged
       before D2 re-entered and dropped as not exact.
     - major
     - Data, FIN and RST segments inside the window beyond N are held,
       zero-length FIN and RST included.
     - Rule 2 of the TCP classes; out-of-order table not built yet.
   * - R5
     - A flow's last packet released its pin at its verdict, but its cells
       left the entry's count only at egress. The entry was refilled in
       between and the new flow's count wrapped.
     - major
     - Cells leave the entry's count in the same release as the pin.
     - ``pin_rel`` carries both; ``a_cells_underflow`` and
       ``a_tcp_before_pin`` in the ndp_flow checker; unit tests check pin and
       cell conservation.
   * - L1
     - A segment forwarded but never delivered was "retransmitted" with other
       bytes of the same CRC-32C and verified.
     - critical
     - At every record boundary the rescan also compares the DFA state with
       the next record's start state or the direction's current state.
     - ``test_retrans.ForgedCrcTest`` (a forged CRC caught by the next
       record's state and at N); the CRC-only case is a limit of the
       specification and in the known issues.
   * - L2
     - Reset with a write burst half sent and reads outstanding: the DRAM
       controller took the next write beat as the rest of the old burst.
     - critical
     - ``rst_n`` is the ARESETn of every AXI interface; enable acts at frame
       boundaries.
     - ``test_traffic.ResetMidTrafficTest``, ``test_startup.StartupTest``
       (access in the first cycle after reset),
       ``test_startup.EnableMidFrameTest``.
   * - L3
     - Records written before a table swap kept old-table states and were
       rescanned in the new table.
     - major
     - A restart clears the records' current-generation bits; a
       retransmission over a cleared record is rescanned from the start state
       as a flagged restart.
     - ``test_retrans.ImageReloadRetransTest`` (records written before an
       image load rescan as a flagged restart with only the CRC compared);
       unit test ``test_scan_swap.swap_during_retrans_rescan`` (a swap in
       the middle of a rescan); the top-level ``test_swap`` tests.
   * - L4
     - Four flows with held segments pinned a whole set, and the
       retransmissions that would fill their gaps queued behind MSHRs that
       waited for a victim in that set.
     - major
     - A packet whose flow hits never waits on an MSHR.
     - Flow-pipeline Murphi model (deadlock check); unit tests
       ``test_park_full_held`` and ``test_replay_order``; the full set of held
       segments waits for the out-of-order table.
   * - L5
     - A fail-open flow that becomes tracked can overtake its own untracked
       packets.
     - minor
     - Listed as a limit.
     - Limits of the specification and the known issues.
   * - L6
     - A SYN reusing a closed flow's tuple was dropped until the closed
       timeout.
     - minor
     - A SYN on a closed flow starts a new connection.
     - Rule 1 of the TCP classes; ``test_flow.ReconnectAfterCloseTest``.
   * - B1
     - A swap's 4,096 row reads share the read channel with misses, so the
       pause passes 4,300 cycles.
     - critical
     - The loader stages at least 640 rows before pausing (C1) and has
       priority on the read address channel during the pause; misses
       continue behind it. Engines stop at a byte
       boundary and rescan the packet in progress after the pause.
     - Unit tests ``test_scan_swap.pause_length`` (4,096 rows with every
       engine busy) and ``swap_mid_packet_rescan``; the top-level
       ``test_swap`` tests measure the pause at line rate with cached IMIX
       and with 30% random SYNs.
   * - B2
     - Tags, pins and cell counts took about eight accesses per minimum-size
       packet on single-port arrays.
     - major
     - The access count of every per-entry array is in the specification;
       counts sit in flops, queue head, tail and count in separate arrays.
     - Access budget table of the specification;
       ``test_traffic.MinSizeLineRateTest`` (no ingress stall over 4,000
       frames).
   * - B3
     - The record could not hold the fields the plan required.
     - major
     - The tag and record are laid out bit by bit in the specification.
     - ``dv/unit/layout`` packs and unpacks both at every field's limits.
   * - B4
     - After a swap hundreds of restart alerts of four beats each could not
       drain.
     - major
     - Restart alerts are one beat.
     - Alert format; restart events counted in the unit test
       ``test_scan_swap.swap_mid_packet_rescan``; the top-level ``test_swap``
       tests count restart alerts against the model.
   * - B5
     - Least-queued binding overloaded one engine with three backlogged
       flows.
     - major
     - Work-conserving dispatch from one ready FIFO with a byte quantum.
     - ndp_disp; the 50 Gb/s IMIX target run is not built yet.
   * - P1
     - 16-bit record offsets below N: with 146,000 bytes in flight the record
       of a lost first segment fell more than 65,535 bytes behind N and was
       retired unacknowledged, so every resend was an unverifiable overlap and
       the connection died.
     - critical
     - Bucket tags grow to 32 bytes (two-beat buckets) and carry key[236:0];
       the record keeps only key[287:237], which frees room for absolute
       32-bit record starts. A record leaves only when acknowledged.
     - Record layout in the specification, ``dv/unit/layout`` and
       ``test_retrans.LongFlightTest`` (146,000 bytes in flight, the first
       segment lost, its resend verified).
   * - P2
     - Four flows with held segments pin every way of a set; random SYNs
       mapping to it take all MSHRs, misses park, the store fills and hits
       stall.
     - major
     - To be settled with the out-of-order table: held segments may pin at
       most three ways of a set.
     - Not built yet (held segments).
   * - P3
     - A reconnect on a cached, reset flow inherited the reset bit and the
       old DFA state.
     - major
     - A SYN on a closed flow is a new connection only when it holds the
       entry's only pin; both directions' first jobs reset their scan parts
       and ndp_act clears its reset bit on that job or on a fill.
     - Rule 1 of the TCP classes, ``fresh`` jobs;
       ``test_flow.ReconnectAfterResetRuleTest``.
   * - P4
     - The RST to the receiver carried the end of a retransmission, or
       nothing after a refill.
     - major
     - The end of the last forwarded segment only moves forward and is
       loaded from the record's N at a fill.
     - ndp_act per-entry state; RST generation not built yet.

Review of the plan changes
--------------------------

The changes behind P1, P3 and P4 (32-byte tags with absolute record starts,
the new-connection rule, and the fill notice to ndp_act) were reviewed by a
reviewer who had only the requirements, the plan and a note of the changes.
The bit counts, IPv4 aliasing, sequence wrap of absolute starts and the
write-back race with two-beat bucket reads held.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - Two-beat buckets make a random SYN's miss two read beats. At 30%
       random SYNs the misses need about 11% of the read beats during a
       swap, but 256 staged rows leave about 6%, so misses back up behind the
       loader and established flows stall.
     - major
     - The loader stages at least 640 rows before it pauses the engines,
       and the parked descriptor store holds the backlog.
     - The loader's staging level (``a_pause_staged`` in the ndp_regs
       checker); the top-level ``test_swap`` run with 30% random SYNs.
   * - C2
     - The end of the last forwarded segment loaded from a cleared N at a new
       flow's fill stays at 0 for half of all initial sequence numbers, and
       a quick reconnect keeps the old connection's value.
     - major
     - ndp_act keeps a valid bit per direction, set only from a synchronized
       direction's N at a fill or by a forwarded segment, and cleared by a
       new connection. Without it the RST uses the offending packet's own
       sequence or ACK.
     - ndp_act per-direction valid bit; RST generation not built yet.
   * - C3
     - The pin can be released before the two RSTs are built, and a refill
       in between would give them the new flow's values.
     - minor
     - The reset request copies the sequence values and the return port when
       the reset is decided.
     - Not built yet (RST generation).
   * - C4
     - Held segments of a flow closed by an RST keep their pins until the
       hold timeout, so a reconnect on the same tuple is refused.
     - minor
     - A flow's held segments are freed when it closes.
     - Not built yet (held segments).
   * - C5
     - The reverse direction's first job after a new connection cleared the
       reset bit while older packets of that direction were still queued.
     - minor
     - Only the new connection's SYN job clears the reset bit.
     - ndp_act rule; ``test_flow.ReconnectAfterResetRuleTest``.
   * - C6
     - IPv6 flows of one bucket whose keys differ only in the bits kept in
       the record make a miss read up to ten beats.
     - minor
     - Accepted: it needs a chosen hash collision under a secret key. The
       cost is bounded by four record reads.
     - Listed in the known issues.
