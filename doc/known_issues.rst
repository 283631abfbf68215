Known issues
============

Each line gives an open item and its reason. Features not built yet are
listed with the rule the specification already gives for them.

Features not built yet
----------------------

* Out-of-order segments are not held. A segment beyond N inside the window
  is dropped with ``OOO_TABLE``, because the out-of-order table of ndp_disp is
  not built.
* RST generation is not built. A reset rule drops the packet, closes the flow
  and drops later packets of both directions, but no RST leaves.
* The aging sweep is not built. The timeout registers exist but no idle flow
  is retired, so a full bucket stays full until a table clear.
* A miss to a flow whose record is being written back waits for that write
  and reads DRAM, instead of taking the record from the write-back buffer.
* Held segments pinning at most three ways of a set (review case P2) and the
  freeing of a closed flow's held segments (C4) wait for the out-of-order
  table.
* RRESP and BRESP errors on the flow table's reads and writes are ignored.
* The 50 Gb/s and 10 Gb/s IMIX targets over 200,000 cycles (with 32
  backlogged flows and the per-engine load and queue depth of review case
  B5) and the 30% random-SYN target have no test yet. The table-swap pause
  has been measured only in the scan unit testbench, which writes the rows
  itself at one a cycle, so the loader's share under DRAM latency and miss
  traffic waits for the top-level swap tests.

Verification gaps
-----------------

* Line and branch coverage and the formal proofs are not run, although every
  unit now runs at the top level.
* Only the mutants of ndp_flow and ndp_scan (8 of the 30 rows) run in CI,
  because those two units have their own testbenches. The other 22 rows need
  a top-level build per mutant and have not been run.
* Mutant M28 is waived: its extra loop turn writes an index that the array
  does not have, which simulation and synthesis both discard.
* ``test_flow.SignatureMiddleLastTest`` fails in both builds because the
  out-of-order table is not built (listed in ``dv/tests/known_failures.txt``).
* The model does not predict the hit and miss counters, and random traffic
  avoids reset rules and reconnections, whose outcome depends on timing
  across directions (both have directed tests).

Timing
------

* The large build reaches 400 MHz only by the synthesis layout estimate
  (``make synth``), which met the clock with 75 ps to spare before the table
  swap was built and misses it by 1 ps with it, on a path inside ndp_tcp.
  With ideal clocks and unbuffered wide nets the MSHR response path of
  ndp_flow misses by 2,182 ps, the dispatcher's queue address by 345 ps, the
  job decision at the head of a scan engine's job queue by 205 ps and the
  64-bit time stamp of ndp_regs by 28 ps. The loader's path (983 ps) and a
  table copy's macro address (77 ps) now meet the clock. Layout has not
  been run, so neither figure is confirmed.
* The write-address select of ``ndp_ram_dp`` sits in the DFA table loop; the
  loop still closes with +631 ps unbuffered.

Limits of the specification
---------------------------

* Order is not kept across the moment an untracked (fail-open) flow becomes
  tracked.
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
