Known issues
============

Each line is something that is missing, not yet right, or not yet measured,
with its reason. Tests listed in ``dv/known_failing.list`` are run by
``make test`` and reported, but do not fail it.

Timing
------

* ``make pnr`` lays out the reduced build one unit at a time, because the
  reduced build is 395,506 cells. The full-size design has no layout, only
  the ``make synth`` figures below. Each unit is timed with port budgets of
  40 percent of the cycle on each side, so a path that runs from an input
  port to an output port keeps 20 percent of it. At the top level these
  paths run between registers of neighbouring units, so the unit figures
  below are a bound, not the figure of the whole block.
* ``make pnr``, last run: esn_intake, esn_action, esn_scrub, esn_host and
  esn_pfxmgr have every net routed, no router DRC violation and no negative
  setup or hold slack at WC and BC. Their routed netlists were proved equal
  to the RTL. The proof of esn_pfxmgr had ended without an answer after its
  budget of 3,600 s, with 565 compare points undecided, on the manager's RTL
  before its split. After the split, ``make pnr-esn_pfxmgr`` with two cores
  routed every net with no DRC violation, met setup and hold at WC and BC
  and proved the netlist equal in one to two minutes, with no hints. It ran
  twice: after the split (setup 34.9 ps and hold 23.5 ps at WC, 165.8 ps and
  6.3 ps at BC) and after the owner-check change (17.5 ps, 23.4 ps,
  154.1 ps and 11.0 ps, the figures in the README). The reference of the
  proof lists one x constant in esn_pfxmgr, as the reference before the
  split did.
* ``make pnr-esn_vmap``, laid out again with two cores after its takes and
  releases were registered: every net routed, no router DRC violation,
  setup met by 292.3 ps at WC and 697.8 ps at BC, hold met by 43.6 ps at WC
  and 20.4 ps at BC, and the routed netlist proved equal to the RTL. Every
  output comes from a register. The worst setup path runs from the input
  ``update_vmap_proto_ctl`` to the answer register, and the worst hold path
  from ``update_vmap_eth_ctl`` to the registered take value. The unit grew
  from 15,018 to 18,436 cells after layout, for the write and correction
  registers and for the count steps of both copies. The run before, with
  only the query answer and the error report registered, met setup by
  268.0 ps at WC on one core.
* ``make pnr``, esn_update: hold at BC missed by 12.8 ps, from the input
  ``intake_init_done`` to the output ``update_host_cmd_ready``, and on four
  more port-to-port paths. The command ready, the prefix managers' slot
  request and grant and the rule table's error report now leave the unit from
  registers, so no path runs from an input to an output. ``make
  pnr-esn_update`` was run again on that RTL, with the value map's
  registered answer: every net routed, no DRC violation, setup met by
  47.4 ps at WC and 650.0 ps at BC, hold met by 32.9 ps at WC and 19.6 ps at
  BC, and the routed netlist proved equal to the RTL. A run before the value
  map's change gave 41.9 ps and 679.0 ps of setup and 24.6 ps and 18.4 ps of
  hold.
* ``make pnr-esn_range``, laid out again with two cores after the stride
  change below: every net routed, no DRC violation, setup met (83.8 ps at
  WC, 511.4 ps at BC), hold met (46.8 ps at WC, 24.0 ps at BC) and the
  routed netlist proved equal to the RTL. Each range table registers its
  error report and the unit keeps its own stage 6 key flag, so no path runs
  from an input port to an output port. The worst setup path at WC now runs
  from the input ``intake_slot`` to the parity registers of a high range
  table. ``range_resolve_error_s6`` has 102.7 ps and ``range_scrub_err``
  119.8 ps. The run before the change met setup by 91.6 ps at WC, on the
  path from a table's report register to ``range_scrub_err``.
