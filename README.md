# Nairn-DPI

Nairn-DPI is a stateful inline TCP content-inspection engine in
SystemVerilog. It takes Ethernet frames on a 512-bit AXI4-Stream, tracks up
to one million bidirectional TCP flows in a DRAM flow table behind an
on-chip write-back context cache, scans every in-order payload byte against
one 4,096-state signature DFA at one byte per cycle per engine, carrying the
automaton state across segments, and forwards, drops or sends each frame to
the host only after its verdict. Alerts leave on a 128-bit stream.

```
 s_axis_rx ──► ndp_parse ──► ndp_pbuf (cells, free list, packet table) ◄──────────┐
                  │ TCP descriptor            ▲ beats                ▲ beats     │
                  ▼                           │                      │           │
               ndp_flow ◄──► m_axi (DRAM flow table, images)         │           │
    (hash, cache, MSHRs)                      │                      │           │
                  │ lookup + TCP part         │                      │           │
                  ▼                           │                      │           │
               ndp_tcp ──► ndp_disp ──► ndp_scan (engines, DFA copies)           │
                  │ drops        │ scan part      │ verdicts                     │
                  ▼              ▼                ▼                              │
               ndp_act (decisions, egress streamer, alerts) ────────────────────┘
                  │                      │
             m_axis_tx              m_axis_alert          s_axil ──► ndp_regs (registers, image loader)
```

## Features

- Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with up to four
  extension headers, the final destination of a Routing header of type 0,
  2 or 4 and the address of a Home Address option in the TCP checksum and
  the flow key, TCP options, IPv4 header and
  TCP checksums at 64 bytes a beat, the IP total length over frame padding, a TTL and hop-limit floor.
  Non-IP and non-TCP frames are forwarded unchanged; fragments and bad
  frames go to the host or are dropped by class.
- A keyed Toeplitz hash of the canonical bidirectional key, a DRAM flow
  table of four-way buckets with 32-byte tags and 128-byte records, and a
  four-way write-back context cache with pipelined misses through the MSHR
  file, in-order replay of waiting packets, write-back of victims that are
  dirty or whose segment ends changed (the ends in an end table in DRAM),
  misses served from the write-back buffer, an aging sweep whose age mark
  retires every idle way whatever the timeouts (an idle way pinned by held
  segments has them freed first), the table-full outcome after a DRAM error
  response and a table-clear command.
- Per-direction TCP tracking with scaled windows and sequence wrap: the
  handshake, in-order segments, out-of-window segments and ACKs, RSTs
  honoured only at N with their payload scanned before the verdict, SYNs on
  established and closed flows, four
  retransmission records per direction retired by ACKs, and the 64 KB
  per-flow cap.
- Out-of-order data, FIN and RST segments are held in the dispatcher's
  out-of-order table, sorted per flow direction with their pins, and
  re-enter the TCP stage in sequence order once the gap fills.
- Retransmissions never bypass the scanner: a retransmission of recorded
  segments is rescanned from its first record's checkpoint, with the CRC-32C
  and the DFA state compared at every record boundary, and any other overlap
  is classed as an unverifiable overlap.
- Work-conserving dispatch of flow directions to the scan engines with a
  byte quantum, the scan part stored before the last verdict and the
  direction released after it.
- 20 (small: 4) engines scanning one byte a cycle through a 4,096-state DFA
  held in dual-port table copies, with a class map, accept table and a match
  list of up to 1,024 rules, CRC-32C of each recorded segment, block points
  and generation restarts.
- Rule actions alert, drop, block and reset (the flow is closed, later
  packets are dropped and an RST with the right sequence, acknowledgment and
  checksums, also after the flow has left the cache and come back, goes to
  each end between the endpoint addresses of the flow's key; a blocked direction's later data and FINs are
  all dropped, and a new connection on the tuple clears the block). An
  honoured RST that its verdict drops, or that is forwarded behind a dropped
  segment, is followed by the same two RSTs. Per-class drop and host
  counters, match and
  restart alerts on the alert stream, and the egress streamer with tdest and
  tuser.
