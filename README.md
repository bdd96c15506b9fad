# Esens-ACL

Esens-ACL is a 1,024-rule, 12-field IPv4/IPv6 ACL classifier in
SystemVerilog. It takes one key per clock, returns the highest-priority
matching rule at a fixed latency, and is built from single-port SRAM macros
for the ASAP7 PDK at 480 MHz. Rules are inserted, modified, moved and deleted
through AXI4-Lite commands while keys keep flowing.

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

- Twelve match fields: policy, key type, ingress port, DMAC, SMAC, EtherType,
  VLAN, PCP, SIP and DIP prefixes (/0 to /32 or /128), IP protocol, DSCP, and
  inclusive L4 source and destination port ranges.
- Exact matching: prefixes are confirmed against the stored prefix, so a hash
  collision costs a placement, never a match.
- EtherType and protocol value maps, run-time prefix-length groups with
  two-choice hashed buckets and a stash, two-stage 8-bit port range codes.
- Hitless insert, modify, move and delete; each command posts one status.
- Placement by least shifts: a rule without a free column in its priority
  gap goes to the block and side that need the fewest neighbour shifts, and a
  MAC rule evicts the candidate of least cost over all MAC blocks. Each
  status shows the column passes its command ran (STS_PASSES), and a block
  whose column metadata reads bad is never used to place, shift or evict.
- Per-rule 36-bit packet and 48-bit byte counters with read and read-and-clear.
- Bounded cuckoo moves: a new prefix whose two buckets are full takes a
  breadth-first displacement path of at most 16 bucket reads, executed
  make-before-break, before it falls back to the stash.
- Parity on every table entry read by a lookup, column metadata and value-map
  counts included, flagged results, background scrub, an error log that drops
  repeats of any logged entry, and one interrupt.
- A way back to good parity for every table: free columns of a logged part
  are healed without a command, a part that holds rules is rebuilt from the
  rule specs the host supplies (REPAIR_OPEN, REPAIR_RULE), and rule-table and
  label-table entries are rebuilt under a one-bit rule (REBUILD_RULE,
  REBUILD_LABEL).

