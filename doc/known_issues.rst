Known issues
============

Each line gives an open item and its reason. Every feature of the
requirements is built. What remains are ordering costs found by review, gaps
in verification, timing and layout, CI time and the limits of the
specification.

Open faults and ordering costs
------------------------------

* While untracked jobs are queued on a pseudo-direction, every flow
  installed into a cache set of that pseudo-direction has its first job wait
  behind them and pins its entry meanwhile, because all buckets of a cache
  set share bits [2:0] and so one pseudo-direction. The set can fill with
  pinned ways, and a miss to it then waits until the untracked backlog is
  decided (seen while building ``test_fresh_order.MergeOrderTest``).
* An entry installed without a job (a dropped pickup) keeps its fresh bit
  until its flow's next job, which then waits once behind the untracked jobs
  queued before it.
* Once every MSHR is taken, misses go to the overflow list, and each walk
  of the list replays all of it while installs wait, so the block falls
  further behind while misses keep coming. Before new lookups had their turn
  in the set pipeline, ``test_misses.EveryPacketMissesTest`` reached this
  state in the large build and stalled ingress for 32,505 cycles. With the
  turn it peaks at 20 MSHRs and never reaches the list, but a longer DRAM
  read latency than its 40 cycles was not run.
* New lookups are retried during a walk of the overflow list, hits
  included, and a new lookup that has waited three cycles does not go ahead
  of the walk. With a long list and MSHRs freeing during a walk, walks can
  follow one another, so a hit can wait past the 96-cycle latency target.
  Nothing bounds the list but the parked descriptor store, and a full store
  stalls every lookup (review row D88).

* A SYN with RST and without ACK on a closed flow is dropped as
  ``RST_INEXACT`` and the flow stays closed, where TCP classes says that
  rule 1 takes it as a new connection and rule 3 then applies. Its open
  notice is still raised. The mark it leaves is harmless, because a closed
  flow has no verdicts until a later SYN reopens it again, but an ends query
  before then answers no ends, so a record written back then carries end
  codes that do not match its closed TCP part.

* The two RSTs of a reset verdict on a Mobile IPv6 flow carry the home
  address and the correspondent's address with no extension header. The
  RST to the mobile node reaches it only through its home agent, and the
  RST from it, sent with the home address as source, can be filtered at the
  visited site. Mirroring the type 2 Routing header and the Home Address
  option in the RSTs is not built (review row D93).
* A flow refilled by a segment that changes no state (a verifiable
  retransmission, say) and then evicted is evicted clean, so DRAM keeps its
  old age mark and the next marking visit retires the live flow
  (``test_flow_unit.test_mark_quiet_refill_evict`` fails, review row D50).
  A mark set on chip on a clean entry is lost at eviction in the same way.
* A table clear no longer lands under a sweep tag write, but no ``STATUS``
  bit shows that the sweep is idle, and a ``BUCKET_BASE`` change with a
  visit open is not guarded (review row D51).
* Only a reset returns the sweep to bucket 0, so after ``BUCKET_LOG2`` is
  lowered and the table cleared its next visits can fall past the last
  bucket (review row D52). No test runs it.
* A SYN takes over the oldest SYN-only way by modulo age alone, so a live
  half-open flow can go before a marked dead one (D54). The access budget
  does not count the sweep's reads, tag writes and set-pipeline operations
  and gives no lowest ``SWEEP_INTERVAL`` for the line-rate targets (D55).
  Rows D48 and D49 hold in the RTL (their tests pass). Row D56 names gaps
  of the text, which were not checked against the RTL.
* A segment that closes its flow (an honoured RST, or the ACK of the
  second FIN) while the sweep's hold-free request is freeing its held
  segments leaves those not yet freed with ``OOO_TABLE``, not ``CLOSED``, as
  a closing segment during a hold timeout does.
* After a reset match in an RST's data, the verdict releases its pin before
  the reset-flow command takes its own, and the flow has been closed since
  the RST was classed, so a SYN classed between the two starts a new
  connection that the command then closes (review row D61).
* The text does not say that an honoured RST with data covers and marks no
  held segment (D62), gives ``RESET_FLOW`` where later segments take
  ``CLOSED`` (D63), lets an entry pass the per-flow cap by the RST's cells
  without stating it (D64), and gives two outcomes for an RST with FIN and
  no data on a blocked direction (D66). No test covers these rows.