- AXI4-Lite registers with counter snapshots and interrupts, and the image
  loader, which swaps a DFA image in under traffic: double-buffered small
  tables, rows staged before a pause of the engines at a byte boundary and
  written into every table copy at once, and the packet in progress
  rescanned after it. Until a load has written every row (after reset or a
  DRAM error during the pause) scanning is halted, and each data packet
  resets its flow with reason `NO_IMAGE`, two RSTs and a halt alert.

## Measured results

| figure | value | measured by |
|---|---|---|
| 50 Gb/s IMIX, 1,024 flows (32 backlogged), 200,000 cycles, large build | 8,156 of 8,156 frames forwarded, no ingress stall, 1,912 misses with up to 7 in flight, engines busy 59.5% to 70.0%, dispatcher queue up to 21, packet buffer high-water 145 of 2,048 cells | `make regress` (`test_targets.ImixLineRateTest`) on commit e856d25 |
| 10 Gb/s IMIX, 256 flows (8 backlogged), 200,000 cycles, small build | 1,632 of 1,632 frames forwarded, no ingress stall, 405 misses with up to 4 in flight, engines busy 60.3% to 71.3%, queue up to 6, high-water 32 of 512 cells | `make regress` (`test_targets.ImixLineRateTest`) on commit e856d25 |
| 30% random-tuple SYNs among established IMIX at line rate | no established flow lost its context or a packet: 3,247 of 3,247 frames forwarded (large), 650 of 650 (small), no restart alert | `make test` (`test_targets.RandomSynLineRateTest`) |
| minimum-size frames at 50 Gb/s (one every 5.4 cycles) | 0 ingress stall cycles over 1,600 frames (large build) | `make test` (`test_traffic.MinSizeLineRateTest`) |
| every packet a cache miss at the line rate, 60-byte frames then IMIX, DRAM reads after 40 cycles | no ingress stall and every frame forwarded as a miss in both builds. Large: 4,096 60-byte frames in 22,020 cycles with up to 21 misses in flight (mean 17.8), 96 cycles a miss, then 1,024 IMIX frames with up to 10 (mean 3.9). Small: 2,304 60-byte frames with up to 4 in flight (mean 3.6), then 512 IMIX frames | `make test` (`test_misses.EveryPacketMissesTest`) |
| dispatch with 32 backlogged flows at the full ingress rate (large build) | every engine busy 96.8% to 99.4% of the cycles with a direction ready, up to 208 packets queued in the dispatcher | `make test` (`test_load.LoadSpreadTest`) |
| in-order cached 1,460-byte segment, last beat in to first beat out | 1,540 cycles at the port handshakes (target: payload + 96 = 1,556) | `make test` (`test_targets.CachedLatencyTest`) on commit af30150 |
| table swap of 4,096 states under line-rate traffic, cycles of the pause request | 4,105 with cached IMIX and 4,109 with 30% random-tuple SYNs (large build), no drop and no ingress stall (target: 4,300) | `make test` (`test_swap.SwapPauseCachedTest`, `SwapPauseRandomSynTest`) on commit af30150 |
| line and branch coverage of the design RTL, both builds merged, CI's test set | 99.3% of lines, 98.4% of branches, every unit over 90%, every cover property hit, no exclusion | `make coverage` on commit e452a88 |
| formal proofs at small sizes | nine proofs pass: packet-buffer cells (4) and the miss bound unbounded by k-induction, the dispatcher's one engine a direction bounded at depth 39 on 2 cells (a second service period) and its arrival order at depth 23 on 4 cells, each with a cover run of what its depth reaches, the out-of-order release order and the cache pins bounded at depth 7, and ndp_act's header jobs (never refused to a frame that needs one, small build) unbounded by k-induction; the SVA of the first eight passes on the simulator of `tools/` in one top-level test | `make formal` |
| one-line faults of the mutant table | all 43 rows killed or proved, none waived: 40 killed by their test (M40 by the owner proof failing on its copy, M28 by a bound-checker assertion on the four-state simulator), M31 and M23 proved equivalent by eqy, M37 by an unbounded proof against a model of ndp_act; 27.1 CPU minutes at two jobs, of which 7.3 for the unmutated models and the unmutated runs of the catching tests | `make mutants` on commit e452a88 |
| layout of ndp_tcp, ndp_parse, ndp_act and ndp_regs (large build), ndp_pbuf (small) and the AXI arbiter ndp_axi_arb (the only logic of `ndp_top` outside the units), slow and fast corners | all six pass: every net routed, no DRC fault, routed netlists proved equal to the RTL; worst setup +488.2 ps (WC, ndp_act), worst hold +5.2 ps (BC, ndp_tcp); figures of each unit in `syn/README.rst` | `make pnr` on commit e856d25 |
| layout of ndp_scan (small build), slow and fast corners | not closed: on 61d1cb6 every net routed with no DRC fault and proved equal, queue head +464.2 ps, but the DFA loop -761.9 ps and port paths down to -577.4 ps setup and -348.1 ps hold; on e856d25 hold met and the DFA loop missed by 46.9 ps on the global-route estimate, then global routing failed on congestion between the row macro columns | `make pnr` on commits 61d1cb6 and e856d25 |
| layout of ndp_flow (large build) | not closed: run to the end, the router leaves 73,553 faults and unrouted nets, global routes give setup -708.9 ps (`make pnr` on 311f2bf); on ac371ff its global routes give setup -415.0 ps and hold -251.1 ps (a port-to-port path), before the register-file blockage and the corner modes | `make pnr` steps on commits 311f2bf and ac371ff |
| layout of ndp_disp (large build) | not closed: pins placed on every edge, but the run to global routing failed hold on 59,681 ends (one latency range over both corners) and global routing on congestion; not run with the corner modes | the flow's stages to global routing on the settings of f2e7810 |
| synthesized netlist of the small build in the simulator, from X | every valid, ready and irq output known in the 500 cycles after reset; `test_flow.HandshakeAlertCloseTest` passes | `make gate-sim` on commit 3979653 |
| large build at 400 MHz, slow corner, by the synthesis layout estimate | met with 2 ps to spare, 1,345,182 cells, 2.64 mm2 with RAM macros; with ideal clocks and unbuffered nets five units still miss (worst -659.5 ps, ndp_flow) | `make synth` on commit e856d25 |
| DFA table loop (ideal clocks, unbuffered) | +602.2 ps, 14 cells deep | `make synth` on commit e856d25 |

