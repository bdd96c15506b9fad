Esens-ACL verification plan
===========================

The top-level testbench drives the block through its ports only. Every
expected value comes from a transaction-level reference model written from
the interface specification. The testbench is module-based SystemVerilog with
tasks and runs in the simulator and in Verilator, which also gives line and
branch coverage.

The same testbench compiles against both builds:

* ``dv/tb/tb.f``, the reduced build (256 rules, 4 prefix groups per engine,
  1 MAC block), runs most tests, because a test there is short. Every
  reduced-build test names this one file list, so Verilator builds one model
  of the reduced design for all of them. Tests and the tasks they call are
  kept out of line in Verilator (the ``no_inline_task`` metacomment), so each
  is compiled once and not again at every call. The model then converts in
  about a minute of processor time, and most of its C++ is the design and
  its bound checkers.
* ``dv/tb/tb_full.f``, the full build (1,024 rules, 16 groups, 4 MAC blocks),
  runs the full-size tests. The requirements state their rule sets and
  targets at 1,024 rules, so every target figure is taken from this build.

Every test of the reduced list also compiles and runs in the full build.
We ran each of them once in the simulator on ``tb_full.f``, apart from the
cuckoo tests, of which only cuckoo_reject was run there. Besides the
full-size tests only mac_evict is listed there, because the others add little
at full size and each full-size run costs minutes.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/tb_esn_acl.sv``
     - top: clock, reset, DUT, monitors, scoreboard, command tracking, cover groups
   * - ``dv/tb/esn_tests.svh``
     - one task per test, selected with ``+test=NAME``
   * - ``dv/tb/esn_ref_model.sv``
     - reference model (package ``esn_ref_pkg``)
   * - ``dv/tb/esn_rule_gen.sv``
     - rule-set and key generators (package ``esn_rule_gen_pkg``)
   * - ``dv/tb/esn_key_source.sv``
     - key source: keys back to back or with random gaps, accept cycle log
   * - ``dv/tb/esn_result_sink.sv``
     - result sink: ``res_ready`` high with a set probability, long stalls on demand
   * - ``dv/tb/esn_axil_host.sv``
     - AXI4-Lite host: writes with AW and W in random order and delay, reads,
       command staging and push, status pop
   * - ``dv/tb/esn_fault_inject.sv``
     - bit flips in stride rows, low range rows, value-map entries, stash
       entries, bucket slots and the rule field of column metadata, reads
       of the entries in use, and a power-up load of the prefix engines'
       stage 3 stash hits, included
       while the file list defines ``ESN_FAULT_INJECT``. The macro paths are
       generated from ``NumCols``, so they fit either build. The flips of MAC
       stride bits, part parity bits and reference counts, and the reads of
       whole stash and value-map entries, exist in the reduced build only.
   * - ``dv/tb/esn_tests_prot.svh``
     - the parity, error log and default action tests
   * - ``dv/tb/esn_tests_cuckoo.svh``
     - the cuckoo tests: bucket hashes, bucket and stash images, the
       placement rule, bad-entry readers
   * - ``dv/tb/esn_tests_repair.svh``
     - the part repair, free-column heal, rebuild, way-back and error log
       repeat tests
   * - ``dv/tb/esn_fault_repair.svh``
     - bit flips for those tests in code, label and small stride rows, high
       and low range rows, rule-table, label-table and action-store entries,
       reduced build only
   * - ``dv/tb/esn_tests_pfx.svh``
     - prefix engine fault tests: a free stash entry, a label-table entry
       that turns bad during a modify or that only the scrub could find, and
       an entry that turns bad before its cuckoo move, reduced build only
   * - ``dv/tb/esn_tests_faults.svh``
     - repairs of MAC, DIP label and dport parts and of parity bits, the
       fifth heal, reference counts and the zeroing of released entries,
       reduced build only
   * - ``dv/tb/esn_tests_full.svh``
     - the full-size tests, the column mirror, the STS_PASSES check and the
       target measurements
   * - ``dv/tb/esn_tests_short.svh``
     - full_short, the short full-size test that runs in every landing
   * - ``dv/tb/esn_tests_place.svh``
     - the placement tests: least-shift placement, evictions and bad
       metadata in placement
   * - ``dv/tb/esn_tests_hidden.svh``
     - two faults of one unit left bad, both of which must reach the error
       log (Reports that hide)

Every run takes ``+test=NAME`` and ``+seed=N``. Optional plusargs scale a
test (``+keys``, ``+rules``, ``+commands``, ``+reads``, ``+stall``,
``+cycles``, ``+max_cycles``). A test ends with ``TEST PASSED`` and
``$finish``, or with ``$fatal`` after printing the seed, the last twelve
commands, the key and the expected and seen results. A test that cannot run
in the build prints ``TEST SKIPPED`` instead and never ``TEST PASSED``.

Reference model
---------------

The model is a linear search over ``NumRules`` rules with the match rules of
the interface specification (Rules). It takes the same commands and returns
the set of status codes the specification allows, checked in the
specification's order:

* BAD_OPCODE, BAD_INDEX, EXISTS, ABSENT, BAD_SPEC and OK are exact.
* MAP_FULL, GROUPS_FULL and LABELS_FULL are counted from the rule set plus
  the new spec, with the old version of a modify still held. Limits are 31
  EtherType values, 15 protocol values, ``NumGroups`` (family, length) pairs
  and 511 labelled prefixes per address field.
* STASH_FULL is accepted only for a spec that brings a new prefix, MAC_FULL
  only for a rule matching a MAC address when the valid MAC rules fill the
  MAC blocks (CAPS bits 31:24 times 64) or every column is taken, RULES_FULL
  only when every column is taken. OK is refused in exactly those cases.
* TABLE_ERROR is accepted only in tests that inject parity errors.

When the design posts an acceptable placement code the model applies nothing.
The model logs the rule each command changed, so the rule set of any earlier
version can be rebuilt for a key whose window is still open.

The model also holds a placement predictor (class ``esn_place_model``). It
takes the column map read through COLUMN_SELECT and COLUMN_INFO, with each
rule's MAC flag from the model, and computes by the interface document's
Placement section the cost of every block, the chosen block and column, the
shifted columns, the eviction candidate, the status of a refused command and
the value of STS_PASSES. It then gives the map after the command. Blocks
whose metadata a test has flipped are passed over.

The model was checked on its own by ``ref_model``, which runs hand-worked
cases for every BAD_SPEC variant, the match of prefixes, port ranges and
masked fields, priority ties, versions, the status order, the value-map,
group and placement limits, the counter windows across a delete and insert of
one index, and counter wrap.

Scoreboard
----------

Every check samples at the rising edge, so a transfer counted at edge *c*
happened in the cycle ending at *c*.

* Each accepted key gets a window of rule-set versions. The low end is the
  number of commands whose status had been popped when the key was accepted.
  The high end is the number of commands the engine had dequeued. A poller
  reads CMD_DEQUEUED over and over while a key is queued, in flight or
  unchecked, and once after each status otherwise. A read whose AR handshake
  is on the edge that accepts the key or a later one bounds that key from above
  (interface document, Commands). A key is checked only once such a read has
  returned. Each read must lie between the statuses popped before it and the
  commands pushed. Where CMD_DEQUEUED answers SLVERR, or while the pollers
  are stopped, the high end is the number of commands whose staging had
  started. The low end and that fallback err on the wide side of the
  specification's window.
* Results must come back in key order with the key's tag. A result with no
  key in flight fails.
* A result is checked once every command in its window has a status. It must
  equal the model's result at one version of the window (hit, rule and action
  together, so a mix of versions fails).
* ``res_error`` must come with ``res_hit`` 0, ``res_rule`` 0 and the default
  action, and only in tests that inject errors. There, every key that reads
  the flipped row after the flip must be flagged while the entry is bad.
* The protection tests keep every result with the cycle its key was
  accepted in and check windows of acceptance cycles once their bounds are
  known: the readers of the bad entry flagged and no other key, or no key
  flagged. With IRQ_STATUS bit 1 alone enabled, the rise of ``irq`` gives
  the cycle an entry was logged. A key accepted before that cycle is ahead
  of the heal the entry queues and must be flagged. A key accepted 64 cycles
  after it must not be, which allows the 40 cycles of a heal at full key
  load and the log-to-engine delay. After a way back through commands, no
  key accepted after the last status may be flagged.
* The error log is read by popping it until it reads empty. A persistent
  error is logged again after its pop, so an entry may come back there; an
  entry met a third time is left in the log. Tests whose bad entry has been
  rewritten require each entry exactly once and, after a pop and a wait, an
  empty log. ERR_OVERFLOW must stay 0 wherever each unit has one bad entry,
  because repeats are not counted.
* While DEFAULT_ACTION changes under traffic, a miss may carry any value
  written between the last write whose B response came before the key was
  accepted and the last write whose W handshake came before the result was
  presented.
