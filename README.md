# Esens-ACL

Esens-ACL is a 1,024-rule, 12-field IPv4/IPv6 ACL classifier in
SystemVerilog, built from single-port SRAM macros for the ASAP7 PDK at
480 MHz. It takes one key per clock and returns the highest-priority matching
rule at a fixed latency, while rules are inserted, modified, moved and deleted
through AXI4-Lite commands. This is release 1.0, and the VERSION register
reads 0x0001_0000.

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

| figure | target | measured | build | make target |
|---|---|---|---|---|
| keys per cycle, no commands | 1 | 1 (2,000 keys in 2,000 cycles) | full | `make test`, full_openflow_s1 |
| cycles taking keys while commands of every kind run back to back | at least 7 of every 8 | at least 7 in every 8-cycle window | full | `make test`, full_openflow_s1 |
| latency, key to result, results unheld | fixed, at most 24 cycles | 15 cycles in every test | full and reduced | `make test`, every top-level test |
| table bits per rule at 1,024 rules (macros and flop-built tables) | at most 8,500 | 8,397.3 (8,320.0 macro, 77.3 flop) | full | `make synth` |
| insert or modify with a free column in place, full key load | at most 8,192 cycles | worst 5,967, mean 5,318 to 5,803 (8 updates per seed) | full | `make test`, full_openflow_s1 and full_openflow_s2 |
| the same, prefix moves included | at most 8,192 cycles | worst 5,259, mean about 4,860 | reduced | `make test`, top_insert_time |
| insert or modify that needs shifts or an eviction, full key load | (none) | 10,040 to 10,143 cycles for one shift, 30,948 and 35,077 for an eviction | full | `make test`, full_openflow_s1 and full_openflow_s2 |
| clock, synthesis | 480 MHz (2,083 ps) | layout estimate met by 28.1 ps; the netlist report misses by 147.4 ps, 258 endpoints under 150 ps (see known issues, Timing) | full | `make synth` |
| clock, routed, WC and BC | 480 MHz (2,083 ps) | all 11 units (esn_bvmem as one of its strides) routed with no DRC violation, proved equal to their RTL and met at both corners (see Layout) | reduced, unit by unit | `make pnr` |
| prefix-bucket fill at the first STASH_FULL | (none) | 98.0% of the 256 slots of a group | reduced (prefix unit test, same group size as full) | `make test`, pfx_fill |

## Building and testing

The test command, which CI runs, is `make ci`. It runs the following without
stopping at the first failure, and its test report comes last:

- every unit and top-level test in the simulator and in Verilator, on the
  reduced build and, for the 1,024-rule tests, on the full build in the
  simulator only (`runs=simulator` in `dv/tests.list`). Each Verilator model
  is built once with line, branch and user coverage. Each test runs once, and the
  same run serves `test` and `coverage`. The reduced-build top-level
  testbench is built as two models, `dv/tb/tb_operation.f` (lookup,
  protection, placement and cuckoo tests) and `dv/tb/tb_faults.f` (repair
  and fault tests);
- lint with Verilator and slang, at both sizes (`make lint`);
- elaboration by synthesis, with checks for latches, loops and undriven or
  multiply driven nets (`make elab`);
- formal proofs of the FIFO, the intake slot rules, the host queues, the
  resolve result, the counters and the commit rule at small sizes
  (`make formal`);
- 34 one-line faults applied to copies of the RTL
  ([dv/mutants/README.rst](dv/mutants/README.rst), `make mutants`);
- the coverage report: at least 90% line and branch coverage in Verilator,
  and every testbench cover point hit unless `dv/cover_waivers` lists it with
  a reason (`make coverage`);
- the test report, with the processor time of every build and run. A test
  listed in `dv/known_failing.list` is run and reported but does not fail it.

`JOBS` sets the parallel jobs (the number of cores by default).

Two runs of `.ci/run` from clean clones with an empty HOME passed. Both
shared the 8-core development machine with each other and with layout and
test jobs for part of the time, so their figures are upper bounds.

