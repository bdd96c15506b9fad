Known issues
============

Each line is something that is missing, not yet right, or not yet measured,
with its reason. Tests listed as known failures in the test list are run by
``make test`` and reported, but do not fail it.

Features not built
------------------

* Bounded cuckoo moves are not built. A new prefix takes a free slot in either
  of its two buckets, else a stash entry, else the command fails with
  STASH_FULL. When they are built, the path search must treat a slot with bad
  parity as occupied and immovable (design review R2).
* A row part that holds committed rules and has a bad bit is not rebuilt from
  specs resupplied by the host. It stays flagged until its rules have been
  deleted, modified or moved out (design review R1).
* The clear of a logged row's free columns right after the error is logged is
  not built. The next command's column pass zeroes free columns instead.

Behaviour to note
-----------------

* A counter read takes its even-slot and odd-slot partial counts at two
  different points, so the hits it returns need not be a prefix of the result
  stream (interface document, Counters). No hit is lost or counted twice.
* When several sources report errors faster than the log takes them, a
  second different report from a source whose holding register is still full
  is dropped and counted in ERR_OVERFLOW although the log is not full.
* The parity arrays of the stride banks (2,048 bits each), of the MAC strides
  and of the low range tables are small enough that the RAM wrapper builds
  them from flops. With the stashes, value maps, committed-valid mask, column
  metadata, group tables and label free map they make up 77,582 flop table
  bits (75.8 per rule), which ``make synth`` adds to the 8,320.0 macro bits
  per rule for 8,395.8 table bits per rule. Flop table bits are found by the
  register names that ``syn/table_registers.list`` gives. A group that matches
  nothing, or a flop-built RAM in no group, fails the count, but a new table
  built from plain registers under a new name is missed until it is listed.

Not measured or not run
-----------------------

* ``make pnr`` does not exist yet: no layout, no routed timing at the slow and
  fast corners, no equivalence check of a routed netlist and no gate-level
  simulation from unknown state.
* Timing is only from synthesis at the slow corner (``make synth``), with no
  placement. The layout estimate meets 2,083 ps by 118 ps, on the pass-buffer
  parity of the range tables. The netlist's own report, with its buffer trees
  but before placement, has 361 endpoints under 150 ps and a worst slack of
  -199 ps. The failing paths are the ancestor search of the prefix manager
  (group table to ancestor label, -199 ps, also from the intake slot at
  -114 ps), the host read data from the AXI read address with its 40% input
  budget (-108 ps) and the placement masks of the update unit (-62 ps).
* An insert or modify that needs neighbour shifts or a MAC-block eviction takes
  one extra column pass per move, about 4,100 to 4,700 cycles each at full key
  load, so it can exceed 8,192 cycles. The specification's figure only bounds
  updates with a free column in place, which stay under it.
* The top-level tests run on the reduced build only (256 rules, 4 groups).
  LABELS_FULL needs more distinct prefixes than the reduced build holds and is
  only reached in the prefix unit test.
* Counter wrap at 2^36 packets and 2^48 bytes is not tested.
* RULES_FULL at the top level and LABELS_FULL anywhere but the prefix unit
  test are not reached by a test; their cover points are reported as not hit.
* The full-size Verilator model took 26 minutes to build on a heavily loaded
  8-core machine (about 900 CPU seconds, a third of them in Verilator itself).
  It runs the longer top-level tests slower than the simulator does (updates
  69 s against 35 s, random over 15 minutes against 4), and most of its time
  goes into the combinational logic of the strides. ``make coverage``
  therefore leaves the tests on the full-size file list out and names them in
  its summary. The coverage figure comes from the unit tests and the reduced
  build, which reach the same source lines.
* Verilator puts every top-level test into one coroutine of over 100,000
  lines, which gcc did not compile within fifteen minutes at -O1. The model
  builds compile that file at -O0 and the rest at -O2, so the test code
  itself runs unoptimised.