Verification gaps
-----------------

* On the four-state simulator the flow checker's ``a_tags_fresh`` (stage 2
  sees the tag word written in the cycle before) fails in busy traffic on
  crowded cache sets, also before the first reset after power-up and in
  ``test_reset.ResetBusyPortsTest``, and so in nine of the one-edge reset
  tests that ``make formal`` runs there. Verilator passes the same tests.
  In some failures the two words differ only in ways never written, whose
  bits are unknown there, and in others known ways differ. The cause is not
  found, so ``dv/tests/known_sva_failures.txt`` lists the assertion and
  those runs end as known failures when it is their only failure.
* The gated hold rules of the scan read port (``a_req_hold``,
  ``a_req_stable`` of ndp_scan_chk), the flow table's free port
  (``a_free_port``) and the packet buffer's free port are not reached by a
  one-edge reset in any test, so no run shows them failing before their
  gate.
* The checkers' rule for the valids that ndp_parse sends to other units and
  for the readies of ndp_pbuf now holds from the second clock edge of reset,
  as the block-level rule does for the block's ports. It held from the first
  edge while these outputs had a combinational ``rst_n`` term, which the
  layout of each unit alone could not time. A take in the first cycle of
  reset is dropped by both sides, which reset at the same edge; what such a
  take leaves in the packet table or link RAMs was not checked. The same
  holds for an engine's command ready of ndp_scan.
* ndp_act now takes one item every other cycle and ndp_tcp one lookup every
  other cycle behind a full S2 and S3, to keep their readies off paths from
  port to port. ``test_targets.ImixLineRateTest`` still forwards every frame
  at 50 Gb/s and 10 Gb/s with no ingress stall (``make regress`` on
  e856d25). Loads beyond the tests' were not measured.
* CI runs every test at the runner's seed 1 only. The runner's seed sets
  the simulator's random initial state, while the flows and timing of
  ``test_traffic.RandomMixedTest`` come from the test's own seed. The
  simulator can count a rising clock edge before the testbench drives the
  clock and ``rst_n``, so every bound checker ignores the edges before the
  first one that sees ``rst_n`` low (``ndp_chk_start``). With this guard
  seeds 1 to 16 of ``test_traffic.RandomMixedTest`` (small build) all pass.
  Without it seeds 11, 12 and 16 stopped at time 0 on ``a_read_live`` of the
  packet-buffer checker.
* The reopen tests check the ordering rules of the open notice (the mark set
  before the first verdict, no verdict of the old connection after it)
  through their outcomes and the checker's assertions of one-cycle
  collisions. No test drives a verdict within two cycles of its notice,
  which the shortest path of 24 cycles does not allow.
* The reset tests of ``test_reset`` hold the alert stream once an alert
  is half taken and give the DRAM write channel 15% ready, so that every
  port has a burst open at one edge. Any other mix of open bursts at reset
  is left to ``test_startup.ResetOpenBurstsTest`` and
  ``test_traffic.ResetMidTrafficTest``, which do not check the outputs in
  reset at the ports. No test offers a register read and a write together in
  the first cycle after reset.
* No test raises a table error while packets wait on the overflow list
  (review row D84).
* The miss monitor of ``test_misses`` counts an end table read as a record
  read, so a miss that reads the end table is timed to its record read,
  while the specification counts its miss bound from the end table beat. No
  test of that module reads the end table. In ``test_flow_table`` the
  address range armed for record read errors also covers the end table.
* The assertions of ndp_act's ends query (its answer behind every earlier
  end update, no fill of an entry with a query open) run only at the top
  level and in the segment-end testbench, which was written after the RTL.
  No planted fault was shown to fire them.
