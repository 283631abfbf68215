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
     - ``a_reentry_pinned`` (a re-entry finds its entry valid and pinned)
       and ``a_pin_underflow`` in the ndp_flow checkers, ``a_cmd_pin`` and
       ``a_reentry_held`` in the out-of-order table checker, the
       flow-pipeline Murphi model (holds kept through re-entry), unit test
       ``test_park_full_held``, ``test_flow.SignatureMiddleLastTest`` and
       ``test_hold.FullTableTest``, ``test_ooo.MissStormTest``.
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
       a reset flow is dropped. The RSTs take the egress place of the
       offending frame, behind every frame of the flow decided before it.
     - ``test_rst_basic.RstIpv4Test`` and ``RstIpv6VlanTest`` (both RSTs
       byte for byte, dissected by tshark, after data in both directions);
       ``a_rst_once`` in the ndp_act checker;
       ``test_rst.ResetRuleQueuedReverseTest`` (the reverse direction with
       queued segments).
   * - R4
     - D1 late, D2 held, then an RST at the end of D2: the RST was judged
       before D2 re-entered and dropped as not exact.
     - major
     - Data, FIN and RST segments inside the window beyond N are held,
       zero-length FIN and RST included.
     - ``test_hold.RstAfterHeldGapTest`` (the gap filled at once and 3,000
       cycles later), ``test_ooo.RstBehindHeldTest`` (five delays).
   * - R5
     - A flow's last packet released its pin at its verdict, but its cells
       left the entry's count only at egress. The entry was refilled in
       between and the new flow's count wrapped.
     - major
     - Cells leave the entry's count in the same release as the pin.
     - ``pin_rel`` carries both; ``a_cells_underflow`` and
       ``a_tcp_before_pin`` in the ndp_flow checker; unit tests check pin and
       cell conservation; ``test_flow_table.SynFloodTest``.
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
     - ``test_traffic.ResetMidTrafficTest``,
       ``test_startup.ResetOpenBurstsTest`` (every port inside a burst at
       reset), ``test_startup.StartupTest`` and ``test_regs.RegisterAccessTest``
       (access in the first cycle after reset),
       ``test_startup.EnableMidFrameTest``,
       ``test_startup.EnableMidFrameAllPortsTest``.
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
       the middle of a rescan); ``test_swap.SwapMidScanTest``.
   * - L4
     - Four flows with held segments pinned a whole set, and the
       retransmissions that would fill their gaps queued behind MSHRs that
       waited for a victim in that set.
     - major
     - A packet whose flow hits never waits on an MSHR.
     - Flow-pipeline Murphi model (deadlock check); unit tests
       ``test_park_full_held`` and ``test_replay_order``;
       ``test_ooo.PinnedSetTest`` (three ways pinned, the fourth churning
       under misses while the gap fillers arrive).
   * - L5
     - A fail-open flow that becomes tracked can overtake its own untracked
       packets.
     - minor
     - A tracked packet that finds no other packet of its direction waiting
       is not dispatched until the untracked packets queued before it on its
       bucket's pseudo-direction have their verdicts.
     - ``a_untracked_first`` in the ndp_disp checker;
       ``test_disp_order.UntrackedThenTrackedTest`` (fails with the wait
       removed); ``test_flow_table.FailOpenOrderTest`` in both builds.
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
       engine busy) and ``swap_mid_packet_rescan``;
       ``test_swap.SwapPauseCachedTest`` and ``SwapPauseRandomSynTest``
       measure the pause at line rate with cached IMIX and with 30% random
       SYNs.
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
       ``test_scan_swap.swap_mid_packet_rescan``;
       ``test_swap.SwapPauseCachedTest`` counts restart alerts against the
       model.
   * - B5
     - Least-queued binding overloaded one engine with three backlogged
       flows.
     - major
     - Work-conserving dispatch from one ready FIFO with a byte quantum.
     - ``test_load.LoadSpreadTest`` (per-engine load and queue depth with 32
       backlogged flows); the 50 Gb/s IMIX target run is not built yet.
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
     - Held segments may pin at most three ways of a set. A segment that
       would pin the fourth is dropped with ``OOO_TABLE``.
     - ``test_hold.ThreeWaysTest``, ``test_ooo.PinCapTest``,
       ``test_ooo.PinnedSetTest``, ``a_three_ways`` in the out-of-order
       table checker.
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
     - ``test_rst.ResetAfterRetransAndRefillTest`` (the RST after a
       verified retransmission and after a refill).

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
     - ndp_act per-direction valid bit;
       ``test_rst_basic.RstPickupFallbackTest`` (no valid end, the RSTs
       carry the segment's own numbers);
       ``test_rst.ResetAfterRetransAndRefillTest``.
   * - C3
     - The pin can be released before the two RSTs are built, and a refill
       in between would give them the new flow's values.
     - minor
     - The reset request copies the sequence values and the return port when
       the reset is decided.
     - The reset request in ndp_act holds both ends, the offending
       sequence and ACK and the headers;
       ``test_rst.ResetAfterRetransAndRefillTest``.
   * - C4
     - Held segments of a flow closed by an RST keep their pins until the
       hold timeout, so a reconnect on the same tuple is refused.
     - minor
     - A flow's held segments are freed when it closes, by the TCP rules or
       by a reset rule.
     - ``test_hold.CloseFreesHeldTest``, ``test_ooo.CloseWithHeldTest``.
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

Review of the held segments, table errors, sweep, RSTs and swap
---------------------------------------------------------------

The changes that build held segments, flow-table error responses, the
write-back merge, the aging sweep, the order from untracked to tracked, RST
generation and the table swap under traffic were reviewed by a reviewer who
had only the requirements, the plan and a note of the changes. The note was
written while the RTL was being written, so the review ran alongside it, not
ahead of it. The reviewer found that a held RST of a flow reset by a rule,
two reset verdicts from the two directions of one flow, the sweep against a
held segment or a miss of its bucket, the untracked order rule for the other
direction of a flow, and the swap's pause budget at 30% random SYNs hold.
Rows D1 to D12 are what it could show.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A record read returns SLVERR while ten packets of its flow are parked.
       If the MSHR were freed on the response, a newer packet of the flow
       would miss, find no MSHR and go untracked ahead of the parked ones.
     - critical
     - A failed MSHR walks every parked packet out to the table-full outcome
       before it frees.
     - ``a_error_walks`` and ``a_failed_walks`` in the ndp_flow checker; unit test of a record read
       error; ``test_races.FailedMissOrderTest``.
   * - D2
     - A write-back fails and DRAM keeps an older record. If the error state
       ended when a table clear starts, a miss before the clear reaches the
       bucket would resume from the old record.
     - critical
     - After an error nothing is read from DRAM until a clear, and the error
       ends only when the clear has written its last bucket, so misses during
       the clear take the table-full outcome.
     - Table error rule of the specification; the unit bench's table clear
       checks that the error holds while the clear runs;
       ``test_races.ClearAfterWritebackErrorTest`` (passes in both builds).
   * - D3
     - A cached flow whose bucket shares a pseudo-direction with a busy
       untracked flow waits for its untracked jobs whenever its queue turns
       non-empty, although it has no order with them.
     - major
     - Only a freshly installed cache entry waits behind untracked jobs:
       every install sets the entry's fresh bit, and it clears when a job of
       the entry has passed its wait (rows D13, D14 and D21).
     - ``test_races.UntrackedWaitTest`` (a flow cached before the untracked
       traffic does not wait); ``test_fresh_order``.
   * - D4
     - Two write-backs of one record in flight on two AXI IDs can commit in
       the wrong order, and the flow's next miss would read the older copy.
     - critical
     - A dirty way whose earlier copy is still in the write-back buffer is
       not chosen as a victim, and a miss takes the record from the buffer.
       The victim follows the pseudo-LRU tree over the ways that may be
       chosen. It used to fall back to the lowest free way whenever the named
       way was blocked, which evicted one way over and over.
     - Unit test of a merge racing a miss. ``test_races.WritebackReorderTest``
       holds the first write-back open while the flow refills and its set
       takes new flows, and checks that the record is not written again
       until the first write has its response.
   * - D5
     - The sweep decides to retire a cached way, and a hit or another
       bucket's victim choice takes the entry before the retire lands.
     - critical
     - The sweep's retire of a cached way goes through the set pipeline,
       which checks the pin and the key in the cycle it acts. The interval
       now counts from the cycle a visit took its MSHR.
     - ``a_swept_unpinned`` in the ndp_flow checker; unit test of a pinned
       way; ``test_races.SweepRetireRaceTest``.
   * - D6
     - With one sweep pass of exactly 2^16 ticks, a dead flow is seen at the
       same idle time on every visit and never retired.
     - minor
     - A marking pass of the sweep, at least 2^16 ticks after the previous
       one, sets an age mark in the tag of every way that it does not
       retire, and a hit clears it. A way that still carries its mark at the
       next marking pass is retired whatever its timeout, so no register
       value keeps a dead flow alive.
     - ``test_flow_unit.test_sweep_largest_timeout`` (a way in DRAM and idle
       cached ways retired at timeouts of 16'hFFFF, a way with regular hits
       kept).
   * - D7
     - A coalesced retransmission that fills a gap and overlaps a held
       segment, or a gap filler refused by the per-flow cap because held
       segments fill it, stalls the flow until the hold timeout.
     - major
     - An in-order segment frees the held segments it overlaps, with
       ``OVERLAP`` (``RST_INEXACT`` for an RST), and releases the one that starts at its end. Held cells
       of a cache entry stop at 220, one largest frame short of the per-flow
       cap.
     - ``test_races.CoalescedOverHeldTest`` (fails for reasons in the test,
       see the known issues); ``a_entry_cap`` and ``a_dir_cells`` in the
       ndp_disp_ooo checker.
   * - D8
     - A held segment released for re-entry and freed by its timeout in the
       same cycle would re-enter from reused cells and release its pin twice.
     - critical
     - A released segment leaves the table in the cycle it is released.
     - ``test_races.HeldTimeoutReleaseTest``.
   * - D9
     - After a pickup no end is valid; a segment dropped by a rule moves N,
       and the RST of a later reset carries that later sequence, which the
       receiver ignores.
     - major
     - Every job carries the N its direction had before the segment. A
       verdict that finds its direction's end not valid loads that N first,
       whatever the verdict, and only a forward moves the end on.
     - ``test_races.PickupDropThenResetTest``;
       ``test_rst_basic.RstPickupFallbackTest`` for a reset on the pickup
       segment itself.
   * - D10
     - A packet in mid-scan at a swap is rescanned in the new table from the
       old table's state, with no flagged restart.
     - critical
     - A packet whose scan had begun is abandoned and decided again after
       the pause, and the first job of every direction after the swap
       restarts at the new start state with a restart alert.
     - Unit test ``test_scan_swap.swap_mid_packet_rescan``;
       ``test_races.SwapMidPacketTest``.
   * - D11
     - A match still queued at the pause is resolved with the new accept
       table and match list, and an abandoned packet's matches are resolved
       twice.
     - major
     - An abandoned packet's matches are discarded, and a packet whose scan
       ended before the pause keeps its verdict, decided with the old tables.
     - ``test_races.SwapQueuedMatchTest``.
   * - D12
     - A transition row read returns SLVERR during the pause, and the engines
       resume on a table that is half new.
     - critical
     - Scanning halts at the edge at which the pause falls, and data jobs
       are then reset as by a reset rule with ``NO_IMAGE`` until a load
       writes every row (rows D15 to D36).
     - ``test_races.SwapRowErrorTest``, ``test_halt.LastRowErrorTest``.

Review of the order rule for filled entries and of the swap error
-----------------------------------------------------------------

Two changes were reviewed before their RTL, by reviewers who had only the
requirements, the specification and a note of each change: a tracked job
waits behind untracked jobs only while its cache entry is freshly filled
(row D3), and an error response during the swap pause no longer resumes the
engines on half-new rows (row D12). The note on the order rule went through
two versions and the note on the swap error through seven, each version
reviewed afresh until a review found no critical or major fault. Rows D13 to
D24 come from the first two reviews and rows D25 to D36 from the four
reviews of the swap error that followed. The reviewers found that a table
error while a flow is cached, full MSHRs or a full park store, an eviction
racing an untracked miss, the two directions of a flow, a SYN takeover, a
table clear and a reconnection on a closed entry hold under the new order
rule. For the swap error they found that traffic before the first load, the
abandoned packet of a failed pause, held segments, the moment scanning
resumes, an immediate reload and the counters hold under the final version,
and that it forwards no unscanned byte and has no hang. The swap error's
rows name the tests written once its RTL was built.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D13
     - A segment picks up a flow whose untracked segment is still queued and
       is dropped before it becomes a job (the review named an RST dropped as
       ``RST_INEXACT``, which a pickup never is; a SYN-ACK dropped as
       ``SYN_EST`` is). A ticket taken by the filling job is never taken, and
       the flow's next segment overtakes its own untracked one.
     - major
     - The install itself marks the entry fresh, whether or not its packet
       becomes a job.
     - ``test_fresh_order.DroppedPickupOrderTest``
   * - D14
     - A ticket stored at the fill for the other direction outlives the
       counters' window while the peer's first segment is a round trip away,
       so that job waits for another half window of untracked verdicts, or
       forever once untracked traffic stops.
     - critical
     - A ticket is taken at a job's arrival, as before, only while its entry
       is fresh, and lives only while its job waits.
     - ``test_fresh_order.RstPickupOrderTest`` and the checker's fresh-entry rules
   * - D15
     - A pause held after repeated row errors stalls the whole block, bypass
       and host frames included, and software can no longer drain it.
     - major
     - No held pause and no retry. An error during the pause sets the scan
       halted state described in the specification.
     - ``test_races.SwapRowErrorTest``, ``test_halt.LastRowErrorTest``.
   * - D16
     - A second load that fails at its header resumes the engines on the
       rows the first failed load left.
     - major
     - Scan halted is sticky and only a load that wrote every row clears it.
     - ``test_halt.LoadErrorInterruptTest``.
   * - D17
     - ``STATUS.load_busy`` falls while bursts of the failed load are still
       outstanding, and a load started at once takes their beats.
     - minor
     - ``load_busy`` falls after the outstanding beats are discarded.
     - ``test_halt.LoadErrorInterruptTest`` and the register checker's drained-busy rule.
   * - D18
     - Retrying a late burst costs about 104 cycles, so two retries exceed
       the 4,300-cycle pause.
     - minor
     - No retry. The pause budget applies to loads without an error
       response.
     - ``test_targets`` swap tests (error-free pause), ``test_halt.LastRowErrorTest``.
   * - D19
     - Segments accepted by the TCP stage while scanning is halted and then
       dropped leave stale record CRCs and a moved sequence, so their
       retransmissions after recovery fail as ``OVERLAP`` and the flow sticks
       until its idle timeout.
     - critical
     - While scan is halted a data job is decided as if a reset rule had
       matched at its first byte, so the flow is reset at both ends and
       keeps no state from unscanned segments.
     - ``test_races.SwapRowErrorTest``, ``test_halt.NoImageAfterResetTest``.
   * - D20
     - The interrupt of a failed load comes while ``load_busy`` is still set,
       so a handler that reloads at once is ignored and the block stays
       halted.
     - major
     - ``load_error`` and its interrupt are set in the cycle ``load_busy``
       falls.
     - ``test_halt.LoadErrorInterruptTest``.
   * - D21
     - A flow's entry is evicted to the write-back buffer and merged back
       while its untracked packet is queued. A merge that is not counted as a
       fill lets the flow's next packet overtake it.
     - major
     - Every install of an entry, a merge included, marks it fresh.
     - ``test_fresh_order.MergeOrderTest``
   * - D22
     - Reset clears scan halted while the tables hold no image, so traffic
       before the first load is scanned on RAM that was never written.
     - major
     - Reset sets scan halted.
     - ``test_halt.NoImageAfterResetTest``, ``test_regs.RegisterAccessTest``.
   * - D23
     - The new reason code's number, counters and ``CLASS_HOST`` width were
       not given.
     - minor
     - ``NO_IMAGE`` is reason 23, always dropped, with drop counter 31.
     - ``test_halt.NoImageAfterResetTest`` (every ``CLASS_HOST`` bit set).
   * - D24
     - Open orderings: when scan halted rises against the pause, which of
       ``BLOCKED``, ``RESET_FLOW`` and ``NO_IMAGE`` wins, and whether a later
       load's pause stops the engines.
     - minor
     - Scan halted rises at the edge the pause falls, ``BLOCKED`` and
       ``RESET_FLOW`` come first, and every pause stops the engines.
     - ``test_halt.HaltedRefusedJobsTest``, ``test_halt.LoadWhileHaltedTest``.
   * - D25
     - Marking a halted job's alert with a reserved rule id takes a rule
       id that images may use, so a real match and a halt look alike.
     - major
     - A halt alert of its own type (3), with the fields of the restart
       alert. Rule ids 0 to 1,023 stay with images.
     - ``test_halt.NoImageAfterResetTest``.
   * - D26
     - An untracked data job while scanning is halted had two outcomes in
       the note.
     - minor
     - ``NO_IMAGE``, no RST and one halt alert.
     - ``test_halt.NoImageAfterResetTest``, ``test_halt.UntrackedHaltDirectionTest``.
   * - D27
     - A blocked direction's job before its block point had no outcome
       while scanning is halted.
     - minor
     - It is dropped with ``BLOCKED`` (row D28).
     - ``test_halt.HaltedRefusedJobsTest``.
   * - D28
     - A direction is blocked after a clean segment S1. A retransmission
       of S1 with other bytes lies wholly before the block point, so the
       blocked rule forwards it unscanned and unverified. This holds in
       the current design, halted or not.
     - major
     - Every job of a blocked direction with payload or a FIN is dropped
       with ``BLOCKED``.
     - ``test_blocked.ForgedRetransTest``, ``test_blocked.RandomBlockedTest``.
   * - D29
     - The alerts of a halted job were open: a restart alert for an old
       generation, and alerts of later jobs of a reset flow.
     - minor
     - Exactly one halt alert per ``NO_IMAGE`` verdict and no other
       alert. ``BLOCKED``, ``RESET_FLOW`` and ``CLOSED`` raise none.
     - ``test_halt.HaltedRefusedJobsTest``, ``test_halt.HaltedResetBurstTest``.
   * - D30
     - Flow id 0 in an untracked halt alert names a real flow.
     - minor
     - Untracked halt alerts carry flow id 32'hFFFF_FFFF.
     - ``test_halt.UntrackedHaltDirectionTest``.
   * - D31
     - After a block, a reset rule or ``NO_IMAGE``, a new connection on
       the same tuple keeps the blocked state, so all its data takes
       ``BLOCKED`` until the flow ages out.
     - major
     - A new connection sets ``scan_reset``, and the next job of each
       direction resets the whole scan part, the blocked state included,
       before the blocked rule is applied.
     - ``test_blocked.ResetReconnectTest``, ``test_blocked.BlockedFinTest``.
   * - D32
     - Under row D28 a clean segment before the block point that was lost
       downstream is not delivered again.
     - minor
     - Accepted and stated as a limit of the specification.
     - ``test_blocked.ForgedRetransTest`` (the limit is stated in the specification).
   * - D33
     - An error response in the cycle in which the pause would rise had
       no outcome.
     - minor
     - It stops the load with no pause.
     - ``test_halt.LoadErrorBeforePauseTest`` (row 100, well before the pause) and the register checker's rule; no test puts the error in the very cycle.
   * - D34
     - Clearing the blocked state in the TCP update of a new connection
       adds a second writer to the scan part's single-port bank.
     - minor
     - The clear goes through ``scan_reset`` (row D31).
     - ``test_blocked.ResetReconnectTest``.
   * - D35
     - After a block rule alone the flow stays established, so a new SYN
       takes ``SYN_EST`` and the tuple stays blocked.
     - minor
     - Accepted and stated as a limit: the blocked state ends with a
       close or when the flow ages out.
     - ``test_blocked.BlockThenSynTest``.
   * - D36
     - ``STATUS.image_valid`` could read 1 while scanning is halted, when
       an error comes before the first row write of a pause.
     - minor
     - ``image_valid`` reads as the inverse of the halted state.
     - ``test_halt`` status checks after each load, ``test_races.SwapRowErrorTest``.

Review of a registered update of the out-of-order table
--------------------------------------------------------

To meet the clock, the out-of-order table's update was moved a cycle after
its hold decision, from a register, with the next look-up seeing the
pending update and releases and frees kept off the flow being updated. Two
reviewers with the requirements, the specification and a note of the
change worked cases through it after its RTL had been written. They found
the faults below, so the change was withdrawn before release and the table
again updates in the cycle of its decision. The hold decision's timing
miss is listed in the known issues. The reviewers found that back-to-back
holds of one direction, a close while a release is pending, a gap filler
with a hold of the other direction, drops for a full table or pool and the
ordering rules hold under the change, and that no removal waits without
bound.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D37
     - A drain or release of a held head in the cycle its direction's job
       is looked up, or while that job is decided, is not seen by the
       look-up, so the job's decision covers and frees the head a second
       time while it re-enters.
     - critical
     - Change withdrawn.
     - None (withdrawn). ``test_ooo_table.release_then_copy_at_n`` and
       ``cover_marked_head`` run the case against the update in the decision
       cycle.
   * - D38
     - A drain that empties a direction in the look-up cycle of a held job
       of that direction frees the slot, and the job is then written into
       a free slot that no release, timeout or free ever reaches, so its
       pin and cells are held for good.
     - critical
     - Change withdrawn.
     - None (withdrawn). ``test_ooo_table.hold_in_release_cycle``,
       ``hold_in_drain_cycle`` and ``hold_behind_covered_heads`` run the case
       against the update in the decision cycle.
   * - D39
     - The changed budget row lets frees run in a decision cycle, so a
       timeout's free and an append can meet on one direction.
     - critical
     - Change withdrawn.
     - None (withdrawn). ``test_ooo_table.timeout_against_append`` runs the
       case against the update in the decision cycle.
   * - D40
     - A job of another flow looked up while an update is pending checks
       the pool, the per-set pinned ways and the last free direction
       without that update, so both can be taken in.
     - major
     - Change withdrawn.
     - None (withdrawn). ``test_ooo_table.last_free_direction``,
       ``last_way_of_set``, ``last_cells_of_pool`` and
       ``entry_cap_both_directions`` run the case against the update in the
       decision cycle.
   * - D41
     - An expiry seen a cycle late can flag a slot that was released and
       opened again by another flow in between, freeing its segment with
       ``OOO_TABLE``.
     - major
     - Change withdrawn.
     - None (withdrawn). ``test_ooo_table.expiry_around_reopen`` runs the
       case against the update in the decision cycle.
   * - D42
     - A reset-flow command is not ordered against the pending update, so
       a segment classed before it can stay held in the reset flow.
     - major
     - Change withdrawn.
     - None (withdrawn). ``test_ooo_table.reset_command_behind_hold`` and
       ``close_behind_hold`` run the case against the update in the decision
       cycle.

Review of a forwarded registered update of the out-of-order table
-----------------------------------------------------------------

This is the plan of a second attempt at taking the out-of-order table's
update out of its decision cycle. It was written before the RTL and amended
after the review at the end of this section.

A job that needs the table (a segment to be held, or any job of a cache
entry that has a direction in the table) passes three steps:

* Look-up. The job's entry and direction bit are compared with every
  direction. The result is kept in the look-up registers: the job's own
  direction, the directions of its cache entry, the ways of its cache set
  pinned by held segments and the first free direction.
* Decision. In the next cycle, or later while the job waits, the hold
  reason, the covered heads, the release mark and the close set are decided
  from the look-up registers and from the own list, counts, cells and the
  pool as they stand in that cycle. The packet-table write of a held
  segment and the drop command of a dropped one handshake in this cycle, as
  today.
* Update. Today the table is written at the end of the decision cycle, so
  the decision drives the update enables of every direction. We write the
  outcome into an update register at the end of the decision cycle instead,
  and apply it to the table at the end of the next cycle, the update cycle.
  The update enables then come from a register.

No job is looked up in a cycle in which the decision stage holds a job,
whatever its look-up would find, because the job port is ready only while
that stage is empty (as today). The next job is therefore looked up in the
update cycle at the earliest, jobs that need the table still take one every
two cycles, and its decision comes after the update has been applied. An
update is never pending while the decision stage holds a job.

Registered state
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field of the update register
     - content
   * - valid
     - an update is pending (reset to 0)
   * - index
     - the direction written: the job's own direction, or the free direction
       it allocates
   * - alloc, append
     - the segment opens a new direction, or joins the own list
   * - list, count, cells
     - the direction's new sorted list, segment count and cell count,
       computed in the decision cycle
   * - entry, side
     - cache entry and direction bit of an allocated direction
   * - purge, mark
     - covered heads to drain and the release mark of a job that moved N
   * - close set
     - the directions of the job's entry that are valid and not being freed
       in the decision cycle, for a job that closes its flow
   * - pool add
     - cells added to the pool by an alloc or append

In the update cycle the register writes the direction's valid bit, list,
count, cells, entry, side, purge count, release mark and freeing and closed
flags, and adds its cells to the pool. A direction allocated there is
stamped with the tick of the update cycle, at the edge at which it becomes
valid. The decision no longer stamps a free direction while it waits.

Forwarding to the look-up
~~~~~~~~~~~~~~~~~~~~~~~~~

The look-up compares the job with the directions as they will stand at the
start of the next cycle:

* The pending update's allocation is forwarded. The allocated direction
  counts as valid with the update's entry and direction bit, so it is
  matched as the job's own direction or as its peer, pins its way of the set
  and is not offered as free. An in-order job looked up while the hold of
  its first held segment is pending therefore finds the direction and marks
  the release.
* Every removal of the look-up cycle is forwarded. A direction whose last
  segment leaves in that cycle counts as empty, so it is not matched, pins
  no way and can be offered as free. This covers releases, covered-head
  drains and the frees of a close or a timeout, which all leave through the
  drain.

The other parts of a pending update (an append, covered heads, a release
mark, a close) change no direction's validity and are read by the decision
from the table after the update has been applied. The drain never runs in a
cycle in which the decision stage holds a segment to be held that is not
waiting on covered heads, so the decision's drop command always finds the
command register free of drains, and the drain enable is taken from
registers alone. The forwarded drain is therefore exactly the one applied.
Because the forwarding is exact, a decision never finds its own direction
invalid. The checker asserts this rather than giving the decision a
fallback.

The look-up is repeated in every cycle in which its job waits before the
decision goes (behind covered heads of its entry, the packet-table write or
the drop command), with the job of the look-up registers. The per-set
pinned-way and free-direction checks and the choice of the own direction
therefore always see the directions as they stand at the start of the
decision cycle, and a direction that a drain empties during the wait is
offered as free instead of being kept as the job's own.

In the decision cycle, the pool, the own and peer cells, the own list and
count and the freeing flags are read from the table, which already holds the
previous job's update. A drain can run in the decision cycle of an in-order
job only, and it touches a direction that the job leaves alone (below).

A direction that is being freed counts as absent for every job. A segment
to be held for it is dropped with ``OOO_TABLE`` as the specification says,
an in-order job neither covers nor marks anything in it, and a close set
leaves it out, so the update register never names it. The free takes every
segment of the direction anyway.

Removals and timeouts against a pending update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The update register writes one direction, or a close set, from state read in
the decision cycle, so nothing else may change those directions from the
decision cycle to the end of the update cycle:

* Releases do not run while the decision stage holds a job, taken from the
  stage's valid register, so a job's wait (behind covered heads or a busy
  packet-table port or command register) adds to release latency. In an
  update cycle they skip the direction whose list the update writes and
  every direction of its close set. A mark alone is forwarded, so the marked
  head of a gap filler that covered nothing can leave in the update cycle,
  and the release then consumes the mark that the update would set.
* A job waits while a direction of its entry has covered heads to drain. A
  direction that the update writes is neither being freed nor has covered
  heads, so it has nothing to drain until the update is applied. Covered
  heads set by the update are drained from the next cycle.
* A timeout is not acted on for a direction of the job's cache entry while
  the job is in the decision stage or its update is pending. The hold-off
  comes from the stage's look-up registers and the update register, never
  from the decision. Expiry is computed afresh in every cycle from the
  direction's valid bit and stamp and is never registered, so a timeout
  held off is acted on in the cycle after the update, and then frees the
  list that includes the new segment.

A reset-flow command is a job with hold and closes set, in ndp_tcp's order
with the segments of its flow. It is looked up no earlier than the update
cycle of the job before it, so a direction that job allocates is forwarded
into its look-up, and it is decided after that update has been applied, so
its close set holds every direction of the entry, the segment held just
before included. An honoured RST or the last ACK of a close is an ordinary
job and is ordered the same way, because no job is looked up in a decision
cycle. Block reset clears the update register with the table.

Cases of the review of the registered update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* D37. A release or drain in the look-up cycle is applied before the
  decision reads the list, and emptying the direction is forwarded to the
  look-up. A release never runs in the decision cycle, nor in the update
  cycle on the written direction, and a drain never meets the written
  direction, so a head is never covered after it has left.
* D38. A direction emptied in the look-up cycle, or during the job's wait,
  is not the job's own direction when the decision goes, so the job
  allocates a direction that becomes valid and stamped in the update cycle
  and is reached by releases, timeouts and closes.
* D39. Frees run in decision cycles as today, but never on the direction
  that the pending update writes, and a timeout of the job's entry waits
  for the end of the update cycle, so a free and an append never meet on
  one direction.
* D40. The next job's decision comes after the pending update has been
  applied, so its pool and cell checks include the update, and its
  pinned-way and free-direction checks include the update's allocation by
  forwarding. Two jobs of different flows can never both take the last free
  direction, the last way of a set or the last cells of the pool.
* D41. Expiry is never registered and an allocated direction is stamped at
  the edge at which it becomes valid, so no expiry can be applied to a
  direction opened again by another flow.
* D42. Reset-flow commands are ordered as described above.

New stalls and bypasses
~~~~~~~~~~~~~~~~~~~~~~~

* Bypasses: the pending allocation and the look-up cycle's removals into the
  look-up, and the repeated look-up of a waiting job.
* Stalls: a release waits while any job is in the decision stage and in an
  update cycle that writes its direction. A timeout waits while a job of
  its entry is decided or updated. A drain waits in the decision cycles of
  a segment to be held. Covered heads drain from the cycle after the update
  cycle, so the next job of the same entry waits one cycle more than
  before, and a release behind covered heads starts one cycle later. A
  release chain without covered heads keeps its pace, because the mark is
  forwarded.

The access budget row of the specification gives the new cycles. A job
that needs the table is looked up in cycle c, decided in c + 1 and updated
in c + 2, when the next such job is looked up, so the count of two cycles a
job is unchanged. At 50 Gb/s with every minimum-size frame held once and
released, two such jobs a frame use 4 of its 5.4 cycles, and the one
removal a frame fits in the 3.4 cycles that have no decision in them.

The out-of-order checker gets these rules with the RTL: no release, drain
or timeout touches a direction that a pending update writes, the update
never names a direction being freed, an update is never pending while the
decision stage holds a job, the look-up registers in a decision cycle equal
a look-up of the table at the start of that cycle, and a direction
allocated by an update is valid and stamped with the tick of its update
cycle. The unit testbench of the table drives each of D37 to D45 as a
directed case.

Review of the plan
~~~~~~~~~~~~~~~~~~

A reviewer with only the requirements, the specification and the plan
worked cases through it before its RTL was written. Back-to-back holds of
one direction, an in-order job looked up while the first hold of its
direction is pending, a direction emptied by a release or drain in a job's
look-up or waiting cycle, the last free direction, way of a set and pool
cells with an allocation pending, a close while a release is marked, a
timeout held off over the decision and update cycles, expiry after a
direction is reopened and a block reset with an update pending were found
to hold, and so was the access budget. The faults found are below, and the
plan above carries their fixes.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D37
     - The earlier fault, checked with the marked head released in the
       look-up cycle, a waiting cycle, the decision cycle and the update
       cycle of an in-order copy at N.
     - critical
     - Holds. A release or drain in the look-up or a waiting cycle lands
       before the decision reads the list, releases never run in a decision
       cycle nor on a direction whose list the update writes, and a job
       decides only after the covered heads of its entry have drained.
     - ``test_ooo_table.release_then_copy_at_n`` and ``cover_marked_head``.
       Checker rule ``a_update_alone``.
   * - D38
     - The earlier fault, a direction emptied in the look-up cycle of a hold
       of that direction.
     - critical
     - Holds for releases and drains. Timeout and close frees are row D43.
     - ``test_ooo_table.hold_in_release_cycle``, ``hold_in_drain_cycle``,
       ``hold_behind_covered_heads`` and the tests of row D43.
   * - D39
     - The earlier fault, a timeout's free meeting an append on one
       direction.
     - critical
     - Holds for appends. Cover and mark writes are row D45.
     - ``test_ooo_table.timeout_against_append``. Checker rule
       ``a_update_alone``.
   * - D40
     - The earlier fault, a job of another flow checking the pool, pinned
       ways and last free direction without the pending update.
     - major
     - Holds, given that every job is looked up no earlier than the previous
       update cycle (row D44).
     - ``test_ooo_table.last_free_direction``, ``last_way_of_set``,
       ``last_cells_of_pool`` and ``entry_cap_both_directions``.
   * - D41
     - The earlier fault, an expiry seen a cycle late on a reopened
       direction.
     - major
     - Holds. Expiry is computed afresh every cycle and an allocated
       direction is stamped at the edge at which it becomes valid.
     - ``test_ooo_table.expiry_around_reopen``. Checker rule
       ``a_alloc_stamped``.
   * - D42
     - The earlier fault, a reset-flow command not ordered against the
       pending update.
     - major
     - Holds for reset-flow commands. An honoured RST or the last ACK of a
       close is row D44.
     - ``test_ooo_table.reset_command_behind_hold`` and
       ``close_behind_hold``.
   * - D43
     - Only releases and drains were forwarded. A timeout frees the last
       segment of direction k of (E, 0) in the update cycle of another job,
       in which a hold of (E, 0) is looked up and records k as its own. It
       is appended to k, which is then empty and either never reached again
       (pin and cells lost) or valid with an expired stamp. A hold of
       another entry of the set likewise counts a pinned way that has been
       emptied.
     - critical
     - Every removal granted in the look-up cycle is forwarded, frees of a
       close or a timeout included. The drain no longer waits on the
       decision's drop, so the forwarded drain is exact. The look-up rule of
       the checker asserts that the decision never finds its own direction
       invalid.
     - ``test_ooo_table.timeout_frees_own_direction``,
       ``timeout_frees_pinned_way`` and ``close_frees_own_direction``.
       Checker rule ``a_lookup_current``.
   * - D44
     - A job that does not need the table could be looked up in a decision
       cycle. An honoured RST of (E, 1) looked up while the first hold of
       (E, 0) is decided finds no direction, so the close set misses the new
       direction and the segment stays held in a closed flow for good. An
       in-order gap filler in the same cycle marks no release.
     - critical
     - No job is looked up in a decision cycle, whatever its look-up finds,
       as the job port is ready only while the decision stage is empty.
     - ``test_ooo_table.rst_behind_first_hold`` and
       ``filler_behind_first_hold``. No top-level test sends the two back
       to back.
   * - D45
     - An in-order job still covered and marked in a direction being freed,
       and the update wrote the direction from what the decision read. With
       k = {S1, S2} being freed and S1 freed in the look-up cycle of a gap
       filler that covers S2, S2 is freed in the decision cycle and written
       back by the update, so its pin and cells are released twice, or k is
       left empty with a purge count that stalls its entry.
     - critical
     - A direction being freed is absent for every job. The decision covers
       and marks nothing in it and the update never names it.
     - ``test_ooo_table.timeout_under_gap_filler``, with a filler that
       covers both segments and one that ends at the first. Checker rules
       ``a_update_not_freeing`` and ``a_held_total``.
   * - D46
     - The budget row of the specification still gave the old cycles, the
       plan's claim of no new stalls was off by a cycle for drain waits and
       release chains, and its sentence on a segment after a reset-flow
       command (which ndp_tcp classes as ``CLOSED``) did not apply.
     - minor
     - Budget row rewritten, the extra cycle stated, the sentence removed.
     - ``test_ooo_table.release_chain_timing``. The 50 Gb/s ingress-stall
       run with every frame held and released was not run.
   * - D47
     - The plan did not say whether releases and timeouts are held off in
       the cycle in which the decision goes (which puts the decision back on
       the removal enables) or while the decision stage holds a job.
     - minor
     - Held off while the stage holds a job, from its registers, and the
       added release latency is stated.
     - ``test_ooo_table.release_chain_timing``. The unit synthesis run of
       ndp_disp (known issues).

Review of the age mark of the aging sweep
------------------------------------------

The age mark (Aging sweep in the specification) was reviewed after its RTL
had been written, by a reviewer with only the requirements, the
specification and the earlier review tables, who read no RTL. The
reviewer's summary of what holds: the spacing argument holds, so a mark
found by the next marking pass is more than 2^16 ticks old and a way with
no packet after time *t* is retired by the second marking pass that judges
it after *t*. A hit in the cycle of a mark, a packet between the bucket read
and the mark write, a mark racing a miss, a merge, an eviction or a retire
of another way, the byte-0 mark write against a full tag write, error
responses, a reset in mid-pass and changes of ``TIME_PRESCALE`` or
``SWEEP_INTERVAL`` in mid-pass were worked through and hold. The faults
below were found from the text. The fix column gives the reviewer's
proposal; unless it says otherwise the fault is open and listed in the known
issues, and the covered-by column names the test that was written for it
or the one that is wanted.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D48
     - A marking pass reads bucket *b* in cycle *r*. Way 1 is cached and
       unpinned and carries the mark of the previous marking pass, so it is
       judged idle. Its retire waits for a write-back slot, because evictions
       hold all of them. In cycle *r* + 10 a pure ACK of the flow hits the
       way, which sets last seen to ``now``, clears the mark and takes a pin.
       Its verdict releases the pin in *r* + 40. In *r* + 60 a slot frees,
       and the retire acts. Row D5 makes the set pipeline check only the pin
       (0) and the key (unchanged) in that cycle, so the entry is invalidated
       and a zero tag is written. The flow's next segment finds no way and is
       picked up with a flagged restart or dropped as ``MIDSTREAM``. The
       specification does not say when the idle test of a cached way is
       made, and the modulo rule has the same race.
     - critical
     - Holds in the RTL, which judges a cached way from its on-chip state in the cycle that retires it. Proposed text: The idle test of a cached way (state, last seen and mark) is made from
       the on-chip state in the set-pipeline cycle that retires or marks it,
       with forwarding. The visit takes its write-back slot before that
       cycle, so the test and the act are one operation. Say so under Aging
       sweep and in the D5 row.
     - ``test_flow_unit.test_retire_waits_slot_hit`` (passes; run with a timeout, not with the mark)
   * - D49
     - A flow is evicted with last seen *L*, and marking pass M then marks it
       in DRAM. Its next segment misses at tick *h*. The fill takes *L* and
       the mark from DRAM, and the specification sets ``now`` and clears the
       mark only "at every hit", while the missed segment replays as a miss
       (counter 7). If no other segment arrives before the next marking
       visit of the bucket, which can come one cycle after *h*, that visit
       finds the mark and retires a flow whose segment it has just
       forwarded. With ``TIMEOUT_EST`` below *h* - *L*, the modulo rule does
       the same at the next ordinary visit.
     - critical
     - Holds in the RTL: the replay after a fill or merge sets last seen to ``now`` and clears the mark, and the specification now says so. Every packet that takes a pin through the lookup, including a replay
       after a fill or a merge, sets last seen to ``now`` and clears the
       mark. The text should name replays next to hits.
     - ``test_flow_unit.test_mark_refill_replay`` (passes)
   * - D50
     - Marking pass M marks a flow in DRAM. A verifiable retransmission of
       the flow then refills it. The retransmission is rescanned and
       forwarded, changes no TCP or scan state, and the hit clears the mark
       on chip. Nothing else arrives, and the entry is later chosen as a
       victim. Only a dirty victim is written back, and the specification
       defines dirty only for a merge, so an entry whose record did not
       change can be taken as clean and dropped without a write. DRAM then
       keeps the mark and *L*, and the next marking pass retires a flow that
       forwarded a segment after the mark. Conversely, a mark set on chip on
       a clean entry is lost at eviction, and that way retires one marking
       pass later than the stated bound.
     - critical
     - Open: a hit that changes only last seen and the mark leaves the entry clean. Proposed: State the dirty rule under Context cache. An entry is dirty once its
       last seen or mark differs from its DRAM tag, or its record has
       changed. An eviction whose record is unchanged writes the one tag
       beat alone.
     - ``test_flow_unit.test_mark_quiet_refill_evict`` (fails, a known failure)
   * - D51
     - Software clears ``CTRL.enable``, waits for egress to drain and issues
       the table clear. A marking visit to bucket 5,000 took its MSHR just
       before enable fell, and it read way 2 as established, not idle and
       unmarked. Its mark write (byte 0 holding state 2, mark 1 and last seen
       [4:0]) waits for a write-back slot and goes out after the clear has
       written bucket 5,000. Or the two writes are in flight on different IDs
       and land in either order. The bucket then holds an established way
       with a zero key that no flow matches. The way is lost until a marking
       pass retires it (up to 2^16 ticks and three passes), and a fourth flow
       of the bucket is untracked or takes ``TABLE_FULL`` where the model
       expects an empty table. Before the change the sweep wrote only zeros,
       so this race did no harm. An open visit can likewise write through a
       ``BUCKET_BASE`` that software has just changed. No status bit shows
       that the sweep is idle.
     - critical
     - Fixed in part: the table clear writes its first bucket only once every write-back slot has its response. No sweep-busy bit was added, and a ``BUCKET_BASE`` change with a visit open is not guarded. Proposed: The table clear writes its first bucket only when no visit is open and
       every sweep tag write has its response. Add a sweep-busy bit to
       ``STATUS``, and include it in the "disabled and idle" rule for changes
       of the bases, the bucket count and the hash key.
     - ``test_flow_unit.test_clear_open_mark_visit`` (failed before the fix, passes)
   * - D52
     - ``BUCKET_LOG2`` is 18, and the sweep stands at bucket 200,000.
       Software disables, sets ``BUCKET_LOG2`` to 16, clears the table and
       enables. Only a reset returns the sweep to bucket 0, so the next visit
       is bucket 200,000, past the last bucket (65,535). The specification
       does not say what follows. A sweep that wraps on equality with the
       last bucket counts on to 262,143. It reads, retires (32 zero bytes)
       and marks (byte 0) at ``BUCKET_BASE`` + 128 *b* beyond the table,
       where records or other data can lie, and its pass does not end for
       196,608 visits.
     - critical
     - A table clear returns the sweep to bucket 0 and starts a new pass, as
       reset does, and the wrap test is "at or past the last bucket".
     - A test that lowers ``BUCKET_LOG2`` from the largest value to 2 with
       the sweep past bucket 3, clears and enables. The DRAM model checks
       that every sweep access falls within the four buckets and that the
       next visit is bucket 0.
   * - D53
     - An established flow loses one segment, and its next three segments
       are held. Then the sender goes away. ``TIMEOUT_HOLD`` keeps its reset
       value 16'hFFFF, which never expires, so the held segments pin the
       cache entry forever. Every visit skips a pinned way, so the dead flow
       is never retired, whatever the three timeouts. Its held cells (up to
       220), its out-of-order direction and a way of its set leak with it.
       Sixty-four such flows fill the out-of-order table of the large build,
       and every segment to be held is then dropped with ``OOO_TABLE``. Three
       in one set leave that set a single way. This contradicts "every idle
       way is retired whatever the values of the timeouts".
     - critical
     - An idle cached way is judged by the same rule whether or not it is
       pinned. A pinned idle way sends a hold-free request for its cache
       entry, the out-of-order table frees the held segments of both its
       directions with ``OOO_TABLE``, and a later visit retires the way
       (rows D67 to D69).
     - ``test_aging.IdleHeldRetireTest`` (64 flows, small build 16, each
       holding one segment at the reset value of ``TIMEOUT_HOLD``),
       ``test_flow_unit.test_sweep_pinned_idle_way`` and the
       ``free_request`` tests of ``test_ooo_table``.
   * - D54
     - ``TIMEOUT_SYN`` is 16'hFFFF. Bucket *b* has two established ways.
       Way 2 is a dead SYN-only flow, last seen 65,540 ticks ago (modulo age
       4) and marked by a marking pass after its SYN. Way 3 is a live
       SYN-only flow held in DRAM alone (evicted as the cache's first
       victim), whose SYN came 40 ticks ago. A SYN of a new flow takes the
       older way by modulo age, which is way 3. The live handshake's SYN-ACK
       then finds no flow and is picked up with a flagged restart or dropped
       as ``MIDSTREAM``. The dead way stays until the next marking pass.
     - minor
     - A SYN-only way that carries the mark counts as older than every
       unmarked one. Between two ways with the same mark, the modulo age
       decides. The text should say that "oldest" means this order.
     - Unit test of ndp_flow with these two ways and the new SYN. Way 2 must
       be taken.
   * - D55
     - ``SWEEP_INTERVAL`` = 1 is stated to be valid. Each visit is requested
       one cycle after the previous one took its MSHR, so in a lull of
       misses the sweep takes all 32 MSHRs of the large build. A burst of
       misses then waits for visits, each at least a two-beat bucket read
       (about 40 cycles). In a marking pass each visit adds up to four
       one-beat tag writes, each holding a write-back slot that evictions
       also need. The access budget counts neither the sweep's reads nor its
       tag writes, nor its set-pipeline operations, which go ahead of
       re-entries and new lookups. It gives no lowest interval that keeps the
       line-rate targets. A marking pass at 1M flows can write 1M beats.
     - minor
     - At most one visit is open at a time, or the sweep takes an MSHR only
       while a quarter of them are free. The mark and retire writes of one
       beat of the bucket go out as one write with combined strobes. Add the
       sweep's share to the access budget, and put the interval floor for
       the targets in the ``SWEEP_INTERVAL`` row.
     - The 50 Gb/s IMIX target run with ``SWEEP_INTERVAL`` at the stated
       floor and ``TIME_PRESCALE`` = 0, so that marking passes recur during
       the run.
   * - D56
     - Three gaps in the text. First, a miss of a marked flow held in DRAM
       alone opens the bucket's MSHR after the visit has ended, while the
       mark write still waits in its slot. A design that finds merge
       sources by bucket and way would take a slot that holds byte 0 of a
       tag and no record. Second, the spacing argument needs every on-chip
       mark and retire of a visit to be applied before its MSHR frees, and
       the text does not say so. Third, "a mark write is not counted" can be
       read to keep a mark write's error response out of counter 56.
     - minor
     - State that sweep tag writes are never merge sources (a miss that finds
       one waits for its response and reads DRAM), that a visit frees its
       MSHR only after its set-pipeline acts, and that a mark write pulses no
       ``aged_evt`` but its error response counts in counter 56 like any
       other write.
     - Unit test of a miss that follows a marking visit while the DRAM model
       holds back its mark write. Checker assertions that no visit frees its
       MSHR with an act pending. The error-response unit test extended to a
       mark write.

Review of the scanned RST payload
---------------------------------

The scan of an honoured RST's payload (TCP classes, rule 2) was reviewed
after its RTL had been written, by a reviewer with only the requirements,
the specification and the earlier review tables, who read no RTL. No
forwarded byte goes unscanned, no signature is missed and no ordering rule
breaks in the cases worked through: a signature completed in the RST's
data, an RST released from the out-of-order table, the other direction's
jobs and held segments, retransmissions after the RST, a table swap pause,
scanning halted, the numbers of a reset match's RSTs and a SYN right after
the RST. The faults below are open and listed in the known issues. The fix
column gives the reviewer's proposal and the covered-by column the test
that is wanted.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D60
     - Client to server is blocked by a block match on segment X. The client then sends an RST at N
       with one byte of data. The RST is honoured, which closes the flow at classing, and is then
       dropped with ``BLOCKED``. No RST is generated. The server keeps the connection, and every
       segment it sends after that takes ``CLOSED`` until its own timeout. The same RST without
       data would have been forwarded. A drop or block match in the RST's own data has the same
       result with ``RULE``. In each case the block has closed a flow that neither end knows is
       closed.
     - major
     - When the verdict of an honoured RST drops it (``RULE`` by drop or block, or ``BLOCKED``),
       ndp_act sends the two RSTs of RST generation in its place, with the numbers of a reset
       request. The RST keeps its reason. No reset-flow command is sent and the reset bit is left,
       since the flow closed when the RST was classed. ``RESET_FLOW`` sends nothing. A
       forwarded honoured RST whose direction's end is valid and not at its sequence number is
       followed by the two RSTs (review row D70).
     - ``test_rst_data.RstDataRefusedTest`` (drop and block matches and a blocked direction,
       RSTs checked with tshark), ``a_pair_honoured``, ``a_pair_no_command``,
       ``a_pair_keeps_flag`` and ``a_pair_behind_frame`` in the ndp_act checkers.
   * - D61
     - An RST with data matches a reset rule (or reaches an engine while scanning is halted). Its
       verdict releases its pin, and the reset-flow command takes a new pin at its own lookup,
       which is a separate operation of the set pipeline. The flow has been closed since the RST
       was classed, so a SYN classed between the two holds the entry's only pin and starts a new
       connection. The SYN job clears the reset bit and is forwarded. The command then lands and
       closes the new connection, so the server's SYN-ACK is dropped with ``CLOSED`` and the
       connection waits for the client's SYN retransmission. Before this change the flow stayed
       established until the command landed, so the SYN took ``SYN_EST``.
     - major
     - The offending job's pin passes to its reset-flow command and is released only when the
       command's write lands, for every reset verdict. Optionally, no command is sent for a job
       that closed its own flow, because ndp_tcp already closed it and freed its held segments.
     - Unit test of the set pipeline with a SYN lookup in each cycle between a reset verdict and its
       command. Top-level test: a reset match in an RST followed by a SYN within 20 cycles, checking
       that the new connection survives. Checker rule: the pin count of an entry with a pending
       reset command never falls to zero.
   * - D62
     - The release rules act on "a job of a direction that moved N (an accepted in-order segment
       with data or FIN...)". An RST with data is in-order data, but it does not move N. Take
       N = 1,000, held S2 at 1,100 and an RST at 1,000 with 100 bytes. Read as a data job, the RST
       marks S2 for release while the close frees it with ``CLOSED``. That gives two removals of
       one head, which is the pin double release of row D8. With 150 bytes, S2 is covered and
       counted as ``OVERLAP`` instead of ``CLOSED``.
     - minor
     - State that an honoured RST covers and marks nothing, and that every held segment of both
       directions, including those its data overlaps, is freed with ``CLOSED``.
     - Out-of-order table unit test with an RST at N whose data ends at a held head and one whose
       data overlaps it. Top-level check of the ``CLOSED`` and ``OVERLAP`` drop counters.
   * - D63
     - Rule 2 says that later segments take ``CLOSED`` "or ``RESET_FLOW`` after a reset verdict".
       Every segment classed after the RST takes ``CLOSED`` from ndp_tcp, because the flow has been
       closed since classing. ``RESET_FLOW`` applies only to jobs of the other direction that were
       accepted before the RST and decided after its reset verdict. A model written from the text
       predicts the wrong reason and drop counters.
     - minor
     - Reword rule 2 to give those two cases separately.
     - Top-level test of a reset match in an RST, with queued reverse jobs and later segments of
       both directions, comparing reasons and counters 24 and 30 with the model.
   * - D64
     - Exempting the RST from the per-flow cap lets an entry hold 256 + 36 = 292 cells (an entry
       already at the cap, plus a largest-frame RST). That exceeds the 64 KB cap of the
       requirements, and the Limits section does not state it. Held segments says that the cap is
       checked when a released segment is accepted, which a released RST is not.
     - minor
     - State the bound of 292 cells as a limit. Size the entry's cell count and its checker bound
       for it, and note the RST exception under Held segments.
     - Top-level test with an entry at 256 cells and an RST of 36 cells, with the checker's
       cell-count rule set to 292.
   * - D65
     - A forwarded RST with data moves its direction's end to seq + len, but the receiver's next
       expected sequence stays at seq. Suppose the forwarded RST is lost downstream, and a reverse
       job queued before it gets a reset match. Then the RST sent to that receiver carries
       *Ss* = seq + len, so a stack that follows RFC 5961 does not reset on it.
     - minor
     - A forwarded honoured RST leaves the end at its job's N, just as it leaves N.
     - Top-level test of a reverse reset match decided after a forwarded RST with data, checking
       *Ss*.
   * - D66
     - Consider an RST with FIN and no data on a blocked direction. Rule 2 forwards it unscanned,
       but the blocked rule drops a job with a FIN with ``BLOCKED``. The text gives both outcomes,
       and the drop would leave the receiver unreset, as in D60.
     - minor
     - State that an honoured RST without data is forwarded whatever its FIN and the blocked state.
     - Blocked-direction test with an RST+FIN without data.

