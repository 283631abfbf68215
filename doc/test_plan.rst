Test plan
=========

The block is verified at two levels. Top-level tests drive the flat ports of
``ndp_top`` with cocotbext-axi models (ingress source, egress and alert sinks,
control master, DRAM with about 40 cycles of latency and random
backpressure) and compare what leaves against one transaction-level Python
model written from the specification. The two hardest units, ndp_flow and
ndp_scan, have their own testbenches with models of their neighbours, and so
do the out-of-order table of ndp_disp and the segment-end store of ndp_act.
Every test runs in both builds, on fixed seeds, from random initial state,
with the bound checkers' assertions on. ``python3 dv/run.py --all`` runs them
all and ``dv/tests/known_failures.txt`` lists the tests that are expected to
fail, each with its reason. The runner builds each simulation model once and runs
every test in its own simulator process, as many at once as there are cores.

Every test programs the bucket, record, end table and image bases to
regions of the DRAM model that do not overlap at its bucket count, and the
bench refuses a bucket count at which they would.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``test_startup.StartupTest``
     - register access in the first cycle after reset, table clear, image
       load, enable
   * - ``test_gate.control_outputs_known_after_reset``
     - from X, with reset held 10 cycles and the data inputs undriven, every
       valid, ready and irq output is 0 or 1 in each of the 500 cycles after
       reset with no register written. It runs in the suite, on the RTL from
       X in the simulator of ``tools/`` and on the synthesized small build
       (``make gate-sim``), which also runs ``test_flow.HandshakeAlertCloseTest``
       on the netlist
   * - ``test_startup.BadImageTest``
     - a bad image header sets the load error, writes no table and leaves
       scanning halted as reset left it
   * - ``test_startup.EnableMidFrameTest``
     - enable cleared and set in mid-frame acts at frame boundaries (L2)
   * - ``test_startup.EnableMidFrameAllPortsTest``
     - enable cleared and set while a frame is half through the ingress, egress
       and alert ports: ingress takes the frame whole, egress and alerts drain
       while disabled (L2)
   * - ``test_startup.ResetOpenBurstsTest``
     - reset in a cycle with an ingress frame, an egress frame, DRAM reads and a
       DRAM write burst all half done, every AXI model reset by ``rst_n``, then
       a register read in the first cycle, table clear, image load and checked
       traffic (L2)
   * - ``test_reset.PowerUpResetTest``
     - the first reset, ten edges from random initial state. Every test of
       the module samples the ports in the middle of each cycle and as
       ``rst_n`` falls: every ready output 0 while ``rst_n`` is low, every
       valid output 0 after each edge that sampled it low. After the release
       an ``INT_MASK`` read offered in cycle 1 must be taken in cycle 1, a
       UDP frame and a SYN offered on ingress from cycle 1 must wait for the
       enable write, ``irq`` is 0, every register and a first counter
       snapshot read their reset values, and no DRAM request, egress frame
       or alert appears before a command. Bring-up and the two frames and
       their connection follow, checked by the model (L2)
   * - ``test_reset.ResetBusyPortsTest``
     - the same checks for a reset of ten edges, asserted right after an
       edge that leaves an ingress frame, an egress frame and an alert half
       taken, DRAM reads outstanding, a DRAM write burst half sent and a
       register read waiting for its response (forty flows on four cache
       sets for misses and write-backs, eight cached flows for egress and
       alerts, the alert stream held once an alert is half taken). A register
       write also waits for its response where the block took it. Checked
       traffic on twelve of the flows follows (L2)
   * - ``test_reset.ResetOneCycleIdleTest``
     - ``rst_n`` low at one rising edge with the block idle, then a register
       write with AW and W offered together in cycle 1, which must both be
       taken in cycle 1, and the checks of ``PowerUpResetTest``
   * - ``test_reset.ResetOneCycleTest``
     - a reset of one edge with every port busy as in
       ``ResetBusyPortsTest``, and the write of ``ResetOneCycleIdleTest`` in
       cycle 1
   * - ``test_reset.ResetOneCycleMissTest``
     - four resets of one edge, each with ``rst_n`` falling in the middle of
       the cycle in which the flow table is at a chosen point of a miss: a
       DRAM read address waiting for its ready, the decoded last beat of a
       record read, the install of an open miss, and a record read answered
       with SLVERR. Forty flows on four cache sets keep the table missing,
       with DRAM channels ready 40% of the time. After each reset come the
       checks of ``ResetOneCycleIdleTest``, bring-up and checked traffic
   * - ``test_reset.ResetOneCycleFlowOutputTest``
     - the same for three points at which a flow table output waits for its
       ready: a lookup result, a write-back address and a write-back data
       beat
   * - ``test_reset.ResetOneCycleBufferFullTest``
     - a reset of one edge with egress stopped and the packet buffer full of
       1,400-byte segments of sixteen flows waiting for their scan, so the
       parser holds a buffer write at the reset edge. The ingress source
       holds a beat against the closed ``s_axis_rx_tready`` up to that edge
       and drops it after, as a source with a synchronous reset does. Then the
       checks of ``ResetOneCycleIdleTest`` and checked traffic on eight of the
       flows
   * - ``test_reset.ResetOneCycleResultsHeldTest``
     - a reset of one edge with egress and DRAM stopped, after SYNs of new
       flows have filled the misses of the flow table and UDP frames have
       followed, so the parser holds a descriptor and a frame command at the
       reset edge and the ingress source a beat as in
       ``ResetOneCycleBufferFullTest``. Then the checks of
       ``ResetOneCycleIdleTest`` and checked traffic on eight of the flows
   * - ``test_reset.ResetOneCycleHoldOpenTest``
     - a reset of one edge in the update cycle of a held segment that opens a
       direction of the out-of-order table, then the checks of
       ``ResetOneCycleIdleTest`` and two segments held and released on a new
       connection
   * - ``test_reset.ResetOneCycleReleaseTest``
     - the same with the reset at the edge at which the first of two held
       segments is released, the second one still held
   * - ``test_reset.ResetOneCycleLoadTest``
     - bring-up without an image, then a reset of one edge while a
       4,096-state image loads, with the engines paused for its rows and a
       loader read request held on the DRAM port. The checks of
       ``ResetOneCycleIdleTest`` follow, with bring-up and traffic
   * - ``test_reset.ResetOneCycleSwapTest``
     - as ``ResetOneCycleLoadTest``, with the one reset edge at the end of
       the load, where it samples the swap and the pause request high
   * - ``test_reset.ResetOneCycleLoadHeldTest``
     - a reset of one edge taken while the dispatcher offers a scan-context
       load that the record store does not take (forty flows on four crowded
       cache sets keep fills and stores in its way). ``rst_n`` falls in the
       middle of the cycle in which the load is seen held, and the load must
       still be held just before the edge. The checks of
       ``ResetOneCycleIdleTest`` and checked traffic on eight of the flows
       follow
   * - ``test_reset.ResetOneCycleStoreHeldTest``
     - the same with a scan-context store held behind a fill's write cycle
   * - ``test_reset.ResetOneCycleReopenTest``
     - a reset of one edge in the cycle in which a SYN that reopens a closed
       flow leaves the third stage of ndp_tcp, so that its open notice would
       be due at the first edge after the reset, then the checks and traffic
       of ``ResetOneCycleIdleTest``. The tests below take their reset the same
       way, in the first cycle that holds their state
   * - ``test_reset.ResetOneCycleHeldTest``
     - a reset of one edge while the job output of ndp_tcp waits for the
       dispatcher, with egress ready in 5 % of cycles
   * - ``test_reset.ResetOneCycleCommandTest``
     - a reset of one edge while a frame command of ndp_tcp (data on a closed
       flow) waits for ndp_act
   * - ``test_reset.ResetOneCycleWriteTest``
     - a reset of one edge while a TCP write of ndp_tcp waits behind a context
       fill in ndp_flow (forty flows on four cache sets)
   * - ``test_reset.ResetOneCycleRstTest``
     - a reset of one edge between the two beats of an IPv6 RST on egress,
       then an IPv6 reset verdict after bring-up whose two RSTs must leave as
       new frames of the right lengths
   * - ``test_reset.ResetOneCycleVerdictTest``
     - a reset of one edge with egress and alerts stopped, at an edge at
       which the verdict queue offers a verdict from a slot other than its
       first, engines hold verdicts in their slots and an engine waits for a
       packet buffer read, then the checks of ``ResetOneCycleIdleTest``
   * - ``test_reset.ResetOneCycleRetransTest``
     - a reset of one edge with engines still in retransmission mode after
       rescanning retransmitted segments of their flows, then the checks of
       ``ResetOneCycleIdleTest``
   * - ``test_reset.ResetOneCycleHandBackTest``
     - a reset of one edge while an engine offers the context of a finished
       service period that the dispatcher has not yet stored, then the
       checks of ``ResetOneCycleIdleTest``
   * - ``test_reset.ResetOneCycleRandomTest``
     - five resets of one edge on a fixed seed, each at a random cycle of a
       mixed workload: forty flows on five cache sets (two buckets a set)
       with eight cached flows beside them, a 4,096-state image load, enable
       cleared for a table clear once the block is idle, register reads and
       writes with their responses held back at random, and random egress,
       alert and DRAM write backpressure. Half of the resets are drawn from
       the clear write, so that some land in the clear. The register access
       in cycle 1 alternates between the write and the read. After each
       reset the checks of ``PowerUpResetTest``, a bring-up and checked
       traffic on twelve of the flows, drained and checked against the
       model before the next workload starts
   * - ``test_startup.LoadErrorResponseTest``
     - SLVERR on the image header and on a transition row, both before the
       pause: load error, its interrupt, no table write after the header
       error, generation and start state kept, scanning not halted, and the
       old rules still scanning
   * - ``test_regs.RegisterAccessTest``
     - a write in the first cycle after reset, every register's reset value
       (``END_BASE`` included), every RW field written and read back with
       its reserved bits 0, RO
       registers and counters ignoring writes, CMD reading 0, unmapped and
       unaligned addresses reading 0 with OKAY, AW before W and W before AW
   * - ``test_regs.InterruptAndSnapshotTest``
     - clear and load done in ``INT_STATUS``, W1C of one bit, ``irq`` as the
       masked OR, counters that change only at a snapshot
   * - ``test_regs.RegisterHeaderTest``
     - every offset, field mask, shift and reset value of ``sw/ndp_regs.h``
       against the register table of the specification, and the reset values
       read from the block
   * - ``test_alerts.AlertLayoutTest``
     - IPv4 match alerts of three beats and IPv6 of four, five matches in one
       packet giving four alerts with the overflow flag, from both directions
   * - ``test_alerts.RestartBeforeMatchTest``
     - after an image load a direction's restart alert leaves ahead of the match
       alerts of the same packet
   * - ``test_alerts.AlertOverflowTest``
     - the alert sink stopped: alerts past the FIFO dropped and counted
       (counter 4, ``INT_STATUS`` bit 2), every frame still leaves, and the sent
       and lost counts add up to the model's alerts
   * - ``test_alerts.UntrackedMatchAlertTest``
     - a fifth flow of a bucket of four established flows is untracked
       (fail open). The match alert of its segment carries flow id
       32'hFFFF_FFFF, and a tracked flow's match alert names its bucket
   * - ``test_rst.ResetRuleQueuedReverseTest``
     - a reset rule hit while the reverse direction has an 8,000-byte segment in
       scan and two more queued: the queued ones are dropped with
       ``RESET_FLOW``, the RST to the sender carries the reverse end before
       them, both RSTs dissected by tshark, later packets refused (R3)
   * - ``test_rst.RstHeadersTest``
     - RSTs of IPv4 and IPv6 flows with zero, one and two VLAN tags from either
       end: sequence, acknowledgment, flags, checksums, addresses, ports, tags
       and egress port against the model, counter 59. The reverse segment just
       before the offending one may be decided after the reset verdict, so it
       takes the allowed set and the RSTs' reverse end follows its outcome
   * - ``test_rst.ResetAfterRetransAndRefillTest``
     - the RST to the receiver after a verified retransmission and a segment
       dropped by a rule carries the end of the last forwarded segment, and
       after an evict and refill the RST to the sender takes the reverse end
       from the record's N rather than a lagging ACK (P4, C2, kills M14)
   * - ``test_rst_refill.DropRefillResetTest``
     - with two buckets a cache set, a client segment is dropped by a drop
       rule and a server segment acknowledges its first byte. Four new flows
       of the other bucket of the set then evict the flow. After the refill
       a reset match from the client at its new N on one flow, and from the
       server at its N on another, sends two RSTs with the first dropped
       byte as the client's end, as without the refill. The written-back
       record carries end code 2 for the client's direction and 0 for the
       other, and the end table entry holds the client's end. This and the
       next two tests read both from the DRAM model
   * - ``test_rst_refill.DropRefillRstTest``
     - a server segment dropped by a drop rule, a client segment that
       acknowledges its first byte and a refill, then the server's RST at
       its new N is forwarded and followed by two RSTs with the first
       dropped byte, in direction 1 of the end table
   * - ``test_rst_refill.BlockRefillTest``
     - a block match and a ``BLOCKED`` segment of the client, an eviction
       and a refill, then the client's RST at N (forwarded, two RSTs behind
       it) on one flow and a reset match of the server on another. Both
       pairs carry the blocking segment's sequence number as the client's
       end
   * - ``test_rst_refill.CleanRefillResetTest``
     - every segment forwarded, an eviction and a refill, then a reset
       match sends two RSTs with both ends at N, and on another flow an RST
       at N is forwarded with none behind it. Both end codes are 0, and the
       DRAM model sees no read or write of the end table
   * - ``test_rst_refill.EndReadErrorTest``
     - SLVERR on the end table read of a refill after a rule drop and an
       eviction, with fail closed: ``STATUS`` and ``INT_STATUS`` bit 4 and
       counter 56 are set, the refilling segment takes ``TABLE_FULL`` as
       after a failed record read, and a table clear ends the error
   * - ``test_reopen.LateSynAckDropTest``
     - on a tuple closed by FINs the client's SYN is decided first. A
       SYN-ACK with 1,400 bytes is decided after the client's ACK, 40 bytes
       and 12 bytes dropped by a drop rule, whose match alert leaves ahead
       of the SYN-ACK. A reset match of the client at its N, with an ACK
       field that lags, then sends two RSTs with the first dropped byte as
       the client's end and the server's N as the server's end. This test
       and the next four fail when the order of verdicts they need is not
       seen on the ports
   * - ``test_reopen.ResetBeforeSynAckTest``
     - the client's SYN is decided first, then its ACK and a reset match
       right behind it while a SYN-ACK with 1,400 bytes and a short server
       segment are still queued. Both server segments are dropped with
       ``RESET_FLOW``, and the RSTs carry the client's N and the reset
       segment's ACK field, because the server's end is not valid yet
   * - ``test_reopen.SynAckBeforeSynTest``
     - a client SYN with 1,400 bytes and a SYN-ACK without data, so the
       SYN-ACK is decided first, then a reset match of the server. The SYN is
       dropped with ``RESET_FLOW``, and the RSTs carry the server's end after
       its SYN and the reset segment's ACK field. Run on a new flow and on a
       tuple closed by FINs
   * - ``test_reopen.ReopenAfterResetTest``
     - a connection ends with a reset match, and a new SYN with 1,400 bytes
       follows on the tuple. The server's first segment is decided before the
       SYN and is forwarded, because the new connection's first verdict
       clears the old reset bit. On one flow it is a SYN-ACK followed by data
       both ways, on another an honoured RST
   * - ``test_reopen.LateSynAckEvictTest``
     - the handshake of ``LateSynAckDropTest`` without the drop, then four
       new flows of the cache set evict the flow. The written-back record
       carries end code 0 for both directions, and after the refill a reset
       match of the server, with an ACK field that lags the client's N,
       sends RSTs with both Ns
   * - ``test_reopen.SynRstReopenTest``
     - a connection ends with a reset match, then a SYN with RST and
       without ACK on the closed tuple is dropped as ``RST_INEXACT`` with
       an open notice and no job, and a plain SYN opens a new connection
       whose SYN, SYN-ACK and ACK are forwarded. A reset match of the client
       sends RSTs with both new ends. Hits the cover point of a notice with
       a frame command
   * - ``test_reopen_random.ReopenRandomTest``
     - three tuples, each alone in a bucket of its own cache set, opened
       again in seven rounds with new initial sequence numbers, DRAM reads
       after 150 to 300 cycles and six established filler flows in the other
       buckets of each set. Each round closes the open connection by FINs,
       an exact RST or a reset match, then sends the SYN, the SYN-ACK and up
       to three data segments of each end at random gaps. A long SYN or
       SYN-ACK with the other end's segments close behind it puts that end's
       verdicts first. Data segments carry drop, block and (after the first
       round) reset matches at random places. The RST numbers are worked
       out from the sequence numbers sent and the frames that left ahead of
       the RSTs, and no frame of the flow may leave behind them. Bursts of
       filler segments, one aimed at the widest gap of each script, evict the
       tuples between their segments, and more evict them after each round.
       Every record written back is read: no end code 3, no code 1 in a round
       without a reset verdict, and after each round code 0 or 2 with the
       end table entry as the ends of the forwarded segments give, and code
       2 with *Sr* for the direction of a reset verdict. ``--seed`` changes
       the traffic and the initial state, ``NDP_TRAFFIC_SEED`` the traffic
       alone
   * - ``test_rst_data.RstDataAlertTest``, ``RstDataDropTest``,
       ``RstDataResetTest``
     - a signature wholly in the data of an honoured RST: with an alert rule
       the RST is forwarded with the alert, and with a drop or reset rule it
       is dropped with ``RULE`` and two RSTs leave with the ends of the last
       forwarded segments. The flow closes in each case, its later packets
       take ``CLOSED``, and the tuple reconnects
   * - ``test_rst_data.RstDataPastWindowTest``
     - an honoured RST whose data runs past W, with a signature beyond W, is
       forwarded with its alert and closes the flow, because the window is
       not checked against an RST's data
   * - ``test_rst_data.RstDataSpanTest``
     - a signature that starts in the last in-order segment and ends in the
       RST's data, for an alert rule and for a reset rule from the server
   * - ``test_rst_data.RstEmptyTest``
     - an honoured RST without data is forwarded unscanned halfway through a
       signature and on a blocked direction, where two RSTs follow it with
       the end of the segment before the block, and the new connection after
       it scans afresh
   * - ``test_rst_data.RstDataReleasedTest``
     - an RST with data held behind a gap is honoured when the gap fills and
       its data is scanned from the state the gap filler left (alert and
       reset signatures across the two), and the segment held behind it is
       freed with ``CLOSED``
   * - ``test_rst_data.RstDataRefusedTest``
     - an honoured RST with a drop match in its data from the client, one
       with a block match from the server and one with data on a direction
       blocked before are dropped (``RULE``, ``RULE``, ``BLOCKED``), and
       each sends the two RSTs with the ends of the last forwarded segments.
       The blocked direction's end stays at its block segment. Both RSTs are
       checked by tshark and counter 59, and the other end's later segments
       take ``CLOSED``
   * - ``test_flow.HandshakeAlertCloseTest``
     - handshake, data, a match alert, close
   * - ``test_flow.SignatureThreeSegmentsTest``
     - a signature split over three in-order segments
   * - ``test_flow.SignatureMiddleLastTest``
     - the same with the middle segment last, held until the gap fills
   * - ``test_flow.PaddingAndTotalLengthTest``
     - padding after the IP total length, and a total length past the frame
   * - ``test_flow.JumboSegmentTest``
     - in-order segments of several kilobytes
   * - ``test_flow.FlowCapTest``
     - a 9,000-byte segment (36 cells) and then one-cell frames one every 4
       cycles, all classed while the segment is scanned and with the egress
       always ready. The 220th one-cell frame fills the entry's count to 256
       and is forwarded, the 221st is the first ``FLOW_CAP``, and the next
       segment at its sequence number is forwarded once the count has
       drained
   * - ``test_flow.RstOneByteOffTest``
     - an RST one byte off N is dropped, the exact one closes the flow
   * - ``test_flow.BadFramesTest``
     - MAC error, short frames, checksums, TTL floor, fragments, non-IP and
       non-TCP bypass
   * - ``test_parse.RoutingHeaderTest``
     - IPv6 segments with a Routing header of type 2, 4 and 0, Segments Left 1
       and 0, summed over the final destination. The handshake and data
       across the routed end and the direct replies land in one flow (a held
       segment is released and a signature spans the two), a sum over the
       Destination field is ``TCP_CSUM``, and a type the block does not read
       keeps the Destination field in the sum. Its match alerts carry the
       final destination
   * - ``test_parse.HomeAddressTest``
     - a mobile node opens a connection from its care-of address with a Home
       Address option (PadN, option at offset 6) and sums over its home
       address, and the correspondent answers through a type 2 Routing
       header. Every segment of either end is forwarded in one flow keyed on
       the home address, a held segment of each end is released, a signature
       spans two segments and its match alert carries the home address. A
       sum over the Source field is ``TCP_CSUM``
   * - ``test_parse.HomeAddressLayoutTest``
     - the option behind four Pad1 options, and the option in the last
       Destination Options header behind a Routing header, give the source
       endpoint. A segment between two mobile nodes, with a type 2 Routing
       header and then the option, is summed over the two home addresses
   * - ``test_parse.HomeAddressNotReadTest``
     - an option in a Destination Options header that a Routing header of
       type 0 or 4 follows, or in an earlier one than the last, leaves the
       Source field in the sum, and an earlier header with a wrong length or
       nine options is not read. UDP and TCP fragments behind a header that
       would be ``SHORT`` or ``DEEP_HDR`` pass as ``NON_TCP`` and
       ``FRAGMENT``
   * - ``test_parse.HomeAddressShortTest``
     - a Home Address option of length 8, a second Home Address option, a PadN
       and a Home Address option that run past the end of their header are
       ``SHORT``, and a PadN that ends with the header is not
   * - ``test_parse.HomeAddressWalkBoundTest``
     - eight options in a header, with and without a Home Address option, are
       read, and a ninth option before the end of the header is ``DEEP_HDR``
   * - ``test_parse.RoutingHeaderResetTest``
     - a reset match in a client's segment routed by a type 4 header (Segment
       List[0] the server) or a type 0 header with the server as its one
       address, after the handshake and after data both ways. Both RSTs go
       between the client and the server with the expected sequence numbers
       and ports, are checked byte for byte against scapy and dissected by
       tshark (addresses, next header 6, payload length 20, checksum good) and
       leave back to back
   * - ``test_parse.HomeAddressResetTest``
     - the same checks for a reset match in a mobile node's segment and in a
       correspondent's type 2 routed segment. Both RSTs go between the home
       address and the correspondent without extension headers
   * - ``test_parse.RoutingHeaderAlertTest``
     - match alerts of clients routed by type 0, 2 and 4 headers carry the
       final destination, and those of the direct replies the frame's own
       addresses
   * - ``test_parse.RoutingHeaderShortTest``
     - a Routing header of type 0, 2 or 4 with Segments Left 1 and no whole
       address is ``SHORT``, and with Segments Left 0 the same header is not
       read
   * - ``test_parse.FifthHeaderFragmentTest``
     - a Fragment header after four extension headers (AH among them in one
       case) is ``DEEP_HDR``, as is a fifth Destination options header, and a
       Fragment header in places one to four is ``FRAGMENT``. A TCP segment
       behind four extension headers reaches the flow lookup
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
   * - ``test_flow.FlowCapTest``
     - a 36-cell segment and one-cell frames every 4 cycles behind its scan:
       the first ``FLOW_CAP`` is the frame whose cell takes the count to 257,
       so every add that a lookup's read missed is counted exactly once (D78)
   * - ``test_flow.ReconnectAfterCloseTest``
     - a reconnection on a cached tuple after a FIN close and after an RST
       starts a fresh scan (L6)
   * - ``test_flow.ReconnectAfterResetRuleTest``
     - a reconnection after a reset rule passes and leaves no block point
       behind (P3, C5)
   * - ``test_rst_basic.RstIpv4Test``, ``RstIpv6VlanTest``
     - a reset rule after data in both directions sends both RSTs, checked
       byte for byte against scapy and dissected by tshark (sequence,
       acknowledgment, ports, checksums), back to back and counted (R3)
   * - ``test_rst_basic.RstPickupFallbackTest``
     - a picked-up flow reset by its first segment: the offending end is
       loaded from the N its job carries, which is the segment's own
       sequence, and the reverse end is not valid, so the RSTs carry that
       segment's sequence and ACK numbers
   * - ``test_rst_basic.RstBurstTest``
     - six reset verdicts at once against a slow egress sink, more than the
       request queue holds, on IPv4 with two VLAN tags and on IPv6
   * - ``test_rst_basic.RstAfterPureAckTest``
     - a pure ACK forwarded at N + 7 from the client or from the server
       leaves its direction's end at N, so both RSTs of a later reset verdict
       carry the client's N and the server's N. It runs on first connections,
       on their tuples reopened after the reset and on a tuple closed by FINs
       and reopened, each reopening SYN a quarter of the sequence space
       behind the old N
   * - ``test_ooo.HoldReleaseTest``
     - one segment held until its gap fills, with a signature across the two
   * - ``test_ooo.ReleaseInOrderTest``
     - four segments held in mixed order leave in sequence order behind one
       gap filler, with a signature across five segments
   * - ``test_ooo.HeldOverlapTest``
     - a copy of a held segment, other bytes at its place and a segment
       straddling its start are dropped, and the held version is scanned
   * - ``test_ooo.CoveredToHostTest``
     - held segments of 10, 100 and 1,400 bytes and a held RST from ingress
       port 2, each covered by an in-order segment, with the ``OVERLAP`` and
       ``RST_INEXACT`` class bits set: every one reaches the host whole, as
       received, with port 2 in ``tuser[7:5]``
   * - ``test_ooo.DirectionFullTest``
     - a ninth held segment of one direction is dropped with ``OOO_TABLE``
   * - ``test_ooo.TableFullTest``
     - held segments of one direction more than the table holds (64 large,
       16 small) are dropped with ``OOO_TABLE``
   * - ``test_ooo.PoolFullTest``
     - held segments past a quarter of the buffer cells are dropped with
       ``OOO_POOL``
   * - ``test_ooo.PinCapTest``
     - held segments pin at most three ways of a set (P2)
   * - ``test_ooo.MissStormTest``
     - a flow with held segments stays cached while misses of its set evict
       every unpinned way, and its segments release after the storm (R1)
   * - ``test_ooo.PinnedSetTest``
     - three flows of a set hold segments, the fourth is refused, and the gap
       fillers hit and release while SYNs of the set miss (L4)
   * - ``test_ooo.CloseWithHeldTest``
     - a flow closed by an RST or by FINs frees its held segments and the
       tuple reconnects at once (C4)
   * - ``test_ooo.HoldTimeoutTest``
     - a held segment released before ``TIMEOUT_HOLD``, and one freed after
       it and sent again in order
   * - ``test_ooo.RstBehindHeldTest``
     - D2 held, D1 late, then an RST at the end of D2, at five delays: the RST
       is judged after D2 and closes the flow (R4)
   * - ``test_flow_table.FailOpenTest``, ``FailClosedTest``
     - a fifth flow of a full bucket is untracked and scanned per packet, or
       refused with ``TABLE_FULL`` (to the host by its class bit), while the
       bucket's flows stay tracked
   * - ``test_flow_table.FailOpenOrderTest``
     - an untracked 4,000-byte segment of a flow waits behind a jumbo of its
       bucket, a SYN-only way of the bucket leaves the cache and the flow's
       next segment is picked up into it; the tracked segment does not
       leave before the untracked one (L5)
   * - ``test_flow_table.BucketReadErrorTest``
     - SLVERR on a bucket read in mid-traffic: counter 56, ``STATUS`` and
       ``INT_STATUS`` bit 4, every later miss untracked, cached flows go on,
       and a table clear ends it
   * - ``test_flow_table.RecordReadErrorTest``
     - SLVERR on the record read of a flow held in DRAM, with fail closed:
       its packets and later misses take ``TABLE_FULL`` until a table clear
   * - ``test_flow_table.WriteBackErrorTest``
     - SLVERR on a write-back: the evicted flow's next packet is untracked
       and never resumes from DRAM, cached flows go on
   * - ``test_flow_table.AgingTest``
     - the sweep retires closed, SYN-only and established ways by their own
       timeouts (counter 58 at three times), a busy flow survives, and the
       next packet of each aged flow is a new flow (midstream drop)
   * - ``test_aging.LargestTimeoutTest``
     - every timeout at 16'hFFFF with one cycle a tick and a sweep interval of
       one: the first pass marks the idle ways (a way in DRAM alone by a
       write of its tag's byte 0), nothing is retired or written before the
       marking pass that starts 2^16 ticks after the end of the second pass,
       and that pass retires every idle SYN-only, established and closed
       way, cached or in DRAM alone (counter 58, tags freed). A flow that
       sends every 2,000 cycles is never retired, and the next packet of
       each retired tuple is a new flow
   * - ``test_aging.IdleHeldRetireTest``
     - 16 flows (large build: 64), each in a bucket of its own, hold one
       segment 10 bytes beyond N and fall silent, so they take every
       direction of the out-of-order table. With the timeouts at 200 ticks
       of one cycle, ``TIMEOUT_HOLD`` at its reset value and a sweep
       interval of 2, the first pass frees the held segments with
       ``OOO_TABLE`` and the second retires every way (counter 58). The
       next packet of each tuple is a new flow (midstream drop), and a new
       flow's out-of-order segment is held again
   * - ``test_flow_table.WriteBackRaceTest``
     - a SYN-only flow evicted by a new flow of its own bucket misses while
       its write-back is in flight, at five delays; its DFA state carries
       across (requirements corner case)
   * - ``test_flow_table.SynFloodTest``
     - 30% random-tuple SYNs with egress backpressure: established flows
       keep their context and every packet, and cells are conserved (R5)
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
       lasts until acknowledged and whose resend verifies (P1). The ports
       run without backpressure, because the run is mostly the scan of one
       direction.
   * - ``test_retrans.RandomRetransTest``
     - random resends over four flows, some altered or running past N, with
       partial ACKs that free record slots out of sequence order
   * - ``test_blocked.ForgedRetransTest``
     - after a block match in mid-stream, resends of two earlier clean
       segments, with their own bytes, with an alert, drop or reset
       signature in their place and coalesced, and a resend of the blocking
       segment are all ``BLOCKED``, none leaves and none raises an alert. A
       resend covering no whole record is ``OVERLAP``, and the reverse
       direction and its own resend are scanned as before (D28)
   * - ``test_blocked.BlockedPureAckTest``
     - pure ACKs of a blocked direction at N, below N and with a new window
       are forwarded, its data is ``BLOCKED``, and the reverse direction
       keeps its alerts
   * - ``test_blocked.BlockedFinTest``
     - a FIN with data after the block, a FIN on the blocking segment and
       their resent FINs are ``BLOCKED``. The close still completes, and a
       new connection on the tuple with numbers before the old block point
       is forwarded and scanned (D31)
   * - ``test_blocked.ResetReconnectTest``
     - a reset rule closes the flow, then a new connection on the tuple
       with numbers before the old block point is forwarded both ways and
       its signatures raise their alerts (D31)
   * - ``test_blocked.BlockThenSynTest``
     - after a block rule alone, a new SYN and SYN-ACK are ``SYN_EST`` and
       data stays ``BLOCKED``. An exact RST of the blocked direction is
       forwarded with two RSTs behind it and closes the flow, and the next
       connection is scanned (D35)
   * - ``test_blocked.BlockedRstDataTest``
     - an exact RST with payload of a blocked direction is ``BLOCKED``, two
       RSTs leave in its place, the flow closes, and the tuple reconnects
       and is scanned
   * - ``test_blocked.BlockedAfterLoadTest``
     - after an image load a blocked direction's resend and data are
       ``BLOCKED`` and its pure ACK forwarded, none with a restart alert,
       while the reverse direction restarts with one (counter 5)
   * - ``test_blocked.HeldAfterBlockTest``
     - segments held behind a gap whose filler blocks the direction, one
       with a FIN, are ``BLOCKED`` when released. A held exact RST behind a
       held segment is forwarded on its release with two RSTs behind it and
       closes the flow, and the tuple reconnects and is scanned
   * - ``test_blocked.BlockedRefillTest``
     - twelve blocked flows of one cache set, evicted and refilled on every
       pass: resends before the block point and later data stay
       ``BLOCKED``, pure ACKs and the reverse direction are forwarded
   * - ``test_blocked.RandomBlockedTest``
     - twelve flows (large build: 24) with block matches early in a share of
       them, partial ACKs, window updates and resends before and after the
       block points, exact, altered or coalesced, against the model. Every
       tuple then reconnects. The test fails unless at least five resends
       on each side of a block point are ``BLOCKED``
   * - ``test_swap.SwapPauseCachedTest``
     - an image load of 4,096 states under cached IMIX at line rate, the pause
       measured from the rise to the fall of ``tab.pause_req`` against 4,300
       cycles, one restart alert for each stored direction with the alert sink
       at full rate and none lost (B1, B4)
   * - ``test_swap.SwapPauseRandomSynTest``
     - the same with 30% random-tuple SYNs competing for DRAM reads (B1, C1)
   * - ``test_swap.SwapMidScanTest``
     - a swap while an 8,000-byte packet is scanned (abandoned and rescanned
       with the new table) and an 8,000-byte retransmission rescanned, a job
       waiting at an engine as the pause ends, and records written before the
       swap resent after it as a flagged restart with only the CRC compared, an
       altered resend ``OVERLAP`` (L3). The other traffic starts with the
       pause, so that a free engine takes a job during the pause and still
       holds it when the pause ends.
   * - ``test_hold.RstAfterHeldGapTest``
     - D1 late, D2 held, then an RST at the end of D2, with D1 sent at once
       and 3,000 cycles later: the RST is honoured after D2 (R4)
   * - ``test_hold.FullTableTest``
     - eight held segments taken out of order and released in sequence, a
       ninth dropped with ``OOO_TABLE`` and an overlapping one with
       ``OVERLAP``, the held counter
   * - ``test_hold.CloseFreesHeldTest``
     - an RST of the other end closes the flow, its held segments are freed
       as ``CLOSED`` and the tuple reconnects (C4)
   * - ``test_hold.ThreeWaysTest``
     - four flows of one set with held segments: the fourth would pin the
       last way and is dropped (P2)
   * - ``test_hold.PoolCapTest``
     - held segments of five cells each up to the pool cap, the next one
       dropped with ``OOO_POOL``
   * - ``test_traffic.RandomMixedTest``, ``RandomV6Test``
     - random traffic of many flows, IPv4 and IPv6, with reset rules, exact
       RSTs and reconnections on the same tuples, against the model and
       Python's re on the streams rebuilt from egress; where a reset verdict
       races later packets the scoreboard takes the set of outcomes the
       specification allows. Half of the reconnections send their first SYN
       while the old connection is still in the block and send it again once
       the block is quiet
   * - ``test_traffic.IdlePinsTest``
     - random traffic with resets and early reconnections, then held
       segments released, covered and freed by a close; once the block is
       idle an aging sweep with short timeouts retires every way of the
       table, which it would skip for a way left pinned
   * - ``test_traffic.BackpressureTest``
     - random backpressure on every port
   * - ``test_traffic.ResetMidTrafficTest``
     - reset with bursts open on every port, the AXI models reset with it,
       then table clear, image load and traffic (L2)
   * - ``test_traffic.MinSizeLineRateTest``
     - minimum-size frames every 5.4 cycles with the lookup never stalling
       (B2), 1,600 frames over 16 flows (small build: 800)
   * - ``test_mutants.SynAckAckCheckTest``
     - a SYN-ACK that acknowledges past the client's SYN is ``OUT_WINDOW``,
       the right one then opens the flow (kills M03)
   * - ``test_mutants.AlertTimestampTest``
     - alert timestamps lie between the start of traffic and the cycle the
       alert was taken, counted from reset, never go back, unused bits of
       the first beat are zero, and no alert is lost when alerts are far
       apart (kills M06)
   * - ``test_mutants.RegisterWriteTest``
     - register writes complete and read back, also with the write data
       ahead of its address, within 20,000 cycles (kills M22)
   * - ``test_mutants.BufferFullTest``
     - egress held until the packet buffer is full and ingress stalls, then
       every frame leaves and every cell returns (written for M31, which it
       does not kill)
   * - ``test_mutants.LastBeatWaitTest``
     - one-beat frames of varying length from 8 flows (large build: 24),
       with a five-beat frame every fourth round, while egress is held until
       ingress stalls on a full buffer. Once egress runs, last beats wait for
       a cell right behind a frame that has just ended, and every frame must
       leave with its own length and payload (written for M31, which is
       equivalent)
   * - ``test_load.LoadSpreadTest``
     - backlogged flows among light ones at the full ingress rate (B5): no
       drop, at most one engine holds a direction, the dispatcher never goes
       more than 64 cycles without starting a service period while an engine
       is free and a direction is ready, every engine is busy at least 90% of
       the cycles in which a direction is ready, no service period of a
       backlogged direction holds more segments than the quantum allows
       (two 1,460-byte segments for 2,048 bytes). It logs the busy cycles per
       engine and the dispatcher's queue depth.
   * - ``test_traffic.LatencyTest``
     - an in-order cached 1,460-byte segment within payload + 96 cycles
   * - ``test_targets.ImixLineRateTest``
     - the line-rate IMIX target of each build (see Targets)
   * - ``test_targets.RandomSynLineRateTest``
     - 30% random-tuple SYNs among the line-rate IMIX (see Targets)
   * - ``test_targets.CachedLatencyTest``
     - the latency target, timed from the port handshakes (see Targets)
   * - ``test_misses.EveryPacketMissesTest``
     - the miss budget of the builds, with every data packet a miss at the
       line rate. Eight established flows to each cache set (8,192 flows,
       small build 2,048) send in a fixed rotation, one flow of every set in
       turn, so a flow comes round only after seven installs in its set.
       4,096 60-byte frames (small: 2,304, a rotation and a quarter), then
       1,024 IMIX frames (small: 512), with DRAM reads after 40 cycles and
       no backpressure. It fails on an ingress stall, a frame not forwarded,
       a hit or a scoreboard error. A miss counts as in flight from the
       address handshake of its bucket read to the last beat of its record
       read, both under its MSHR's ID (see Targets)
   * - ``test_misses.OverflowOrderTest``
     - sweep visits of a 32-bucket table (large build: 64) at an interval of
       2 keep every MSHR reading, with DRAM reads answered 100 to 250 cycles
       after their AR and bursts of different IDs out of order. In six
       rounds, four new connections each send their SYN, SYN-ACK, ACK and 8
       data bytes back to back, a frame every 2 or 3 cycles, and wait on
       the overflow list. With midstream drop every packet must be forwarded
       in arrival order within its flow. The large build runs the same
       sequence, but in the settings we tried it did not meet the window in
       which a walk of the list reordered a flow, so only the small build
       shows that fault
   * - ``test_misses.OverflowHitOrderTest``
     - flow X misses first, then one segment of each of 32 other unknown
       flows (small build: 8), each in a cache set of its own, takes the
       other MSHRs and the last one parks on the overflow list. DRAM answers
       every read 300 cycles after its AR, in order. From cycle 150, X sends
       120 in-order 8-byte segments, one every 3 cycles, so that its install
       and the walk of the list fall among them. With midstream pickup the
       first segment of X opens its flow. All 121 segments of X must leave
       in arrival order, none held and none dropped
   * - ``test_races.FailedMissOrderTest``
     - ten packets parked on a miss whose record read returns SLVERR, and more
       packets of the flow arriving as the parked ones go untracked: the
       flow's frames leave in arrival order, table error set (D1)
   * - ``test_races.ClearAfterWritebackErrorTest``
     - a write-back answered with SLVERR, then a table clear started with
       traffic on and a miss of the flow racing it: the table error lasts
       until the clear ends and the flow never resumes from its older record
       (D2)
   * - ``test_races.UntrackedWaitTest``
     - a flow cached before a fail-open flow of its pseudo-direction starts
       sending 9,216-byte frames: its latency stays within a tenth of one
       jumbo scan of its idle latency, and the untracked frames keep their
       order (D3)
   * - ``test_fresh_order.RstPickupOrderTest``
     - an untracked segment A waits behind five untracked jumbos of its
       bucket, then an RST of the same flow picks it up and is forwarded:
       the RST leaves after A (D3)
   * - ``test_fresh_order.DroppedPickupOrderTest``
     - as above, but a SYN-ACK picks the flow up and is dropped as
       ``SYN_EST``, so the install queues no job. The flow's next segment
       hits the entry and leaves after A (D3)
   * - ``test_fresh_order.MergeOrderTest``
     - as above, then the flow is evicted with its record write held open
       in DRAM, and its next segment merges it back from the write-back
       buffer, with no DRAM read, into the way of an established flow cached
       before A. That segment leaves after A (D3). A copy of the RTL whose
       dispatcher ignores merges fails it
   * - ``test_races.WritebackReorderTest``
     - a write-back held open in DRAM while the flow refills from the
       write-back buffer, advances and meets six new flows of its set: no
       second write or read of the record while the first is open, and once
       it is evicted again the next refill resumes from the newest record
       (D4)
   * - ``test_races.SweepRetireRaceTest``
     - a data packet of an idle flow, and a SYN of another bucket of its
       set, timed against the aging sweep's read of the idle flow's bucket:
       a signature split over two packets still matches and the new flow
       keeps its state (D5)
   * - ``test_races.CoalescedOverHeldTest``
     - a coalesced resend that is in order but overlaps a held segment leaves
       at once and the held one is freed as ``OVERLAP``; with 9,000-byte
       segments the entry's held cells stop at 220, so the seventh is
       refused with ``OOO_TABLE`` (small build: the pool refuses the fourth
       to seventh with ``OOO_POOL``), the lost first one's resend is not
       refused by the per-flow cap and releases the held ones in order, and
       the refused ones are sent again (D7)
   * - ``test_races.HeldTimeoutReleaseTest``
     - a gap filler at 17 delays around the hold timeout of the held segment
       after it: the held segment leaves at most once and after its filler,
       its resend is forwarded, every cell is freed, and the delays reach
       both outcomes (D8)
   * - ``test_races.PickupDropThenResetTest``
     - a flow picked up by a segment dropped by a rule and reset by the next:
       the dropped segment's verdict loads the end from the N its job
       carries, so the RSTs carry the dropped segment's sequence, IPv4 and
       IPv6 (D9)
   * - ``test_races.ReconnectPinRaceTest``
     - a reconnecting SYN sent at 13 delays from 0 to 1,200 cycles after the
       old connection's exact RST: it opens the new connection or meets the
       old pins and is dropped as ``CLOSED``, its resend then opens it, and
       the delays reach both outcomes
   * - ``test_races.SwapMidPacketTest``
     - a swap pause early in an 8,000-byte packet that continues a signature:
       the packet restarts from the new start state with a restart alert,
       and its resend verifies from the record left by the rescan (D10)
   * - ``test_races.SwapQueuedMatchTest``
     - 24 packets with a signature finishing around the swap pause with the
       egress sink stopped: each resolves wholly with the old table or wholly
       as a restart with the new one, no alert twice (D11)
   * - ``test_races.SwapRowErrorTest``
     - SLVERR on transition row 2,000 during the pause with an 8,000-byte
       packet in scan: load error and interrupt, scanning halted with
       generation and start state kept, the packet dropped with
       ``NO_IMAGE`` after the pause with two RSTs and a halt alert, later
       packets of its flow ``CLOSED``, a flow opened while halted reset at its
       first data, and both flows scanned again after a good load (D12)
   * - ``test_halt.NoImageAfterResetTest``
     - data before any image load with every ``CLASS_HOST`` bit set: two
       tracked flows (data from either end) dropped with ``NO_IMAGE``, two
       RSTs each with the sequence numbers the test kept, one halt alert
       each with generation 0 and no unused bit set, later packets
       ``CLOSED``, a connection without payload forwarded whole; untracked
       data from the lower end with a halt alert of flow id FFFF_FFFF and
       no RST; counter 31 equal to the halt alerts sent plus lost, counter
       5 unchanged; a good load clears the halt and the reset flow
       reconnects and is scanned
   * - ``test_halt.LoadErrorBeforePauseTest``
     - SLVERR on transition row 100 of a 4,096-state image, before the
       pause would rise: no pause, load error, scanning not halted, and the
       old rules and generation still scan, a signature across two segments
       included
   * - ``test_halt.LoadErrorInterruptTest``
     - a load with an error in the pause polled by INT_STATUS then STATUS:
       the load error never shows while load busy is still set after it, and
       load busy never clears without the load error; a second failing
       load's interrupt starts a reload at once, which is taken, ends the
       halt and restarts a stored flow with the new image
   * - ``test_halt.HaltedRefusedJobsTest``
     - while halted, a direction blocked by a rule gives ``BLOCKED`` and a
       flow reset by a rule gives ``CLOSED``, neither with an alert; of
       three packets sent back to back on one flow, the first is
       ``NO_IMAGE`` with one halt alert and two RSTs, and the second (same
       direction) and third (other direction) raise no alert
   * - ``test_halt.HaltAlertLostTest``
     - 200 untracked data packets while halted with the alert sink
       stopped: untracked ACKs among them leave, halt alerts dropped and
       counted, and counter 31 equals the halt alerts sent plus those lost
   * - ``test_halt.UntrackedHaltDirectionTest``
     - untracked data from both ends while halted: each halt alert carries
       its segment's direction bit and ingress port and flow id FFFF_FFFF
   * - ``test_halt.HaltedResetBurstTest``
     - before any load, 48 established flows (IPv4, IPv6, VLAN-tagged) and
       8 picked up midstream send data back to back under egress
       backpressure: each flow reset with two RSTs and one halt alert, no
       restart alert for the picked-up flows, no RST lost while the reset
       requests wait for egress
   * - ``test_halt.HaltedHeldSegmentsTest``
     - before any load, two segments held behind a gap: the gap filler is
       dropped with ``NO_IMAGE`` with two RSTs and one halt alert, and the
       held segments are freed with their cells and no alert
   * - ``test_halt.LoadWhileHaltedTest``
     - before any load, data of one flow dropped with ``NO_IMAGE``; a
       4,096-state image is then loaded and data of three flows opened
       while halted, sent once the pause has begun, waits through it and
       is scanned with the new image, each direction restarting with a
       restart alert
   * - ``test_halt.LastRowErrorTest``
     - DECERR on the burst of the last transition row, read during the
       pause: scanning is halted although every other row was written,
       data is dropped with ``NO_IMAGE``, and after a good load the flow
       reconnects and is scanned

Outcomes left open
------------------

Where the specification lets the order of two events decide an outcome, or
does not yet fix a choice, the model gives the set of allowed outcomes and
the scoreboard accepts any of them. A frame that may be dropped and has not
left is taken as dropped, and it is an error if it leaves after a later
frame of its direction. Its alerts are optional. Counters are checked by
finding one choice per free outcome that explains every counter.

.. list-table::
   :header-rows: 1

   * - case
     - outcomes accepted
   * - a packet of a flow after its reset verdict, until the flow is quiet
     - ``CLOSED``, or its own class; a verdict of the reverse direction
       forwarded or dropped with ``RESET_FLOW``, one of the reset
       direction dropped with ``RESET_FLOW``, or with ``BLOCKED`` when it
       carries payload or a FIN. The packets
       that met the closed flow are the last ones in arrival order, so a
       packet that arrived before one that left was not ``CLOSED``
   * - a reconnecting SYN on a closed flow while packets of the old
       connection may still be in the block
     - forwarded as a new connection, or ``CLOSED``
   * - a lookup while the flow's fill may still be in flight (no packet of
       the flow has left since the model's fill), in a set that has had
       more than four flows since the table clear, or with the aging sweep
       running
     - counted as a hit or as a miss
   * - an earlier packet of the reverse direction that has not left at the
       reset verdict
     - its own outcome, or ``RESET_FLOW``
   * - the reverse end in the RSTs of a reset verdict that such packets race
     - the end over exactly the racing reverse packets that left forwarded,
       which must be a prefix of their direction and leave before the RSTs
   * - a segment overlapping a held segment
     - dropped with ``OVERLAP`` or ``OOO_TABLE``
   * - a held segment freed by ``TIMEOUT_HOLD``
     - dropped with ``OOO_TABLE`` or ``OOO_POOL``
   * - a held segment freed when its flow closes
     - dropped with ``CLOSED`` or ``OOO_TABLE``, and also ``RESET_FLOW``
       for the head that a reset verdict's own job marked for release and
       for each segment behind it with no gap, which that head releases in
       turn
   * - a segment of a direction whose released segments have not re-entered
     - counted in counter 57 or not
   * - an error response on a read burst
     - counter 56 counts it once or once a beat

The sweep and the hold timeout are checked only outside a window of one
tick either side of the timeout plus one sweep pass, or two passes for a way
whose only pins are held segments.

We take every TCP segment that reaches the flow lookup to count once, as a
hit or as a miss, and a released segment's re-entry not to count. The first
packet of an unknown flow is a miss. Generated RSTs are compared byte for
byte with the frame that the specification's fields give, and tshark reads
each of those fields back.

Load
----

The load tests watch the ports of ndp_disp inside ``ndp_top`` (jobs in,
engine commands and releases, dispatcher drops) and follow every direction
through the dispatcher. A direction is ready while it has queued packets and
no engine holds it. An engine holds a direction from the command that starts
a service period to its release. We use these definitions:

* A backlogged flow sends full 1,460-byte segments back to back without
  waiting for ACKs, so its direction always has packets queued in the
  dispatcher while the run lasts. ``test_load.LoadSpreadTest`` sends 32 of
  them in the large build and 8 in the small one (two per engine), eight
  segments each, 11,680 bytes a flow. That stays below the per-flow cap and
  the packet buffer, so any drop is a fault.
* A light flow sends a short segment and its ACK now and then. The load
  test has 32 (small: 8) of them.

The specification does not say which free engine takes a direction after it
yields. With one ready FIFO and equal service periods a direction can come
back to the same engine every time, so we check the quantum per service
period and not that a direction moves between engines.

Targets
-------

The performance targets of the requirements run as top-level tests in
``dv/tests/test_targets.py`` and ``dv/tests/test_swap.py``. Each fails when
its figure is missed, and logs its figures in lines starting with
``imix:``, ``engine load:``, ``queue depth:`` or ``latency:``, which
``dv/run.py`` repeats above its results.

Traffic
~~~~~~~

The IMIX is the simple IMIX of 7, 4 and 1 parts by frame count, with the
IP packets sized for whole TCP payloads. Frames are untagged IPv4 without
options, and every group of twelve is shuffled. The swap tests use the same
sizes and parts.

.. list-table::
   :header-rows: 1

   * - TCP payload
     - frame without FCS
     - beats
     - parts
     - sent by
   * - 6 bytes
     - 60 bytes
     - 1
     - 7
     - light flows, and the ACKs of the backlogged flows' receivers
   * - 540 bytes
     - 594 bytes
     - 10
     - 4
     - backlogged flows
   * - 1,460 bytes
     - 1,514 bytes
     - 24
     - 1
     - backlogged flows

The ingress port carries 512 bits a cycle at 400 MHz (204.8 Gb/s), so a
line rate is set by when frames start. Each frame takes its length plus 24
bytes (preamble and start delimiter, FCS, inter-frame gap) of wire time at
the line rate. A frame may start once the wire time of every earlier frame
has passed, and its beats then follow back to back, as from a MAC that
passes on whole frames. On average the IMIX frame takes 383.2 bytes of wire
time and 5.92 beats, which gives:

.. list-table::
   :header-rows: 1

   * - line rate
     - wire bytes a cycle
     - a frame every
     - cycles with a beat
     - frames without overhead
   * - 50 Gb/s (large build)
     - 15.6
     - 24.5 cycles
     - 24%
     - 46.9 Gb/s
   * - 10 Gb/s (small build)
     - 3.125
     - 122.6 cycles
     - 4.8%
     - 9.4 Gb/s

The large build runs 1,024 flows, 32 of them backlogged, and the small
build 256 flows, 8 of them backlogged. Every flow opens with a handshake at
the full ingress rate before the run, and all payload bytes are digits,
which match no rule of ``rules_basic.txt``.

* A backlogged flow is a greedy sender. It always has a full segment
  waiting, so the line and not the flow sets its rate. The backlogged flows
  take turns in trains of four segments and send every 594 and 1,514-byte
  frame, without waiting for ACKs. After each train the receiver's ACK
  takes one of the next 60-byte frames, with an even chance each frame.
* A light flow sends 6-byte segments from either end, each acknowledging
  the other end. The 60-byte frames that no ACK takes go to light flows
  picked at random.

At 50 Gb/s each backlogged flow gets about 1.3 Gb/s of payload, well below
the 3.2 Gb/s of one engine, so its direction queues only behind its own
train. A backlog that lasts a whole run needs more than the engines scan,
and ``test_load.LoadSpreadTest`` shows it at the full ingress rate.

``BUCKET_LOG2`` is 12 in both builds, so the table holds 16,384 flows
against 4,096 cache entries (small build: 1,024). The light flows are
placed by the model's hash eight to a cache set, at most two to a bucket
(124 sets in the large build, 31 in the small one). Each of those sets then
holds twice as many flows as it has ways, and about a quarter of all
segments miss. The backlogged flows each have a set of their own and stay
cached. DRAM answers every read after 40 cycles, and no port applies
backpressure.

A drop by policy is a frame refused by a class whose outcome a register
chooses (``CLASS_HOST``, ``POLICY``) or by a rule action (``RULE``,
``BLOCKED``, ``RESET_FLOW``). The target traffic contains none, so every
frame of a run must be forwarded. The model predicts each frame before the
run, and the test fails unless it forwards all of them, in order. A frame
that never leaves, any drop counter, and any cycle in which the ingress
port holds ``s_axis_rx_tready`` low at the line rate count as a miss of the
target, since a MAC cannot wait.

Checks
~~~~~~

* ``test_targets.ImixLineRateTest`` sends 200,000 cycles of the IMIX at
  the build's line rate. It passes when the scoreboard and the RST checker
  find no error (the four invariants, alerts, counters, and ``FREE_CELLS``
  once idle), counter 1 advances by the number of frames sent while the
  drop and host counters stay, the ingress never stalls, the test's own
  monitor never sees two engines hold one direction, and at least one
  lookup misses. It reports the figures below.
* ``test_targets.RandomSynLineRateTest`` sends the same mix for 60,000
  cycles with 30% of the frames replaced by SYNs of random tuples. Every
  flow shares its bucket with one other flow and its cache set with three,
  and ``BUCKET_LOG2`` is 11 (small build: 9), so two buckets share each
  set. SYN tuples are drawn only among those that hash to a bucket of an
  established flow, so SYN-only ways fill every such bucket, leave the
  cache and are taken over. An eighth of the light flows stay quiet during
  the run and carry the signature ``attack`` across it (``att`` before,
  ``ack`` after), and every other flow sends one more segment after the
  run. On top of the checks above, the test fails on any restart alert (a
  flow that lost its context is picked up as a flagged restart), on a quiet
  flow without its match, and when the model takes over a way that is not
  SYN-only.
* ``test_targets.CachedLatencyTest`` sends an in-order 1,460-byte segment
  (24 beats) of a cached flow into an idle block three times. Counters 6
  and 7 must show a hit for each. A monitor times each from the handshake
  of its last ingress beat to the handshake of its first egress beat, and
  the longest must not exceed 1,460 + 96 = 1,556 cycles.
  ``test_traffic.LatencyTest`` takes the same segment from the times the
  stream models report, assuming the egress beats leave back to back. It
  reads 1,539 cycles where the handshakes give 1,534, so it errs on the
  safe side.
* ``test_swap.SwapPauseCachedTest`` and ``SwapPauseRandomSynTest`` load a
  4,096-state image under the IMIX at line rate, without and with 30%
  random-tuple SYNs competing for DRAM reads (``BUCKET_LOG2`` 12), and
  measure the pause from the rise to the fall of ``tab.pause_req``. They
  fail on a pause over 4,300 cycles, on an ingress stall or a lost alert.
  Their line rate comes from random ingress gaps with 20 bytes of overhead
  a frame, a little above ours. They do not assert that the model forwards
  every frame, so their "no drop" rests on the scoreboard. In the runs below
  counters 0 and 1 were equal.

The engine load is the share of cycles from the command that starts a
service period to the release, over the run and its drain. Misses in
flight are the flow-table read IDs (ID bit 5 clear) with a burst between
its address handshake and its last data beat. The packet buffer's
high-water mark comes from ``FREE_CELLS``, read every 256 cycles, so a
shorter peak can be missed.

Results
~~~~~~~

Each figure was measured once by ``python3 dv/run.py --build B --test
T``, where T is the test of the row, on an 8-core machine shared with other
jobs, and the two IMIX rows by ``make regress``. The wall time is the
test's own.

.. list-table::
   :header-rows: 1

   * - target
     - build
     - test
     - required
     - measured
   * - 50 Gb/s IMIX, 1,024 flows, 32 backlogged, 200,000 cycles
     - large
     - ``test_targets.ImixLineRateTest``
     - every frame forwarded, no ingress stall, no scoreboard error
     - 8,156 of 8,156 frames forwarded, no stall, 1,912 misses and
       6,244 hits, up to 7 misses in flight (mean 0.81), buffer high-water
       145 of 2,048 cells, engines busy 59% to 68% (mean 64%), up to 21
       packets queued (mean 8.9), 170 s (``make regress``)
   * - 10 Gb/s IMIX, 256 flows, 8 backlogged, 200,000 cycles
     - small
     - ``test_targets.ImixLineRateTest``
     - the same
     - 1,632 of 1,632 frames forwarded, no stall, 405 misses and 1,227
       hits, up to 4 misses in flight (mean 0.17), buffer high-water 32 of
       512 cells, engines busy 61% to 68% (mean 64%), up to 6 packets queued
       (mean 1.8), 53 s (``make regress``)
   * - 30% random-tuple SYNs at line rate
     - large
     - ``test_targets.RandomSynLineRateTest``
     - no restart alert, every quiet flow's match, every frame forwarded
     - 3,247 of 3,247 frames forwarded with 1,003 SYNs, no restart alert
       from any of the 1,024 flows, 124 of 124 quiet flows matched, 260
       SYN-only ways taken over, 1,203 misses, up to 8 in flight, 181 s
   * - 30% random-tuple SYNs at line rate
     - small
     - ``test_targets.RandomSynLineRateTest``
     - the same
     - 650 of 650 frames forwarded with 209 SYNs, no restart alert from
       any of the 256 flows, 31 of 31 quiet flows matched, 52 SYN-only ways
       taken over, 243 misses, up to 3 in flight, 99 s
   * - in-order cached 1,460-byte segment
     - large, small
     - ``test_targets.CachedLatencyTest``
     - at most 1,556 cycles
     - 1,534 cycles in both builds (25 s large, 21 s small)
   * - swap pause of 4,096 states under line-rate IMIX
     - large, small
     - ``test_swap.SwapPauseCachedTest``
     - at most 4,300 cycles, no drop, no ingress stall
     - 4,105 cycles (large, 106 s), 4,104 (small), no drop, no stall
   * - the same with 30% random-tuple SYNs
     - large, small
     - ``test_swap.SwapPauseRandomSynTest``
     - the same
     - 4,108 cycles (large, 139 s), 4,105 (small), no drop, no stall
   * - every packet a miss at line rate, 60-byte frames then IMIX
     - large
     - ``test_misses.EveryPacketMissesTest``
     - no ingress stall, every frame forwarded, no hit
     - 4,096 of 4,096 60-byte frames forwarded as misses in the 22,020
       cycles over which they were offered, with no stall and no hit, up to
       20 misses in flight (mean 17.8), 96 cycles a miss. 1,024 of 1,024
       IMIX frames likewise, up to 10 in flight (mean 3.9)
   * - the same
     - small
     - ``test_misses.EveryPacketMissesTest``
     - the same
     - 2,304 of 2,304 60-byte frames forwarded as misses with no stall and
       no hit, up to 4 misses in flight (mean 3.5), 95 cycles a miss. 512 of
       512 IMIX frames likewise, up to 4 in flight (mean 0.8). 92 s, 73 s of
       CPU

The large IMIX run takes far longer than the few minutes we aim at. The
simulation model sets its time: with the block idle and no test monitor
running, the large build took about 2 ms a cycle on the loaded machine.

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
       DRAM-only SYN-only way; SLVERR injected on a bucket read, a record
       read and a write-back, with the table-full outcome until a table
       clear; a miss merged from the write-back buffer while its write is
       pending, with a miss of the same bucket waiting for it; the aging
       sweep retiring SYN-only, established and closed ways by their
       timeouts, a cached way, skipping a pinned way, and meeting misses of
       the bucket it visits, and at timeouts of 16'hFFFF retiring a way in
       DRAM and idle cached ways by their age marks while a way with a hit
       every 4,096 ticks stays; the age mark's review rows as directed
       tests: a marked flow refilled from DRAM keeps its flow after a
       marking visit (D49), a flow refilled by a segment that changes no
       state keeps it after eviction (D50, a known failure), a hit between
       an idle verdict and its retire keeps the flow (D48) and a table clear
       issued with a marking visit open leaves every tag free (D51); a walk
       of the overflow list that parks a SYN again while an MSHR frees keeps
       the later packets of its flow behind it, and a new miss waits on the
       overflow list behind older misses when its bucket has no MSHR and
       joins its bucket's MSHR when it has one;
       an idle way pinned by a held segment gives one hold-free request
       naming its entry and is retired once the segment has left, while a
       marking visit marks a pinned way that is not idle; hits looked up
       among one-cell TCP writes return a count of applied writes that
       names exactly the adds in their cell count (D78); the later packets
       of a flow whose MSHR is open when the overflow list fills join that
       MSHR and are classed in order (``test_overflow_hit_order``); the
       segment ends
       of victims, with ndp_act's side in the testbench: codes 0, 1 and 2
       written with the record, the end table beat and its strobes, a refill
       that reads it and loads the ends, a merge that takes them from the
       write-back buffer, a clean victim written back only when its ends
       changed, an error on the end table read as a table error, and a fill
       notice never ahead of the answer for its victim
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
   * - ``dv/unit/scan`` (``test_scan_classes``)
     - the first byte of each class-map word (0x00, 0x40, 0x80 and 0xC0)
       keeps its own class, so only the NUL completes rule 5 (written for
       M28, which it does not kill)
   * - ``dv/unit/layout``
     - the bucket tag and flow record packed and unpacked at every field's
       limits (B3)
   * - ``dv/unit/ooo`` (``test_ooo_table``)
     - ndp_disp_ooo alone, with the packet table, re-entry and command
       channel as testbench models: ``hold_in_release_cycle``,
       ``hold_in_drain_cycle`` and ``hold_behind_covered_heads`` (a segment
       of a direction whose last segment is released or drained in its
       look-up cycle, or drained while it waits, is held and later
       released); ``release_then_copy_at_n`` and ``cover_marked_head``
       (D37); ``timeout_against_append`` (D39, the append swept across the
       expiry); ``last_free_direction``, ``last_way_of_set``,
       ``last_cells_of_pool`` and ``entry_cap_both_directions`` (D40, two
       jobs back to back); ``expiry_around_reopen`` (D41);
       ``reset_command_behind_hold`` and ``close_behind_hold`` (D42);
       ``timeout_frees_own_direction``, ``timeout_frees_pinned_way`` and
       ``close_frees_own_direction`` (D43, a timeout or close frees a last
       segment in the look-up cycle of a hold, swept across the cycle);
       ``rst_behind_first_hold`` and ``filler_behind_first_hold`` (D44);
       ``timeout_under_gap_filler`` (D45, fillers ending inside and at the
       end of the first of two segments being freed);
       ``release_chain_timing`` (D46 and D47, eight chained releases, cycles
       per release logged, no bound checked);
       ``segment_count_and_overlap``; ``freed_frame_fields`` (a covered
       segment, a covered RST of 60 bytes, a segment freed by a close and a
       9,000-byte segment freed by the hold timeout leave with the frame
       length, ingress port, cells and entry they were received with, like a
       segment refused at its hold); ``free_request_both_directions``,
       ``free_request_nothing_held`` and ``free_request_meets_decision``
       (a hold-free request frees both directions of its entry one a cycle
       with ``OOO_TABLE`` and nothing else, a request for an entry holding
       nothing frees nothing, and a request waits while a job of its entry
       is decided and is cancelled by it, swept across the look-up of a
       gap filler); ``random_traffic`` on two seeds (six flows on two sets,
       back-pressure, closes and a hold timeout of 300 ticks); and
       ``random_traffic_free_requests``, the same traffic with hold-free
       requests for its entries (without the wait for a marked head it
       fails ``a_release_at_mark``). D38 is the first three tests with those
       of D43. The checker's ``a_lookup_current`` holds the look-up
       registers to the table of the decision cycle, ``a_update_alone``
       keeps releases, drains and timeouts off the directions of a pending
       update, ``a_update_not_freeing`` keeps the update off a direction
       being freed, ``a_update_between`` keeps the update out of a decision
       cycle and ``a_alloc_stamped`` checks the stamp of an allocated
       direction.
       ``a_request_frees`` bounds the wait of a requested free and
       ``a_free_stops`` lets a free end early only where a job of the entry
       cancels a request
   * - ``dv/unit/segend`` (``test_segend``)
     - the segment-end store of ndp_act against a model of Reset state of a
       flow: ``query_behind_updates`` (queries of five entries under updates,
       reset reads and fills), ``query_one_entry`` (every update and query on
       one entry, so each answer needs the update queued just before it) and
       ``query_under_fills`` (fills of other entries in most cycles hold the
       updates back but never a query), and ``query_of_open_entry`` (half of
       the queries are taken with the open mark set and must be answered
       with both ends cleared and the changed bit set when either end was
       valid). A victim is filled only after a query taken behind its last
       update has been answered, as ndp_flow does

Coverage
--------

``make test`` builds every model with the simulator's line and cover-point
counters, and each test writes its counts to
``build/coverage/MODEL-BUILD/TEST.dat``. ``make coverage`` then merges the
files of both builds and the unit testbenches with ``verilator_coverage`` and
prints the line and branch figures of each unit and of the whole design,
followed by the hit count of every cover property in the bound checkers.
One run of the suite serves both targets. The counters slowed four
small-build tests by 14% to 55% (18% when the two models ran side by side),
which costs less than a second run of the suite.

We count the design RTL only: ``rtl/`` without the checkers in ``rtl/chk``,
and none of the testbench wrappers in ``dv/``. A line is hit when a test
runs a statement block that holds it. Both arms of every ``if`` and ``?:``
are branches, and case items count as lines. A continuous assignment
without a conditional operator carries no point and is not counted. Points
are added over both builds, so logic that one build's parameters leave out
is hit by the other.

The target is 90% of the lines and 90% of the branches of each unit (parse,
pbuf, flow, tcp, disp, scan, act, regs, and common/top for the shared
blocks, interfaces and ``ndp_top``) and of the whole design. Every
exclusion stands in ``dv/coverage/exclusions.txt`` with its reason. A unit
below the target, or a cover point that no test hits, fails the target
unless ``dv/coverage/known_misses.txt`` lists it with its figure and
reason, in which case it is reported as a known miss. Sources annotated
with the count of every point are written to ``build/coverage/annotated``.

One ``.ci/run`` on 8 cores, with 336 test runs of both builds and the
unit testbenches, measured the figures below with ``make coverage``. No
exclusion was needed, every unit met the target and each of the ten cover
properties was hit. At most ten lines a file are not hit, the most in
``ndp_flow_mshr_entry.sv`` and ``ndp_tcp_rules.sv``.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - parse
     - 98.5% (597 of 606)
     - 96.2% (150 of 156)
   * - pbuf
     - 100.0% (143 of 143)
     - 100.0% (70 of 70)
   * - flow
     - 98.7% (1,242 of 1,258)
     - 98.2% (385 of 392)
   * - tcp
     - 98.1% (406 of 414)
     - 98.1% (102 of 104)
   * - disp
     - 99.5% (566 of 569)
     - 99.0% (202 of 204)
   * - scan
     - 99.3% (542 of 546)
     - 98.9% (186 of 188)
   * - act
     - 98.7% (595 of 603)
     - 97.1% (202 of 208)
   * - regs
     - 99.7% (379 of 380)
     - 97.9% (94 of 96)
   * - common/top
     - 97.5% (117 of 120)
     - 92.0% (46 of 50)
   * - all
     - 98.9% (4,587 of 4,639)
     - 97.9% (1,437 of 1,468)

Each cover property of the bound checkers, with the tests that hit it most
in the last full run (per-test point files of ``make test``):

.. list-table::
   :header-rows: 1

   * - cover property
     - event
     - tests that hit it
   * - ``c_frame_cut`` (ndp_parse)
     - a frame cut at its end (over 9,216 bytes)
     - ``test_flow.BadFramesTest``
   * - ``c_credits_spent`` (ndp_parse)
     - every result credit in use while ingress offers a beat
     - ``test_targets.RandomSynLineRateTest``, ``ImixLineRateTest``
   * - ``c_two_results`` (ndp_parse)
     - a descriptor and a command taken in one cycle
     - ``test_traffic.RandomMixedTest``, ``RandomV6Test``
   * - ``c_swap`` (ndp_scan)
     - a table swap
     - ``test_scan_swap`` (unit) and ``test_swap``
   * - ``c_period`` (ndp_scan engines)
     - a service period of one command
     - ``test_targets.ImixLineRateTest`` and most top-level tests
   * - ``c_load`` (ndp_scan engines)
     - a scan step that loads a new job's state
     - ``test_targets.ImixLineRateTest``, ``test_traffic.MinSizeLineRateTest``
   * - ``c_abandon`` (ndp_scan engines)
     - a packet abandoned at a swap pause
     - ``test_scan_swap.pause_length`` (unit), ``test_swap``
   * - ``c_retrans_pass`` (ndp_scan engines)
     - a retransmission whose compares all pass
     - ``test_races.HeldTimeoutReleaseTest``, ``test_retrans.RandomRetransTest``
   * - ``c_no_image`` (ndp_scan engines)
     - a verdict decided while scanning is halted
     - ``test_halt`` and ``test_scan_rules.scan_halted`` (unit)
   * - ``c_retrans`` (ndp_tcp)
     - a verifiable retransmission classed
     - ``test_retrans.RandomRetransTest``, ``CoalescedRetransTest``

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*.sby`` at once under the make
jobserver, each under a wall-time limit of 600 s, and passes only when every
proof ends with PASS. A failed, undecided or timed-out proof fails the
target. It prints one line a proof with its result, its kind and depth, and
its wall time. The proofs of the table below run on the reduced parameters
listed in the specification (Builds, Parameters of the formal proofs). Each
of their properties is also written as concurrent SVA in the unit's bound
checker, which every top-level test runs. ``formal_act_pick.sby`` is the
equivalence proof of mutant M37 and is described under Mutants.

.. list-table::
   :header-rows: 1

   * - property
     - proof
     - kind and depth
     - SVA checker
     - test that runs it
   * - packet-buffer cells are never lost or duplicated: every cell is in
       exactly one of the free list, the prefetch queue, the frame being
       written and the frames handed out, the free count is the list plus
       the queue, and a returned frame brings back exactly its own cells
     - ``formal_pbuf_cells.sby``
     - unbounded, k-induction at depth 1
     - ``ndp_pbuf_chk`` (``a_pop_listed``, ``a_take_queued``,
       ``a_take_free``, ``a_splice_live_chain``, ``a_done_cells``,
       ``a_list_count``, ``a_free_conserved``)
     - every top-level test, ``test_flow``, ``test_traffic`` and
       ``test_load`` among them
   * - one engine at most holds a flow direction, from the command that
       starts its service period to its release
     - ``formal_disp_owner.sby``
     - bounded, depth 39 (second service period of a direction)
     - ``ndp_disp_chk`` (``a_start_owner``, ``a_period_owner``,
       ``a_one_holder``)
     - ``test_load.LoadSpreadTest`` and every top-level test
   * - the jobs of one flow direction reach the engines in the order the
       dispatcher took them
     - ``formal_disp_order.sby``
     - bounded, depth 23 (first service period only)
     - ``ndp_disp_chk`` (``a_arrival_order``)
     - ``test_load.LoadSpreadTest`` and every top-level test
   * - a released held segment starts at its direction's N and before every
       other segment held for it, releases go one at a time, each after the
       previous one re-entered, and a released segment leaves the table in
       its release cycle (review row D8)
     - ``formal_disp_ooo_order.sby``
     - bounded, depth 7
     - ``ndp_disp_ooo_chk`` (``a_release_at_mark``, ``a_release_first``,
       ``a_release_one``, ``a_release_leaves``)
     - ``test_ooo``, ``test_hold`` and every top-level test
   * - a pin is never released below zero, the on-chip pin count equals
       the pins held, and a pinned entry is never filled, retired by the
       aging sweep or retagged
     - ``formal_flow_pins.sby``
     - bounded, depth 7
     - ``ndp_flow_chk`` (``a_pin_release_taken``, ``a_pin_count_kept``,
       ``a_pin_not_filled``, ``a_pin_not_retired``, ``a_pin_tag_kept``)
     - ``test_flow_table``, ``dv/unit/flow`` and every top-level test
   * - a filled miss asks for its install three cycles after the last beat
       of its record read, replays its parked packets one a cycle from the
       sixth and is free after 8 + *N* cycles
     - ``formal_flow_miss_bound.sby``
     - unbounded, k-induction at depth 1
     - ``ndp_flow_chk`` (``a_miss_install``, ``a_miss_walk``,
       ``a_miss_done``)
     - ``test_flow_table``, ``dv/unit/flow`` and every top-level test

Each proof drives the unit from a harness beside its ``.sby`` file. Free
inputs stand for the neighbours, with these assumptions:

* Packet buffer: any beats and frame ends on the write port, and only the
  handle of a frame handed out and not yet returned on the free port, once.
  The beat reads and the packet table are left idle, because they do not
  touch the free list or the links. The cell links, the prefetch queue and
  the frame metadata are read from the design's own arrays, so the
  induction holds for every content of them.
* Dispatcher: a job's handle is not in use by another job until an engine
  takes its command, the packet table answers two cycles after a read as
  the packet buffer does, scan-part loads are answered in order, and each
  engine takes commands up to the last of a period, offers its scan part
  until it is taken, then releases the direction once. Held segments are
  not offered, because the out-of-order table has proofs of its own. The
  order proof watches one direction, any one, fixed after reset. Of a flow
  id only the bits that pick the bucket's pseudo-direction are free,
  because the dispatcher reads no other. Payload lengths are kept below 8
  bytes and the quantum below 16, so a period can still be cut by the
  quantum after one job or several, or end with an empty queue. The owner
  proof narrows this further to reach its depth: jobs and fills name only
  cache entries 0 and 1, and payload lengths and the quantum stay below 4.
  It also replaces the out-of-order table by ``ndp_disp_ooo_idle.sv``,
  which takes every job and never holds, reads, writes or releases. That is
  what the table does when no held segment is offered, and it keeps the
  proof independent of the table's internals. The stand-in repeats the
  table's ports, so a change of them must be made in it as well.
* Out-of-order table: any job stream, with one watched slot, any one,
  whose direction follows a next expected sequence N. A held segment of it
  starts after N and ends within 2^30 of it, an in-order job starts at N,
  any other job that moves N ends at or below it, and a slot opened by a
  held segment starts from any N below that segment. The packet table
  answers a read only after its grant.
* Context cache pins: one watched entry, any one, and operations on its set
  and one other set only. The MSHR file and the write-back buffer are free.
  A pin release, a TCP write, a reset command and a re-entry name the entry
  only while a packet holds one of its pins, and no table clear is issued.
* Miss bound: one watched MSHR. From the decoded last beat of its matching
  record read until it is free, the set pipeline grants every install and
  replay it asks for and completes each two cycles later with a victim
  found, no other MSHR or the overflow list asks, nothing more parks on it
  and the table has no error. Before that the set pipeline's outcomes are
  free, except that a grant answers a request, a new MSHR is the free one, a
  list never outgrows the parked descriptor store and no replayed packet
  parks again. A cover run from reset reached the end of the window with
  two packets parked in cycle 17, so the assumptions leave the window
  reachable.

The order proof is bounded at depth 23, which covers the first service
period of engine 0 up to its release and the start of engine 1's, but never
a second period. The cover run ``formal_disp_reach.sby`` uses the same
harness and parameters and fails unless each of its covers is reached
within depth 23. It shows that the bound reaches these points (cycles after
reset):

* the first command of engine 0 in cycle 19 and of engine 1 in cycle 20,
  each also as a period of one command (start and last together),
* both engines starting a period in the same cycle (cycle 20),
* a command of the watched direction while another of its jobs waits
  behind it (cycle 19),
* a scan part taken back from an engine (cycle 21) and a direction
  released by an engine (cycle 22).

Within that bound no engine gets a second command of a period and no
direction starts a second service period. On 4 cells each further step
roughly doubles the time: the owner proof took 2.5 minutes to depth 24 and
5 minutes to depth 25 there.

The owner proof is therefore run on 2 cells and the narrowed jobs described
above, bounded at depth 39. The cover run ``formal_disp_owner_reach.sby``
uses its harness and parameters and fails unless each of its covers is
reached within depth 39. It shows that the bound reaches:

* a release by engine 0 in cycle 22 and by engine 1 in cycle 23,
* a second command within a service period (cycle 30),
* a second service period of a direction, started after the engine that
  held it released it (cycle 38).

To keep the search short, that cover run also holds the engines and the
scan-part port always ready and offers jobs of entry 0 only, with no fills.
This only narrows the environment, so every trace it finds is a trace of
the proof's environment too. Without the narrowed entries, lengths and
quantum, the 2-cell owner proof had used 181 s of CPU by step 34 and grew
by 20 to 30 s a step.

With Bitwuzla, ``make formal`` spends about 220 s of CPU on the owner proof
(the last two steps take 40% of it), 56 s on its cover run and 85 s on the
order proof, one core each. Boolector was slower than Bitwuzla on
the 2-cell owner proof, and Yices took five times as long as Bitwuzla on
the order proof at depth 21. ABC's PDR ran for eight
minutes on the owner proof with 4 cells, and for two minutes of CPU with 2
cells and the narrowed jobs, without converging. An unbounded proof needs
induction invariants for the queue pipeline and its bypasses, the
packet-table links behind the write FIFO and the wait FIFOs, which are not
written yet. Until then the SVA of the same properties in the top-level
tests carries them further.

We ran two faults on copies of the queue against the bounded proofs. A copy
that writes the head on every enqueue fails the order proof in cycle 19. A
copy that never sets the in-service flag on the first dequeue of a period
fails the owner proof in cycle 25. In its traces a second job of a
direction arrives after engine 0 has started that direction and queues it
again, so engine 1 is sent a start of the same direction in cycle 25 while
engine 0 holds it or is still offered its own start. The copy passed the
earlier bound of depth 23 on 4 cells, which ended before that second start.

The out-of-order proof and the pin proof are both bounded at depth 7.
For the out-of-order table we wrote induction invariants (counts within the
lists, one slot a direction, the apply stage consistent with the table, the
watched list sorted above N with a marked head at N), but k-induction over
them did not finish within ten minutes with Yices or Bitwuzla. The bound
takes one hold, the job that fills its gap, the release and the cycle after
it, so a second release of the same direction is left to the SVA in the
top-level tests. The pin proof checks an install followed back to back by
three operations on its set, which puts every operation within the set
pipeline's two-write forwarding window of another.

Mutants M31 and M23 (``dv/mutants/table.csv``) are proved equivalent with
eqy, which ``make mutants`` runs on a copy of ``rtl/`` holding the fault. A
row passes only when eqy passes. For M31, ``dv/formal/eqy_pbuf_wr.eqy``
compares the frame writer through a harness that passes the fields of the
frame report and of the metadata write only in a cycle with their strobe,
because ndp_parse and the metadata RAM read them only then.

M23 runs the adder loop of ndp_parse_sum once too often, and the extra turn
writes ``sum[OUTS]``, past the end of the array. The language drops such a
write. Verilator lint (SELRANGE and MULTIDRIVEN) and slang at its default
strictness reject the mutated file, so the earlier waiver, which said that
simulation and synthesis both discard the write, was not accurate. With the
diagnostic lowered to a warning, read_slang put the write onto element 0 and
eqy failed on every tree. ``dv/formal/eqy_parse_sum.eqy`` therefore reads
the design with read_slang at its default strictness and the mutated copy
with yosys's own Verilog frontend, which drops the write. The test models
build with Verilator's warnings not fatal, so a copy holding M23 does build
there. A side-by-side run of the five original and mutated trees in
Verilator, with the models' options, gave equal outputs in every one of
20,000 cycles of random words from zeroed registers; this is a simulation,
not a proof, and the row's status rests on the eqy check under the
language's rule.

The wrapper ``dv/formal/ndp_parse_sum_eqy.sv`` holds one tree for each
parameter set the design builds, all with two adder levels a stage:

======  ====  ======================================
N       W     instances
======  ====  ======================================
15      24    u_ip_hdr_sum
8       24    u_addr_sum
61      24    u_region_sum
16      24    u_fix_sum, u_home_sum
32      29    u_tail_sum
======  ====  ======================================

Each tree is compared at its output, with its registers inside the
partition, by k-induction of depth 4, and the check takes about 7 s. It
failed on copies where an adder adds its first operand twice or subtracts,
at a registered and at a combinational level, and on two such copies that
also hold M23.

``make sim-check`` runs ``test_flow.HandshakeAlertCloseTest`` of the small
build on the simulator named in ``tools/README.rst`` with every bound
checker, and reads the results file, since a failed test does not change
that simulator's exit status. ``make formal`` runs it as one more line
beside the proofs (about 50 s), so the SVA of every proof runs there as well
as in Verilator, and also runs every ``test_reset.ResetOneCycle*`` test in
both builds, one line each. A run whose test passes and whose only failed
assertions are listed in ``dv/tests/known_sva_failures.txt`` ends as a known
failure, which does not fail the target.

On that simulator the testbench's release of ``rst_n`` right after the one
edge of a one-edge reset lands before the assertions of that edge are
evaluated, so the ``disable iff`` of a checker does not cover an attempt
that starts at the reset edge, while Verilator's does. The checkers
therefore gate every property that could judge a reset edge's sample
against one taken after the reset on a sampled ``rst_n``: ``rst_n`` in the
antecedent of a ``|=>``, and ``$past(rst_n)`` before a ``$past``,
``$changed``, ``$stable``, ``$rose`` or ``$fell``.

Mutants
-------

``dv/mutants/table.csv`` holds one-line faults drawn with shuf by
``dv/mutants/draw.py``. They are deliberate test bugs: the runner
(``make mutants``) applies each to a copy of the RTL and runs the row's
catching test on the small build, so the design itself never carries them.
``make ci`` runs every row of the table.

How the table came to be:

* Draws. The first draw took 30 lines across the units (M00 to M29), half in
  control logic. Seven of its fifteen control rows invert a reset condition,
  which every test kills, so a second draw added seven control rows (M30 to
  M36) from a pool without reset conditions. A third draw took M37 to M39,
  each in the unit and kind of one of the three rows below that had left
  the table. The draws are listed in ``draw.py``.
* Chosen rows. M40 was chosen for the dispatcher's ownership proof, M41 and
  M42 for the open marks of ndp_act (an open notice that leaves the mark
  clear, an ends query of a marked entry answered as stored).
* Rows that left and came back. M20 and M34 left when the merge of the units
  rewrote their lines, with no result (their old text was gone). M14 left
  when the segment-end update was rewritten to load the end from N; it had
  been killed by ``test_rst.ResetAfterRetransAndRefillTest``. The logic of
  all three is still in the design, so each is back under its own id with
  its own fault on the line that now does the job, and M37 to M39 stay
  beside them. M14 turned the first ``||`` of "the entry is fresh or the end
  not valid" into ``&&``; that condition is now the complement of
  ``own_valid`` in ndp_act_segend, and the row turns its ``&&`` into ``||``.
  M20 turned the ``&&`` before the engines' idle term of the pause
  acknowledge into ``||``; the engines now halt at a byte boundary behind a
  registered pause, and the row makes the same swap before their halted
  term. M34 inverted the grant bit in the loop that turned the one-hot
  grant into a slot index; the index now comes from ``onehot_index``, and
  the row inverts its argument. Each is killed by its row's test: M14 by
  the scoreboard (the RST to the receiver never leaves), M20 by the scan
  checker's ``a_paused_req`` and M34 by the dispatcher checker's
  ``a_rd_pick_slot``.
* Rows whose text was rewritten to follow a moved line, with the same
  fault: M07 (the spacing of the realigned reset block of the loader), M14
  before it left (its text grew to the whole condition when the line did),
  and M18 (the peer's N select moved from an S2 assignment into the S1
  register of ndp_tcp). M12 and M32 followed their lines into other files
  (ndp_disp_pick and ndp_flow_park), and M28 its loop into the write of the
  staged class map. No other row's text was changed.
* Catching tests that changed. M25 once drifted onto an identical line of
  the aging sweep and survived there as a listed survivor; it is back on
  the allocation of a new miss and killed. M28 was waived as equivalent,
  the waiver was withdrawn when its extra loop turn was seen to write X
  bits, and it is now killed on the four-state simulator (below). M31 and
  M23 are proved equivalent by eqy (above), and M37 by a proof of its own
  (below); M23 and M37 had been waived on arguments, and M23's argument
  was not accurate. M40 is killed by the owner proof at its present depth.

The runner finds each row's line by its old text. It uses the row's line
when the text stands there, follows the text when it stands on one other
line, and fails the row as ``LINE AMBIGUOUS`` when it stands on several other
lines, where the nearest may do another job (as it did for M25), and as
``LINE GONE`` when it is nowhere in the file. ``run_mutants.py --check``
fails when any row's old text is not at its line and names the line where
the text now stands, so the table can be brought up to date after an RTL
change and before a run.

A row is killed only when its test fails, which includes the testbench's
cycle watchdog. A row whose test column is ``formal:PROOF`` runs
``dv/formal/PROOF.sby`` on the mutated copy under ``FORMAL_LIMIT`` and is
killed only when the proof ends with FAIL. A row whose test column is
``eqy:SCRIPT`` passes only when eqy proves the copy equal to the design. A
row whose test column is ``prove:PROOF`` runs ``dv/formal/PROOF.sby`` on the
mutated copy and on an unmutated copy, and passes only when both runs end
with PASS and both write the same model netlist (``model.il`` in the sby
source folder). Such a proof compares its copy with a model built from that
copy with the faulted logic cut out, so the same model shows that the fault
cannot reach it, and both copies equal it. A
row whose test column is ``sim-check:MODULE.TEST`` runs that top-level test
of the small build with every bound checker on the four-state simulator of
``tools/``, through the script of ``make sim-check``. The test must first
pass on an unmutated copy, and the row is killed when the test or an
assertion then fails on the mutated copy. A build error, a wall-clock
time-out, a proof error or an undecided proof, or a run with no result is
reported as such and fails the target.

Each catching test of a ``unit:`` or ``top:`` row first runs on the
unmutated copy in a lane, and a row counts a kill only where its test passes
there; the rows of a test that fails there end with no result. The outcome
of a run is read from the runner's counts of passed and failed tests, not
from its exit status, which a listed known failure leaves at zero. Every run
ends with a line that counts the table's rows, those run or waived, and each
outcome.

At most two rows may be waived, each with its reason in the test column. A
row that survives every test tried may instead be listed with its reason in
``dv/mutants/known_survivors.txt`` and in the known issues, and it then
takes one of the same two waivers. The target fails before any run when the
waived and listed rows together are more than two, and every run ends with
the waivers taken. Today no row is waived and no row is listed.

M28 turns the loop that stages the class map once too often, and the extra
turn writes lane 0 of the addressed word from bits past the end of the
write data. The language reads those bits as X, but the two-state models
keep the lane's class, so no Verilator test kills the row
(``test_scan_classes.class_map_first_lanes`` passes on the copy). Its row
runs ``test_flow.HandshakeAlertCloseTest`` on the four-state simulator, where
``a_cmap_known`` of the scan checker fails for each of the four class-map
words at the image load, while the test itself passes. The assertion
requires every lane of a written class-map word to hold a known class. The
same run on copies holding M23 and M37 passed, as their proofs of
equivalence predict.

M37 makes the pick stage of ndp_act set ``pick_hdr_sent`` whenever the pick
holds a frame, and also when ``pick_hdr`` and ``hdr_job_ready`` are both
high, instead of only when the header job is taken. It is proved equivalent
by ``dv/formal/formal_act_pick.sby`` (unbounded, k-induction at depth 6),
which ``make formal`` runs on the design and the row runs on the copy. The
proof uses the small build's own parameters. The script flattens ndp_act
with its harness ``ndp_act_pick_formal.sv`` and copies the netlist into a
model, in which the logic of ``pick_hdr_sent`` is removed and the flag is
driven by a harness register. That register is set when ndp_act_hdr takes
the pick's header job and cleared when a new frame is picked. Every signal
with one name in both copies is compared, more than 46,000 bits, and the
model's logic reads the design's value at each compared point.
``equiv_assert.py`` folds the comparisons into one assertion. Two harness
assertions carry the induction:

* the outstanding count of ndp_act_hdr equals the frames that hold header
  jobs (a picked frame whose job was taken, and a look or commit frame
  that needs a header), and
* ``hdr_job_ready`` is high whenever the picked frame needs a header and
  its job is not yet taken.

Reset is asserted in the first cycle and free after it. Both copies power
up with the same contents, taken as zero. The segment end RAM is cut, so
both copies read one free word, and its inputs stay among the compared
points. The proof takes about 17 s on one core, and the row, which runs it
twice, about 40 s.

A cover run from reset reached three outstanding header jobs in cycle 5 and
a picked frame waiting for its job with two outstanding in cycle 4, so the
pipeline does reach one job short of the four that ndp_act_hdr takes. We
ran the proof on copies with these faults:

.. list-table::
   :header-rows: 1

   * - copy
     - result
   * - ``HDR_DEPTH`` of 2, with or without M37
     - fails in cycle 4, ``hdr_job_ready`` low for a frame that needs its
       job
   * - M37 and ``HDR_DEPTH`` of 2, harness assertions removed
     - fails in cycle 5 on the compared points: the third frame sets its
       sent flag although ndp_act_hdr did not take its job, and moves on
       without a header read
   * - sent flag never set, with and without the harness assertions
     - fails in cycle 5 (the outstanding count, and the compared points)
   * - every commit takes a header record, not only commits that need one
     - fails in cycle 5 on the outstanding count
   * - hold check removed from ``pick_go``, with or without M37
     - passes, because ``hdr_job_ready`` is never low and the check never
       holds a frame

The mutants run in lanes, one for each worker (two cores). A lane holds one
copy of the sources and, for each model, a build folder and a saved copy of
its unmutated build. Every row of the lane builds at the same path and
starts from the saved unmutated build, so it recompiles only the generated
code that its own fault changed. The generated code holds source paths, so
a copy at a new path recompiles about twice as much. The unmutated models
are built in each lane and kept for the next run, which then rebuilds only
what the RTL changed. Each row prints the user and system time of its build
and test, and the run prints the total.

The last run of the whole table by ``make mutants`` with two jobs took 36.6
CPU minutes (user and system time) and 36.6 minutes of wall time, on a
machine shared with other jobs (load average 11 on 8 cores). Of these, 6.6
went to the unmutated models (the top level and ndp_flow built afresh), 2.0
to the eqy and formal rows and 0.3 to M28 with the unmutated run of its
test. An earlier run with two jobs took 18.6 CPU minutes. Before the lanes,
with a fresh copy for each row and whole test modules for the new rows, it
took 28.1.
M16 and M24 change the structure of ndp_pbuf and rebuild most of the model
(about two minutes each).
