Test plan
=========

The block is verified at two levels. Top-level tests drive the flat ports of
``ndp_top`` with cocotbext-axi models (ingress source, egress and alert sinks,
control master, DRAM with about 40 cycles of latency and random
backpressure) and compare what leaves against one transaction-level Python
model written from the specification. The two hardest units, ndp_flow and
ndp_scan, have their own testbenches with models of their neighbours. Every
test runs in both builds, on fixed seeds, from random initial state, with the
bound checkers' assertions on. ``python3 dv/run.py --all`` runs them all and
``dv/tests/known_failures.txt`` lists the tests that are expected to fail,
each with its reason.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``test_startup.StartupTest``
     - register access in the first cycle after reset, table clear, image
       load, enable
   * - ``test_startup.BadImageTest``
     - a bad image header sets the load error and writes no table
   * - ``test_startup.EnableMidFrameTest``
     - enable cleared and set in mid-frame acts at frame boundaries (L2)
   * - ``test_flow.HandshakeAlertCloseTest``
     - handshake, data, a match alert, close
   * - ``test_flow.SignatureThreeSegmentsTest``
     - a signature split over three in-order segments
   * - ``test_flow.SignatureMiddleLastTest``
     - the same with the middle segment last (needs the out-of-order table)
   * - ``test_flow.PaddingAndTotalLengthTest``
     - padding after the IP total length, and a total length past the frame
   * - ``test_flow.JumboSegmentTest``
     - in-order segments of several kilobytes
   * - ``test_flow.RstOneByteOffTest``
     - an RST one byte off N is dropped, the exact one closes the flow
   * - ``test_flow.BadFramesTest``
     - MAC error, short frames, checksums, TTL floor, fragments, non-IP and
       non-TCP bypass
   * - ``test_flow.MidstreamPickupTest``, ``MidstreamDropTest``
     - the midstream policies
   * - ``test_flow.BlockAndResetRuleTest``
     - block and reset rule actions and the later packets of the flow
   * - ``test_flow.EvictRefillTest``
     - flows evicted to DRAM and refilled with their state (misses)
   * - ``test_flow.ImageReloadRestartTest``
     - a second image load restarts stored directions with a restart alert
   * - ``test_flow.TableFullOpenTest``, ``TableFullClosedTest``
     - the table-full policies
   * - ``test_flow.SynOnlyEvictionTest``
     - the limit of SYN-only ways in a bucket
   * - ``test_flow.TcpClassesTest``
     - the TCP classes of the specification
   * - ``test_flow.ReconnectAfterCloseTest``
     - a reconnection on a cached tuple after a FIN close and after an RST
       starts a fresh scan (L6)
   * - ``test_flow.ReconnectAfterResetRuleTest``
     - a reconnection after a reset rule passes and leaves no block point
       behind (P3, C5)
   * - ``test_retrans.CoalescedRetransTest``
     - a retransmission of two recorded segments is verified and forwarded,
       the same with the second record's bytes changed is ``OVERLAP``, and a
       retransmitted FIN passes
   * - ``test_retrans.LostSegmentTest``
     - ten segments in flight with the first lost, the fast retransmit
       verified after duplicate ACKs, a resent fifth-or-later segment (no
       record) ``OVERLAP``, and request and response with pure ACKs between
       that take no record (R2)
   * - ``test_retrans.ForgedCrcTest``
     - a forged retransmission with the record's CRC-32C but another DFA
       state at the next record is ``OVERLAP``, and one with no next record
       and not ending at N passes (the limit in the specification) (L1)
   * - ``test_retrans.SequenceWrapTest``
     - in-order data, retransmissions, held and out-of-window segments, an
       ACK past N and an exact RST with sequence numbers across 2^32
   * - ``test_retrans.RetransAlertTest``
     - a signature in a retransmission, also one started in the record
       before it, gives the alert of the original
   * - ``test_retrans.OverlapPastNTest``
     - a retransmission running past N is ``OVERLAP``, dropped or sent to
       the host by the class policy
   * - ``test_retrans.ImageReloadRetransTest``
     - after an image load, records written before it rescan from the start
       state with a restart alert
   * - ``test_retrans.LongFlightTest``
     - 146,000 bytes in flight with the first segment lost, whose record
       lasts until acknowledged and whose resend verifies (P1)
   * - ``test_retrans.RandomRetransTest``
     - random resends over four flows, some altered or running past N, with
       partial ACKs that free record slots out of sequence order
   * - ``test_traffic.RandomMixedTest``, ``RandomV6Test``
     - random traffic of many flows, IPv4 and IPv6, against the model and
       Python's re on the streams rebuilt from egress
   * - ``test_traffic.BackpressureTest``
     - random backpressure on every port
   * - ``test_traffic.ResetMidTrafficTest``
     - reset with bursts open on every port, the AXI models reset with it,
       then table clear, image load and traffic (L2)
   * - ``test_traffic.MinSizeLineRateTest``
     - minimum-size frames every 5.4 cycles with the lookup never stalling
       (B2)
   * - ``test_traffic.LatencyTest``
     - an in-order cached 1,460-byte segment within payload + 96 cycles

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``dv/unit/flow``
     - hits, misses, new flows, pickups, table full, table clear, write-backs
       and refills, pin and cell conservation, per-flow order through a miss,
       fill notices; the protocol-model counterexamples as directed tests
       (SYN takeover of a cached way, write-back racing a bucket read, replay
       order, reset command against a pin release, full park store, double
       eviction, IPv6 key-rest collisions), and the takeover of the oldest
       DRAM-only SYN-only way
   * - ``dv/unit/scan``
     - the DFA loop byte by byte across packets against a Python DFA, match
       lists and actions, CRC-32C records, blocked directions, generation
       restarts, several engines with backpressure, and the order of done,
       verdict and release
   * - ``dv/unit/scan`` (``test_scan_swap``)
     - table swaps with the testbench as the loader:
       ``swap_mid_packet_rescan`` (a pause in mid-packet, the packet rescanned
       from its first byte in the new image with its record rewritten),
       ``swap_during_retrans_rescan`` (a rescan abandoned and redone from the
       new start state with only its CRC compared, storing nothing),
       ``small_tables_double_buffered`` (small tables written under traffic
       change no verdict before the swap), ``job_waiting_at_pause_end`` (a job
       taken during the pause is decided with the new generation and start
       state) and ``pause_length`` (every engine busy, 4,096 rows, the pause
       and the engines' share of it)
   * - ``dv/unit/layout``
     - the bucket tag and flow record packed and unpacked at every field's
       limits (B3)

Planned tests
-------------

These cases need parts that are not built yet (see the known issues). Each
is written against the rule already in the specification.

* Held segments under a miss storm in their set (R1), a set fully pinned by
  held segments with at most three ways pinned (L4, P2), D1 late, D2 held,
  then an RST at the end of D2 at several delays (R4), a closed flow's held
  segments freed (C4).
* A reset rule hit while the reverse direction has queued segments, both
  RSTs checked by tshark (R3); the RST after a retransmission and after a
  refill (P4, C2, C3).
* At the top level (``test_swap``): a swap in mid-packet, in
  mid-retransmission and with unacknowledged records (L3); the swap pause
  at line rate with cached IMIX and with 30% random SYNs (B1, C1); restart
  alerts counted (B4).
* The 50 Gb/s IMIX target with 32 backlogged flows, with per-engine load and
  queue depth (B5).
