# Esens-ACL

Esens-ACL is a 1,024-rule, 12-field IPv4/IPv6 ACL classifier in
SystemVerilog, built from single-port SRAM macros for the ASAP7 PDK at
480 MHz. It takes one key per clock and returns the highest-priority matching
rule at a fixed latency, while rules are inserted, modified, moved and deleted
through AXI4-Lite commands. This is release 1.2, and the VERSION register
reads 0x0001_0002. Release 1.2 adds the dual-lane build, which takes two keys
per clock on one rule set for a 400GbE port. The single-lane build keeps the
ports, latency, table bits and tests of release 1.1. Its error log entries
gain a copy field and a healed flag, which read 0 there, and a BUILD register
gives the lane count.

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
| table bits per rule at 1,024 rules (macros and flop-built tables) | at most 8,500 | 8,401.7 (8,320.0 macro, 81.7 flop) | full | `make synth` |
| insert or modify with a free column in place, full key load | at most 8,192 cycles | worst 6,100, mean 5,175 and 5,385 (8 updates per seed) | full | `make test-full`, full_openflow_s1 and full_openflow_s2 |
| the same, prefix moves included | at most 8,192 cycles | worst 4,860, mean 4,850 (2 updates; 21 without moves, worst 5,441) | reduced | `make test`, top_insert_time |
| insert or modify that needs shifts or an eviction, full key load | (none) | 9,296 to 10,172 cycles for one shift, 20,969 and 26,851 for an eviction | full | `make test-full`, full_openflow_s1 and full_openflow_s2 |
| clock, synthesis | 480 MHz (2,083 ps) | layout estimate met by 10.7 ps; the netlist report misses by 43.8 ps (value map count correction, host read data), 240 endpoints under 150 ps. Best this release: -7.8 ps, before the last value-map change (see known issues, Timing) | full | `make synth` |
| clock, routed, WC and BC | 480 MHz (2,083 ps) | all 11 units (esn_bvmem as one of its strides) routed with no DRC violation, proved equal to their RTL and met at both corners (see Layout) | reduced, unit by unit | `make pnr` |
| prefix-bucket fill at the first STASH_FULL | (none) | 98.0% of the 256 slots of a group | reduced (prefix unit test, same group size as full) | `make test`, pfx_fill |
| dual-lane build: keys per cycle, no commands | 2 | 2 (4,000 keys in 2,000 cycles) | full, dual | `make test-full`, full_dual |
| dual-lane build: cycles taking a beat with both lanes full while commands of every kind run back to back | at least 7 of every 8 | at least 7 in every 8-cycle window | full and reduced, dual | `make test-full`, full_dual; `make test`, dual_updates |
| dual-lane build: latency, results unheld | fixed, at most 24 cycles, the same in both lanes | 15 cycles in both lanes in every test | full and reduced, dual | `make test` and `make test-full`, every dual-lane top-level test |
| dual-lane build: insert or modify with a free column in place, full two-lane key load | at most 8,192 cycles | worst 6,092, mean 5,501 (8 updates) | full, dual | `make test-full`, full_dual |
| dual-lane build: table bits per rule at 1,024 rules, beside the single-lane 8,401.7 | (reported, no target) | 16,669.2 (16,544.0 macro, 125.2 flop) | full, dual | `make synth` |
| dual-lane build: clock, synthesis | 480 MHz (2,083 ps) | layout estimate met by 11.6 ps; the netlist report misses by 78.5 ps (a MAC stride's flop-built parity read, a prefix stash compare), 2,665 endpoints under 150 ps. Best: met, worst endpoint +24.9 ps, before the heal statuses were registered (see known issues, Timing) | full, dual | `make synth` |
| dual-lane build: clock, routed, WC and BC | 480 MHz (2,083 ps) | all 11 units (esn_bvmem as one of its strides) routed with no DRC violation, proved equal to their RTL and met at both corners (see Layout) | reduced, dual, unit by unit | `make pnr PNR_BUILD=dual_small` |

## Building and testing

The test command, which CI runs for every landing, is `make ci`. It runs the
following without stopping at the first failure, and its test report comes
last:

- the landing tests (`make test`). Every reduced-build top-level test runs
  in Verilator, built as one model from `dv/tb/tb.f` with line, branch and
  user coverage. The simulator runs the unit tests, a fixed set of eight
  top-level tests (lookup, updates, reset under traffic, protection, repair,
  cuckoo moves and placement) and `full_hidden_action`. The short full-size
  test `full_short` runs in both. The reduced dual-lane build runs its unit
  tests and its top-level tests (`dv/tb/tb_dual.f`) in the simulator. The
  `landing=` field of `dv/tests.list` says where each test lands, and each
  run serves both `test` and `coverage`;
- lint with Verilator and slang, of the single-lane and dual-lane builds at
  both sizes (`make lint`);
- elaboration by synthesis of the same four builds, with checks for latches,
  loops and undriven or multiply driven nets (`make elab`);
- formal proofs of the FIFO, the intake slot rules, the host queues, the
  resolve result, the counters and the commit rule at small sizes
  (`make formal`);
- 42 one-line faults applied to copies of the RTL
  ([dv/mutants/README.rst](dv/mutants/README.rst), `make mutants`);
- the coverage report of the landing runs: at least 90% line and branch
  coverage in Verilator, and every testbench cover point hit unless
  `dv/cover_waivers` lists it with a reason (`make coverage`);
- the test report, with the wall and processor time of every build and
  run. A test listed in `dv/known_failing.list` is run and reported but does
  not fail it, and a run that the landing leaves out is reported as not run.

`make test-full` runs every test in every simulator that its `runs=` field
allows, in its own folder, with its own test and coverage reports, whose
cover report takes no waiver. It adds the reduced-build top-level tests in
the simulator, the unit tests in Verilator, and the full-size tests that
load 1,024 rules (`full_openflow_s1`, `full_openflow_s2`,
`full_adversarial`, `full_mac_evict`, `full_place_model`,
`full_place_evict_blocks` and, in the dual-lane build, `full_dual`). These run 1 to 2.5 million cycles each, most of
it loading the rules, and take 260 to 1,270 s of processor time each in the
simulator, so together they do not fit a landing on two cores. `full_short`
and `full_hidden_action` keep the full build in every landing. The
full-size target figures are taken from `make test-full`, which, like
`make pnr`, runs before a release and after a change to placement, the
update engine, the prefix engines or a target figure.

In release 1.2 `make test-full` was not run as a whole. `full_dual`, which
gives the dual-lane figures of the results table, was run on its own with
the runner's full tier (`dv/run_tests.py --tier full --only full_dual`, 1,095 s
in the simulator on a shared machine) and passed. The single-lane
full-size figures are from the run of release 1.1 below. The single-lane
RTL changed in this release only by the lane and copy loops, which reduce
to the release 1.1 logic, and the landing tests, `full_short` among them,
pass on it.

