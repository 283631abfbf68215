Known issues
============

Each line gives an open item and its reason. Features not built yet are
listed with the rule the specification already gives for them.

Features not built yet
----------------------

* RST generation is not built. A reset rule drops the packet, closes the flow
  and drops later packets of both directions, but no RST leaves.
* The aging sweep is not built. The timeout registers exist but no idle flow
  is retired, so a full bucket stays full until a table clear.
* A miss to a flow whose record is being written back waits for that write
  and reads DRAM, instead of taking the record from the write-back buffer.
* The table swap under traffic is not built. An image load must be issued
  while no traffic flows; the loader stages 256 rows, not the 640 that the
  review of the two-beat buckets asks for.
* RRESP and BRESP errors on the flow table's reads and writes are ignored.
* The 50 Gb/s and 10 Gb/s IMIX targets over 200,000 cycles (with 32
  backlogged flows and the per-engine load and queue depth of review case
  B5), the 30% random-SYN target and the table-swap pause target have no test
  yet.

Verification gaps
-----------------

* The hold timeout has no test, because ``TIMEOUT_HOLD`` is tied to its
  reset value until the register is built. Held segments under a miss storm
  in their set (review case R1) have no test either.

* Line and branch coverage and the formal proofs are not run, although every
  unit now runs at the top level.
* Only the mutants of ndp_flow and ndp_scan (8 of the 30 rows) run in CI,
  because those two units have their own testbenches. The other 22 rows need
  a top-level build per mutant and have not been run.
* Mutant M28 is waived: its extra loop turn writes an index that the array
  does not have, which simulation and synthesis both discard.
* The model does not predict the hit and miss counters, and random traffic
  avoids reset rules and reconnections, whose outcome depends on timing
  across directions (both have directed tests).

Timing
------

* The out-of-order table of ndp_disp was synthesized alone for the large
  build, with its ports given the block's input and output budgets: 142,800
  cells (35,968 registers), 400 MHz met with 3 ps to spare by the layout
  estimate and missed by 35 ps with ideal clocks, on the path from the
  selected direction through the hold decision to the packet-table write.
  It has not been through ``make synth`` with the rest of the block.

* The large build meets 400 MHz only by the synthesis layout estimate (+75
  ps, ``make synth``). With ideal clocks and unbuffered wide nets the MSHR
  response path of ndp_flow misses by 2,024 ps, the image loader's by 983 ps,
  the dispatcher's queue address by 368 ps and a table copy's macro address
  by 77 ps. Two attempts were made (the second added a register slice on the
  read data channel). Layout has not been run, so neither figure is
  confirmed.
* The write-address select of ``ndp_ram_dp`` sits in the DFA table loop; the
  loop still closes with +698 ps unbuffered.
* The image loader releases the scan pause one cycle before the generation
  and start state advance; the engines tolerate the skew.

Limits of the specification
---------------------------

* One held head is released per in-order job. When a released segment is
  dropped on re-entry (for example as ``OVERLAP``), the segments behind it
  wait for the next in-order job of their direction or for the hold timeout.
* The hold timeout runs per direction from its last release, so a segment
  deep in a list that keeps moving can stay held longer than
  ``TIMEOUT_HOLD`` ticks.
* The order in ndp_tcp between a released segment and later segments of its
  flow is free, so the model, which classes the released one first, is
  followed by the tests only when they wait after a gap filler.
* Order is not kept across the moment an untracked (fail-open) flow becomes
  tracked.
* Where a retransmission covers a record with no following record and does
  not end at N, only its CRC can be compared, so a forgery with the same
  CRC-32C passes (``test_retrans.ForgedCrcTest`` shows it).
* A retransmission of records written before an image load is rescanned
  from the start state with only its CRCs compared.
* IPv6 flows of one bucket whose keys differ only in the bits kept in the
  record cost up to four record reads on a miss.
* Software must not load more images than the generation counts (256) within
  one flow idle timeout.
