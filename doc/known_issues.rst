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
* The prefix manager's side of REBUILD_LABEL (PmRebuild) is built separately;
  until it is in, the manager ends the op without rewriting the label-table
  entry and the command reports its status.
* No top-level test drives part repair, the free-column heal or the entry
  rebuilds yet; they are covered by the update-engine and bit-vector unit
  tests only.

Behaviour to note
-----------------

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
* The top-level tests parity_flip, heal_free and log_stall expect a flipped
  stride bit in a free column to stay flagged until the next insert. With the
  free-column heal the bit is healed within a few dozen cycles of being
  logged, so they fail when their flipped column is free; their expectations
  predate the heal (interface document, Free-column heal).
* The top-level test rejects expects BAD_OPCODE for opcode 6, which is now
  REPAIR_OPEN; its expectation predates the repair commands.
* esn_update is above the size the style asks for (about 1,200 lines); the
  repair bookkeeping is in esn_update_repair, but the sequencer is one module.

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

Not measured or not run
-----------------------

* ``make pnr`` does not exist yet: no layout, no routed timing at the slow and
  fast corners, no equivalence check of a routed netlist and no gate-level
  simulation from unknown state.
* Timing is only the synthesis estimate of ``make synth`` at the slow corner,
  which met 2,083 ps by 62 ps before the part repair was added. Its tightest
  paths were the pass-buffer parity of the strides and range tables and the
  48-bit add of the counter loop; a host-to-scrub path showed -8.6 ps in a
  netlist report without layout buffers. The pass-buffer parity now keeps
  partial sums in registers and the repair compare is registered, but
  ``make synth`` has not been run since. The repair also adds a part select,
  freed-column masks and a rebuild input to every stride, whose cell area has
  not been measured either.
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
