Known issues
============

Each line is something that is missing, not yet right, or not yet measured,
with its reason. Tests listed as known failures in the test list are run by
``make test`` and reported, but do not fail it.

Features not built
------------------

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
* The parity arrays of the stride banks (2,048 bits each) and of the MAC
  strides are small enough that the RAM wrapper builds them from flops. They
  are not in the macro-bit figure; the flops are counted in the synthesis
  cell area instead.

* A bucket slot that reads bad and that no label in use points at (a flipped
  bit in a free slot) is zeroed only when its row is next written by a
  placement, move or release. Until then its bucket has one slot less and
  every key and scrub read of it is flagged.
* The owner check before a bucket write assumes one flipped bit. A slot with
  three or more flipped bits, one of them in the label, can be taken as
  ownerless and zeroed, and its prefix then misses without an error flag.
* A label-table rebuild cannot tell a stale count one bit away from the true
  one when the stored entry's only damage is its parity bit: the two differ in
  exactly one bit and the stale count is written. The count comes from the
  rule table, which has parity of its own.
* That a moved entry keeps its stored parity is seen only by comparing write
  data bit for bit. Only good entries move, and for them stored and fresh
  parity are equal, so no lookup could tell the two apart.

Not measured or not run
-----------------------

* ``make pnr`` does not exist yet: no layout, no routed timing at the slow and
  fast corners, no equivalence check of a routed netlist and no gate-level
  simulation from unknown state.
* Timing is only the synthesis estimate of ``make synth`` at the slow corner,
  which meets 2,083 ps by 62 ps. The tightest paths are the pass-buffer parity
  of the strides and range tables and the 48-bit add of the counter loop; a
  host-to-scrub path shows -8.6 ps in a netlist report without layout buffers.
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
* The coverage build of the top-level testbench is slow: its main C++ file
  took over fifteen minutes to compile on a heavily loaded machine.