* Latency is measured from acceptance to the first cycle the result is
  presented, for keys with ``res_ready`` high from 40 cycles before
  acceptance until presentation. It must never change and never exceed 24
  cycles. The value is printed at the end of every test.
* A held result (``res_valid`` high, ``res_ready`` low) must keep valid and
  data.
* Every status must carry the next sequence number, the pushed opcode and
  rule index, and a code the model allows.
* Counter reads are checked by their running sum since the last insert: the
  reads with clear so far plus the current read. That sum must hold every
  hit of a result taken before staging started and only hits of keys
  accepted before the status was popped. Bytes must lie between the lightest
  and the heaviest choice of that many hits, because the two partial counts
  are read at different points. A hit on the index's rule from before its
  delete, with a result taken after the insert's staging started, may or
  may not be in the sum. The sums are taken modulo the counter widths.
  counters_hot also checks that the reads with clear and a final read add up
  to the hits exactly.
* At the end every accepted key must have a result within 20,000 cycles.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ref_model
     - the reference model against hand-worked cases, no traffic
   * - smoke
     - register reset values, one rule per field kind, hits and misses with
       gaps, backpressure and AXI delays
   * - random
     - OpenFlow 1.0 shaped set of ``NumRules``/2 rules, random keys, 70 %
       ``res_ready``
   * - adversarial
     - nested DIP chains with one rule per prefix length, next to a crowded
       group of distinct SIP /24 prefixes
   * - updates
     - insert, modify, delete and move of random rules while keys flow every
       cycle under backpressure
   * - nested_prefix
     - DIP /8 and /24, then a /16 inserted between them under traffic, then
       above them
   * - port_ranges
     - [0x00FF, 0x0100], single values, the full range and other high-byte
       edges, keys at and around every bound
   * - prefix_edges
     - /0 and /128, /1 and /127, IPv4 rules against IPv6 keys with the same
       low bits and the reverse
   * - zero_address
     - 0.0.0.0/8 and 10.0.0.0/16, keys 0.0.0.0 and ::, then 0.0.0.0/24 and
       ::/64 inserted under traffic
   * - modify_hot
     - repeated modify of the rule that every key hits
   * - delete_hot
     - delete of the rule that every key hits, once with ``res_ready`` high
       and once inside a 3,000-cycle stall
   * - counters_hot
     - read-and-clear while every key hits one rule, where the reads and a
       final read must add up to the hits
   * - rejects
     - every rejectable code under traffic, each leaving lookups unchanged;
       BAD_OPCODE for opcodes 0 and 10 to 15
   * - queue_full
     - a push to a full command queue is dropped, flagged and takes no
       sequence number
   * - reset_traffic
     - reset with keys and a command in flight, then a read and a key in the
       first cycle after reset
   * - powerup_stale_stash
     - stage 3 of both prefix engines loaded in reset with a stash hit of
       label 0 in every lane and entry, which no slot reads; nothing else on
       the inputs through reset and 200 idle cycles, which give no result,
       response or interrupt, then two rules and a short key list
   * - throughput
     - ``key_ready`` with no command and with commands back to back, printed
   * - insert_time
     - push-to-status time at full key load, worst and mean printed apart
       for inserts and modifies with a free column in place that moved
       nothing, those that moved prefix entries (SIP /24 prefixes further
       down the order, inserted into two full shared buckets after untimed
       fillers), and every update that needed moves of any kind; fails
       above 8,192 cycles for an insert or modify with a free column in
       place, prefix moves included, and when no insert moved a prefix entry
   * - parity_flip
     - a flipped bit in a free column of small stride 0 row 0 under traffic,
       logged and then healed without a command; then a flipped bit in a
       column holding a rule of the same row, which stays flagged for every
       later reader, is logged with an interrupt and is logged again after
       its pop
   * - mac_evict
     - rules without MAC match fill every column, a few are deleted outside
       the MAC block, and DMAC inserts and a modify to a DMAC spec must then
       evict a rule from the MAC block (the modify, which keeps its
       priority, its own old version), with keys for every rule and random
       result backpressure; one MAC_FULL on a full table, push-to-status
       times printed
   * - heal_free
     - with no command running: a flipped free-column bit in a part of small
       stride 0 with no rule and one in a part of the low sport table that
       holds rules, each flagged until logged, healed within 64 cycles and
       logged once; then a flipped bit in a column of that part holding a
       rule, still flagged through its heal and an insert, and after every
       rule is deleted still flagged while its entry stays in the log, healed
       once it is popped and logged again
   * - vmap_parity
     - a flipped value bit of an EtherType entry in use, then after a reset
       of a protocol entry: every key flagged, one log entry (table 27 or 28,
       the entry), interrupt; then a modify of every rule with an exact match
       on that field, after which no key is flagged and the entry is not
       logged again; then a flipped bit of an entry no rule refers to, which
       is logged once and flags no key accepted after it was logged
   * - stash_parity
     - nine /24 prefixes on one bucket pair push one into the stash, whose
       prefix bit is flipped: every key flagged, one log entry (table 25 or
       26, the entry) that may come back after its pop, interrupt; source
       engine, then after a reset the destination engine
   * - log_stall
     - a bad small stride row and a bad low sport row, each in a column
       holding a rule so that their heals leave them flagged, read by bursts
       of keys that read one or both, each burst held in a 600-cycle result
       stall that starts one key later per round; the log is popped in the
       stall and must then stay empty until the stall ends, after the burst
       it holds each entry at most once and every entry whose row was read
       after the pops, and ERR_OVERFLOW stays 0
   * - log_same_row
     - a flipped bit at the same row and column of small strides 0 and 1, in
       a column holding a rule, with no keys: the table 4 entry alone is
       logged again after every pop, and once table 3 also reads bad it must
       still be logged or be counted in ERR_OVERFLOW (not run in the full
       build)
   * - log_same_row_parts
     - as log_same_row for two parts of one small stride 0 row, part 0 in a
       column holding a rule and part 1 in a free column: part 1 alone is
       logged and healed, and beside part 0 it must still be logged or be
       counted (reduced build only, the full build skips it)
   * - cover_parity
     - a flipped bit in the bucket slot of a labelled /16, then an insert of
       a /8 over it must return TABLE_ERROR while the keys keep the old rule
       set
   * - default_action_traffic
     - twelve writes of DEFAULT_ACTION while keys flow, each miss checked
       against the window of the interface document (Results)
   * - stash_full
     - crowd X of SIP /32 prefixes on one bucket pair fills both buckets and
       the stash, crowd Y on another pair of the same group fills its two
       buckets; new X and Y prefixes by insert and modify get STASH_FULL.
       Releasing a bucket entry of one crowd must bring a stashed entry back
       into that bucket, which lets the other crowd take the stash entry.
       Pops of the empty status queue and error log come first
   * - cuckoo_crowd
     - prefixes on random pairs of three buckets in table 0 and two in
       table 1 of one group (``+engine=0``: SIP IPv4 /24, ``+engine=1``: DIP
       IPv6 /64), 26 loaded into the 20 slots and 8 stash entries, then 10
       inserts, modifies, shared prefixes and deletes one at a time and 10
       back to back, keys every cycle with 90 %, 75 % and 60 % ``res_ready``
   * - cuckoo_hot
     - four B and four D prefixes, then A prefixes until every further A
       insert must move a B or D entry out of the shared buckets; keys of
       the entries that can move are offered every cycle through each such
       insert, and every entry that moved must have been hit while it moved;
       source engine with ``res_ready`` high, destination engine at 70 %
   * - cuckoo_path_parity
     - the shared buckets full, the stash full, and every B and D entry a
       path would move damaged (one with a label bit that reads 0, the others
       with a prefix bit): an A insert gets STASH_FULL, both buckets and the
       stash stay as they were, readers of the bad buckets are flagged and
       every other key is exact; then a release and an insert into the freed
       slot; both engines
   * - cuckoo_label_zero
     - eight A entries in the shared buckets, a ninth in the stash, Z
       prefixes filling the rest: an A entry with a one-bit label gets it
       flipped to read 0, an A insert and a Z insert get STASH_FULL, and
       releasing a neighbour brings the stashed A prefix back into the freed
       slot, never the bad one, so a Z insert is then not refused
   * - cuckoo_stash_skip
     - as cuckoo_label_zero, but the stashed A prefix gets a flipped prefix
       bit: a release in its bucket leaves the bad stash entry where it is
       and the freed slot free, and every key stays flagged
   * - cuckoo_reject
     - shared buckets and stash full; refused insert, insert with a DIP
       prefix that would fit, and modify to a prefix with no path: the same
       key sweep gives the same results before and after, and the buckets
       and stashes of both engines are unchanged; later inserts still work
   * - cuckoo_chain
     - a chain of full buckets alternating between the tables whose last
       bucket alone has free slots: an insert needs a path of 3 to 6 moves
       (``+moves``) in the source engine (IPv4 /24) and 3 to 5 in the
       destination engine (IPv6 /64); keys of every chain entry are offered
       in every cycle, each entry that moved must have been hit while it
       moved, and exactly one entry leaves each chain bucket
   * - cuckoo_bound
     - a search tree of 22 full buckets built from the hashes (x0 with four
       children, each with four, all full) whose only free slot lies four
       moves away, behind twelve buckets that a breadth-first search reads
       first: the insert reads 16 buckets, finds no path, moves nothing and
       goes to stash entry 0
   * - field_forms
     - partial masks of policy, in_port and PCP, an IPv6 SIP /128 and an
       IPv6 DIP /64, each hit as the best rule
   * - repair_model
     - the repair part of the model against hand-worked cases: part layout,
       straddling columns, range and slice bits, every repair and rebuild
       status in its order, STS_COLUMN, what closes a repair
   * - repair_hot_rows
     - a flipped bit in a column holding a rule, in the code row of the two
       'anything else' codes and in the SIP label-0 row, at full key load;
       both parts repaired under traffic, each key flagged exactly while it
       reads a bad row, the log holds each part once
   * - repair_stale_spec
     - a repair of a sport high part refused with SPEC_DIFFER for a spec with
       a MAC mask the rule lacks and with MISMATCH for a stale port range,
       the part still flagged after the refusal, then completed by the right
       spec
   * - repair_straddle
     - both parts of a sport high column that straddles a part boundary
       flipped and repaired, each repair owing that column
   * - repair_open_close
     - REPAIR_RULE with nothing open, a bad part index, counter reads, a bad
       opcode and refused rules inside an open repair, an insert closing it,
       then the whole repair
   * - heal_free_column
     - a flipped free-column bit in a part that holds rules, in small stride
       0 and in the low sport table, cleared by the heal with no command
       pushed (CMD_DEQUEUED unchanged)
   * - heal_freed_column
     - a flipped bit in the column of a deleted rule, in small stride 0: the
       heal and the next insert's column pass leave the part flagged, and a
       repair with the right specs writes it
   * - log_hot_cold
     - a bad row that nearly every key reads and one that one key in fifty
       reads: each is logged exactly once over 6,000 cycles
   * - rebuild_rule
     - each of the 58 bits of the rule-table entry of a rule that shares its
       prefix flipped in turn: a delete gets TABLE_ERROR and REBUILD_RULE
       rebuilds the entry (REPAIR_RULE gets TABLE_ERROR too); the delete
       then leaves the other rule's prefix, and after deleting everything
       the group and value-map limits are exact
   * - counters_bad_entry
     - a counter read of a rule whose rule-table entry is flipped gets
       TABLE_ERROR, and reads OK once REBUILD_RULE has rebuilt the entry
   * - rebuild_label
     - a flipped label-table entry of a shared source prefix: an insert
       taking it and a delete releasing it get TABLE_ERROR until
       REBUILD_LABEL, then exact limits as above
   * - way_back_vmap
     - a bad EtherType entry flags every key until the last rule using it is
       deleted, and a bad unreferenced entry is cleared by its first report
   * - way_back_action
     - a bad action entry flags the keys whose best rule sits in its column,
       a move keeps it bad, a modify clears it, and after two scrub rounds
       the freed entries are logged at most once and then stop reporting
   * - way_back_bucket
     - a flipped prefix bit in the bucket slot of a /16 shared by two rules
       flags the keys inside the prefix; once both rules are deleted, with a
       third /16 keeping the group, no key is flagged and nothing reports
   * - way_back_stash
     - a flipped prefix bit in a stash entry flags every key until the rule
       of that prefix is deleted, after which nothing reports
   * - way_back_meta
     - a flipped rule-index bit in the metadata of the best rule's column
       flags exactly the keys whose block reads that entry, is logged as
       table 33 and shows in COLUMN_INFO; a modify moves the rule to a
       column with fresh metadata, and the freed entry is logged at most
       once more and then stops reporting
   * - stash_free_flip
     - a flipped prefix bit in a source stash entry that no label uses: an
       insert with a source prefix gets TABLE_ERROR, every rule is deleted,
       and then no key may get ``res_error``
   * - cuckoo_move_flip
     - the shared buckets full so that an A insert needs one move, and a
       label bit of the entry about to move flipped after the insert's path
       search: every key of that entry's prefix must still hit its rule or
       be flagged, and the insert ends with TABLE_ERROR
   * - release_window
     - two rules share a source /24, one is modified to another /24, and a
       bit of the label's label-table entry flips during the modify's
       column pass: REBUILD_LABEL must then give OK and the last rule must
       delete
   * - label_scrub
     - a flipped label-table entry of a source prefix in use, then six
       scrub rounds with no key and no command: ERR_INFO must name it
   * - repair_mac
     - a flipped bit in a MAC-block column of a random MAC stride row that
       one MAC rule's slice selects: keys flagged exactly while they read
       it, logged, kept through its heal, repaired under traffic with every
       owed column supplied, then no key flagged and no report after the pop
   * - repair_dip_label
     - as repair_mac, in the DIP label row of the /24 of a /8, /16, /24 nest;
       a key reads the row of its longest DIP prefix, found from the labels
       in the bucket image
   * - repair_dport
     - as repair_mac, in a dport high part and then a dport low part
   * - repair_parity
     - the parity bit of a small stride part and of a dport high part that
       hold rules: flagged through the heal, repaired with the right specs
       (one bit of difference); the parity bit of an empty small stride part
       is cleared by its heal
   * - heal_fifth
     - five small stride rows go bad in free columns while no key reads them;
       all five are logged during a REBUILD_LABEL (NumRules + 2 cycles). The
       four parts logged first are healed after it, the fifth stays flagged
       while its entry stays in the log, and a repair then writes it
   * - ref_count
     - one bit of one copy of the reference count of an EtherType entry (a
       data bit) and of a protocol entry (data or parity bit) flipped: no
       key is flagged, each entry is logged once as part 1 and both copies
       are rewritten to the right count; the counts then follow every
       release, the entries are zeros after the last one, and the group and
       value-map limits are exact
   * - zero_released
     - a flipped prefix bit in the slot of a /16 shared by two rules stays as
       it is after the first delete and reads as zeros after the second; then
       a flipped prefix bit in a stash entry, which reads as zeros after the
       release of its prefix. Bucket readers are judged in both families
   * - place_model
     - the placement predictor on its own: hand-worked maps for the near
       and far side, a tie between the sides, a move whose old column
       counts, a later block, a tie between blocks, a MAC block in place,
       a whole block shifted, RULES_FULL, MAC_FULL, an eviction, an
       eviction tie at cost 0, a modify with its own priority that evicts
       its own old version and then, as a MAC rule, the rule above it, a
       block passed over and TABLE_ERROR; in the full build
       (full_place_model) also the map that place_evict_blocks builds and
       its two evictions
   * - place_near_side
     - a full table with two free columns in one block, one two columns from
       the new rule's place and one far on the other side: the near side
       shifts, on both sides; equal costs take the upper side; a move and a
       modify count their old column as committed
   * - place_later_block
     - the first block's free column is far, a later block's close: the
       later block wins; equal costs go to the earlier block; a MAC block
       with a free column in place wins over the other blocks
   * - place_one_block
     - one free column at the far end of the last block: a top rule shifts
       63 columns; RULES_FULL for a modify and a move and MAC_FULL for a
       modify to a MAC spec on the full table; a MAC block as the only open
       block for a rule without MAC match; a MAC rule that evicts
   * - place_meta_bad
     - a flipped rule-index bit in the metadata of a column that the
       cheapest placement would shift: the insert goes to another block and
       the entry is logged as table 33; with no other block an insert and a
       move end TABLE_ERROR, and a key sweep and the column map are the same
       before and after; the rule is moved out, the freed entry is logged at
       most once more and then stops, no key is flagged, and the block takes
       rules again
   * - place_evict_tie
     - a MAC rule that ranks between two rules without MAC match in the MAC
       block: both cost 0 and the higher column is evicted; the same for a
       modify whose old column in the MAC block is a candidate of higher
       cost, which the commit frees; a modify and a move of a MAC rule with
       its own priority, whose old column lies in its gap, evict the rule
       above it (cost 0) and not the one below (cost 1)
   * - full_openflow
     - full build: see Full-size tests
   * - full_adversarial
     - full build: see Full-size tests
   * - full_short
     - full build: see Full-size tests
   * - place_evict_blocks
     - full build: one low rule in the first column of each block without
       MAC strides, then the MAC blocks filled with MAC rules and one rule
       without MAC match in each; a MAC rule evicts the candidate of least
       cost (costs 3, 1, 20 and 3), and another the earlier of two equal
       candidates