The design follows the mapping-encoding bit-vector scheme of the reference
paper (MEBV: Resource Optimization for Packet Classification Based on Mapping
Encoding Bit Vectors). What is seen at the ports is specified in
[doc/interface.rst](doc/interface.rst), the microarchitecture is in
[doc/architecture.rst](doc/architecture.rst), and what is not yet done or not
yet right is in [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| figure | target | measured | build | make target |
|---|---|---|---|---|
| keys per cycle, no commands | 1 | 1 (2,000 keys in 2,000 cycles) | full | `make test`, full_openflow |
| cycles taking keys while commands of every kind run back to back | at least 7 of every 8 | at least 7 in every 8-cycle window | full | `make test`, full_openflow |
| latency, key to result, results unheld | fixed, at most 24 cycles | 15 cycles in every test | both | `make test`, every top-level test |
| table bits per rule at 1,024 rules (macros and flop-built tables) | at most 8,500 | 8,397.3 (8,320.0 macro, 77.3 flop) | full | `make synth` |
| insert or modify with a free column in place, full key load | at most 8,192 cycles | worst 5,967, mean 5,318 to 5,803 (8 updates per seed) | full | `make test`, full_openflow |
| the same, reduced build, prefix moves included | at most 8,192 cycles | worst 5,259, mean about 4,860 | reduced | `make test`, top_insert_time |
| clock | 480 MHz (2,083 ps) | layout estimate of synthesis met by 47 ps; the netlist report misses by 65 ps (host to the resolve unit's column info), 784 endpoints under 150 ps, none in the value map | full | `make synth` |
| clock, routed, WC and BC | 480 MHz (2,083 ps) | 11 of 11 units routed with no DRC violation (esn_bvmem as one of its strides) and proved equal to the RTL; 10 meet at both corners; esn_resolve misses setup on a port-to-port path (see Layout) | reduced, unit by unit | `make pnr` |
| prefix-bucket fill at the first STASH_FULL | (none) | 98.0% of 256 slots | unit | `make test`, pfx_fill |

Updates that need moves are reported, not bounded. With placement by least
shifts, `full_openflow` (seeds 1 and 2, full build, full key load) took
10,040 to 10,143 cycles for updates of one shift, and 30,948 and 35,077
cycles for a MAC insert whose evicted rule needed five and six shifts (seven
and eight column passes in all).
Before that change the same test took 12,600 to 254,000 cycles for updates
with moves. The reduced build took up to about 8,400 cycles
(`top_insert_time`). The timing misses and the slow moves are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs the following without stopping at the first failure. The test run
starts first and alongside the others, and its report comes last:

- the test run: every unit and top-level test in the simulator and in
  Verilator, on the reduced build and, for the 1,024-rule tests, on the full
  build. Each Verilator model is built once, with line, branch and user
  coverage, and each test runs once; the same run serves `test` and
  `coverage`. The reduced-build top-level testbench is built as two models,
  `dv/tb/tb_operation.f` (lookup, protection, placement and cuckoo tests)
  and `dv/tb/tb_faults.f` (repair and fault tests). Verilator inlines every
  task a test calls, and its conversion time grows faster than the test
  code, so one model of all the tests would take over 16 minutes of
  processor time to convert on the critical path. The model builds start first, and
  the full-size tests, which run in the simulator only (`runs=simulator` in
  the test list), follow with a time-out of their own;
- `lint`: Verilator and slang on the full-size and reduced builds;
- `elab`: synthesis reads the whole design and checks it for latches, loops
  and undriven or multiply driven nets;
- `formal`: SymbiYosys proofs of the FIFO, the intake slot rules, the host
  queues, the resolve result, the counters and the commit rule at small
  sizes;
- `mutants`: 34 one-line faults applied to copies of the RTL
  ([dv/mutants/README.rst](dv/mutants/README.rst));
- the coverage report: line and branch coverage of the RTL in Verilator, at
  least 90% each, from the unit tests and the reduced-build top-level tests,
  and the testbench cover points of every run, the simulator-only full-size
  runs included. A cover point that no run hits fails the report unless
  `dv/cover_waivers` lists it with a reason;
- the test report, with the processor time of every build and run summed. A
  test listed in `dv/known_failing.list` is run and reported but does not
  fail it.

`make test` and `make coverage` each run the tests on their own and fail on
their own criteria. `JOBS` sets the parallel jobs (the number of cores by
default).

The last `make ci`, run through `.ci/run` from a clean clone with an empty
HOME (`JOBS=8` on the 8-core build machine), took 3,225 s in all. Other jobs
held the machine's load average between 25 and 75 for its first half hour,
so the figure is an upper bound for an idle machine. The test run took
3,210 s and 19,354 s of processor time (the five group models and nine unit
models built with coverage, 92 runs in the simulator and 85 in Verilator);
its longest single run was `full_openflow` seed 2, over half an hour of
processor time in the simulator. Mutants, proofs, lint and elaboration ran
beside it and were done within its first 15 minutes. That run found three
test failures, two stale mutant rows and one survivor, a commit proof that
no longer closed and 52 shift-count cover bins not hit, all fixed since and
rerun one by one, without a complete run of the final commit (known issues,
Verification). The half-hour aim is not met, and no run with
`JOBS=2` was made; by its processor time the test run alone would take some
2.7 hours on two cores.

`make synth` synthesizes the full-size design, counts its table bits per rule
(macros and flop-built tables, `syn/table_registers.list`) and writes a timing
report that names the worst endpoints of every unit. The tools behind each step, and their
versions, are listed in [tools/README.rst](tools/README.rst).

The file lists are `rtl/esn_acl.f` (full size) and `rtl/esn_acl_small.f`
(reduced: 4 blocks, 1 MAC block, 4 prefix groups, 256 rules). Simulation also
needs the macro models in `rtl/mem/sim/models.f`. The register header is
`sw/esn_acl_regs.h`.

## Layout

`make pnr` runs outside CI. The reduced build synthesizes to 395,506 cells,
far past the 40,000 that one layout takes in reasonable time, so each unit of
the reduced build is synthesized and laid out on its own, from one config and
one SDC (`syn/pnr/`), with the stock OpenROAD flow at the slow (WC) and fast
(BC) ASAP7 corners and a 2,083 ps clock. Every port has separate minimum and
maximum delays, 40 percent of the cycle for the neighbouring unit, against a
virtual clock that follows the unit's clock tree. Each routed netlist is then
proved equal to its RTL, and the synthesized netlist of the whole reduced
build runs a top-level test in the simulator from unknown state. The table
that `make pnr` prints comes from `syn/pnr_report.py`. `PNR_JOBS` lays out
that many units side by side and `PNR_CORES` sets the cores of each; the
figures below come from runs of two cores each, up to ten units at once,
except esn_vmap, which was laid out again alone on two cores after its takes
and releases were registered (`make pnr-esn_vmap`), esn_pfxmgr, which was
laid out again alone on two cores after its split, and esn_bvmem_stride
(`make pnr-esn_bvmem_stride`) and esn_range (`make pnr-esn_range`), which
were laid out again one after the other on two cores after the stride
registered its repair part select and freed bits.

| unit | cells after layout | macros | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | routed, DRC, equivalence | result |
|---|---|---|---|---|---|---|---|---|
| esn_intake | 10,285 | 0 | 59.7 | 20.2 | 188.5 | 17.8 | all nets, 0, equal | pass |
| esn_action | 3,756 | 3 | 16.0 | 28.3 | 149.2 | 15.4 | all nets, 0, equal | pass |
| esn_scrub | 14,559 | 0 | 25.8 | 36.2 | 170.9 | 21.6 | all nets, 0, equal | pass |
| esn_host | 20,666 | 0 | 473.5 | 27.4 | 774.2 | 20.9 | all nets, 0, equal | pass |
| esn_pfxmgr | 47,444 | 4 | 17.5 | 23.4 | 154.1 | 11.0 | all nets, 0, equal | pass |
| esn_vmap | 18,436 | 0 | 292.3 | 43.6 | 697.8 | 20.4 | all nets, 0, equal | pass |
| esn_update | 47,294 | 1 | 47.4 | 32.9 | 650.0 | 19.6 | all nets, 0, equal | pass |
| esn_range | 67,523 | 10 | 83.8 | 46.8 | 511.4 | 24.0 | all nets, 0, equal | pass |
| esn_pfx | 65,472 | 96 | 167.0 | 30.9 | 603.5 | 24.9 | all nets, 0, equal | pass |
| esn_resolve | 65,874 | 0 | -393.8 | 45.6 | -71.2 | 13.3 | all nets, 0, equal | fails setup |
| esn_bvmem_stride, for esn_bvmem | 13,421 | 2 | 206.9 | 30.8 | 634.7 | 18.3 | all nets, 0, equal | pass |

The synthesized netlist of the whole reduced build (395,506 cells) passes
its top-level test in the simulator from unknown state, with every control
output low in reset and known after it.

The destination prefix engine differs from the source engine only in a
parameter and is not laid out again, and the reset synchronizer (two
registers) is not laid out. esn_bvmem (110,463 cells synthesized) is past
the size of one layout, so one of its two-bank strides (`esn_bvmem_stride`,
`make pnr-esn_bvmem_stride`) stands for it. The rest of esn_bvmem, with its
key error flag, is timed only by the layout estimate of the synthesis step
of `make pnr-esn_bvmem`, which meets by 32.1 ps. What fails or was not run is in
[doc/known_issues.rst](doc/known_issues.rst).