| run | cores | commit | wall time | test run, processor time | runs | result |
|---|---|---|---|---|---|---|
| `JOBS=2`, held to two cores | 2 | before the fixes of the last code reading | 10,227 s | 16,426 s | 179 | pass |
| `JOBS=8` | 8, two of them shared with the run above | with those fixes | 3,486 s | 18,024 s | 209 | pass |

In the `JOBS=8` run the test run took 3,294 s. Its critical path was the
Verilator model of `dv/tb/tb_operation.f`, built in 2,216 s, whose
single-threaded conversion must end before its compile starts; the longest
simulator run was `full_openflow_s2` (1,268 s). Mutants, proofs, lint and
elaboration ran beside it. The coverage report of that run gave 98.2% line
and 99.3% branch coverage and hit all 119 testbench cover points. The aim of
about half an hour on 8 cores is not met, and on two cores CI takes close to
three hours (known issues, Verification).

`make synth` synthesizes the full-size design, counts its table bits per rule
(macros and flop-built tables, `syn/table_registers.list`) and writes a timing
report that names the worst endpoints of every unit.

The file lists are `rtl/esn_acl.f` (full size) and `rtl/esn_acl_small.f`
(reduced: 4 blocks, 1 MAC block, 4 prefix groups, 256 rules). Simulation also
needs the macro models in `rtl/mem/sim/models.f`. The register header is
`sw/esn_acl_regs.h`. The tools behind each step, and their versions, are
listed in [tools/README.rst](tools/README.rst).

## Layout

`make pnr` runs outside CI. The reduced build synthesizes to 413,092 cells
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
and the reset synchronizer (two registers) is not laid out. `syn/pnr_report.py` prints the table. It comes from runs on clean clones,
on six cores shared with other work. `make pnr` ran as one call over every
unit, three units at a time of two cores each (`PNR_JOBS=3 PNR_CORES=2`),
in 2,857 s, and every unit and `make pnr-gls` passed. After the fixes of the
last code reading, the units whose logic changed were laid out again from
the current RTL, by `make pnr PNR_UNITS="esn_range esn_pfxmgr esn_host
esn_bvmem_stride" PNR_JOBS=2 PNR_CORES=2` (588 s, `make pnr-gls` included,
all passed) and `make pnr-esn_update PNR_CORES=2` (252 s, passed). Since the
first run the other units have changed in comments only.

| unit | cells after layout | macros | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | routed, DRC, equivalence | result |
|---|---|---|---|---|---|---|---|---|
| esn_intake | 10,285 | 0 | 59.7 | 20.2 | 188.5 | 17.8 | all nets, 0, equal | pass |
| esn_action | 3,756 | 3 | 16.0 | 28.3 | 149.2 | 15.4 | all nets, 0, equal | pass |
| esn_scrub | 14,559 | 0 | 25.8 | 36.2 | 170.9 | 21.6 | all nets, 0, equal | pass |
| esn_host | 20,246 | 0 | 447.3 | 26.7 | 765.4 | 19.5 | all nets, 0, equal | pass |
| esn_pfxmgr | 47,537 | 4 | 37.7 | 29.0 | 169.1 | 11.1 | all nets, 0, equal | pass |
| esn_vmap | 18,436 | 0 | 292.3 | 43.6 | 697.8 | 20.4 | all nets, 0, equal | pass |
| esn_update | 44,785 | 1 | 35.8 | 26.3 | 652.2 | 18.7 | all nets, 0, equal | pass |
| esn_range | 67,714 | 10 | 123.7 | 39.0 | 530.7 | 16.6 | all nets, 0, equal | pass |
| esn_pfx | 65,472 | 96 | 167.0 | 30.9 | 603.5 | 24.9 | all nets, 0, equal | pass |
| esn_resolve | 61,992 | 0 | 198.3 | 46.7 | 720.5 | 21.6 | all nets, 0, equal | pass |
| esn_bvmem_stride, for esn_bvmem | 13,523 | 2 | 209.4 | 38.7 | 648.9 | 20.1 | all nets, 0, equal | pass |

What is not yet laid out or not yet met is listed in
[doc/known_issues.rst](doc/known_issues.rst), Timing.