* ``make pnr-esn_pfx``, after the manager response, the scrub report and the
  stage 3 slot kinds were registered: every net routed, no DRC violation,
  setup met (167.0 ps at WC, 603.5 ps at BC), hold met (30.9 ps at WC,
  24.9 ps at BC) and the routed netlist proved equal to the RTL. Every output
  of the unit now starts at a register. The worst setup path runs from the
  group table input ``pfxmgr_pfx_req[848]`` to the stash compare register
  ``stash_hit_s3``. The unit grew from 54,132 to 65,472 cells after layout,
  mostly for the response register.
* ``make pnr-esn_resolve``, after the column info and the metadata report
  were registered: every net routed, no DRC violation and the routed netlist
  proved equal to the RTL, but setup misses by 393.8 ps at WC and 71.2 ps at
  BC, from the input ``update_resolve_block`` to the output
  ``resolve_update_block_bad``. This block read port of placement (a select
  of 64 metadata entries from 4 blocks, 16 at full size, then the parity of
  each) is the one path left in the unit from an input port to an output
  port. It was there before, behind the column info path. Taking it off the
  port needs the update engine's placement scan to send the block it reads
  next, so that esn_resolve can register the answer as it does for the host,
  or to take the answer a cycle later. The scan was not changed here. The
  column info path now ends on a register, with 27.6 ps of setup slack at WC
  and 543.4 ps at BC. Hold is met (45.6 ps at WC, 13.3 ps at BC).
* ``make pnr-esn_bvmem_stride``: esn_bvmem itself is not laid out. It is
  110,463 cells at reduced size (synthesized, 100,341 before the per-bank
  parity trees below), past the 40,000 that one layout takes, so one
  two-bank stride (``esn_bvmem_stride`` with its default parameters,
  as used for the code, label and small-field strides) stands for it. The
  stride holds the macro reads, the row parity, the pass buffer and the
  registered error report. It now registers its repair part select and the
  freed bits of that part, so no path runs from an input port to an output
  port, and it picks the bank after the row parity trees. Last run, with two
  cores: every net routed, no DRC violation, setup met (206.9 ps at WC,
  634.7 ps at BC), hold met (30.8 ps at WC, 18.3 ps at BC) and the routed
  netlist proved equal to the RTL. esn_range uses the same stride and was
  laid out again (above). The worst setup path at WC runs from a data macro
  through the bank select and the part select to ``part_parity_s6``, and the
  path from a data macro to ``error_s6`` has 217.8 ps. A run with only the
  registered part select and freed bits gave 173.0 ps at WC (the
  ``error_s6`` path, then still behind the bank select), 645.8 ps at BC, and
  31.4 ps and 21.0 ps of hold.
* The stride does not cover the parts of esn_bvmem outside it: the AND of
  19 strides into ``bvmem_resolve_match_s6``, the OR of their errors into
  ``bvmem_resolve_error_s6``, the repair target select and the report
  priority. Only the synthesis step of ``make pnr-esn_bvmem`` times them. On
  the current RTL its layout estimate meets the clock with 32.1 ps to spare,
  on the path from a stride's bank bit through the part select and the row
  parity into the repair difference register. The key error flag
  ``bvmem_resolve_error_s6``, which esn_resolve uses in the same stage, meets
  by 79.5 ps there. Before the bank was picked after the parity trees it
  missed by 63.6 ps. These two estimates are not like for like: the earlier
  one started the macro path at 166.6 ps of clock latency and this one at 0,
  and the path itself is some 27 ps longer in this estimate. The netlist
  figures of the same runs (no placement, no clock tree) give the flag
  232.9 ps before and 256.7 ps after, a gain of 23.8 ps, and the laid-out
  stride gains 44.8 ps on its own error path. The flag is still the deep
  path of the unit (128-bit parity trees, which synthesis builds mostly of
  full adders, then the OR of the tables), and it would come off the port
  only if esn_resolve took it one stage later. A trial that also formed the
  repair part's parity per bank, leaving the key error logic as it was, moved
  the flag's estimate from 79.5 ps to 24.0 ps and the repair difference path
  from 32.1 ps to 49.8 ps, so these estimates move by tens of picoseconds
  from one synthesis to the next. That trial added 4,370 cells and was not
  kept. The netlist figures of the last run still show 688 endpoints under
  150 ps, the worst at -99.4 ps from ``intake_slot`` to the parity
  registers of a MAC stride, a path that the layout estimate gives 43.6 ps
  or more. The report port ``bvmem_scrub_err``
  starts at the strides' report registers and has 465.1 ps in the netlist
  figures.