Reports that hide
-----------------

A unit that finds several errors in one slot reports one per slot, and the
interface document makes it take the next one each time, so no fault that
stays bad can keep another of the same unit out of the log. These tests
leave two faults of one unit bad and read the log only once both must be
there. The log must then hold exactly the two entries, each once. Both
faults stay, so an entry that is popped comes back behind the other, and no
other entry may show. IRQ_STATUS bit 1 must be set, and bit 3 exactly when
ERR_OVERFLOW is nonzero. A watch of the result port requires ``res_error``
for exactly the keys that read a bad entry, and the scoreboard checks every
other result against the model.

* hidden_vmap: an EtherType entry and a protocol entry that rules refer to,
  each with a flipped value bit. Keys come in every cycle, so no idle slot
  reads the maps, and every key reads both entries and must be flagged.
* hidden_meta: rule A is inserted and then rule B above it, so placement
  puts them in column 0 of blocks 1 and 2. A rule-index bit of both
  metadata entries is flipped. Keys of B read both entries and other keys
  of A read one.
* full_hidden_action: a MAC rule in column 0 and a rule without MAC match
  in column 256, which is the same row of the next action-store piece, with
  an action bit of both flipped. Keys that read neither entry run first, so
  the scrub alone must find both, and keys of both rules follow. Only the
  full build has more than one piece per row, so the reduced build skips
  this test.