For release 1.1, `make test-full` ran once, with `JOBS=4` on the 8-core machine shared with
layout and synthesis runs, at the commit before the last RTL change (the
cover walk of the prefix manager, which changes no cycle of its behaviour,
and after which the prefix unit tests and five top-level tests were run
again in the simulator). It took 4,575 s, with 17,934 s of
processor time, and 222 runs passed with none failed. Its coverage report
gave 98.3% line and 99.3% branch coverage and hit 125 of 128 cover points.
It failed on the three wrap points of the report pick named above, which
that commit's Makefile gave no waiver, and passes when read again with the
waivers of `dv/cover_waivers`.

`JOBS` sets the parallel jobs (the number of cores by default). The runner
starts the Verilator model builds first, then the runs with the longest
time-out.

Release 1.2 ran `.ci/run` once, on 8 cores (first row below). It was not
timed on two cores. Its test run took 2,050 s more processor time than
release 1.1's (the dual-lane unit and top-level tests in the simulator),
and the lint of the full-size dual-lane build about 700 s, so a two-core
run would take roughly 6,800 s, near the 120 minutes of a landing (known
issues, Verification). For release 1.1, two runs of `.ci/run` from clean
clones with an empty HOME were timed. The second was of the final RTL and
tests. The first was held to two cores (`taskset`, with every other process of the
machine kept off them, apart from its first minute), at a commit whose
tests are those of this release and whose RTL lacks only the acquire split
of the prefix manager, the last timing fixes (resolve heal selects, label
free list, report pick pointer, cover walk) and the VERSION value.