* ``make synth`` at full size was run once on the stride change, with the
  main line from before the value map's registered writes. Its layout
  estimate met the clock by 15.0 ps, the latest path running from a
  stride's bank bit through the part select and the row parity into
  esn_bvmem's repair difference register. The key error path into the
  resolve unit's error register, the latest path of a run before (5.0 ps),
  is no longer among the latest, and its worst endpoint has 604.7 ps in the
  netlist figures. That netlist report missed by 64.3 ps (value-map entries),
  with 491 endpoints under 150 ps, none of them in esn_bvmem. The run of the
  main line after the value map's change (below) met by 47.1 ps on the
  path from the valid mask into the same repair difference register. With
  the stride change the valid mask ends on the stride's registered freed
  bits instead. No full-size synthesis was run with both changes. The repair difference path could be shortened by
  registering the part's syndrome, which the per-bank trees already form,
  in place of its parity, and folding the parity of the data difference
  into the exactly-one check of the next cycle. esn_range shares the stride
  and its part outputs, so that was not done.
* One latency of the port clock spans both corners (the earliest tree
  arrival, from BC, for launches and the latest, from WC, for captures), so
  hold checks at ports read some 60 ps worse at BC than the tree gives. The
  hold repair of the clock-tree step hit its buffer limit in esn_intake and
  esn_update. A second hold repair with a larger allowance runs after it
  (a layout hook), and esn_update still missed hold at BC on its
  port-to-port paths, which are now registered (above). A timing mode for
  each corner would give each its own latency and was not tried.
* The macros have one timing view, read by both corners.
* ``make pnr`` runs a short top-level test of its own on the synthesized
  reduced build (395,506 cells), from unknown state: the control outputs low
  in reset and known after it, the identification registers, a write and
  read of DEFAULT_ACTION and eight keys that miss. The testbench of the
  verification plan reads inner signals that a netlist does not keep, so its
  smoke test cannot run on the netlist. The routed netlists of the units are
  not simulated.
* ``make pnr`` has not been run as one call from a clean clone. Its figures
  come from the per-unit targets it calls, run in a working copy, and some
  units were restarted from the clock-tree step after changes to the
  layout settings.
* ``make pnr`` figures come from one run of each unit on a machine shared
  with other jobs. The units action, scrub, host and vmap ran twice, first
  without the second hold repair, with the same pass or fail. They were
  taken before the value-map, prefix manager and update engine changes
  described below. The update engine no longer registers the value-map
  answer itself, because the value map now does. The esn_vmap figures above
  are of the current RTL, from a run alone on two cores. esn_pfx,
  esn_resolve and esn_host were laid out
  again, one at a time, after the prefix response and the column info were
  registered, and esn_update after its ports were registered (above).
  esn_pfxmgr ran again after its split, alone on two cores.