Review of the held-segment free, the dropped honoured RST and other fixes
-------------------------------------------------------------------------

Seven changes were reviewed before their RTL by a reviewer who had only the
requirements, the changed plan and the sections of the specification that
it touches, and who read no RTL: the sweep's hold-free request for an idle
way pinned by held segments (D67 to D69), the two RSTs of an honoured RST
that is not forwarded (D70 to D73), the segment end that only data, SYN or
FIN moves (D74), the order through the overflow list (D75 to D77), the
forwarding of the per-flow cap (D78), the match alert of an untracked
packet (no fault) and the final destination of an IPv6 Routing header (D79
to D81). Every row is built, D71, D79 and D80 by a later change.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D67
     - With ``BUCKET_LOG2`` = 2, ``SWEEP_INTERVAL`` = 1 and a 20-cycle DRAM read, a bucket has three
       idle cached ways pinned only by 48 held segments. The frees run one a cycle to about 50
       cycles after the visit, but the next visit judges the bucket near 25 cycles, finds two ways
       still pinned and leaves them to a third visit. With ``TIMEOUT_EST`` = 40,000 ticks and a pass
       of 20,000 ticks, the second visit sees 79,999 mod 65,536 = 14,463 and finds the way not idle.
       C1's bound of two visits holds in neither case.
     - minor
     - The bound is stated as the first visit that finds the way idle after its held segments have
       all left. The modulo form is given only where the timeout plus two visit intervals stays
       below 2^16 ticks, and by the mark alone the bound is the third marking pass, at most 3 x
       (2^16 ticks + 3 passes) after the last packet.
     - ``test_aging.IdleHeldRetireTest`` (modulo form). No test runs the mark form with held
       segments.
   * - D68
     - The visit judges a way idle in cycle *c*, the gap filler of a held direction hits in *c* + 1
       and the hold-free request is taken in *c* + 2. The gap filler's job is decided while the
       frees pause and marks head H1 for release. The plan does not say whether the flag frees the
       marked head or releases it, nor whether the segments behind H1 are freed after H1 is
       accepted, so forwarding or ``OOO_TABLE`` for an active flow is unpredictable.
     - minor
     - A job of the entry decided after the request was taken cancels the request for both
       directions. Segments already freed stay freed, the rest stay held, and a marked head is
       released as usual.
     - ``test_ooo_table.free_request_meets_decision`` and ``random_traffic_free_requests``
   * - D69
     - Flow F holds one segment, its sender has gone, and ``TIMEOUT_HOLD`` has its reset value. A
       flow-table SLVERR sets ``STATUS.table_error`` and stops the sweep, and software disables the
       block and waits for idle before the table clear. The sweep also waits while disabled, so the
       held cell never returns and the clear is never allowed.
     - minor
     - No RTL change. The table clear procedure tells software to set ``TIMEOUT_HOLD`` to 0 once the
       block is disabled, which frees every held direction within one tick.
     - Text only, no test.
   * - D70
     - A block match drops segment S (seq 1,000, 100 bytes), the next segment at 1,100 is accepted
       and dropped as ``BLOCKED``, and N[d] becomes 1,200 while the end stays 1,000. The sender
       aborts with an RST at 1,200 without data, which is honoured and forwarded unscanned. The
       receiver has RCV.NXT = 1,000, so an RFC 5961 receiver answers with a challenge ACK (dropped
       as ``CLOSED``) and stays open. C2 sends nothing because the RST was forwarded.
     - major
     - A forwarded honoured RST whose direction's end is valid and differs from its sequence
       number is followed by the two RSTs, as for a dropped one.
     - ``test_rst_data.RstEmptyTest``, ``test_blocked.BlockThenSynTest`` and ``HeldAfterBlockTest``
       (a forwarded RST without data on a blocked direction, followed by the pair)
   * - D71
     - After the block of D70 the sender backs off and the entry is evicted and refilled before its
       RST arrives. The fill loads the end from the record's N (1,200), so the C2 pair carries Sr =
       1,200 where the receiver expects 1,000. An RFC 5961 receiver sends a challenge ACK again, so
       C2 does no better than forwarding for a blocked flow that has left the cache.
     - major
     - The record keeps an end code per direction and the end table keeps each end that differs
       from N, both written from ndp_act's ends of the victim, so a refill loads the end that the
       receiver expects. Reset verdicts after a drop match are mended with it.
     - ``test_rst_refill.DropRefillResetTest``, ``DropRefillRstTest`` and ``BlockRefillTest``,
       ``test_flow_unit.test_end_table_write_refill`` and ``test_end_clean_victim``
   * - D72
     - In the D70 block, an RST with 10 bytes at 1,200 is dropped as ``BLOCKED`` and C2 sends the
       pair. The rule gives Sr = the end = 1,000, which the receiver accepts, but the parenthetical
       says Sr is the RST's own sequence number, 1,200, which an RFC 5961 receiver rejects. The
       readings differ in every blocked direction.
     - minor
     - The parenthetical is deleted. *Sr* is the direction's end, as for every reset verdict.
     - ``test_rst_data.RstDataRefusedTest`` and ``test_blocked.BlockedRstDataTest`` (*Sr* is the end
       the receiver expects)
   * - D73
     - An honoured RST with a drop match is decided first and C2 leaves the reset bit clear. A job
       of the other direction accepted earlier and decided later then either sends a second command
       and pair (four RSTs) or is forwarded behind the pair, although RST generation says later
       frames are dropped. In the other order the RST takes ``RESET_FLOW``, which C2's opening rule
       counts as a verdict that sends a pair while its list does not. The list also names a
       ``CLASS_HOST`` case that no honoured RST can reach.
     - minor
     - The cases are named as ``RULE`` and ``BLOCKED``, and ``RESET_FLOW`` sends nothing. No reset
       bit is set and no reset-flow command is sent, later verdicts of the flow are decided as
       usual, and a later reset verdict of the other direction sends its own command and pair.
     - ``test_rst_data.RstDataRefusedTest`` (counter 59 and no reset-flow command). No test decides
       a reset verdict of the other direction after the pair.
   * - D74
     - A flow whose client N is 3,000,000,000 closes and the tuple is reopened by a SYN at
       2,000,000,000. The SYN job carries the old N, because the direction was synchronized before
       the segment, so ndp_act loads the end with 3,000,000,000 after clearing it. The forward-only
       move to 2,000,000,001 fails (the difference is 3,294,967,297 modulo 2^32), and a reset match
       in the first request sends an RST that the server drops as out of window. About half of
       reopened tuples are affected.
     - major
     - The SYN that opens a new connection does not load the N it carries, and the forwarded SYN
       sets the end to seq + 1 + pay_len + FIN.
     - ``test_rst_basic.RstAfterPureAckTest`` (a reopened tuple, the pure ACK from either end)
   * - D75
     - Every MSHR is busy and the list holds L1 (flow F, bucket B), L2
       (bucket C) and L3 (flow F, bucket B). A walk gives L1 the freed MSHR
       and parks L2 again. If L3 may not join B's MSHR it is parked again
       too, the MSHR installs F and frees, and a new packet of F hits and
       is classed before L3.
     - major
     - A packet of a walk joins its bucket's MSHR. Only the opening of an
       MSHR stops for the rest of a walk after its first packet is parked
       again, so a join cannot pass an older packet of its flow.
     - ``test_flow_unit.test_overflow_repark_order`` (a SYN parked again
       while an MSHR frees, 22 later packets of its flow in the same walk)
   * - D76
     - A walk parks its second packet again, and during the rest of the walk
       every MSHR frees. If a walk started only on an MSHR release, the
       packets left on the list would never be walked.
     - major
     - A walk starts in every cycle in which the list holds packets, an MSHR
       is free and no MSHR replays or installs. The RTL already did so.
     - ``test_flow_unit.test_overflow_repark_order`` (its second walk
       starts on an MSHR that freed during the first)
   * - D77
     - A walk parks L2 (flow F, bucket B) again and an MSHR frees. Before
       the next walk a new miss of F takes that MSHR, or joins an MSHR
       opened earlier in the walk, and is classed before L2.
     - major
     - While the list holds any packet, a new miss of a bucket without an
       MSHR opens none and parks on the list. A later review withdrew the
       rule that a miss of a bucket with an MSHR parks on the list too: it
       let a flow be installed by its MSHR while its later packets waited on
       the list, where a hit passed them. Such a miss joins its MSHR, which
       D75 makes safe, since a packet of that bucket parked again in a walk
       found no MSHR at its visit and none opens later in the walk.
     - ``test_flow_unit.test_overflow_new_miss_waits``,
       ``test_overflow_hit_order`` and ``a_list_apart_from_mshrs`` in the
       ndp_flow checker
   * - D78
     - Segments A and B of one flow replay from a miss one cycle apart, each of 36 cells, and both
       lookups read a count of 200. A is classed in cycle *k* and passes, and its add lands in the
       set pipeline a cycle or more later. B is classed in *k* + 1 before that write has landed, so
       the plan's window leaves it out and B passes with 236 where 272 must give ``FLOW_CAP``.
     - minor
     - The check adds every cell-count change that follows the lookup's read and precedes the check
       in ndp_tcp's order, an add not yet written included.
     - ``test_flow.FlowCapTest``, ``test_flow_unit.test_lookup_write_count`` and
       ``a_cells_unseen`` in the ndp_tcp checker
   * - D79
     - A mobile node with home address H at care-of address C talks to N. N's segments carry a type
       2 header (H) and C7 sums and keys them on (N, H). The mobile node's segments carry a Home
       Address option (H) in a Destination Options header and are summed over (H, N) (RFC 6275,
       section 6.3). The block sums them over (C, N), gives ``TCP_CSUM``, and would key them on (C,
       N), so the connection never opens.
     - major
     - The Home Address option of the last Destination Options header that no Routing header
       follows gives the source endpoint for the pseudo-header and the key. At most eight of its
       options are read.
     - ``test_parse.HomeAddressTest``, ``HomeAddressLayoutTest``, ``HomeAddressShortTest``,
       ``HomeAddressWalkBoundTest``, ``HomeAddressNotReadTest``
   * - D80
     - A segment with a type 4 header, Segments Left 2, Destination S2 and Segment List[0] = D is
       keyed (A, D), and a reset rule matches. The RST to the receiver copies Destination S2 without
       a routing header and ends at the segment endpoint. The RST to the sender comes from S2, and A
       discards it because its connection is (A, D). Neither end is reset, and type 2 fails the same
       way with the care-of address.
     - minor
     - ndp_parse passes the offsets of the source and destination endpoint addresses in the frame,
       and both RSTs and match alerts take their addresses from there, with no extension header.
     - ``test_parse.RoutingHeaderResetTest``, ``HomeAddressResetTest``
   * - D81
     - A type 4 header with Hdr Ext Len 0 and Segments Left 1 holds no segment list, but C7 reads
       Segment List[0] from the next 16 bytes, which are the TCP header. A sender can sum over those
       bytes, so the segment is keyed on part of its own TCP header. C7 gives no outcome for type 2
       lengths other than 2 or odd type 0 lengths either, so the testbench has no expected class.
     - minor
     - A type 0, 2 or 4 header with Segments Left above 0 whose list holds no whole address is
       ``SHORT``. Type 0 with Hdr Ext Len 2\ *n* takes address *n*.
     - ``test_parse.RoutingHeaderShortTest``