* hidden_pfxmgr: two rules with a source /24 each have the label-table
  entries of their labels flipped, with keys in every cycle, so the manager
  never scrubs. Results are held until ``key_ready`` has stayed low for 64
  cycles, and deletes of both rules are pushed. Both must end with
  TABLE_ERROR while no key is taken and no result leaves. After the release
  exactly one of the two entries must be logged, and ERR_OVERFLOW must have
  counted the other. Once the keys stop, the scrub must log both, and the
  count stays at one.

The specification does not fix ERR_OVERFLOW in the first three tests,
because a second report of a unit can meet its first one still waiting and
lose arbitration. We require that the count stops changing once both entries
are logged.

Each test failed on the design from before the round-robin pick and the
counted drop in the prefix manager, with seed 1 in the simulator, and the
three reduced-build tests in Verilator as well:

.. list-table::
   :header-rows: 1

   * - test
     - seen
   * - hidden_vmap
     - only the EtherType entry logged, again after each pop
   * - hidden_meta
     - only the entry of block 1 logged
   * - full_hidden_action
     - only the entry of column 0 logged by the scrub
   * - hidden_pfxmgr
     - only the second delete's label logged, with ERR_OVERFLOW 0

Placement tests
---------------

The placement tests fill the table in rank order with no keys, each insert
predicted in turn and the whole map compared once at the end, and then run
keys, 60 % of them on live rules, under every update that a case checks.
Before each insert, modify or move the predictor is given the column map,
and the command is pushed on its own. The status poller does not read STS_PASSES, so the test
pops the status itself and checks the status code, STS_PASSES (pass count
and eviction bit) and the rule's predicted column, then the evicted rule's
new column. After each case every column is read and compared with the
predicted map. A delete must post 0. Each case first checks that the
predictor chooses the block, side and cost the case is meant for, so a
setup that drifts fails instead of testing something else. The scoreboard's
consistency windows apply to every key.

Full-size tests
---------------

Both tests run on ``tb_full.f`` and are in the test list as full_openflow_s1,
full_openflow_s2 and full_adversarial. The mac_evict test runs there as well,
as full_mac_evict, where it fills all 1,024 columns and evicts rules from full
MAC blocks, and so do the placement tests full_place_model and
full_place_evict_blocks (Placement tests). These run in the simulator only,
because their 1 to 2.5 million cycles are far too many for the Verilator model
of the full build. Their cover points are counted from the cover lines they
print. The short test full_short below runs in both.

full_openflow loads a 1,024-rule OpenFlow 1.0 shaped set on the test's seed:
wildcard-heavy MAC, port, VLAN and DSCP fields, three EtherType and three
protocol values, ranged ports, and addresses drawn from a pool of 320
prefixes per field over 16 (family, length) pairs. The rules are inserted in
priority order with no keys, and a rejected index gets a new spec until the
table is full. Then:

* a modify and a move on the full table must return RULES_FULL;
* every column is read through COLUMN_SELECT and COLUMN_INFO into a mirror,
  which must hold each committed rule of the model once, with its priority,
  rules matching a MAC address only in the MAC blocks, and the columns of
  each block in rank order;
* 2,000 cycles of keys with no command must all be accepted;
* 24 rules outside the MAC blocks are deleted, with no keys;
* at full key load (a key offered in every cycle, ``res_ready`` high) ten
  commands of every kind, counter reads included, run back to back, and
  every 8-cycle window must accept at least 7 keys;
* eight inserts and modifies, one at a time, are given a priority between the
  neighbours of a free column, so that the placement predictor finds a free
  column in place. Afterwards the rule must sit in the predicted column and
  a modify's old column must be free. None may take more than 8,192 cycles
  from the start of staging to the status pop;
* two updates aimed a few columns from a free column, for which the
  predictor finds no block with a free column in place, and one MAC insert
  while the MAC blocks are full and hold rules without MAC match, are timed
  and reported, and the whole map is compared with the prediction after
  each;
* every one of these timed updates must post the predicted eviction bit in
  STS_PASSES and no more passes than predicted;
* twelve random inserts, modifies, moves, counter reads and deletes run back
  to back with 70 % ``res_ready``, and the mirror is read and checked again.

full_adversarial builds a set that the hashes and limits find hard:

* two nested IPv4 chains per address field with one rule per length, using
  every one of the 16 groups of both fields, then GROUPS_FULL for a 17th
  (family, length) pair on each field, IPv4 and IPv6;
* new SIP prefixes of /12 to /32 up to 511 labels, then LABELS_FULL;
* DIP /32 prefixes that share both buckets, found with the two hashes of
  the architecture document, computed in the testbench. At most 8 fit the
  two buckets and 8 the stash, so the 17th must get STASH_FULL at the
  latest;
* the table filled with rules that reuse these prefixes, until the last of
  them sit in the MAC blocks, then MAC rules into the MAC blocks' last free
  columns;
* three rules outside the MAC blocks deleted and a MAC rule inserted at full
  key load, which must first evict a rule without MAC match;
* RULES_FULL for a modify and a move, and MAC_FULL for a modify to a MAC
  spec, on the full table;
* 4,000 keys along the chains, on the crowded prefixes and on live rules
  with 75 % ``res_ready``.

full_short keeps the full build in every landing, in the simulator. It
runs in Verilator in ``make test-full`` (Tiers). It loads 24 rules of the OpenFlow shape above, from a pool of 24 prefixes per
field, at random indices and priorities. At least three of them match a MAC
address. The inserts go in random order with no keys, so each rule takes the
first block whose columns leave it a free column in place, and the rules
spread over several blocks with few shifts. Then:

* every column is read into the mirror and checked as in full_openflow.
  At least four blocks and one MAC block must hold rules;
* at full key load an insert, a modify, a move, a counter read and a
  delete run back to back, and every 8-cycle window must accept at least
  7 keys. The fixed latency is measured here;
* with 80 % ``res_ready`` and keys on live rules and random keys, the rule
  with the most hits is read without and then with clear, a MAC rule is
  inserted, the same index is inserted again and must get EXISTS, and a
  modify, a move of a MAC rule and a delete follow. Each of these commands
  except the refused one must end OK;
* the mirror is read and checked again once all results are in.

Every key is checked by the scoreboard, with the windows of the commands
it overlaps, and every placement's STS_PASSES by the model.
With the priority compare of the resolve unit inverted in a copy of the
design, full_short failed with seed 1 at its third key, whose result named
a rule of lower priority than the model's.

Tiers
~~~~~

The test list names, for every test, where it runs for each landing
(``landing=``, read by ``make test`` and ``make ci``) and where ``make
test-full`` runs it (``runs=``). A field that is left out means both
simulators, and ``landing=`` cannot name a simulator that ``runs=`` leaves
out. The runner reports every other run as not run in that tier, never as
passed.

.. list-table::
   :header-rows: 1

   * - tests
     - landing
     - ``make test-full``
   * - unit tests
     - simulator
     - simulator and Verilator
   * - update_place_full
     - simulator
     - simulator
   * - smoke, random_s1, updates_s1, reset_traffic, parity_flip,
       repair_model, cuckoo_chain, place_model
     - simulator and Verilator
     - simulator and Verilator
   * - the other reduced-build top-level tests
     - Verilator
     - simulator and Verilator
   * - full_short
     - simulator
     - simulator and Verilator
   * - full_hidden_action
     - simulator
     - simulator
   * - full_openflow_s1, full_openflow_s2, full_adversarial,
       full_mac_evict, full_place_model, full_place_evict_blocks
     - not run
     - simulator
   * - the reduced dual-lane top-level tests but those below
     - simulator and Verilator
     - simulator and Verilator
   * - dual_random_s1, dual_updates, dual_lookup_random,
       dual_lookup_updates
     - simulator
     - simulator and Verilator
   * - dual_random_s2
     - not run
     - simulator and Verilator
   * - full_dual
     - not run
     - simulator