* ``make synth``, last run, after the value map's takes and releases were
  registered: the layout estimate meets 2,083 ps by 47.1 ps, its latest path
  running from the resolve unit's valid mask to the bit-vector repair
  difference register. The report of the netlist as written (buffer trees,
  wires estimated from cell area, no placement) misses by 64.8 ps, with 784
  endpoints under the 150 ps that layout is expected to take (240, 1,027 and
  286 in three runs of earlier RTL of this round). The value map has no
  endpoint under 150 ps in that report. Its worst is the scrub report
  register at 153.3 ps, and its entry registers have 1,287.7 ps. The run
  before, on the same RTL except the value map, had its Ethernet entries
  missing by 113.7 ps (164 endpoints under 150 ps). Still short in the last
  run:

  * the host's write address register through the column select merge to
    the resolve unit's registered column info, -64.8 ps (26 endpoints). The
    same path read -71.2 ps from the host's write strobe register in the
    run before;
  * the resolve unit's heal column register to its metadata registers,
    81.1 ps (619 endpoints), 270.3 ps in the run before;
  * the update engine's repair window register through its status to the
    host's status FIFO, 44.3 ps (27 endpoints), 255.7 ps in the run before;
  * the prefix managers' group configuration to the prefix engines' group
    label, group hit and response registers, 62.1 ps (78 endpoints in
    engine 1, 27 in engine 0), and smaller groups in the prefix engines and
    managers (7 endpoints, the worst the free-label pick at 26.6 ps).

  The two reports differ by several hundred picoseconds on the same path.
  The last two runs differ only in the value map, yet the two paths above
  in the resolve unit and the host lost about 200 ps, and earlier runs on
  unchanged RTL moved some paths by about 100 ps, so single figures are
  only a guide.

Protection
----------

* A metadata entry that turns bad after the placement scan and before a
  shift or eviction moves its column ends the command with TABLE_ERROR, and
  the moves made before it stay (interface document, Placement). So does an
  entry of the MAC block that an eviction has left, turning bad before the
  MAC rule's second search. Such a refused command has moved rules without
  changing any lookup result, and its STS_PASSES is not 0. The update unit
  test flips an entry in each of these windows. For the entry that turns
  bad before the second search, the RTL from before this rule already gave
  the same outcome. Run on that RTL, the case failed only on the update
  checker's former rule that a refused command posts no passes, which the
  specification has since dropped.
* The flips of the update unit test are timed from the engine's own
  placement results and sequencer state, because no port shows these
  windows. The top-level testbench and its placement predictor have no case
  for them. These cases have run in the simulator only (``update_s1`` and
  ``update_place_full``); a Verilator build of ``update_s1`` with them was
  started but not finished.
* REBUILD_RULE refuses when the metadata of the rule's column reads bad, and
  delete, modify and move refuse a rule whose rule-table entry reads bad. A
  rule with both entries bad (two faults) therefore has no way back but a
  reset.
* A placement report of a bad metadata entry waits one entry deep in
  esn_resolve for an advance without a key or scrub report. A second
  placement report in that time replaces it without being counted in
  ERR_OVERFLOW. The next scan or scrub pass reports the entry again.
* The label-table entry of a prefix that an engine already holds is read
  in the check step and again by the take. An entry that turns bad between
  the two fails the command with TABLE_ERROR only after the value-map take,
  which is then undone. No test flips an entry in that window.
* A value-map reference count with a flipped bit in both copies is lost. Its
  entry is then never freed and is reported at every read, and only a reset
  clears it. One flipped bit is corrected (``ref_count``); the loss of both
  copies has no test.
* The owner check before a bucket write assumes one flipped bit. A slot with
  three or more flipped bits, one of them in the label, can be taken as
  ownerless and zeroed, and its prefix then misses without an error flag.
* The one-bit rule of part repair and of the entry rebuilds accepts a spec
  that differs from the stored part or entry in exactly one bit when the
  fault sat in that same bit, in the parity bit or, for a part, in a column
  freed after the last column pass. Such a stale spec is then written with
  good parity. With one parity bit per part these cases cannot be told apart
  from a single flipped bit.
* The heal does not heal a bad bit in a column freed after the last column
  pass, because that column may still hold its rule's bits. Such a part
  needs a repair.
* Four heals wait at most. A stride or range part logged while four wait is
  not healed automatically and needs a repair.