* The sweep's hold-free request is shown by ``test_aging.IdleHeldRetireTest``
  with the modulo rule only. No test lets the age mark alone (timeouts at
  16'hFFFF) free held segments and retire their way, which takes three
  marking passes.
* The dispatcher's one-engine-a-direction proof is bounded at depth 39 on
  2 cells, with jobs and fills on cache entries 0 and 1 only, payload
  lengths and the quantum below 4, and an idle stand-in for the
  out-of-order table. Its cover run reaches a second command within a
  period (cycle 30), engine 1's release (cycle 23) and a second service
  period of a direction (cycle 38), and a copy of the queue that never sets
  the in-service flag fails it in cycle 25. Nothing past the second
  service period of a direction is checked. With all eight entries, lengths
  below 8 and a quantum below 16, the 2-cell proof had used 181 s of CPU by
  step 34 and grew by 20 to 30 s a step, so the narrower jobs were kept.
* The arrival-order proof is bounded at depth 23 on 4 cells, with
  payload lengths under 8 bytes and a quantum under 16. That bound reaches
  each engine's first command, both engines starting together and engine
  0's release, but never a second command within a period or a second
  service period of a direction.
* No unbounded proof of either dispatcher property was found. PDR did not
  converge in eight minutes on 4 cells, nor in the two minutes of CPU it
  was given on 2 cells with the narrower jobs. K-induction needs invariants
  of the queue pipeline, the packet-table links behind the write FIFO and
  the wait FIFOs, which are not written.
* No test puts a load's error response in the very cycle in which its
  pause would rise. The register checker's rule for it was never seen to
  fire on a planted fault.
* A ``NO_IMAGE`` retransmission blocks its direction, where a reset rule
  matched in a rescan stores nothing. Both close the flow, so no later
  packet sees the difference, and no test compares the two.
* No test sends traffic across the edge at which a failing load's pause
  falls, because the model cannot tell on which side of it a job is
  decided. ``test_halt.HaltedRefusedJobsTest`` accepts ``BLOCKED``,
  ``RESET_FLOW`` or ``CLOSED`` for the packets behind a ``NO_IMAGE`` one,
  as the outcome depends on when the reset-flow command lands.
* No test loads egress with two RSTs per minimum-size frame at the line
  rate while scanning is halted, and ``test_halt.HaltAlertLostTest`` sends
  its packets to one full bucket, so they miss one at a time.
* The out-of-order release proof and the pin proof are bounded at depth 7
  (one hold, its gap filler and the release). The pin proof lets operations
  reach only the watched set and one other, with no table clear.
* The random tests of the out-of-order table's testbench check only that
  every held segment leaves once, with a reason of the table, and the bound
  checker's rules. Their outcomes are not compared with a model, so a drop
  where the specification holds a segment is found only by the directed
  tests of that testbench.
* The packet-buffer proof uses a pool of 4 cells and leaves the beat reads
  and the packet table idle. With 8 cells the induction step did not finish
  in several minutes.
* The miss bound is proved only for a window with no competing MSHR or
  overflow list, no repark, a victim found and no table error. Longer waits
  are checked by ``a_miss_done`` in simulation only. Its harness names
  private state codes and registers of ``ndp_flow_mshr_entry``, so a change
  there must be copied into it.
* ``test_misses.OverflowOrderTest`` keeps every MSHR busy in both builds,
  but its large-build run also passed on the RTL whose overflow-list walks
  reordered a flow, in every setting we tried (DRAM reads of up to 900
  cycles, eight connections a round, 64 and 128 buckets). The order through
  the overflow list is therefore shown in the small build only.
* The fresh-entry order rule of the dispatcher is checked by assertions in
  simulation only, and its 4,096-bit array and read have not been through
  synthesis.
* The dispatcher proofs let a handle be reused as soon as an engine takes
  its command, offer no held segments and model the engines.
* The equivalence of mutant M31 holds only while the frame report and the
  metadata write are read in cycles with their strobe, which ndp_parse and
  the metadata RAM do today. No mutant row is waived.
* Mutant M23 is proved equivalent on the five parameter sets of
  ndp_parse_sum that the design builds, under the language's rule that a
  write past the end of an unpacked array is dropped. Verilator lint and
  slang at its default strictness reject the mutated file, and with the
  diagnostic lowered read_slang puts the write onto element 0, so the
  mutated side is read by yosys's own Verilog frontend. The old waiver,
  which said that simulation and synthesis both discard the write, was not
  accurate. The wrapper ``dv/formal/ndp_parse_sum_eqy.sv`` writes the sizes
  out, so a change of a tree's size in the parser must be made there too.
* The equivalence of mutant M37 is proved on the small build, from reset
  with both copies powered up with zero contents, and with the segment end
  RAM cut to one free word that both copies read. It holds because at most
  three frames between the pick and the commit of ndp_act hold header jobs
  against the four that ndp_act_hdr takes. With ``HDR_DEPTH`` at 2 the
  proof fails. For the same reason the header term of ``pick_go`` is high
  whenever it is read, so a fault that drops it is equivalent too (a copy
  without it passed this proof). The harness and the script name internal
  signals of ndp_act and ndp_act_hdr, so a change of them must be copied
  into them.
* Mutant M28 is killed only on the four-state simulator, by the scan
  checker's ``a_cmap_known`` in ``test_flow.HandshakeAlertCloseTest``. Its
  extra loop turn writes lane 0 of a class-map word from bits past the end
  of the write data, where Verilator keeps the lane's own class, so no
  test on Verilator fails on the copy.
* No register shows the pin counts. ``test_traffic.IdlePinsTest`` sees them
  only through the aging sweep, which skips a pinned way, so it covers the
  cache entries of flows left in the table after traffic, not entries freed
  earlier.
* The model predicts hits and misses exactly only once a packet of the flow
  has left since its fill, in a set that has had at most four flows since
  the table clear, with the sweep off. Other lookups may count either way,
  which is most of them in random traffic.
* In random traffic almost every early reconnecting SYN meets the old pins
  (1 of 52 opened). The new-connection outcome is shown by
  ``test_races.ReconnectPinRaceTest``.
* After a reset verdict, among the dropped packets after the last packet of
  the flow that left, the single cut to ``CLOSED`` is enforced only after a
  packet that can only have been ``CLOSED``. Where several could each be
  ``CLOSED`` or their own drop, the counters accept any mix.
* Outside random traffic, the model keeps ``RULE`` for a drop-rule verdict
  decided after its flow's reset verdict, where the specification gives
  ``RESET_FLOW``. No directed test meets this case.
* The 32 backlogged flows of the IMIX target are greedy senders at the line
  rate's share, about 1.3 Gb/s each, below one engine's rate. A backlog that
  lasts is shown by ``test_load.LoadSpreadTest`` at the full ingress rate.
* The packet buffer's high-water mark in the target tests comes from reading
  ``FREE_CELLS`` every 256 cycles, so a shorter peak can be missed.
* ``test_traffic.LatencyTest`` assumes back-to-back egress beats and reads
  1,551 cycles where the port handshakes give 1,540 (af30150), which
  ``test_targets.CachedLatencyTest`` measures. The gap was 6 cycles until
  the late link of an egress read began to wait a cycle in a register.
* On two cores the test target took 2,606 s of processor time for its 503
  tests on e452a88, against 1,530 s on a2d0090, with the other cores idle
  in the later run. The checkers' start-up guard is not the cause:
  ``test_traffic.RandomMixedTest`` (small) built and ran in the same time on
  both sides of it. The cause was not traced; ``.ci/run`` still took 48
  minutes, within the 75 allowed.
* The aging sweep's MSHR allocation has no mutant row. A row whose text
  left its line is followed when the text stands on one other line, which
  may do another job after a rewrite; ``make mutants`` fails a row only when
  the text stands on several other lines or is gone. ``run_mutants.py
  --check``, which fails on any row not at its line, is not part of
  ``make mutants``.
* ``ndp_tcp_rules`` keeps a local loop that may be a one-hot-to-index copy.
* The top-level DRAM model answers writes within a few cycles. The large
  build's write-back buffer holds each of its 8 slots until the write
  response, so with a write response as slow as a read (about 40 cycles) a
  slot would last about 7 cycles an eviction, against the 5.4 that the line
  rate needs when every packet misses. No test runs slow write responses at
  the line rate.
* The specification does not say whether a partial time tick counts towards
  the 2^16 ticks between marking passes, nor whether the FIN of an RST with
  data counts in the end of its segment. Neither is tested, and
  ``test_aging.LargestTimeoutTest`` runs one cycle a tick.
* Synthesis still warns of reads that can run past an array's end in
  ``ndp_ram_1r1w`` (``mem[raddr]``, both builds) and ``ndp_fifo``
  (``mem[rd_ptr]``, large build), where a depth is not a power of two.
  Whether either index can reach past the last entry was not traced.
* The protocol model follows the sweep's visit and the write-back merge only
  at reduced sizes. Two DRAM ways with the sweep on run with one bucket and
  one MSHR, and the runs with two write-back slots or two DRAM ways run with
  one MSHR, because each ran past five minutes at the default size. The
  pipeline model leaves out the merge and the sweep.

CI time
-------

* Seven long tests run only in ``make regress``, outside CI: the
  200,000-cycle IMIX target of both builds and the large build's runs of
  five tests whose small-build runs stay in CI. ``dv/tests/regress_only.txt``
  gives each one's reason, and their lines and cover points do not count
  towards ``make coverage``. ``.ci/run`` took 1,539 s on two cores with the
  rest of the suite (commit a2d0090), so these seven would fit the 75
  minutes too. They stay outside for the time they add to each landing.
* The models give the tests write access to the top level's ports only, so
  a test cannot force an internal signal.

Layout and equivalence
----------------------

Layout was run unit by unit with ``make pnr``, on the RTL of the commit that
``syn/README.rst`` names for each unit. The AXI arbiter, the only logic of
``ndp_top`` outside the units, is laid out as a unit of its own. The clock
was never relaxed. ndp_tcp, ndp_parse, ndp_act, ndp_pbuf, ndp_regs and
ndp_axi_arb pass every check on e856d25. ndp_scan, ndp_disp and ndp_flow
miss, so plain ``make pnr`` fails and the block does not yet meet the layout
targets of the requirements.

* ndp_scan (small build, 4 engines): misses. Its last run to the end
  (61d1cb6) routed with no fault and was proved equal, with the queue head
  met by 464.2 ps, but the DFA loop missed setup by 761.9 ps (it met by
  6.8 ps on bf9d4e2 with the same loop RTL) and port paths missed by up to
  577.4 ps (setup, WC) and 348.1 ps (hold, BC) against one latency range
  over both corners. On e856d25, with the corner modes, hold met and the DFA
  loop missed by 46.9 ps on the global-route estimate, but global routing
  failed on congestion in a channel between the row macro columns. Two
  attempts this round.
* ndp_disp (large): misses. Its 17,783 pins now fit on every edge, but the
  last run, to global routing on the RTL before 8d2e1c0 and with one latency
  range of the virtual clock over both corners, failed hold on 59,681 ends
  and then global routing on congestion (7 % of the die over capacity). It
  has not been laid out with the corner modes, the extra hold repairs or
  8d2e1c0. One attempt this round.
* ndp_flow (large): misses. Its last run to the end (311f2bf) left 73,553
  router faults and unrouted nets among its 337 macros and missed setup by
  708.9 ps on the global routes. On ac371ff, before the register-file
  blockage and the corner modes, its global routes missed setup by
  415.0 ps (a record RAM's read data to the ``fill`` output) and hold by
  251.1 ps at the fast corner on a path from port to port. It has no routed
  netlist to prove equal.
* The fast corner's library of the platform has no timing arc of the group
  the linked cells name for the A input of ``XNOR2`` and ``XOR2``, and the
  timer passes those four arcs by with a warning at every step, as it did
  before the corner modes. Paths through them at the fast corner may be
  timed short. Not traced further.
* The large build's scan unit and packet buffer were not laid out.
* Equivalence of the routed netlist was proved for every unit whose router
  wrote one. ndp_disp and ndp_flow have no routed netlist.
* ``make elab`` still warns of reads that can pass an array's end, where
  simulation gives X and the netlist any value: ``mem[raddr]`` in
  ``ndp_ram_1r1w`` (arrays of 257 and 2,056 words in the small build, 1,025
  and 8,200 in the large one) and ``mem[rd_ptr]`` in ``ndp_fifo`` (20 words,
  large build). Whether they can happen was not traced.
* The netlist simulation (``make gate-sim``) covers the small build only:
  the start-up check from X and ``test_flow.HandshakeAlertCloseTest``. It
  runs outside CI because it synthesizes the small build first and the test
  takes about 6 minutes on the netlist. Synthesis gives some registers without a reset a constant
  power-up value, so those bits cannot be X in the netlist, and the target
  also runs the start-up check on the RTL.

Timing
------

* The large build meets 400 MHz by the synthesis layout estimate with 71 ps
  to spare (``make synth``, commit 3979653). With ideal clocks and
  unbuffered wide nets five units miss: ndp_flow by 680 ps (the read
  response's MSHR index into the write enables of the end table words kept
  per MSHR, a fan-out of 2,048 registers), ndp_disp by 326 ps (the
  out-of-order table), ndp_parse by 189 ps and ndp_tcp by 174 ps (whose
  layouts meet setup) and ndp_act by 39 ps (the RST request FIFO into the
  header part). Paths that no change touched moved by up to 400 ps between
  runs.
* The timing changes to ndp_flow and ndp_act were measured on each unit
  synthesized alone, with inputs at 30% of the period.
* The out-of-order table's update is now applied from a register in the
  cycle after its hold decision, with the pending allocation and every
  removal forwarded to the look-up (design review, the forwarded registered
  update). ``make synth`` gave ndp_disp -310 ps after it, against -497 ps
  on the hold decision before, and -461 ps on the delivered RTL. In unit runs of ndp_disp alone (large build,
  inputs at 30% of the period, the synthesis step of ``make pnr`` and then
  the netlist timed as written, unbuffered) the table's worst path went
  from -373 ps (17,575 failing endpoints in the table) to -141 ps (the
  look-up registers into the covered-head count of the update register, 6
  endpoints), and -155 ps in a second attempt that moved that count to the
  update cycle. Two attempts were made, and the table's paths still miss.
* Every fill that evicts a valid way waits about 5 cycles for ndp_act's
  answer to the ends query. With the record store's queue of 6 commands
  ``test_misses.EveryPacketMissesTest`` (large build, DRAM reads after 40
  cycles) shows no ingress stall. Longer DRAM read latencies were not run.
* The 50 Gb/s run with every minimum-size frame held once and released,
  measuring ingress stalls (review row D46), has not been written.
  ``test_ooo_table.release_chain_timing`` logs the cycles per release but
  checks no bound, as the specification states none.

Limits of the specification
---------------------------

* The per-flow cap check adds the cell adds that a lookup's read missed but
  does not subtract the pin releases that came after the read, so the count
  it checks can be high by the cells of verdicts taken in that time, and a
  frame can take ``FLOW_CAP`` while the entry holds fewer than 256 cells.
* Where a retransmission covers a record with no following record and does
  not end at N, only its CRC can be compared, so a forgery with the same
  CRC-32C passes (``test_retrans.ForgedCrcTest`` shows it).
* A retransmission of records written before an image load is rescanned
  from the start state with only its CRCs compared.
* One held head is released per in-order job. When a released segment is
  dropped on re-entry (for example as ``OVERLAP``), the segments behind it
  wait for the next in-order job of their direction or for the hold timeout.
* The hold timeout runs per direction from its last release, so a segment
  deep in a list that keeps moving can stay held longer than
  ``TIMEOUT_HOLD`` ticks.
* Every segment with payload or a FIN of a blocked direction is dropped,
  so a clean segment before the block point that was lost downstream is not
  delivered again (review row D32).
* After a block rule alone the flow stays established, so a new SYN on its
  tuple takes ``SYN_EST`` and the tuple stays blocked until the flow closes
  or ages out (review row D35).
* While scanning is halted after a failed load, every data packet resets
  its flow with two RSTs, so egress can need about twice the line rate and
  ingress is back-pressured. The 4,300-cycle pause bound holds only for
  loads without an error response.
* Where the timeout plus the time between two visits of a bucket is 2^16
  ticks or more, only the age mark retires a dead flow, which can then live
  for two marking rounds, about 2^17 ticks and seven passes (review row D6).
* A mark is trusted from the end of the pass after its marking pass,
  because every bucket's visit in that pass waits for the marking visit's
  MSHR. A ``BUCKET_LOG2`` made smaller without a table clear drops the
  higher buckets from that pass, so a marking visit still waiting on its
  bucket's write-backs is not covered. No test changes ``BUCKET_LOG2`` with
  the sweep running.