The block is not at release 1.0: the layout of three of its nine blocks (the
eight units and the AXI arbiter), ndp_scan, ndp_flow and ndp_disp, does not
yet meet the 400 MHz targets at both corners with every net routed and no
DRC fault, so `make pnr` fails. `syn/README.rst` gives the layout of each
unit, its settings and the open problems, and `doc/known_issues.rst` lists what
remains with the best figure of each unit.

## Builds

| parameter | large | small |
|---|---|---|
| line rate | 50 Gb/s | 10 Gb/s |
| flows | 1M | 256K |
| context cache | 4,096 entries | 1,024 entries |
| misses in flight | 32 | 8 |
| scan engines / table copies | 20 / 10 | 4 / 2 |
| packet buffer | 512 KB | 128 KB |

The file lists are `rtl/large.f` and `rtl/small.f` (design) and `rtl/chk.f`
(bound checkers). The specification is `doc/interface.rst`; the design review
table is `doc/design_review.rst`; open items are in `doc/known_issues.rst`.
The tools and their versions are listed in `tools/README.rst`.

## Test

```
make ci
```

runs six targets at once, sharing the cores (`JOBS`, by default `nproc`)
through the make jobserver. Each target's output is printed when it ends,
every target runs to its end even when another fails, and a summary gives
each one's status and wall time. The exit status is non-zero when any
target failed.