Behaviour to note
-----------------

* A prefix manager gets at most one update slot every three cycles, because
  its request and grant pass through registers in esn_update. At full key
  load the spacing rule allows one in eight anyway, so only updates with few
  keys run slower.
* The command engine takes a command at the earliest in the second idle
  cycle after the previous status, because its ready is registered and waits
  a cycle after each status push.

* A persistent error is logged again after each pop of its entry, and sets
  IRQ_STATUS bit 1 each time, until it is repaired.
* A report that loses arbitration (its unit still has a different report
  waiting) is dropped and counted in ERR_OVERFLOW although the log is not
  full. The next read of that row reports it again.
* While the valid bit or value of any value-map entry reads bad, every key
  gets ``res_error``. The host cannot read which value a bad entry held, so
  its way back is to modify, or delete and insert again, every rule with an
  exact match on that field.
* The action store heals one free entry at a time. Another bad free entry
  found meanwhile waits for the next scrub pass over its row.
* A bucket slot that reads bad and that no label in use points at is zeroed
  only when its row is next written by a placement, move or release. Until
  then its bucket has one slot less and every read of it is flagged.
* A counter read takes its even-slot and odd-slot partial counts at two
  different points, so the hits it returns need not be a prefix of the result
  stream (interface document, Counters). No hit is lost or counted twice.
* The eviction pick takes the candidate that costs the MAC rule the fewest
  shifts (interface document, Placement). The shifts that the evicted rule
  needs in its new block are not part of the choice, because weighing them
  would take a placement scan per candidate, so an eviction can run more
  column passes than the least possible.
* An insert or modify that needs neighbour shifts or a MAC-block eviction
  takes one extra column pass per move, about 4,100 to 4,700 cycles each at
  full key load, so it can exceed 8,192 cycles. The specification's figure
  only bounds updates with a free column in place.
* Updates with moves were measured again only in ``full_openflow``, whose
  two seeds make two one-shift updates and one eviction each (10,040 to
  35,077 cycles). ``full_adversarial`` and ``full_mac_evict`` pass but were
  not read for update times after placement by least shifts.
* A reported value-map entry is corrected in the cycle after its report. The
  key of the next advance can still get ``res_error`` for it, and the entry
  can be reported once more, which the scrub drops as a repeat.
* A value-map take or release is written in the cycle after its pulse, so
  the answer to a query made in the cycle of the pulse or the cycle after
  does not show it. The update engine uses only the answer of the take's
  own cycle (the taken code) and queries again only in a later command. The
  value-map checker asserts that no take or release follows another in the
  next cycle, but nothing asserts when the engine reads the answer.

Verification
------------

* STS_PASSES is checked for every status read with it, from the column map
  that the model builds from reset (verification plan, Cover points). The
  status poller reads it only before insert, modify and move statuses, so the
  0 of a delete, counter read or repair status is checked only where a test
  pushes the command on its own.
* ``mac_evict`` fails (reduced build, seed 1) on the tie rule of the
  eviction (interface document, Placement). After the fill, the three DMAC
  inserts and the MAC_FULL modify, rule 191 is deleted and rule 232 (column
  40, priority 4,072, no MAC match) is modified to a DMAC spec with the same
  priority. Columns 39, 40 (the rule's own old version) and 41 are
  candidates of cost 0, and the rule evicts the higher column, rule 233, to
  column 255, puts rule 232 in column 41 and frees column 40. The design
  posts OK and STS_PASSES 0x0001_0002, as predicted, but COLUMN_INFO then
  shows rule 232 still in column 40, rule 233 in column 41 and column 255
  free, so it evicted the rule's own old version. The scoreboard saw no
  wrong lookup result up to that point, because the rule set is the same
  and only its columns differ. The two DMAC inserts whose candidates tie at cost 0 between
  two other rules took the higher column, as the rule says. At full size
  (``full_mac_evict``, seed 1) the same step fails on rule 808, which stays
  in column 40. Both tests are listed in ``dv/known_failing.list``. In
  every other eviction these tests and the placement tests ran, the design
  took the candidate that the tie rule gives, and ``place_evict_tie``
  checks a tie of two other rules for an insert and for a modify whose old
  column is a costlier candidate.
* The model does not predict the eviction of a rule's own old version (a
  modify or move of a rule that sits in a MAC block without MAC match into
  a MAC rule, where the old column is the candidate that the tie rule
  picks). Its pass count is not checked, and the model's map stays unknown
  until the next full read of COLUMN_INFO. ``mac_evict`` reads the map after
  each of its steps for this reason.
