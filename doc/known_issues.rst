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

Protection gaps
---------------

* Placement, shifts and evictions read the column metadata without a parity
  check. A shift or eviction that moves a rule whose metadata entry is bad
  writes the stored priority and rule index into the new column with fresh
  parity, so the damage is sealed and no longer flagged. The update engine
  would need a per-column error beside the block information it reads, to
  refuse the command with TABLE_ERROR or to copy the entry with bad parity.
  The rule-table rebuild also takes priority and rule index from that
  unchecked metadata.
* A value-map reference count with a flipped bit in both copies is lost. Its
  entry is then never freed or zeroed and is reported at every read, and only
  a reset clears it. One flipped bit is corrected. This case has no test.

Behaviour to note
-----------------

* A persistent error is logged again after each pop of its entry, and each
  time IRQ_STATUS bit 1 is set, until the entry is repaired. A host that
  pops the log in its interrupt handler sees the entry come back at most
  once per pop.
* The one-bit rule of part repair and entry rebuild accepts a spec that
  differs from the stored part or entry in exactly one bit when the fault sat
  in that same bit, in the parity bit or, for a part, in a column freed after
  the last column pass. Such a stale spec is then written with good parity.
  These cases cannot be told apart from a single flipped bit with one parity
  bit per part.
* The heal does not heal a bad bit in a column freed after the last column
  pass, because that column may still hold its rule's bits. A column pass that
  runs before the heal clears a bad bit in a free column with a parity flip,
  which leaves the part flagged; it then needs a repair.
* Four heals wait at most. A stride or range part logged while four wait is
  not healed automatically.
* esn_update is above the size the style asks for (about 1,200 lines); the
  repair bookkeeping is in esn_update_repair, but the sequencer is one module.

* A counter read takes its even-slot and odd-slot partial counts at two
  different points, so the hits it returns need not be a prefix of the result
  stream (interface document, Counters). No hit is lost or counted twice.
* A report that loses arbitration (its unit still has a different report
  waiting) is dropped and counted in ERR_OVERFLOW although the log is not
  full. The next read of that row reports it again.
* While the valid bit or value of any value-map entry reads bad, every key
  gets ``res_error``. The host cannot read which value a bad entry held, so
  its way back is to modify, or delete and insert again, every rule with an
  exact match on that field.
* The action store heals one free entry at a time. Another bad free entry
  found meanwhile waits for the next scrub pass over its row.
* ``scrub_update_logged`` (a new error-log entry, for the clear of the free
  columns of a logged part) is not used by the update engine yet.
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

Repair and rebuild verification
-------------------------------

* The repair tests flip data bits only. A flipped parity bit is covered by
  the model's own hand-worked cases (repair_model), not against the engine.
* No top-level test repairs a MAC stride part, a DIP label row or a dport
  table, and none shows that a heal waiting behind four others is dropped.
* The bucket and stash way-back tests show the zeroing of a released bad
  entry only by the absence of later errors and reports. No engine that
  leaves the entry bad was run against them.
* repair_straddle uses the right specs only, so it checks the owed columns
  and the bits of a straddling column but not the one-bit refusal, which
  repair_stale_spec checks on one sport high part.

Not measured or not run
-----------------------

* ``make pnr`` does not exist yet: no layout, no routed timing at the slow and
  fast corners, no equivalence check of a routed netlist and no gate-level
  simulation from unknown state.
* Timing is only the synthesis estimate of ``make synth`` at the slow corner.
  The last run missed 2,083 ps by 279 ps, in the prefix managers' ancestor
  search, and left 560 endpoints under the 150 ps that layout is expected to
  take. In the update engine, the bit-vector memory and the range tables only
  two paths were left under 150 ps, both through the value map's entry-code
  search from the command register: the registered spec check of a part
  repair (+67 ps) and the entry code written into the new rule entry at a
  take (+95 ps). The map answers have been registered since, which moves the
  first onto that register with about the slack of the second; this has not
  been synthesized. Both can only gain further inside the value map, whose
  take path from the same register missed by 105 ps. A register read from
  ``s_axi_araddr`` showed +70 ps.
* An insert or modify that needs neighbour shifts or a MAC-block eviction takes
  one extra column pass per move, about 4,100 to 4,700 cycles each at full key
  load, so it can exceed 8,192 cycles. The specification's figure only bounds
  updates with a free column in place, which stay under it.
* The top-level tests run on the reduced build only (256 rules, 4 groups).
  LABELS_FULL needs more distinct prefixes than the reduced build holds and is
  only reached in the prefix unit test.
* Counter wrap at 2^36 packets and 2^48 bytes is tested only in the action
  unit test, from counts preloaded into the counter macro models; no
  top-level test reaches a wrap.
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
* The parity of the column metadata and the second copy of the value-map
  reference counts have not been through synthesis, so neither timing nor the
  table-bit figure of ``make synth`` includes them. They add 1,024 parity
  flops and 552 count flops (46 entries of 12 bits), about 1.5 bits per
  rule. The metadata check sits in stage 9 beside the first tree level, and
  the value-map take increments the count chosen from the good copy, off the
  command path.
* No top-level test flips a metadata bit or a reference-count bit yet; both
  are exercised only by the resolve and value-map unit tests.
* Verilator puts every top-level test into one coroutine of over 100,000
  lines, which gcc did not compile within fifteen minutes at -O1. The model
  builds compile that file at -O0 and the rest at -O2, so the test code
  itself runs unoptimised.
* The top-level cuckoo tests reach paths of one or two moves only; no
  top-level test reaches the 16-bucket bound of the path search.
* The interface document does not say whether a key reads the buckets of a
  group of the other address family. The cuckoo parity tests therefore judge
  ``res_error`` only for keys of the damaged group's family.