| run | cores | wall time | test run, wall and processor time | runs | result |
|---|---|---|---|---|---|
| release 1.2, `JOBS=8`, from a clean clone with an empty HOME, at a commit whose RTL, tests and scripts are those of this README (only documents changed after it) | 8, shared with synthesis and layout runs | 2,442 s | 2,434 s, 11,261 s | 151 | pass: tests, mutants (38 killed, 2 equivalent, 2 waived), proofs, lint and elaboration of the four builds, coverage (96.5% line, 96.5% branch, 112 of 116 cover points hit, 4 waived) |
| `JOBS=2`, held to two cores | 2 | 5,304 s | 5,279 s, 9,211 s | 118 | tests, mutants, proofs, lint and elaboration passed; the coverage report failed on three cover points, waived since (below) |
| `JOBS=8`, whose RTL, tests and scripts are those of this README | 8, shared with a `make test-full` run for its first 14 minutes | 1,823 s | 1,808 s, 9,463 s | 118 | pass: tests, mutants, proofs, lint, elaboration and coverage (96.7% line, 97.4% branch, 112 of 116 cover points hit, 4 waived) |

In the `JOBS=2` run the two Verilator models took most of the time: the
full-size model of `full_short` 2,259 s of processor time to build and
342 s to run, the reduced-build model 841 s. Mutants took 323 s. The
coverage report gave 96.7% line and 97.5% branch coverage, from the
top-level runs alone, and hit 112 of 116 cover points. It failed on the
wrap points of the report pick that only the full-size model names
(`dv/cover_waivers` now lists them with their reasons) and on no other
check. The 60-minute target on two cores is not met (known issues,
Verification), though CI now fits the 120 minutes of a landing there, where
release 1.0 took 10,227 s. On 8 cores the aim of about half an hour is met.
There the full-size Verilator model (1,041 s to build) and the
slowest Verilator run (`top_place_one_block`, about 400 s) end last.

`make synth` synthesizes the full-size design, counts its table bits per rule
(macros and flop-built tables, `syn/table_registers.list`) and writes a timing
report that names the worst endpoints of every unit.

The file lists are `rtl/esn_acl.f` (full size) and `rtl/esn_acl_small.f`
(reduced: 4 blocks, 1 MAC block, 4 prefix groups, 256 rules), and
`rtl/esn_acl_dual.f` and `rtl/esn_acl_dual_small.f` for the dual-lane build
at the same two sizes. `make synth` synthesizes the full-size single-lane
and dual-lane builds in turn (`make synth-full`, `make synth-dual`). Simulation also
needs the macro models in `rtl/mem/sim/models.f`. The register header is
`sw/esn_acl_regs.h`. The tools behind each step, and their versions, are
listed in [tools/README.rst](tools/README.rst).

## Layout

`make pnr` runs outside CI. The reduced build synthesizes to 412,172 cells
(`make pnr-gls`), far past the 40,000 that one layout takes in reasonable
time, so each of its units is synthesized, placed and routed on its own, from
one config and one SDC (`syn/pnr/`), with the stock OpenROAD flow at the slow
(WC) and fast (BC) ASAP7 corners and a 2,083 ps clock. Every input and output
has a maximum delay of 40 percent of the cycle and a minimum delay of 20 ps
(inputs) or -20 ps (outputs), against a virtual clock that follows the unit's
clock tree. Each routed netlist is proved equal to its RTL, and the
synthesized netlist of the whole reduced build passes a short top-level test
of its own in the simulator from unknown state (`make pnr-gls`). esn_bvmem is
past the size of one layout, so one of its two-bank strides stands for it. The
destination prefix engine differs from the source engine only in a parameter,
and the reset synchronizer (two registers) is not laid out.
`syn/pnr_report.py` prints the table.

Every unit whose RTL changed in this release was laid out again from the
RTL it has now, three units at a time of two cores each (`make pnr
PNR_UNITS=... PNR_JOBS=3 PNR_CORES=2`, from exported trees of the commits,
with `make pnr-gls` after each call, which passed each time): esn_pfx,
esn_scrub and esn_update (24 minutes with five other units, whose RTL then
changed again), esn_resolve, esn_vmap, esn_range and esn_action (41 minutes),
and esn_pfxmgr and esn_host (14 minutes). esn_intake and esn_bvmem_stride
did not change, and their rows are from the layout of release 1.0.

