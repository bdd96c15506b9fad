# Esens-ACL

Esens-ACL is a 1,024-rule, 12-field IPv4/IPv6 ACL classifier in
SystemVerilog, built from single-port SRAM macros for the ASAP7 PDK at
480 MHz. It takes one key per clock and returns the highest-priority matching
rule at a fixed latency, while rules are inserted, modified, moved and deleted
through AXI4-Lite commands. This is release 1.3, and the VERSION register
reads 0x0001_0003. Release 1.2 added the dual-lane build, which takes two
keys per clock on one rule set for a 400GbE port. Release 1.3 closes gaps
of that release: the dual-lane lines count in the landing coverage, the
full-size synthesis misses of release 1.2 are fixed in the RTL, the
single-lane build is laid out again from its current RTL, a report that waits
in the scrub when its part is healed is logged with the healed flag, and the
elaboration check fails on a select that can read past the end of an array.
The full-size netlist report still misses the clock on one path of the value
map at the release commit (Measured results and known issues, Timing). The host now raises ARREADY
in the cycle after ARVALID (interface document, Register map), so a register
read takes one cycle more. Ports, latency and table bits are otherwise those
of release 1.2. Since the release, with the RTL unchanged, the layout times
the release of the reset (recovery and removal) from the clock tree on, and
every unit of both reduced builds was laid out again with it (Layout),
`make synth` fails when the single-lane table bits are over the area limit,
and the interface document states the timing of writes, `irq` and the first
AXI transfer after reset, and the values that unused bits and addresses read.

```
             key stream                                    result stream
                 |                                               ^
                 v                                               |
          +-------------+  slots, advance enable        +----------------+
          |  esn_intake |------------------------------>|  output buffer |
          +-------------+                               +----------------+
                 | key                                           ^
     +-----------+-----------+-------------+                     |
     v           v           v             v                     |
 +--------+ +---------+ +---------+  +-----------+  +-------------+  +------------+
 |esn_vmap| | esn_pfx | | esn_pfx |  | esn_range |  | esn_resolve |->| esn_action |
 | codes  | |  SIP    | |  DIP    |  | port codes|  | valid mask, |  | actions,   |
 +--------+ +---------+ +---------+  +-----------+  | first hit,  |  | counters   |
     |          | label     | label        |        | tree        |  +------------+
     v          v           v              v        +-------------+
   +--------------------------------------------+          ^
   |        esn_bvmem  (code, label, small,     |----------+
   |        MAC strides, parity, column pass)   |
   +--------------------------------------------+
          ^                ^               ^
          |   update slots |               |
   +------------+   +-------------+   +-----------+   +----------+
   | esn_update |<->| esn_pfxmgr  |   | esn_scrub |<->| esn_host |<-- AXI4-Lite, irq
   +------------+   |   (x2)      |   +-----------+   +----------+
                    +-------------+
```

## Features

- The twelve OpenFlow 1.0 match fields (ingress port, DMAC, SMAC, EtherType,
  VLAN, PCP, SIP and DIP prefixes of /0 to /32 or /128, IP protocol, DSCP,
  and inclusive L4 source and destination port ranges), plus policy ID and
  key type.
- Exact matching. Prefixes are confirmed against the stored prefix, so a hash
  collision costs a placement, never a match.
- EtherType and protocol value maps, run-time prefix-length groups with
  two-choice hashed buckets and a stash, and two-stage 8-bit port range codes.
- Hitless insert, modify, move and delete, each posting one status.
- Placement by least shifts over every block the rule may use, and, when a
  MAC rule finds no free column, eviction of the rule without MAC match that
  costs the MAC rule the fewest shifts.
  Each status shows the column passes its command ran (STS_PASSES).
- Bounded cuckoo moves. A new prefix whose two buckets are full takes a
  breadth-first displacement path of at most 16 bucket reads, executed
  make-before-break, before it falls back to the stash.
- Per-rule 36-bit packet and 48-bit byte counters with read and read-and-clear.
- Parity on every table entry that a lookup or command reads, flagged results,
  background scrub, an error log that drops repeats, and one interrupt.
- A dual-lane build (`ESN_BUILD_DUAL`) with two keys per beat on one rule
  set: one copy per lane of every table that keys read from a macro, a read
  path per lane for the flop tables, copy picks for every update read, a
  copy heal without a command for a part that is bad in one copy, copy-aware
  part repair, and counter banks per lane whose reads return the sum.
