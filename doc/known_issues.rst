Known issues
============

Each line gives an open item and its reason. Features not built yet are
listed with the rule the specification already gives for them.

Features not built yet
----------------------

* Out-of-order segments are not held. A segment beyond N inside the window
  is dropped with ``OOO_TABLE``, because the out-of-order table of ndp_disp is
  not built.
* Retransmissions are not verified. Every segment with data below N is
  classed ``OVERLAP``, because rescanning from a record's checkpoint is not
  built.
* RST generation is not built. A reset rule drops the packet, closes the flow
  and drops later packets of both directions, but no RST leaves.
* The aging sweep is not built. The timeout registers exist but no idle flow
  is retired, so a full bucket stays full until a table clear.
* A miss to a flow whose record is being written back waits for that write
  and reads DRAM, instead of taking the record from the write-back buffer.
* The table swap under traffic is not built. An image load must be issued
  while no traffic flows; the loader stages 256 rows, not the 640 that the
  review of the two-beat buckets asks for.
* Held segments pinning at most three ways of a set (review case P2) and the
  freeing of a closed flow's held segments (C4) wait for the out-of-order
  table.
* RRESP and BRESP errors on the flow table's reads and writes are ignored.
* The coverage, formal and mutant targets are not in CI yet.

Limits of the specification
---------------------------

* Order is not kept across the moment an untracked (fail-open) flow becomes
  tracked.
* Where a retransmission covers a record with no following record and does
  not end at N, only its CRC can be compared.
* IPv6 flows of one bucket whose keys differ only in the bits kept in the
  record cost up to four record reads on a miss.
* Software must not load more images than the generation counts (256) within
  one flow idle timeout.