Review of the overflow list's joins, the end table and the endpoint addresses
-----------------------------------------------------------------------------

Three changes were reviewed before their RTL by reviewers who had only the
requirements, the specification and the changed plan, and who read no RTL:
the order of a flow's packets through the overflow list, the ends of
ndp_act's reset state kept across an eviction, and the endpoint addresses
of IPv6 segments (the Home Address option, and the addresses of RSTs and
match alerts). Two reviewers worked the first two plans and one the third.
The first overflow-list plan retried new lookups while the list held
packets. Its faults (D82 to D84) led to the rule that replaced it, which a
further reviewer worked again (D85 to D89). Row D93 is not built and is
listed in the known issues, and so is the wait of D88, which predates
these changes.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D82
     - With every MSHR busy and P1 of flow X on the list, X's MSHR asks for
       its install at *t* + 3, replays at *t* + 6 and is free at *t* + 9. A
       retry while an MSHR installs, replays or is free leaves *t* + 4,
       *t* + 5, *t* + 7 and *t* + 8 open, and a new packet of X hits there
       and is classed before P1.
     - major
     - No retry rule. A new miss whose bucket has an MSHR joins it while the
       list holds packets (D77's join half is withdrawn), so no flow with a
       packet on the list is cached. The checker asserts that outside a walk
       no bucket has both an MSHR and a packet on the list.
     - ``test_flow_unit.test_overflow_hit_order``,
       ``test_misses.OverflowHitOrderTest``, ``a_list_apart_from_mshrs``
   * - D83
     - The retry holds every new lookup, hits of other flows included, for
       6 + *N* + *L* cycles or more per install, past the latency target of
       a cached segment.
     - minor
     - As D82. Hits are not retried for the list.
     - ``test_targets.CachedLatencyTest``
   * - D84
     - Fail-open, a table error, every MSHR busy and P1 of X on the list. A
       new miss P2 of X takes the full-table outcome at once and leaves
       untracked ahead of P1.
     - major
     - The set pipeline does not look at the table error. While the list
       holds packets a miss of a bucket without an MSHR parks on it and
       takes the full-table outcome when the walk visits it, and a miss
       that joins an MSHR takes that MSHR's outcome.
     - ``test_flow_unit.test_overflow_hit_order`` covers the join; no test
       raises a table error with packets on the list
   * - D85
     - A new lookup is in the set pipeline when a walk starts and decides
       before the walk's first packet.
     - major
     - In the RTL the lookup decides in the cycle the walk starts. It joins,
       or parks at the tail of the list and is visited by this walk, or
       cannot open an MSHR because the list is not empty. From the next
       cycle new lookups retry.
     - ``a_list_apart_from_mshrs`` in every unit and top-level test
   * - D86
     - P1 of X joins a sweep visit's MSHR (or a merging MSHR). The MSHR
       frees, P1 replays as a miss, and a newer packet of X decides in
       between and parks ahead of it.
     - major
     - In the RTL such packets replay, miss and park again on the same MSHR,
       which stays busy and resolves them from a new bucket read. New
       lookups of the bucket retry while it replays and join it afterwards.
     - ``test_flow_unit.test_overflow_new_miss_waits`` (a miss of a visited
       bucket joins the visit's MSHR)
   * - D87
     - A merge installs X during a walk, and a later walk packet of X hits
       ahead of an older packet of X that joined the merging MSHR.
     - major
     - Installs are not granted during a walk or while a walk is due.
     - ``test_flow_unit.test_overflow_hit_order``
   * - D88
     - New lookups wait during walks that can run back to back, so a hit
       waits on misses (about 119 cycles with 60 packets on the list).
     - minor
     - Not changed (it predates these changes), listed in the known issues.
     - None.
   * - D89
     - A walk waits while no MSHR installs. An install that waits for a pin
       release held by held segments, which only a sweep visit frees, would
       hold the walk back for ever.
     - major
     - In the RTL only MSHRs whose install or walk has been granted to the
       set pipeline hold a walk back. Installs wait while a walk is due.
     - Flow unit tests (no directed case)
   * - D90
     - The victim's ends are taken from ndp_act after the new flow's fill has
       loaded that entry, so the evicted flow is written back with the new
       flow's ends.
     - minor
     - Every valid victim is queried, and the fill notice of its entry
       leaves only after ndp_act's answer. ndp_act answers a query behind
       every end update queued before it.
     - The flow unit bench flags a fill notice sent before its answer;
       ``test_segend.query_behind_updates``
   * - D91
     - After an image swap a forwarded retransmission of rule-dropped data
       moves the end from 5,000 to 6,000 and stores nothing, so the entry
       stays clean and the refill brings back 5,000.
     - minor
     - ndp_act answers with a bit that says whether the ends changed since
       the fill. A victim is written back when it is dirty or the bit is
       set.
     - ``test_flow_unit.test_end_clean_victim``,
       ``test_rst_refill.CleanRefillResetTest``
   * - D92
     - The plan left out the register offsets of ``END_BASE``, the record
       bits of each code, the decode of code 3, the table size and the
       address and strobes of an end table beat, and kept text it
       contradicts (the access budget, the read and write promise of Ports,
       which record read is the miss's last beat for a table error).
     - minor
     - ``END_BASE`` at 0x06C and 0x070, codes in record bits [1002:999],
       code 3 reads as not valid, the table takes 32 x 2\ :sup:`BUCKET_LOG2`
       bytes, and the text was brought in line.
     - ``test_regs.RegisterAccessTest``, ``test_rst_refill.EndReadErrorTest``
   * - D93
     - A mobile node at care-of address C with home address H gets a reset
       verdict. The RST to it goes to H with no type 2 Routing header and
       reaches it only through its home agent, and the RST from it leaves
       with source H and no Home Address option, which the visited site
       may filter (RFC 6275, sections 6.3, 6.4, 9.3.1 and 9.3.2).
     - major
     - Not built, listed in the known issues. Both RSTs carry the endpoint
       addresses and no extension header.
     - ``test_parse.HomeAddressResetTest`` checks the RSTs as built
   * - D94
     - A second Home Address option in the walked header would be keyed
       and forwarded, although RFC 6275, section 6.3 forbids it.
     - minor
     - A second Home Address option makes the frame ``SHORT``.
     - ``test_parse.HomeAddressShortTest``
   * - D95
     - The Alerts text still said that alert addresses are those of the
       packet as sent.
     - minor
     - Match alerts carry the source and destination endpoint addresses.
     - ``test_parse.RoutingHeaderAlertTest``, ``HomeAddressTest``
   * - D96
     - A Destination Options header whose options the walk cannot read
       (past the eighth option) had both ``SHORT`` and ``DEEP_HDR`` as
       outcomes.
     - minor
     - A ninth option before the end of the walked header is ``DEEP_HDR``.
     - ``test_parse.HomeAddressWalkBoundTest``
   * - D97
     - A UDP or ESP packet with nine Pad1 options would go to the host as
       ``DEEP_HDR``, although non-TCP traffic bypasses the engine.
     - minor
     - The option walk's outcomes apply only to TCP packets that are not
       fragments.
     - ``test_parse.HomeAddressNotReadTest``
   * - D98
     - The plan gave no rate for the option walk, which can need 32
       dependent steps for a 138-byte frame arriving every 10.4 cycles.
     - minor
     - Only the last Destination Options header that no Routing header
       follows is walked, one option per pipeline stage over eight stages,
       one frame per beat.
     - ``test_traffic.MinSizeLineRateTest``, ``test_targets.CachedLatencyTest``

Review of the reset state of a new connection
---------------------------------------------

The SYN-ACK's verdict cleared a new connection's reset state as the SYN's
did, so a late SYN-ACK undid what earlier verdicts of the connection had
set. The plan that replaced the rule (an open notice from ndp_tcp when rule
1 reopens a flow, and an open mark per entry in ndp_act that the first
verdict of either direction takes) was reviewed before its RTL by two
reviewers who had only the requirements, the specification and the changed
plan. Three of their faults (D99, D100 and D101) turned out to be orders the
design already keeps but the specification did not state, and the text now
states them. D104 is listed in the known issues. The remark that the job's
scan-part reset bit shares its name with the dispatcher's fresh bit was not
taken, because the bit keeps its meaning for the dispatcher and the engines
and ndp_act no longer reads it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D99
     - A reset verdict's pin is released before its reset-flow command takes
       a pin of its own, and a new SYN looked up in between holds the only
       pin, opens a new connection and is then closed by the old command.
     - major
     - No change to the design. ndp_act commits the verdict, and releases
       its pin, only after ndp_flow has accepted the command, and ndp_flow
       takes the command into the set pipeline, where it takes its pin,
       when it accepts it. Ordering and collisions states this.
     - ``test_reopen.ReopenAfterResetTest``,
       ``test_flow.ReconnectAfterResetRuleTest``
   * - D100
     - A first verdict waiting in ndp_act's commit stage for an RST request
       slot leaves the verdict behind it with a stale read of the mark, so
       the SYN clears the reset bit again after the SYN-ACK's reset.
     - major
     - No change to the design. A verdict reads the mark and the reset bit
       in the cycle in which it moves into the commit stage, which is the
       cycle in which the verdict ahead of it commits, with that commit's
       writes forwarded. Ordering and collisions states this.
     - ``test_reopen.ResetBeforeSynAckTest``, ``a_mark_notice_commit``
   * - D101
     - A fill of the entry applied after the open notice would clear the
       mark and load the old connection's ends.
     - minor
     - ndp_act takes fill notices without a queue when the record store
       writes the entry, and the SYN's replay reads the entry after that
       write, so the fill comes first. Stated, and asserted for one cycle.
     - ``a_mark_fill_notice``, ``test_reopen.LateSynAckEvictTest``
   * - D102
     - Drops of ndp_tcp, the dispatcher's freed held segments and other
       frame commands could take the mark and load an old N if they passed
       ndp_act's look-up after the notice.
     - major
     - Only verdicts of tracked jobs read or write the reset bit, the ends
       and the mark. Frame commands are counted and release their pins.
       Every pin is released by ndp_act. Stated in Reset state of a flow.
     - ``test_reopen_random.ReopenRandomTest``
   * - D103
     - The text said that a forwarded segment moves its end forward only,
       which read against an end left over from the old connection would
       keep a new SYN's end behind it.
     - minor
     - A forwarded segment whose end is not valid sets it to its own end,
       as the design already did. Stated.
     - ``test_reopen.SynAckBeforeSynTest``
   * - D104
     - A SYN with RST and without ACK on a closed flow raises an open notice
       but becomes no job, so the mark outlives the reopen.
     - minor
     - The mark is harmless on a closed flow. An ends query of a marked
       entry answers no ends. The classing of that segment, which differs
       from TCP classes, is listed in the known issues.
     - ``test_segend.query_of_open_entry``,
       ``test_reopen.SynRstReopenTest``
   * - D105
     - The outcome text said that the reverse direction's first verdict sets
       S's end, which a forwarded RST does not, and left out the FIN of the
       SYN's end. The plan also left the mark's storage, reset value and
       writers open, and gave no number for the job path.
     - minor
     - Text corrected. The mark is a flop vector cleared by reset. A notice
       sets it and a fill or the first verdict clears it, and no two of
       them name one entry in a cycle. The shortest job path to ndp_act's
       look-up is 24 cycles, and no verdict of an entry is looked up within
       two cycles of its notice.
     - ``a_mark_fill_commit``, ``a_notice_before_lookup``,
       ``a_open_once``