- A way back to good parity for every table after one flipped bit: free
  columns are healed without a command (a column freed after the last column
  pass of its part needs a repair), a part that holds rules is rebuilt from
  the rule specs the host supplies (REPAIR_OPEN, REPAIR_RULE), and rule-table
  and label-table entries are rebuilt under a one-bit rule (REBUILD_RULE,
  REBUILD_LABEL).

The design follows the mapping-encoding bit-vector scheme of the reference
paper (MEBV: Resource Optimization for Packet Classification Based on Mapping
Encoding Bit Vectors). The ports and registers are specified in
[doc/interface.rst](doc/interface.rst), the microarchitecture is described in
[doc/architecture.rst](doc/architecture.rst), the tests in
[doc/verification_plan.rst](doc/verification_plan.rst), and what is not yet
done or not yet right is listed in [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

The full-size figures are from `make test-full` and `make synth`, which run
outside the per-landing CI (see Building and testing).

| figure | target | measured | build | make target |
|---|---|---|---|---|
| keys per cycle, no commands | 1 | 1 (2,000 keys in 2,000 cycles) | full | `make test-full`, full_openflow_s1 |
| cycles taking keys while commands of every kind run back to back | at least 7 of every 8 | at least 7 in every 8-cycle window | full and reduced | `make test-full`, full_openflow_s1; `make test`, full_short and top_throughput |
| latency, key to result, results unheld | fixed, at most 24 cycles | 15 cycles in every test | full and reduced | `make test` and `make test-full`, every top-level test |
| table bits per rule at 1,024 rules (macros and flop-built tables) | at most 8,500 | 8,401.8 (8,320.0 macro, 81.8 flop) | full | `make synth` |
| insert or modify with a free column in place, full key load | at most 8,192 cycles | worst 6,110, mean 5,177 and 5,391 (8 updates per seed) | full | `make test-full`, full_openflow_s1 and full_openflow_s2 |
| the same, prefix moves included | at most 8,192 cycles | worst 4,868, mean 4,865 (2 updates; 21 without moves, worst 5,363) | reduced | `make test-full`, top_insert_time in the simulator |
| insert or modify that needs shifts or an eviction, full key load | (none) | 9,301 to 10,178 cycles for one shift, 20,975 and 26,859 for an eviction | full | `make test-full`, full_openflow_s1 and full_openflow_s2 |
| clock, synthesis | 480 MHz (2,083 ps) | layout estimate met by 9 ps; the netlist report misses by 127.3 ps on 24 endpoints, all the value map's report pick pointer, 634 endpoints under 150 ps. Best: met, worst endpoint +21.7 ps, on the same RTL with the release 1.2 VERSION value (see known issues, Timing) | full | `make synth` |
| clock, routed, WC and BC | 480 MHz (2,083 ps) | all 11 units (esn_bvmem as one of its strides) routed with no DRC violation, proved equal to their RTL and met at both corners in setup, hold, recovery and removal (see Layout) | reduced, unit by unit | `make pnr` |
| prefix-bucket fill at the first STASH_FULL | (none) | 98.0% of the 256 slots of a group | reduced (prefix unit test, same group size as full) | `make test`, pfx_fill |
| dual-lane build: keys per cycle, no commands | 2 | 2 (4,000 keys in 2,000 cycles) | full, dual | `make test-full`, full_dual |
| dual-lane build: cycles taking a beat with both lanes full while commands of every kind run back to back | at least 7 of every 8 | at least 7 in every 8-cycle window | full and reduced, dual | `make test-full`, full_dual; `make test`, dual_updates |
| dual-lane build: latency, results unheld | fixed, at most 24 cycles, the same in both lanes | 15 cycles in both lanes in every test | full and reduced, dual | `make test` and `make test-full`, every dual-lane top-level test |
| dual-lane build: insert or modify with a free column in place, full two-lane key load | at most 8,192 cycles | worst 6,098, mean 5,508 (8 updates) | full, dual | `make test-full`, full_dual |
| dual-lane build: table bits per rule at 1,024 rules, beside the single-lane 8,401.8 | (reported, no target) | 16,669.3 (16,544.0 macro, 125.3 flop) | full, dual | `make synth` |
| dual-lane build: clock, synthesis | 480 MHz (2,083 ps) | layout estimate met by 21 ps; the netlist report misses by 11.2 ps on two endpoints of the same value-map path, 1,887 endpoints under 150 ps. Best: met, worst endpoint +14.9 ps, on the same RTL with the release 1.2 VERSION value (see known issues, Timing) | full, dual | `make synth` |
| dual-lane build: clock, routed, WC and BC | 480 MHz (2,083 ps) | all 11 units (esn_bvmem as one of its strides) routed with no DRC violation, proved equal to their RTL and met at both corners in setup, hold, recovery and removal (see Layout) | reduced, dual, unit by unit | `make pnr PNR_BUILD=dual_small` |

## Building and testing

The test command, which CI runs for every landing, is `make ci`. It runs the
following without stopping at the first failure, and its test report comes
last:

- the landing tests (`make test`). Every reduced-build top-level test runs
  in Verilator, built as one model from `dv/tb/tb.f` with line, branch and
  user coverage, and the reduced dual-lane top-level tests run in a second
  Verilator model, from `dv/tb/tb_dual.f`. The simulator runs the unit tests
  of both builds, a fixed set of eight single-lane top-level tests (lookup,
  updates, reset under traffic, protection, repair, cuckoo moves and
  placement), every reduced dual-lane top-level test, and the full-size
  tests `full_short` and `full_hidden_action`. The `landing=` field of
  `dv/tests.list` says where each test lands, and each run serves both
  `test` and `coverage`;
- lint with Verilator and slang, of the single-lane and dual-lane builds at
  both sizes (`make lint`);
- elaboration by synthesis of the same four builds, with checks for latches,
  loops, undriven or multiply driven nets and selects that can read past the
  end of an array (`make elab`);
- formal proofs of the FIFO, the intake slot rules, the host queues, the
  resolve result, the counters and the commit rule at small sizes
  (`make formal`);
- 42 one-line faults applied to copies of the RTL
  ([dv/mutants/README.rst](dv/mutants/README.rst), `make mutants`);
- the coverage report of the landing runs: at least 90% line and branch
  coverage over the union of the reduced single-lane and dual-lane models,
  every exclusion quoting its line (`dv/coverage_exclusions`), and every
  cover point hit unless `dv/cover_waivers` lists it with a reason
  (`make coverage`);
- the test report, with the wall and processor time of every build and
  run. A test listed in `dv/known_failing.list` is run and reported but does
  not fail it, and a run that the landing leaves out is reported as not run.

`make test-full` runs every test in every simulator that its `runs=` field
allows, in its own folder, with its own test and coverage reports. It adds
the reduced-build top-level tests in the simulator, the unit tests and
`full_short` in Verilator (the full-size model counts cover points only), the
Verilator runs of four dual-lane tests that land in the simulator only, and
the full-size tests that load 1,024 rules (`full_openflow_s1`,
`full_openflow_s2`, `full_adversarial`, `full_mac_evict`,
`full_place_model`, `full_place_evict_blocks` and, in the dual-lane build,
`full_dual`). These run 1 to 2.5 million cycles each, most of it loading the
rules, so together they do not fit a landing on two cores. The full-size
target figures are taken from `make test-full`, which, like `make pnr`, runs
before a release and after a change to placement, the update engine, the
prefix engines or a target figure. The verification plan (Tiers) gives the
reasons for each tier.

For release 1.3, `make test-full` ran once, with `JOBS=6`, at the release
commit, on six cores of the 8-core machine shared with layout and
synthesis runs (the other two held the CI run below). It took 4,210 s, with
21,248 s of processor time, and 293 runs passed with none failed. Its
coverage report, read again with the waivers of the final commit, gives
98.5% line and 99.4% branch coverage over every model it built and hits 133
of 139 cover points. It fails on three of them (known issues, Verification):
the two report-pick wrap points that only the full-size model names, which
`full_short` never reaches because it injects no fault, and the held-report
notice point of the scrub unit bench.

`JOBS` sets the parallel jobs (the number of cores by default). The runner
starts the Verilator model builds first, then the runs with the longest
time-out.

`.ci/run` ran twice from a clean clone of the commit of this README's RTL,
tests and scripts, with an empty HOME. The first ran with `JOBS=6` on the
8-core machine while other work used about three cores. The second was held
to two cores (`taskset`, `JOBS=2`) with nothing else running on the machine.

| run | cores | wall time | test run, wall and processor time | runs | result |
|---|---|---|---|---|---|
| `JOBS=2`, held to two cores, machine otherwise idle | 2 | 3,379 s | 3,371 s, 5,756 s | 167 | pass: tests (167 passed), mutants (38 killed, 2 equivalent, 2 waived), proofs, lint and elaboration of the four builds, coverage (97.3% line, 97.7% branch, 115 of 119 cover points hit, 4 waived) |
| `JOBS=6`, beside other work | 8 | 1,048 s | 1,042 s, 5,038 s | 167 | pass, with the same figures |

The two-core run meets the hour that CI aims at, and the eight-core run the
half hour. The two-core figure of release 1.3 (5,011 s) was taken while the
other six cores ran `make test-full`, layout and synthesis, which shared the
machine's caches and memory with the two cores, so the two figures are not a
measure of the same load.

`make synth` synthesizes the full-size design, counts its table bits per rule
(macros and flop-built tables, `syn/table_registers.list`), fails when the
single-lane figure is over the area limit, and writes a timing report that
names the worst endpoints of every unit. It ran again on the RTL and
synthesis scripts of this README and gave the figures of the table above,
the same as at the release commit.

The file lists are `rtl/esn_acl.f` (full size) and `rtl/esn_acl_small.f`
(reduced: 4 blocks, 1 MAC block, 4 prefix groups, 256 rules), and
`rtl/esn_acl_dual.f` and `rtl/esn_acl_dual_small.f` for the dual-lane build
at the same two sizes. `make synth` synthesizes the full-size single-lane
and dual-lane builds in turn (`make synth-full`, `make synth-dual`). Simulation also
needs the macro models in `rtl/mem/sim/models.f`. The register header is
`sw/esn_acl_regs.h`. The tools behind each step, and their versions, are
listed in [tools/README.rst](tools/README.rst).

## Layout

`make pnr` runs outside CI. The reduced build synthesizes to 418,499 cells
(`make pnr-gls`), far past the 40,000 that one layout takes in reasonable
time, so each of its units is synthesized, placed and routed on its own, from
one config and one SDC (`syn/pnr/`), with the stock OpenROAD flow at the slow
(WC) and fast (BC) ASAP7 corners and a 2,083 ps clock. Every input and output
has a maximum delay of 40 percent of the cycle and a minimum delay of 20 ps
(inputs) or -20 ps (outputs), against a virtual clock that follows the unit's
clock tree. The reset input of a unit is the synchronized reset and has the
same port delays. It is cut from timing up to detailed placement, while its
net is unbuffered, and timed from the clock-tree step on, so the clock-tree
repair, the hold repair, routing and the final report see the recovery and
removal checks of every flop with an asynchronous reset. Each routed netlist
is proved equal to its RTL, and the synthesized netlist of the whole reduced
build passes a short top-level test of its own in the simulator from unknown
state (`make pnr-gls`). esn_bvmem is past the size of one layout, so one of
its two-bank strides stands for it. The destination prefix engine differs
from the source engine only in a parameter, and the reset synchronizer (two
registers) is not laid out. `syn/pnr_report.py` prints the table and fails
on any negative slack of the four checks at either corner, on a unit whose
summary lacks one of them, and on a path outside the setup, hold, recovery
and removal groups.

Every unit of both reduced builds was laid out from the RTL, constraints and
layout scripts of this README, from an exported tree, with `make pnr
PNR_JOBS=3 PNR_CORES=1` and `make pnr PNR_BUILD=dual_small PNR_JOBS=3
PNR_CORES=1` running at once on the 8-core machine beside other work (11 and
23 minutes of wall time, each with its `make pnr-gls`, which passed in both).

| unit | cells after layout | macros | WC setup (ps) | WC hold (ps) | WC recovery (ps) | WC removal (ps) | BC setup (ps) | BC hold (ps) | BC recovery (ps) | BC removal (ps) | routed, DRC, equivalence | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| esn_intake | 10,204 | 0 | 73.0 | 23.6 | 865.7 | 51.7 | 195.4 | 17.2 | 980.1 | 56.1 | all nets, 0, equal | pass |
| esn_vmap | 18,544 | 0 | 398.0 | 58.4 | 692.4 | 58.5 | 740.3 | 23.5 | 873.5 | 70.1 | all nets, 0, equal | pass |
| esn_range | 70,513 | 10 | 102.4 | 43.0 | 522.4 | 128.7 | 525.2 | 18.8 | 729.5 | 116.5 | all nets, 0, equal | pass |
| esn_scrub | 17,086 | 0 | 34.5 | 31.4 | 962.2 | 51.5 | 173.5 | 21.0 | 1,024.4 | 58.7 | all nets, 0, equal | pass |
| esn_resolve | 59,658 | 0 | 260.9 | 34.3 | 765.6 | 86.4 | 737.3 | 22.3 | 908.6 | 85.8 | all nets, 0, equal | pass |
| esn_action | 3,782 | 3 | 61.5 | 27.0 | 902.4 | 59.3 | 178.9 | 8.5 | 986.4 | 64.4 | all nets, 0, equal | pass |
| esn_host | 20,001 | 0 | 500.9 | 29.7 | 774.3 | 43.9 | 801.6 | 16.0 | 932.0 | 52.7 | all nets, 0, equal | pass |
| esn_pfxmgr | 47,395 | 4 | 41.9 | 17.3 | 552.2 | 40.5 | 167.6 | 2.5 | 805.5 | 58.6 | all nets, 0, equal | pass |
| esn_update | 44,652 | 1 | 56.6 | 26.3 | 455.2 | 54.5 | 669.0 | 19.3 | 770.4 | 63.3 | all nets, 0, equal | pass |
| esn_pfx | 69,738 | 96 | 273.8 | 33.4 | 619.1 | 73.3 | 640.0 | 25.1 | 814.6 | 85.7 | all nets, 0, equal | pass |
| esn_bvmem_stride, for esn_bvmem | 14,283 | 2 | 109.4 | 19.6 | 910.1 | 61.0 | 617.7 | 17.7 | 977.1 | 57.2 | all nets, 0, equal | pass |

| unit, dual-lane build | cells after layout | macros | WC setup (ps) | WC hold (ps) | WC recovery (ps) | WC removal (ps) | BC setup (ps) | BC hold (ps) | BC recovery (ps) | BC removal (ps) | routed, DRC, equivalence | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| esn_range | 158,458 | 20 | 59.7 | 36.0 | 416.0 | 147.2 | 467.8 | 14.6 | 658.0 | 147.4 | all nets, 0, equal | pass |
| esn_pfx | 123,423 | 192 | 122.8 | 13.1 | 267.6 | 77.8 | 485.7 | 17.2 | 607.4 | 90.2 | all nets, 0, equal | pass |
| esn_resolve | 68,888 | 0 | 255.8 | 41.4 | 633.0 | 70.7 | 694.2 | 17.5 | 839.1 | 83.3 | all nets, 0, equal | pass |
| esn_pfxmgr | 46,947 | 4 | 31.8 | 24.2 | 532.9 | 43.5 | 163.0 | 10.0 | 818.6 | 54.0 | all nets, 0, equal | pass |
| esn_update | 44,667 | 1 | 37.2 | 28.5 | 453.5 | 34.3 | 660.7 | 18.5 | 756.2 | 57.4 | all nets, 0, equal | pass |
| esn_bvmem_stride, for esn_bvmem | 24,309 | 4 | 151.1 | 33.1 | 837.1 | 64.2 | 625.6 | 19.2 | 944.5 | 61.6 | all nets, 0, equal | pass |
| esn_host | 22,211 | 0 | 471.9 | 35.6 | 623.6 | 50.6 | 817.3 | 20.7 | 834.2 | 67.7 | all nets, 0, equal | pass |
| esn_intake | 18,596 | 0 | 46.4 | 19.2 | 784.9 | 56.4 | 183.7 | 19.6 | 938.0 | 58.4 | all nets, 0, equal | pass |
| esn_vmap | 19,632 | 0 | 413.5 | 45.7 | 646.3 | 59.4 | 763.8 | 20.7 | 872.0 | 57.8 | all nets, 0, equal | pass |
| esn_scrub | 17,299 | 0 | 33.8 | 33.5 | 728.2 | 58.8 | 173.0 | 22.8 | 907.6 | 61.2 | all nets, 0, equal | pass |
| esn_action | 7,415 | 6 | 18.6 | 21.5 | 814.0 | 74.2 | 151.3 | 14.1 | 930.1 | 75.5 | all nets, 0, equal | pass |

The single-lane esn_pfxmgr meets BC hold by 2.5 ps, so a small change can
turn it into a miss. What is not yet laid out or not yet met is listed in
[doc/known_issues.rst](doc/known_issues.rst), Timing.