* ``place_meta_bad`` flips only a rule-index bit of a metadata entry and runs
  on the reduced build only, because the metadata flip is built for that
  build. A flipped priority bit is not tested in placement.

* The full-size tests run in the simulator only. The Verilator model of the
  full build ran ``full_adversarial`` for over 17 minutes of processor time
  without finishing. They run 1 to 2.5 million cycles each, most of it
  loading 1,024 rules, and took 200 to 990 seconds in the simulator depending
  on the load of the machine, against the 1,200-second time-out of
  ``make test``.
* Of the reduced-build top-level tests only ``mac_evict`` is in the test list
  at full size. The others were run once by hand on the full build in the
  simulator and passed, apart from the cuckoo tests, of which only
  ``cuckoo_reject`` was run there.
* RULES_FULL, LABELS_FULL and GROUPS_FULL are reached at the top level only
  in the full build, by ``full_openflow`` and ``full_adversarial``, and are
  counted from the cover lines that these simulator runs print.
* Line and branch coverage leaves out the tests on the full-size file list,
  because they run in the simulator only. The figure comes from the unit
  tests and the reduced build, which reach the same source lines.
* No cover point is waived. The shift count of 0, the eviction point, the
  metadata TABLE_ERROR point and the cuckoo path point of two moves were
  last to go, each once a simulator run had printed it (``place_meta_bad``,
  ``mac_evict`` and ``cuckoo_chain``). Like the one-move, three-move and MAC
  stride repair points before them, they have not yet been read by a
  coverage report, which needs the Verilator runs as well.
* Each model build compiles with as many jobs as ``JOBS`` and starts no new
  compile while the load average is above ``JOBS``. Several builds overlap at
  the start of the test run, and on a machine already loaded by other work
  the builds then compile one file at a time.
* The last ``make ci`` (``.ci/run`` from a clean clone, ``JOBS=8`` on 8
  cores, other jobs on the machine for its first half hour) took 3,225 s,
  against the aim of about half an hour. Its test run used 19,354 s of
  processor time, so on two cores the test run alone would take about 2.7
  hours, past the two hours that CI allows. No run with ``JOBS=2`` was
  made. The longest runs are the full-size tests in the simulator (928 to
  2,250 s each); ``full_openflow`` now takes over half an hour of processor
  time, against 200 to 990 s of wall time in earlier rounds, and its
  time-out was raised to 4,800 s of processor time.
* That run failed on ``insert_time`` in both simulators and on
  ``prefix_edges`` in Verilator, and its mutant report named two stale rows
  (m018, m042) and one survivor (m019); the commit proof failed there
  before its invariants were updated. Its cover report failed on 52
  shift-count bins (9 to 62 shifts, needed up to the 63 that
  ``place_one_block`` reaches); the bins are now 0 to 3 and power-of-two
  ranges up to 63, all of which that run's counts hit, but no cover report
  has read the new bins yet. ``insert_time`` hung because the
  cuckoo command server it uses was built only into the cuckoo group's
  model. ``prefix_edges`` reached its IPv6 protocol rule only through random
  keys, which Verilator's random stream did not give, so it now sends one
  directed key. Each was fixed and rerun alone (both tests in both
  simulators, the three mutant rows, the commit proof), but no complete
  ``make ci`` of the final commit was run.
