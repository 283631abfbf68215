Known issues
============

Each line gives an open item and its reason. Features not built yet are
listed with the rule the specification already gives for them.

Features not built yet
----------------------

* Out-of-order segments are not held. A segment beyond N inside the window
  is dropped with ``OOO_TABLE``, because the out-of-order table of ndp_disp is
  not built.
* The table swap under traffic is not built. An image load must be issued
  while no traffic flows; the loader stages 256 rows, not the 640 that the
  review of the two-beat buckets asks for.
* Held segments pinning at most three ways of a set (review case P2) and the
  freeing of a closed flow's held segments (C4) wait for the out-of-order
  table.
* The 50 Gb/s and 10 Gb/s IMIX targets over 200,000 cycles, the 30%
  random-SYN target and the table-swap pause target have no test yet. The
  dispatch part of review case B5 (per-engine load and queue depth with 32
  backlogged flows) is shown by ``test_load.LoadSpreadTest``.

Verification gaps
-----------------

* The hold timeout has no test, because ``TIMEOUT_HOLD`` is tied to its
  reset value until the register is built. Held segments under a miss storm
  in their set (review case R1) have no test either.

* Line and branch coverage and the formal proofs are not run, although every
  unit now runs at the top level.
* Every unit's mutants run in CI. Three rows survive their tests, so
  ``make mutants`` fails:

  * M14 (ndp_act_segend) changes only the end of the last forwarded segment,
    which feeds RST generation alone. RST generation is not built, so no
    port shows the fault yet. Its RST tests should kill it.
  * M23 (an extra turn of the checksum tree loop in ndp_parse_sum) survives
    every test tried (``test_flow.HandshakeAlertCloseTest``,
    ``test_flow.BadFramesTest``, ``test_traffic.RandomMixedTest``). It may
    be equivalent like M28, which needs a proof.
  * M31 (ndp_pbuf_wr, the end of a frame's write taken on ``last`` alone)
    survives every test tried, also ``test_mutants.BufferFullTest``, which
    stalls ingress on a full buffer.

* Mutant M28 is waived: its extra loop turn writes an index that the array
  does not have, which simulation and synthesis both discard.
* The unit benches of ndp_flow and ndp_scan fail in both builds on this
  branch (38 tests), because the job and lookup fields in the package
  changed and the benches were not brought along. Until they pass, the kills
  of M02, M05, M13, M17, M20, M32 and M35 by those benches mean nothing.
* ``make ci`` took 39 minutes on 8 cores (77 CPU-minutes, with other jobs
  loading the machine), far above the ten-minute aim. The large top-level
  build and the 36 mutant builds set the time.
* The mutant runner runs each row's catching test on the mutant only. The
  same test on the unmutated design runs in ``make test``, and a kill
  counts only while it passes there.
* ``test_flow.SignatureMiddleLastTest`` fails in both builds because the
  out-of-order table is not built (listed in ``dv/tests/known_failures.txt``).
* ``test_regs.RegisterAccessTest``, ``test_regs.RegisterHeaderTest`` and
  ``test_startup.StartupTest`` fail because the block and the register header
  do not have ``TIMEOUT_HOLD``, ``SWEEP_INTERVAL`` and the table-error bits yet.
* ``test_swap.SwapMidScanTest`` fails because the loader waits for every engine
  to go idle before it pauses them, so a packet in scan is not abandoned and
  ends with the old table (its alert carries the old generation).
* ``test_startup.ResetOpenBurstsTest`` fails in the small build because
  ``STATUS`` shows neither load busy nor image valid in the cycles between the
  end of the pause and the end of the load, and the test's poll after the reset
  lands there, so the load looks failed.
* ``test_startup.LoadErrorResponseTest`` fails because an SLVERR on a
  transition row of the image does not set ``STATUS.load_error``. The same
  error on the header does.
* The choices of the RST that the specification does not fix yet (flags, ACK
  without the ACK flag, TTL, IPv4 ID, padding, tdest and reason) are named
  constants in ``dv/model/rst.py``, each taken as widely as the requirements
  allow.
* The model does not predict the hit and miss counters, and random traffic
  avoids reset rules and reconnections, whose outcome depends on timing
  across directions (both have directed tests).
* The tests of held segments (``test_ooo``, ``test_flow.RstOneByteOffTest``,
  ``test_retrans.SequenceWrapTest``), of flow-table error responses and of the
  aging sweep (``test_flow_table``) fail in both builds because those parts
  are not built (listed in ``dv/tests/known_failures.txt``).
* ``test_races.CoalescedOverHeldTest`` (review row D7) still fails, for
  reasons in the test. Its case (ii) registers S1 to S6 with the scoreboard
  before S0's resend, so the per-direction order check flags S0 when it
  leaves first, as it must. In the small build the 128-cell pool holds only
  three 36-cell segments, so S4 to S7 are dropped with ``OOO_POOL`` as the
  specification requires, and the test expects S4 to S6 forwarded.
* The model does not apply the entry cap of held cells (220), and it
  classes covered held segments again instead of freeing them. The two
  differ only for a held bare FIN covered by an in-order FIN that ends right
  after it, which the model forwards as a repeated FIN and the block drops
  with ``OVERLAP``.
* The model does not predict the hit and miss counters, and the testbench
  does not compare counter 59 (RSTs), which the RST model is to predict.
* Random traffic sends its reconnections only once every packet of the old
  connection has left, so a reconnecting SYN that meets the old connection's
  pins (and is ``CLOSED``) is shown by directed tests only.
* After a reset verdict in random traffic the scoreboard accepts
  ``CLOSED`` for any later packet of the flow, without checking that once
  one packet met the closed flow every later one does.

Timing
------

* The large build meets 400 MHz only by the synthesis layout estimate (+13
  ps, ``make synth``). With ideal clocks and unbuffered wide nets the table
  error flag of ndp_flow misses by 1,119 ps on its way into the MSHR state.
  The dispatcher meets the clock (+176 ps) since its queue requests are
  registered ahead of the arrays. ndp_regs, ndp_scan, the AXI
  arbiter, ndp_parse and ndp_tcp miss by 229 ps or less. Layout has not
  been run, so neither figure is confirmed.
* The write-address select of ``ndp_ram_dp`` sits in the DFA table loop; the
  loop still closes with +646 ps unbuffered.
* The image loader releases the scan pause one cycle before the generation
  and start state advance; the engines tolerate the skew.

Limits of the specification
---------------------------

* Where a retransmission covers a record with no following record and does
  not end at N, only its CRC can be compared, so a forgery with the same
  CRC-32C passes (``test_retrans.ForgedCrcTest`` shows it).
* A retransmission of records written before an image load is rescanned
  from the start state with only its CRCs compared.
* A load that ends with an error response during the pause leaves the rows
  partly written. Scanning resumes on them until software loads an image
  again.
* IPv6 flows of one bucket whose keys differ only in the bits kept in the
  record cost up to four record reads on a miss.
* Software must not load more images than the generation counts (256) within
  one flow idle timeout.