Every reduced-build top-level test lands in Verilator, because the coverage
report reads the landing runs for line, branch and cover-group data. The
simulator starts every register at x and fails on a result bit that is not 0
or 1, so it lands a fixed set that reaches each area of the design once, and
the unit tests. The unit tests' Verilator models cost as much to build as the
top-level one, and the top-level runs reach the same source lines, so they
run in Verilator in ``make test-full`` only. The reduced dual-lane top-level
tests are the only ones that reach the second lane and copy, so they land in
both simulators, and their Verilator model is the one other reduced model of
a landing.

Two choices keep CI near an hour on two cores with that second model. The
full-size Verilator model is built in ``make test-full`` only. It counts
cover points but no lines or branches (the runner's ``--no-line-coverage``),
took 1,055 to 1,204 s of processor time to build, and ``full_short`` in it
about 160 s more, while the lines that only the full build elaborates are
three points of the macro read select of quartered memories. The full build
still lands in the simulator with ``full_short`` and ``full_hidden_action``.
The Verilator runs of dual_random_s1, dual_updates, dual_lookup_random and
dual_lookup_updates (about 840 s of processor time together) hit no line,
branch or cover point that the other dual runs miss, so they land in the
simulator only. Both stay in ``make test-full``.

The tests that load 1,024 rules
run 1 to 2.5 million cycles each and take most of the processor time of a
full run, so only ``make test-full`` runs them, with full_short standing in
for them in every landing. LABELS_FULL needs 512 labels in one engine, which
only full_adversarial reaches, so the landing cover report waives that status
point and the report of ``make test-full`` takes no waiver. ``make
test-full`` writes its own results and coverage report and is run before a
release and after a change to placement, the update engine, the prefix
engines or a target figure.

Run size
~~~~~~~~

The figures below are from one run of each test in the simulator. Loading
1,024 rules takes about 2 million cycles without keys, which is most of a
full-size run; every key is checked against the 1,024-rule model.

.. list-table::
   :header-rows: 1

   * - test
     - cycles
     - keys
     - commands
   * - full_openflow (seed 1 and 2)
     - about 2.5 million
     - 0.46 to 0.58 million
     - about 1,080
   * - full_adversarial
     - about 2.2 million
     - about 0.2 million
     - about 1,040
   * - full_mac_evict
     - about 1.2 million
     - about 40,000
     - about 1,035
   * - full_short (seed 1 and 2)
     - about 95,000
     - 25,000 to 28,000
     - 36

Most keys are those offered in every cycle while timed commands run, and
the updates that need moves take most of those cycles. The
plusargs ``+timed``, ``+moves``, ``+evictions``, ``+commands``, ``+rounds``,
``+frees``, ``+prefixes``, ``+spare`` and ``+keys`` scale the phases.

Targets
~~~~~~~

full_openflow prints each figure in one line that starts with ``TARGET``,
followed by ``name=value`` pairs. A published figure is taken from
full_openflow_s1 under ``make test-full``.

.. list-table::
   :header-rows: 1

   * - line
     - figure
     - check
   * - ``TARGET idle_throughput``
     - ``key_ready`` cycles out of 2,000 with no command, full table
     - fails below 2,000
   * - ``TARGET busy_throughput``
     - worst 8-cycle window while commands of every kind run back to back
     - fails below 7
   * - ``TARGET latency``
     - the fixed latency, keys measured
     - fails when it changes or exceeds 24 cycles (scoreboard)
   * - ``TARGET update_in_place``
     - count, worst and mean cycles of inserts and modifies with a free
       column in place at full key load
     - fails when the worst exceeds 8,192
   * - ``TARGET update_moved``
     - count, worst and mean of updates that need neighbour shifts or an
       eviction
     - reported
   * - ``TARGET update_shifts_K``
     - count, worst and mean of the timed updates whose predicted cost is
       K shifts, K = 0 for a free column in place
     - reported
   * - ``TARGET update_evicted``
     - the evictions alone (also printed by full_adversarial)
     - reported

Dual-lane build
---------------

``dv/tb/tb_dual.f`` and ``dv/tb/tb_full_dual.f`` build the same testbench
against the dual-lane build, at reduced and full size. The key source then
sends beats. Lane 0 holds a key in every beat and lane 1 in a share of beats
that the test sets (half unless set), and each lane has its own tags. An
empty lane still carries a key, which the block must ignore. The tests written
for the single-lane build see lane 0 under the old port names, so smoke,
random and updates run there unchanged.

In the dual-lane build the keys of a beat enter the scoreboard lane 0 first.
A result beat must carry the lanes of its key beat, and every field of an
empty lane must read 0. The keys of a beat are checked together. Each must
match the model at one version of the beat's window, and the keys without an
error must match at one common version, so a beat in which lane 0 saw the
new rule set and lane 1 the old one fails. Latency is kept per lane, and both
lanes must give the single-lane figure of 15 cycles.

The fault tests flip bits in one copy through the fault injector, whose flip
tasks take a copy argument (copy 0 in the single-lane build), and read both
copies of a row back to check what a heal or repair wrote. They allow 200
cycles from the interrupt to the first key that must read the healed part.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it checks
   * - dual_smoke
     - VERSION and BUILD, one rule per field kind, beats with both lanes full
       and then half full, and a key list that puts every hit beside a miss
       in both lane orders; every rule must be hit in both lanes
   * - dual_random
     - ``NumRules``/2 OpenFlow-shaped rules and random commands, while lane 1
       occupancy and the ``res_ready`` chance change every few hundred cycles,
       with stalls
   * - dual_updates
     - both lanes full with ``res_ready`` high: two keys taken in every cycle
       with no command, and 7 of every 8 cycles taking a beat while commands
       of every kind run back to back
   * - dual_counters
     - every key of both lanes hits one rule, with reads with clear in
       between, then lane 1 empty in part of the beats although its keys
       would hit; the reads must add up to the hits, and the hits to the keys
   * - dual_reset
     - reset under two-lane traffic with a command running; a beat is
       offered from the first cycle out of reset and must be taken within 300
       cycles of the rise of ``rst_n``
   * - powerup_stale_stash
     - as in the reduced build, with both lanes loaded in stage 3 and every
       key beat full
   * - dual_modify_hot
     - modifies of the rule that every key of both lanes hits, each with a
       new action, then delete, insert, and a delete inside a 1,000-cycle
       stall
   * - dual_copy_flip
     - both lanes at full load, a bit flipped in one copy of a small-stride
       row and of a low sport row, in a committed and in a free column: only
       readers in that copy's lane are flagged, the log names the part and
       the copy, the part is healed with no command, ERR_INFO bit 30 is set,
       and both copies then equal the row before the flip
   * - dual_hot_heal
     - every key of both lanes hits one rule; its bucket slot and action
       entry turn bad in copy 0, and both heal while their entries stay in
       the log, which then shows them healed (LW1)
   * - dual_pass_flip
     - a flip in copy 0 that no key reads, then an insert, and bucket entries
       bad in copy 0 that a cuckoo path must move; neither is carried into
       copy 1 and lane 1 is never flagged
   * - dual_idle_pass
     - inserts, evictions, moves and modifies with no key waiting, then keys
       on every stride and port row, each in both lanes of a beat (LW2)
   * - dual_two_flips
     - copy 0 bad in a column with a rule, copy 1 in a free column of the
       same part; the heal writes the healed copy 1 to both (LW3)
   * - dual_repair_one_copy
     - a part bad in copy 0 only and never read, so no heal runs, repaired
       with OK; both copies then equal the row before the flip (LW4)
   * - dual_both_copies
     - the same bit bad in both copies: both lanes flagged, the entry stays
       unhealed, and a repair with OK clears both
   * - dual_heal_held
     - up to 22 parts of one copy (a part of each stride and range row of a
       hot key, its /16 bucket slot and its action entry) go bad 0 to 34
       cycles apart under two keys per cycle, and the host pops the log in
       bursts, so that reports wait for the log while their heals land. Every
       entry must name the bad copy and, when read 64 cycles after the first
       clean key of its part, show ERR_INFO bit 30. At least one entry logged
       after its part read good must be seen healed.
   * - full_dual
     - the load and targets of full_openflow at full size with both lanes
       full; prints ``TARGET dual_idle_throughput``, ``TARGET
       busy_throughput`` (fails below 7 of 8), ``TARGET
       dual_update_in_place`` (fails above 8,192 cycles) and ``TARGET
       dual_latency`` (fails unless 15 cycles in both lanes)

Every unit bench that a lane or a copy changes has a dual-lane file list
(``tb_dual.f``) with cases of its own: the intake (random lane-1 occupancy
and backpressure, lanes and tags of every result beat), the host (BUILD and
the new ERR_INFO bits), the value map and resolve (two lanes on independent
inputs, a commit seen by both lanes on one advance, a bad entry read by one
lane), the prefix engine (a flip in one copy, a manager read over it, the
bucket heal), the bit-vector memory (copy pick on a pass, back-to-back pass
slots with no keys, the two flips of LW3, heals, a repair of a part bad in
one copy), the action store (both lanes on one rule with read-and-clear, an
action entry bad in one copy, its heal), the update engine's heal queue
(repeats, blocked parts, the healed notice) and the scrub (the repeat filter
with the copy field, the healed flag).

Every reduced dual-lane top-level test names ``dv/tb/tb_dual.f``, so
Verilator builds one model of the reduced dual-lane build for all of them
(see Tiers for where each runs). The coverage report merges the data of
their Verilator runs with those of the single-lane runs, so the lines that
only the dual-lane build elaborates count in the landing figures, and so do
the cover points of the checkers bound there (Cover points).

Cover points
------------

The cover groups sit in the testbench top. Every command's status, the
repair and rebuild commands included, passes through one status check, which
samples ``cg_command`` and the placement and repair points.

.. list-table::
   :header-rows: 1

   * - group
     - points
   * - ``cg_field``
     - field kind of the winning rule (policy, key type, in_port, DMAC, SMAC,
       EtherType, VLAN, PCP, IPv4 SIP, IPv6 SIP, IPv4 DIP, IPv6 DIP,
       protocol, DSCP, sport, dport) combined with its form (wildcard, exact
       or full length, partial mask, prefix or range), 45 bins
   * - ``cg_command``
     - opcode 1 to 9 and a bad opcode, status codes 0 to 16, and whether
       ``res_ready`` was low while a command from the command server was
       pending
   * - ``cg_result``
     - hit, error, and whether ``res_ready`` was low while the key was in
       flight
   * - ``cg_placement``
     - ``shift_count``: shifts of an insert, modify or move that returned OK,
       from STS_PASSES (passes less one, less one more after an eviction),
       binned as below; ``eviction``: bit 16 of STS_PASSES
   * - ``cg_repair``
     - ``repair_table``: the table kind named in CMD_TARGET by a REPAIR_OPEN
       that opened a repair (OK, REPAIR_OWED or MISMATCH): code stride, label
       strides, small-field strides, MAC strides, port ranges
   * - ``cg_table_error``
     - ``table_error``: TABLE_ERROR from bad column metadata, sampled by
       ``cover_meta_table_error`` with the code of a command that a test
       expects to fail that way (the insert and the move of place_meta_bad
       that find no other block)
   * - ``cg_cuckoo``
     - ``cuckoo_path``: displacement paths of one, two, and three or more
       moves, sampled by ``cover_cuckoo_path`` from the cuckoo tests' own hash
       computation. The last phase of cuckoo_chain builds a chain of two
       moves in a group of IPv4 /20 source prefixes of its own

The cross of opcode and status code is left out, because most of its bins
cannot occur and Verilator ignores ``binsof``, which an exclusion would need.

The dual-lane tests sample the same groups through the same status check and
scoreboard, and have no group of their own. The checkers bound into the
dual-lane build add these cover properties, which only the Verilator runs of
the reduced dual-lane tests count:

.. list-table::
   :header-rows: 1

   * - cover property
     - reached when
   * - ``c_hit_beyond_block_0`` and ``c_two_blocks_hit`` of
       ``esn_resolve_mirror_checker`` in each lane
     - a lane's best hit lies beyond block 0, and two blocks hit one key.
       Verilator counts both lanes under ``g_lane[*]``
   * - ``c_wrap`` of the report picks with two sources (the copies of the
       action store and of each prefix engine)
     - a report of copy 0 is granted after one of copy 1. Verilator counts
       these picks under one name
   * - ``c_wrap`` of ``u_heal_pick`` in the scrub
     - the heal pick wraps to a lower source
   * - ``c_notice_meets_held`` of ``esn_scrub_checker``
     - a healed notice meets a waiting report of its part

Two of these are waived in the landing report (``dv/cover_waivers``, with
reasons). No Verilator run reaches ``c_notice_meets_held``. The single-lane
models name ``c_two_blocks_hit`` under ``g_lane[0]``, and no reduced
single-lane test reaches it there, while the dual-lane model reaches it under
``g_lane[*]`` in dual_idle_pass.

STS_PASSES is read before the pop of each insert, modify and move status,
only when a read of it at start-up answers OKAY. The placement and
full-size tests, which pop the status of a command pushed alone themselves,
read it for every opcode. Every word read is checked in the status
check before it is sampled: an OK insert, modify or move must post the pass
count and eviction bit of the interface document (Placement), and every
other status must post 0.

The model predicts the pass count from a column map of its own. The map is
empty after reset and each OK status changes it as the Placement rules say,
back-to-back and random commands included. A block is passed over while a
committed column of it holds metadata that a test has flipped, until a
placement writes that column. Each time the testbench reads the whole map
through COLUMN_INFO with no command running, the model's map must agree with
it. Of eviction candidates of equal cost in one block the model takes the
higher column, as the Placement rules say, and only that outcome's word
passes. The eviction of the rule's own old version is predicted and checked
like any other. The map becomes unknown only when a command is placed where
the rules refuse it, and stays so until the next full read, which the model
then takes over unless a committed column holds flipped metadata there. Each test prints how many
statuses were checked and how many placements were left unpredicted.

The pass-count check and the map comparison were each run once against a
broken copy, outside the repository, and failed there:

.. list-table::
   :header-rows: 1

   * - test
     - broken copy
     - seen
   * - mac_evict
     - mutant m041 of the mutant table (update status post, eviction test
       inverted)
     - STS_PASSES 0x0001_0001 for the first insert of the fill
   * - updates
     - the model's pass count one too high
     - STS_PASSES 1 where 2 was expected
   * - place_near_side
     - the model's map keeping deleted rules
     - an OK insert where the model's map gives RULES_FULL
   * - place_near_side
     - the model's map giving each placed rule the wrong priority
     - COLUMN_INFO disagreeing with the model's map after the fill
   * - place_model
     - the model's eviction keeping the lower of two candidates of cost 0
     - the predictor evicting column 5 where the tie rule gives column 6
   * - mac_evict
     - the model freeing each eviction candidate's column before it finds
       *a* and *z*
     - COLUMN_INFO showing rule 232 in column 40, which the model's map
       gives as free
   * - place_evict_tie
     - the same, with the case's own check of the prediction left out
     - column 22 of the MAC block reading another rule than the model's
       map after the same-priority modify
   * - place_one_block
     - a copy of the testbench whose status check takes every MAC_FULL as
       RULES_FULL
     - status 6 for the MAC modify on the full table, where only MAC_FULL is
       allowed

cuckoo_chain was run once with its two-move phase expecting three moves
and failed there.

Every run that passes prints one line per bin it hit (``COVER`` followed by
the bin's name as Verilator gives it and the count) and a closing line with
the number of such lines. ``make coverage`` adds these counts from the
simulator runs, the full-size runs included, to the Verilator data. For each
Verilator run it also compares the printed counts with that run's own data,
and fails on a difference or on a name that the data does not hold.

The report fails on a cover point that no run hits, unless ``dv/cover_waivers``
lists it with a reason. The shift count has a bin for each of 0 to 3 and
one for each power-of-two range up to 63, because a shift walk stays inside
one block of 64 columns.

Acceptance corner cases
-----------------------

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - Throughput, every cycle without commands and 7 of 8 with commands
     - full_openflow (full build), throughput
   * - Latency fixed and at most 24 cycles
     - every test (scoreboard), printed by full_openflow
   * - Update time within 8,192 cycles at full load, worst and mean
     - full_openflow (full build), insert_time
   * - 1,024-rule OpenFlow-shaped and adversarial sets
     - full_openflow, full_adversarial
   * - Deeply nested prefixes, crowded hash groups, crowded MAC blocks
     - full_adversarial, full_mac_evict
   * - Consistency windows of commands and keys
     - updates, modify_hot, delete_hot, nested_prefix, zero_address
   * - Every accepted key yields one result, in order
     - every test (scoreboard)
   * - /8 and /24, then a /16 inserted between them under traffic
     - nested_prefix
   * - Port ranges across a high-byte boundary, single values, full range
     - port_ranges
   * - /0 and /128 prefixes, IPv4 rules against IPv6 keys
     - prefix_edges, zero_address
   * - Modifying the rule that every key hits
     - modify_hot
   * - A flipped bit in a row under traffic
     - parity_flip, heal_free
   * - A free-column bit healed once logged, a bit in a column with a rule
       kept flagged
     - parity_flip, heal_free
   * - Parity of value-map, stash and bucket entries, and the value-map way
       back
     - vmap_parity, stash_parity, cover_parity, cuckoo_path_parity,
       cuckoo_label_zero, cuckoo_stash_skip, ref_count, zero_released
   * - Crowded hash groups, bounded cuckoo moves under traffic
     - cuckoo_crowd, cuckoo_hot, stash_full, cuckoo_chain, cuckoo_bound
   * - One report per key under a long result stall, a popped entry logged
       again, repeats not counted in ERR_OVERFLOW
     - log_stall, parity_flip, heal_free
   * - DEFAULT_ACTION changed under traffic
     - default_action_traffic
   * - Reset in mid-traffic, access in the first cycle after reset
     - reset_traffic
   * - Stage registers without reset holding power-up values as reset ends
     - powerup_stale_stash
   * - Rejected commands leave the tables unchanged
     - rejects, cuckoo_reject

Part repair and rebuilds
------------------------

The model follows the interface document (Part layout, Repair of a row part,
Rebuild of rule and label entries). Placement is the engine's own, so a test
reads COLUMN_INFO for every column before it repairs, and the model checks
that map against its rule set (every valid rule in exactly one committed
column, with its priority). The test tells the model which bit it flipped.
The model then decides every status, including the one-bit rule, from three
things:

* the bits each supplied spec and each committed spec give the column in the
  logged row, from the column pass rules of the architecture document;
* the flipped bits and flipped parity bits that are still in the part;
* for the code row of an engine code and a label row other than 0, whose
  bits depend on codes and labels the engine chose, the rule that a spec
  agreeing with the rule's engine fields gives the same bits.

REPAIR_OPEN and REPAIR_RULE statuses are read with STS_COLUMN, which must
name the model's lowest owed column. These commands are pushed and resolved
by the repair tests themselves, because their codes go above 15. They count
as versions of an unchanged rule set, so the scoreboard's windows still
hold. A watch of the result port checks ``res_error`` against the rows the
model holds bad, key by key: a key accepted after a flip is flagged exactly
when it reads a bad row, and a key accepted after a repair's OK status is
not flagged.

Each new check was run once against a broken copy of the design, outside
the repository, and failed there:

.. list-table::
   :header-rows: 1

   * - test
     - broken copy
     - seen
   * - repair_stale_spec
     - the range tables' one-bit compare result tied to pass
     - OK where MISMATCH is due
   * - repair_open_close
     - the stride tables' one-bit compare result tied to pass
     - OK for the repair of a good part
   * - repair_hot_rows
     - the stride tables' one-bit compare result tied to fail
     - MISMATCH with the right specs
   * - repair_straddle
     - the range tables given the part after the logged one
     - MISMATCH with the right specs
   * - heal_free_column
     - the new-log-entry signal to the update engine tied low
     - a key flagged after the heal was due
   * - log_hot_cold
     - the design before the repeat filter (repeats of the last entry only)
     - 16 alternating entries for two rows
   * - way_back_vmap, way_back_action
     - the design before these ways back
     - a key flagged after the last release; no flag for a bad action
   * - way_back_bucket, way_back_stash, way_back_meta, repair_model
     - ``+fault_off``, or the model's upper-byte range code changed
     - no key flagged; a hand-worked case refused
   * - repair_mac
     - ``+fault_off``
     - a key reading the flipped MAC row without ``res_error``
   * - heal_fifth
     - a copy of the test whose model heals the fifth part as well
     - a key of the fifth part's row flagged where that model wants none
   * - counters_bad_entry
     - a copy of the test that leaves out the flip of the rule-table entry
     - OK for the counter read where the model wants TABLE_ERROR
   * - cuckoo_chain
     - mutant m034 of the mutant table (prefix manager, acquire test
       inverted)
     - survived: the test passed, so this fault is left to pfx_paths

The order in which a rule-table entry holds its fields is the engine's own,
so a REBUILD_RULE whose spec disagrees with the rule's engine fields may end
in OK or MISMATCH; with an agreeing spec the model is exact. The same holds
for a REBUILD_LABEL whose prefix is not the label's.

Formal proofs
-------------

``make formal`` runs the proofs in ``formal/`` with SymbiYosys. A proof that
is undecided or runs past its time-out fails. Any proof can be run alone
with ``make formal-NAME``. The harnesses use the reduced build, because the
sizes come from ``esn_pkg``, and the counter proof runs at full size as
well. Where a unit reads pipeline slots, the harness drives them through a
model of the intake's slot line, so slots move only on an advance, keep
their order and alternate in parity as they do in the block. Every other
input is free unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - proof
     - what it states
     - method
   * - ``esn_fifo``
     - level, full and valid flags, and a tracked entry reaching the head in
       order, at depths 2, 3 and 4
     - PDR, unbounded
   * - ``esn_intake``
     - grant spacing, one result per key in key order, the fixed latency,
       key acceptance
     - k-induction at k = 20, unbounded
   * - ``esn_host``
     - command order and count, status order, one status pop per write
     - k-induction at k = 12, unbounded
   * - ``esn_action``
     - a counter read returns the count of its bank as it stood when the
       read left stage 12, for any mix of hits, reads and reads with clear
       on one watched rule, and a read with clear restarts that bank from
       zero
     - k-induction at k = 2, unbounded, reduced and full size
   * - ``esn_resolve``
     - a key's result is the best of the first hits of its blocks (higher
       priority, then lower rule index, then lower column) for every
       pattern of hits, valid mask and metadata. The valid mask changes only
       when a commit leaves stage 6, and its set and clear land in the same
       cycle
     - k-induction at k = 2, unbounded
   * - ``esn_commit``
     - the valid mask holds a column only once that column's pass has
       finished (every step left stage 5 in order, with no other pass in
       between), a commit sets a column only after that pass, the commit of
       a modify or a move clears the old column in the same slot, and the set
       and the clear reach the mask on the same clock edge
     - k-induction at k = 2, unbounded

The counter proof keeps a ghost count per bank for the watched rule. A hit
that leaves stage 12 adds one packet and its length to the bank of its
slot, and a read with clear zeroes it. Because a counter read takes its two
partial counts at two points, the property is stated per bank and the sum
follows. The counter banks are the project's macro models, so the ghost
counts start from whatever the banks hold at power-up, and the other rules
share the pipe and the banks with the watched one. The proof runs twice,
on the reduced build (one macro of 256 rows per bank) and at full size (four
rows of macros per bank, 1,024 rules, behind the select of the last read's
quarter). The harness reads the watched rule's bank entries at that
rule's index rather than through a loop over every row, so the solver keeps
each bank as one array. With bitwuzla as the solver the induction step
closes in a few seconds, where yices needed over a minute and a half. The
harness adds helper assertions (names starting with ``i_``) that pin each
watched operation to the pipe register that holds it, with the value it
read, and the bank entry to the ghost count less the writes still in
flight.

The counter proof assumes exactly the following:

* one reset, in the first cycle only, and none after it,
* the watched rule is below NumRules and does not change,
* a key slot in stage 12 whose lookup hit without an error names a rule
  below NumRules, and so does a counter read in stage 12 (the counter
  checker asserts both in simulation, ``a_hit_rule_range`` and
  ``a_count_rule_range``),
* the lookup result in stage 12 is the stage 11 result of the previous
  advance, and slots move as the slot line model moves them.

The resolve proof reads the priority of a column from the metadata array
itself, at the cycle the key reads it, so it covers the selection and not
the metadata writes. That the first hit of a block is its best hit holds
where placement keeps each block's columns in rank order. The simulation
copy also checks the result against the best of every hit of the key when
that is so (``a_best_hit``); the proof with that check did not finish
within an hour on the development machine and was cut down to the first
hits.

The commit proof runs the update engine, placement included, and the valid
mask of ``esn_resolve`` against the slot line model. It follows one column,
chosen freely. The rule table, the spec checks, the rebuild scans and the
part repair are cut from the engine, and their outputs are free in every
cycle, so the proof holds whatever they return. Placement reads free block
metadata. The commit proof assumes exactly the following:

* a reset in the first cycle (later resets are free),
* the followed column does not change,
* the prefix managers ask only for label-row and prefix-engine slots (slot
  operations from the label-row read to the prefix scan),
* a pass step that leaves stage 5 never targets a column set in the valid
  mask. Keeping pass targets free is placement's job, and it is checked in
  simulation only (``a_pass_target_free`` below),
* a request is granted only on an advance of a matching parity, and slots
  move as the slot line model moves them.

A pass is 513 slots long, far deeper than any search from reset, so the
proof rests on the ``i_`` invariants of its harness. They tie the
sequencer's state and step count to the opcode it runs, the pending slot
request, the pass and commit slots in the line (steps in order, no pass
behind a commit), the tracker, the posted pass and commit operands, and the
placement search and shift walk. They also hold the registered command
ready to the idle state, the engine's registered copy of a prefix manager's
request to the slot operations the managers may ask for, and a shift walk
that a bad moved column ends to the first cycle of the status state. Three
runs of ``make formal-esn_commit`` on the current engine took 34 to 39 s
of processor time (56 to 79 s of wall time) on the loaded development
machine, with Boolector. Yices took 60 s on the same harness,
and PDR had proved 6 of its 13 assertions after 104 s and was stopped.

Each proof has a copy in concurrent assertions, bound into the design for
every simulation that compiles it:

.. list-table::
   :header-rows: 1

   * - checker
     - bound into
     - file lists
   * - ``esn_action_mirror_checker``
     - ``esn_action``, with a ghost count per rule and bank that is checked
       once the bank has been read with clear, and the rule range that the
       counter proof assumes
     - ``dv/tb/tb.f``, ``dv/tb/tb_full.f``
   * - ``esn_resolve_mirror_checker``
     - ``esn_resolve``, one key at a time picked at random
     - ``dv/tb/tb.f``, ``dv/tb/tb_full.f``, resolve unit test
   * - ``esn_commit_checker``
     - ``esn_acl``, every column's pass progress, the mask history and
       ``a_pass_target_free``
     - ``dv/tb/tb.f``, ``dv/tb/tb_full.f``

The action unit test is left out, because its wrap check preloads the
counter banks through the hierarchy, which no ghost count can follow.

The counter proof was run against two broken copies of ``esn_action``,
outside the repository. In the first, the forward of the sum register to the
read of the same rule and bank two slots behind was removed. In the second,
a read with clear no longer zeroed the count it wrote back. On each copy
both tasks of the proof ended undecided, because the induction step failed
(on ``i_read_op`` or ``i_sum_op``), which counts as a failure. A bounded
run of 22 steps with the ``i_`` helper assertions removed then found a trace
on each copy and in each build in which ``a_count_rsp_value`` fails at step
19, a count read answering with a count that had lost a forwarded hit or had
not been cleared.

Each checker was run once against a broken copy of the design, outside the
repository, and failed there:

.. list-table::
   :header-rows: 1

   * - broken copy
     - checker
   * - ``esn_action``: the forward of the sum register to the read of the
       same rule and bank two slots behind removed
     - ``a_count_rsp_value`` in counters_hot
   * - ``esn_update_check``: the rule index range check removed, with a
       counter read of rule NumRules added to the start of rejects
     - ``a_count_rule_range`` in rejects
   * - ``esn_resolve``: bit 8 of the rule index set in every result
     - ``a_hit_rule_range`` in counters_hot
   * - ``esn_resolve``: priority ties in the tree going to the higher rule
       index
     - ``a_first_hit_tree`` and ``a_best_hit`` in the resolve unit test,
       with the unit test's own result check made non-fatal
   * - ``esn_update_seq``: the pass state left after its first step
     - ``a_commit_after_pass`` in smoke
   * - ``esn_update_slot``: the pass ending after step 511, its last step
       never requested
     - ``a_valid_after_pass`` and ``a_commit_after_pass`` in smoke
   * - ``esn_bvmem_stride``: the error report registered on every cycle,
       not only on an advance
     - ``report_after_advance`` in the bit-vector unit test, with the unit
       test's own report check removed
   * - ``esn_bvmem_stride``: the registered freed bits of the repair part
       inverted, and in a second copy cleared for every part but part 0
     - ``held_part_select`` in the bit-vector unit test, in both. The unit
       test's own checks pass on the second copy
   * - ``esn_bvmem_stride``: the per-bank row check flag set on every read,
       checked or not
     - ``bank_check_of_row`` in the bit-vector unit test

The commit proof was run on broken copies as well, and failed on each. A
search from reset cannot reach a commit in the real build, so the table
also gives runs on copies whose passes are three steps long. Those searches
used ABC's ``bmc3``.

.. list-table::
   :header-rows: 1

   * - broken copy
     - commit proof
   * - ``esn_update_slot``: the pass ending after step 511
     - the induction step fails on ``i_line_slots``. With three-step passes,
       the search from reset fails at step 18 on the same invariant
   * - ``esn_resolve``: the old column cleared one slot after the new one is
       set
     - the induction step fails on ``a_commit_flip``
   * - ``esn_update_post``: the commit of a delete also setting its target
       column
     - the induction step fails on ``i_operands``, and the search from reset
       at step 8. Without the ``i_`` invariants the search fails at step 15
       on ``a_commit_after_pass``

On the unbroken copy with three-step passes the proof closes as well, and a
search from reset reaches the commit of a move that sets the followed column
after its pass and clears the old one (step 35), with no assertion failing
on the way. The assumptions therefore leave commits reachable.

Limits of this plan
-------------------

* LABELS_FULL needs 512 distinct prefixes in one address field, which the
  reduced build cannot hold. It is reached by full_adversarial in the full
  build only.
* The interface specification gives no bound for STASH_FULL below the full
  table, so the model accepts it for any new prefix and prints its count.
  The cuckoo tests and insert_time apply the placement rule of the
  architecture document (Prefix engines) instead, described below, and
  stash_full expects exact codes from crowds that have no path.
* The scrub order is not specified, so log_stall keeps a key on offer in
  every cycle from the flips until the log is read. The block then has no
  idle slot and the scrub adds no report. Log contents with the scrub
  running are only checked for the flipped entry.
* The protection tests run in the reduced build in CI. We ran each of them
  once on ``tb_full.f`` in the simulator (see Full-size tests).
* Placement is not part of the interface specification. The full-size
  tests take the placement rule of the architecture document to decide
  which updates have a free column in place, and fail when the design puts
  such a rule anywhere but that gap.
* The heal checks allow 64 cycles from the interrupt to the first key that
  must read the healed part. A heal slower than the specification's 40
  cycles but within that margin passes.
* The fault paths in ``esn_fault_repair.svh`` are those of the reduced
  build. Those in ``esn_fault_inject.sv`` follow the build.
* The fault paths of ``esn_tests_faults.svh`` are those of the reduced
  build, so those tests do not run in the full build.
* heal_fifth needs all five parts logged within the NumRules + 2 cycles of
  one REBUILD_LABEL, and fails when fewer than five entries are in the log.
* ``+fault_off`` skips every flip. Each protection test fails with it.

Cuckoo moves
------------

The cuckoo tests compute bucket numbers with their own copy of the two
hashes of the architecture document (Prefix engines), never with the
design's. Where entries sit is read from the bucket macro models and the
stash flops by hierarchy, as the fault injection does, and bits are flipped
there.

Most of them use one group with two shared buckets, a0 in table 0 and a1 in
table 1. A prefixes hash to both, B prefixes to a0 and another table-1
bucket, D prefixes to a1 and another table-0 bucket, and Z prefixes to a
pair of their own, which they fill together with the stash. A path for a new
A prefix can then run only through a B entry in a0 or a D entry in a1.

Around every command they run alone, the tests check:

* The placement rule. A new prefix must be placed when either of its buckets
  has a free slot (label 0 and good parity), when the stash has a free entry,
  or when a breadth-first search finds a displacement path within 16
  buckets, counting every bucket up to the level where the free slot turns
  up. It must be refused with STASH_FULL when no path exists at all and the
  stash is full. A path that only a longer search finds allows both.
  Entries with bad parity are never moved, so the search does not pass
  through them. A prefix placed by a free slot or a path must end in one of
  its buckets, and one inserted with no path at all must end in the stash.
* The tables after the command. Every good entry sits in the bucket its own
  hash gives, no label is stored twice, every prefix of the model is stored
  once, nothing else is stored, and a damaged entry still holds exactly the
  bits it was left with.
* Which entries changed place, which gives the moves each command made.

A key reads a bucket of a group when its address, masked to the group's
family and length, hashes to that bucket, whatever the key's own family (an
IPv4 key's address has zeros above bit 31); a bad stash entry is read by
every key. While entries are damaged, every key that reads one must be
flagged and every other key must not be, and the scoreboard checks the
results of the keys that are not flagged. The parity tests offer, beside the
keys of each prefix, a key of the other family with the same address bits
31:0 and random IPv6 keys. A bucket report in the log may name any slot of a
damaged bucket.

cuckoo_chain and cuckoo_bound build their buckets from the placement of the
architecture document: a new prefix goes to the bucket with more free slots,
table 0 on a tie. Eight prefixes on one pair fill both buckets, and deleting
the four in one of them leaves it empty; a prefix whose other bucket is full
then lands where it is wanted. Each step checks where the prefix landed.
cuckoo_bound also takes the search order of the architecture document
(breadth-first, at most 18 nodes, 16 of them read after the probe). The
interface document alone does not fix which path a search of 16 reads finds.

The image is taken on the falling edge between commands and checks nothing
while a command runs. The paths it reads are the same in both builds, and
the test list runs the cuckoo tests in the reduced build only.