* The status poller reads STS_INFO and STS_PASSES before it pops an insert,
  modify or move status, which adds two host reads to each of them.
* The simulator's cover counts come from the testbench's own copy of each
  bin's range, not from the simulator's cover groups. Verilator runs check
  that copy against their own data, so a bin that only full-size runs reach
  is checked only by its name.
* Verilator inlines every task that a test calls into the test's own
  process, so each of the two top-level models is about 1.3 million lines
  of C++. Files that hold test code only are compiled at -O0 and the rest at
  -O1, so the test code runs unoptimised. In ``insert_time`` and
  ``place_one_block`` it took about one per cent of the processor time,
  against over 85 per cent for the evaluation of the design and its bound
  checkers. Both runs simulate a few hundred thousand cycles, at a few
  thousand cycles per second of processor time.
* The time Verilator takes to convert a top-level model grows faster than
  its test code. All the reduced-build tests in one model took 988 s of
  processor time to convert, against 631 s for the two models together,
  and the larger (``tb_operation.f``, 408 s) is converted on one core before
  its compile can start.
* Line and branch coverage is off in the testbenches, checkers and macro
  models (``dv/coverage.vlt``), which the coverage report does not read.
  The generated models place the same RTL points as before, but no coverage
  report has yet read data written this way.
* Every reduced-build top-level test ran in Verilator in that ``make ci``
  and passed, apart from ``insert_time`` and ``prefix_edges`` (above).
* Counter wrap at 2^36 packets and 2^48 bytes is tested only in the action
  unit test, from counts preloaded into the counter macro models.
* ``cuckoo_chain`` and ``cuckoo_bound`` build their buckets from the
  placement and search order of the architecture document (bucket with more
  free slots, breadth-first search of 18 nodes). The interface document
  alone does not fix which path a search of 16 reads finds, so a design
  with another search order that still meets the interface would fail
  ``cuckoo_bound``.
* Every checked cuckoo insert that moves entries samples
  ``cover_cuckoo_path`` with the number of entries that changed place.
  ``cuckoo_hot`` (seed 1) sampled paths of one move, and ``cuckoo_chain``
  (seed 1) paths of two and of three or more. The path of two comes from a
  directed last phase of ``cuckoo_chain`` in an IPv4 /20 source group.
* The tests of MAC stride, parity-bit and reference-count faults and of the
  zeroing read back (``repair_mac``, ``repair_dip_label``, ``repair_dport``,
  ``repair_parity``, ``heal_fifth``, ``ref_count``, ``zero_released``)
  reach the memories by the reduced build's paths and do not run in the
  full build.
* Of the fault and cuckoo tests added in the last rounds (``repair_mac`` to
  ``zero_released``, ``cuckoo_chain``, ``cuckoo_bound``) only ``repair_mac``,
  ``heal_fifth`` and ``cuckoo_chain`` were run against a broken copy
  (verification plan, Part repair and rebuilds), and the mutant used for
  ``cuckoo_chain`` survived it.
* ``heal_fifth`` keeps the engine busy with one REBUILD_LABEL of
  ``NumRules`` + 2 cycles and needs all five parts logged in that time. A
  design that logs more slowly fails it without being wrong.
* The prefix manager's release check (the read-only op that a delete or modify
  runs before any change) has no case in the prefix unit test. It is covered
  by the update unit test and the top-level ``rebuild_label`` test.
* Flop table bits in the area figure are found by the register names in
  ``syn/table_registers.list``. A group that matches nothing, or a flop-built
  RAM in no group, fails the count, but a new table built from plain
  registers under a new name is missed until it is listed.
* The counter proof is back in ``make formal``. Three runs of ``make -j2
  formal-esn_action`` (reduced and full-size tasks) on the development
  machine, at a load average of 23 to 33 on eight cores, took 29 to 31 s of
  wall time and 31 s of processor time each. The reduced task alone took 8
  to 11 s of processor time.