| unit | cells after layout | macros | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | routed, DRC, equivalence | result |
|---|---|---|---|---|---|---|---|---|
| esn_intake | 10,285 | 0 | 59.7 | 20.2 | 188.5 | 17.8 | all nets, 0, equal | pass |
| esn_action | 3,756 | 3 | 16.0 | 28.3 | 149.2 | 15.4 | all nets, 0, equal | pass |
| esn_scrub | 14,503 | 0 | 27.3 | 35.0 | 169.4 | 24.1 | all nets, 0, equal | pass |
| esn_host | 19,624 | 0 | 400.6 | 34.7 | 755.7 | 17.0 | all nets, 0, equal | pass |
| esn_pfxmgr | 46,472 | 4 | 41.5 | 20.1 | 170.7 | 10.1 | all nets, 0, equal | pass |
| esn_vmap | 18,305 | 0 | 289.6 | 41.7 | 714.5 | 15.3 | all nets, 0, equal | pass |
| esn_update | 45,987 | 1 | 61.2 | 27.4 | 681.4 | 18.9 | all nets, 0, equal | pass |
| esn_range | 65,882 | 10 | 92.3 | 21.4 | 543.2 | 13.1 | all nets, 0, equal | pass |
| esn_pfx | 67,642 | 96 | 338.2 | 21.7 | 659.5 | 24.5 | all nets, 0, equal | pass |
| esn_resolve | 59,649 | 0 | 224.9 | 43.1 | 692.7 | 16.9 | all nets, 0, equal | pass |
| esn_bvmem_stride, for esn_bvmem | 13,523 | 2 | 209.4 | 38.7 | 648.9 | 20.1 | all nets, 0, equal | pass |

The dual-lane build was laid out unit by unit at reduced size in the same
way (`make pnr PNR_BUILD=dual_small`, from exported trees of this release's
commits), every unit but the reset synchronizer. The first layouts of
esn_pfx and esn_range missed both corners on a path from the posted heal
target through the new heal status to the unit's output, which ran through
the unit in one cycle. Both statuses now leave a register, and the second
layouts are in the table. The single-lane rows above are from release 1.1:
the single-lane build's RTL changed in this release only by the lane and
copy loops, and it was not laid out again. All eleven dual-lane units are
routed with no DRC violation, proved equal to their RTL and met at both
corners. `make pnr-gls` (the synthesized single-lane reduced
build in the simulator from unknown state) passed on the RTL of this
release.

| unit, dual-lane build | cells after layout | macros | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | routed, DRC, equivalence | result |
|---|---|---|---|---|---|---|---|---|
| esn_intake | 18,583 | 0 | 45.2 | 21.2 | 183.0 | 16.7 | all nets, 0, equal | pass |
| esn_vmap | 19,603 | 0 | 440.0 | 41.7 | 770.9 | 18.1 | all nets, 0, equal | pass |
| esn_range | 156,187 | 20 | 66.5 | 23.5 | 465.8 | 12.9 | all nets, 0, equal | pass |
| esn_scrub | 16,560 | 0 | 27.9 | 42.9 | 171.2 | 21.3 | all nets, 0, equal | pass |
| esn_resolve | 68,705 | 0 | 250.3 | 37.7 | 693.8 | 16.6 | all nets, 0, equal | pass |
| esn_action | 7,375 | 6 | 18.5 | 21.5 | 153.2 | 16.9 | all nets, 0, equal | pass |
| esn_host | 19,678 | 0 | 441.4 | 25.9 | 769.2 | 17.4 | all nets, 0, equal | pass |
| esn_pfxmgr | 46,614 | 4 | 29.6 | 20.8 | 161.3 | 9.0 | all nets, 0, equal | pass |
| esn_update | 44,028 | 1 | 34.3 | 25.2 | 675.1 | 16.5 | all nets, 0, equal | pass |
| esn_pfx | 116,339 | 192 | 152.5 | 20.8 | 563.4 | 21.7 | all nets, 0, equal | pass |
| esn_bvmem_stride, for esn_bvmem | 24,297 | 4 | 136.3 | 25.2 | 627.9 | 20.6 | all nets, 0, equal | pass |

One intermediate layout of esn_pfxmgr, before its last change (the cover
walk), missed BC hold by 3.4 ps. The layout of the current RTL meets it by
10.1 ps. What is not yet laid out or not yet met is listed in
[doc/known_issues.rst](doc/known_issues.rst), Timing.