| target | what it runs | wall time, 2 cores |
|---|---|---|
| `lint` | Verilator -Wall and slang on both builds | 19 s |
| `test` | `python3 dv/run.py --all --skip-regress --coverage`: the unit and top-level cocotb tests on Verilator, both builds, with line and cover-point counters, except the tests of `make regress` | 2,866 s (2,606 s of processor time in 503 tests, 989 s in the model builds and the runner) |
| `elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net | 2 s |
| `coverage` | merges the counters of the test run and checks 90% of lines and branches per unit and every cover property (`dv/coverage/`) | 16 s |
| `formal` | every proof of `dv/formal` with SymbiYosys, and the same properties as SVA in one top-level test on the simulator of `tools/` | 397 s |
| `mutants` | every row of `dv/mutants/table.csv`, each on a copy of the RTL against its catching test (which must first pass on an unmutated copy), or through its proof; ends with the table's outcome counts | 1,664 s (1,628 s of processor time) |
| `ci` | all six at once | 2,882 s (48.0 min) |
| `.ci/run` | the packages, then `make ci` | 2,887 s |

These figures are one run of `.ci/run` on a clean clone of commit e452a88
with an empty HOME, pinned to two cores of this 8-core machine with
`taskset -c 6,7`, with the other six cores idle. The packages were already
installed, so `.ci/run` spent seconds on them. Its summary counted 584
passed checks (tests, proofs, mutant rows and coverage checks) and two
failures, the listed known failure in each build, and printed the mutant
table's line: 43 rows, 40 killed, 3 proved, 0 waived. The test target used
1.7 times the processor time of the run on a2d0090 (1,530 s), for the same
503 tests; the cause is not known (see `doc/known_issues.rst`).
The two-core run was not repeated on the current RTL, which adds eight
top-level reset tests (four in each build). On six cores of a loaded
machine, `.ci/run` on b50a505 took 1,787 s for `make ci`: every target
passed but formal, whose `formal_disp_owner` ran into its 600 s limit while
a full synthesis ran beside it (it took 400 s in the run before, on
e856d25).

`make regress` runs outside CI. It runs the tests listed with their reasons
in `dv/tests/regress_only.txt`, each on its build, on models without
coverage counters, so their lines and cover points do not count towards
`make coverage`. The last run, on commit 3979653 with eight jobs and layouts
running beside it, passed all seven in 50 s of wall time:

| test | build | result | processor time |
|---|---|---|---|
| `test_targets.ImixLineRateTest` | large | pass | 49 s |
| `test_targets.ImixLineRateTest` | small | pass | 18 s |
| `test_races.SweepRetireRaceTest` | large | pass | 45 s |
| `test_retrans.LongFlightTest` | large | pass | 24 s |
| `test_fresh_order.DroppedPickupOrderTest` | large | pass | 16 s |
| `test_fresh_order.MergeOrderTest` | large | pass | 16 s |
| `test_fresh_order.RstPickupOrderTest` | large | pass | 16 s |

`dv/run.py` builds each simulation model once and then runs every test in
its own simulator process, up to the number of cores the process may use at
once (`--jobs N` or `NDP_JOBS` to change it). `--build`, `--unit` and
`--test` pick one model and some tests, `--timeout S` fails a test that runs
longer than S seconds of wall time, and the last line of the output is
`N passed, N failed`. Figures that tests measure (latency, engine load,
queue depth) are repeated above the results. Each test's line gives its wall
and processor time, and the run ends with the processor time of its tests
and of its builds. Each run writes every test's processor time to
`build/test_times.json`, and the next run starts the longest tests first.
`dv/tests/test_times.json` holds the times of the last full run, generated by
`dv/run.py` and committed so that a fresh clone starts the longest tests
first. The models make every variable readable by the tests and only the
top level's writable, because a model with every variable writable runs
several times slower. The tests expected to fail are listed with their reasons
in `dv/tests/known_failures.txt`.

`.ci/run` installs the packages the tests use and runs `make ci`.
`make model` runs the Murphi protocol models, `make synth` the synthesis of
the large build, `make pnr` the layout of each unit with its timing at both
corners and the equivalence of its routed netlist (`make pnr UNITS=ndp_tcp`
for one), `make gate-sim` the netlist simulation of the small build, and
`make sim-check` one top-level test on the simulator of `tools/`. All but the
last run outside CI. `make formal` runs that test and every reset test of one
clock edge, in both builds, on the same simulator with every bound checker.