* The commit proof is back in ``make formal``. Its earlier PDR run had
  spent over two minutes of processor time without finishing. The harness
  closes by k-induction, and its invariants now follow the update engine
  with registered outputs and the metadata check before each shift. Three
  runs of ``make formal-esn_commit`` on the loaded development machine took
  34 to 39 s of processor time and 56 to 79 s of wall time.
* ``make ci`` runs the proofs beside the test run, which holds every core.
  In one such run on 8 cores the resolve proof needed 22 s of process time
  but passed its ten-minute wall-clock limit while it waited for the
  processor, and so did the intake and host proofs. Each proof's wall-clock
  limit is now an hour. A proof that reaches it still fails.
* The proofs other than the counter and commit proofs were not run against
  a broken copy of the design to the end, for the same reason; their
  bounded runs on the broken copies had not reached a failure when the
  session ended. The simulation copies did fail on those copies
  (Verification plan, Formal proofs).
* The commit proof assumes that a column pass never starts on a column in
  the valid mask. Keeping pass targets free is placement's work, and the
  placement logic is not proved; the assumption is checked only in
  simulation, by ``a_pass_target_free`` of the commit checker.
* The commit proof rests on the invariants of its harness and on a base
  case of two cycles, because one pass is 513 slots long. On a broken
  design it usually fails in the induction step, on an invariant or a
  property, with no trace from reset. A search from reset reaches only
  faults that show before any pass ends (a delete's commit, for one);
  other faults were traced from reset on copies with three-step passes
  (Verification plan, Formal proofs).
* The commit proof cuts the rule table, spec checks, rebuild scans and part
  repair from the update engine and gives placement free block metadata,
  so it covers none of their logic. It checks that the commit of a modify
  or a move clears a column, but not that this column was set; the
  simulation copy checks that (``a_move_both_bits``).
* The counter proof watches one rule, assumes a single reset at the start
  and rule indices below NumRules in key hits and counter reads in stage 12
  (the counter checker asserts the rule range in simulation). A reset
  under traffic is covered only in simulation, where the counter checker
  forgets its ghost counts at reset and checks a bank again once it has
  been read with clear.
* On a broken counter pipe the counter proof ends undecided rather than
  failed, because its base case of two steps cannot reach stage 12 from
  reset. Undecided counts as a failure, but the trace it leaves is an
  induction trace, not a run from reset. A bounded run of about 20 steps is
  needed to see the fault from reset.
* The counter checker is not bound in the action unit test, whose wrap
  check preloads the counter banks through the hierarchy.
* The resolve proof took 65 to 79 seconds of processor time, and up to 7.5
  minutes of wall time against its 10-minute time-out, on the loaded
  development machine. The CI budget is well under two minutes. It proves
  the best of the blocks' first hits, and the best of every hit is checked
  in simulation only.
* The resolve proof takes a column's priority and rule index from the
  metadata array as the key reads it, so a metadata write to the wrong
  column is outside it. The resolve checker follows one key at a time,
  picked at random, so not every key is checked in simulation.
* The bound checkers repeat the tracking logic of their proofs, because the
  proofs need clocked assertions of one expression and the simulation
  copies are written as concurrent assertions.

Style
-----

* ``esn_pfxmgr`` holds 609 lines of logic (non-blank lines that are not
  comments), just above the team's guide of about 600 per module. The
  release sequence, the bucket scan, the moves of a cuckoo path and the
  placement write-back are modules of their own, and the row register moved
  with the path search, moves and placement to ``esn_pfxmgr_take``. What
  remains is the command dispatch, the probe decision, the label-table count
  and rebuild steps, and the instances of nine units, whose port connections
  take 143 lines. The label-table count and rebuild
  steps are the next candidate, at a cost of about 20 lines of ports.
