Design review
=============

The plan was reviewed against the requirements before design work started, by
readers who had no part in writing it. Each finding below was shown with a
concrete failing case. The plan was fixed as given, and each row names the
test or run that covers the fix. A second reading of the fixed plan gave the
rows marked R.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A key taken just before "delete R" is dequeued is still between stages
       0 and 5 when the valid bit clears, misses R and gets the default
       action. The same holds for every key frozen by a result stall.
     - high
     - Every valid-mask change rides an update slot that is requested after
       the dequeue and takes effect at stage 6; the drain before a release is
       counted from that slot.
     - top-level ``delete_hot``, ``modify_hot`` and ``updates`` under the
       scoreboard's consistency rules
   * - DR2
     - Empty bucket slots hold prefix 0 with label 0, and a linear hash sends
       address 0 to bucket 0, so key 0.0.0.0 hits an empty /16 slot, outranks
       its real /8 hit and misses the /8 rule.
     - high
     - An entry hits, in lookups and probes, only with a nonzero label;
       clearing writes label 0.
     - top-level ``zero_address``; prefix unit test
   * - DR3
     - A read-and-clear of a rule hit by every key reads a bank before an
       in-flight hit lands and clears it while a later hit holds the old
       value, so counts are lost or restored.
     - high
     - Host reads, read-and-clears and the insert clear are operations of the
       counter read-modify-write pipe with the same forwarding as hits.
     - top-level ``counters_hot``; action unit test; counter proof
       (``make formal-esn_action``)
   * - DR4
     - A flipped stride bit makes the next column pass fail with TABLE_ERROR
       after other tables were changed, and every later command fails on the
       same row.
     - high
     - Passes and copies never fail on parity. A pass flips parity only for
       bits it changes, copies move parity verbatim, TABLE_ERROR comes only
       from tables read before any change, and free columns are zeroed.
     - bit-vector unit test (older error stays visible, free part heals);
       top-level ``parity_flip`` and ``heal_free``
   * - DR5
     - Stash and value-map entries are flops read by every lookup without
       parity, so a flipped bit silently sends keys to the wrong label or
       code.
     - high
     - Parity per stash and value-map entry, checked at the compares, flagged
       and logged like a row error, covered by the scrub.
     - value-map and prefix unit tests; top-level ``vmap_parity`` and
       ``stash_parity``
   * - DR6
     - Two binary levels of the 16-way priority tree in one stage need about
       2.0 to 2.1 ns at the slow corner, over the 2.083 ns period.
     - high
     - One level of 4-input nodes per stage, each comparing all six pairs in
       parallel.
     - ``make synth`` timing report (not run in CI)
   * - DR7
     - The counter loop was described two ways; a write in the next slot puts
       read, 48-bit add, parity and setup in one cycle.
     - medium
     - Read at slot t, register, add, register, write at t+3 in a slot of the
       other parity, forwarding from t to t+2.
     - action unit test; counter proof (``make formal-esn_action``);
       ``make synth`` timing report
   * - DR8
     - Two bad rows read under a long result stall repeat their reports every
       stopped cycle, defeat the duplicate filter and fill the error log.
     - low
     - A parity error is reported once per slot, on the advance that moves the
       slot out of its check stage (the stride and range tables report in the
       cycle after that advance).
     - top-level ``log_stall``; host and bit-vector unit tests
   * - R1
     - A bad free-column bit in a part that also holds rules is cleared by the
       next pass with its parity flipped, so the part stays flagged; on the
       label-0 row that flags most traffic until reset.
     - high
     - A part that holds no committed rule is rewritten as zeros with fresh
       parity. A logged part's free columns are cleared by the free-column
       heal, and a part with a bad bit in a committed column is rebuilt from
       the specs the host supplies (REPAIR_OPEN, REPAIR_RULE).
     - bit-vector and update-engine unit tests; top-level ``heal_free``,
       ``heal_free_column``, ``repair_model``, ``repair_open_close``
   * - R2
     - A cuckoo move of an entry with a flipped prefix bit rehashes it to a
       bucket its own keys never read, turning a flagged error into a silent
       miss.
     - high
     - The path search treats a slot with bad parity as occupied and
       immovable, so a damaged entry stays where its own keys read it.
     - prefix unit test (paths, parity rule); top-level
       ``cuckoo_path_parity``
   * - R3
     - A label-table error makes the column pass decide coverage from the
       wrong bucket entry and write a wrong label-row bit with good parity.
     - high
     - Coverage comes from a scan of every bucket and stash entry with its
       parity checked, not from the label table; an error fails the command
       with TABLE_ERROR before the commit and releases what it took.
     - prefix unit test (scan parity); top-level ``cover_parity``
   * - R4
     - Paired slots give groups longer than 64 bits two-entry buckets, and
       four-entry buckets of 128-bit prefixes break the area budget with one
       parity bit per 32 data bits.
     - medium
     - Every bucket has four 128-bit slots in twelve 32x46 macros. Parity is
       one bit per 128 data bits, which keeps the macro bits per rule under
       the limit.
     - ``make synth`` table bits per rule
   * - R5
     - With blocks 0 to 3 full of rules without MAC matching and free columns
       elsewhere, an insert of a MAC rule returns MAC_FULL.
     - medium
     - A MAC rule that finds no free MAC-block column first moves a rule
       without MAC matching out of a MAC block by a hitless copy. MAC_FULL
       is returned only when every MAC-block column holds a MAC rule or no
       other block can take the evicted rule.
     - update unit test; top-level ``mac_evict`` (reduced and full size)
       and ``place_evict_tie``
   * - R6
     - A move copies a wrong bit out of a part with bad parity into a part
       whose parity is then updated to match, hiding the error.
     - medium
     - In copy mode, when a part holding the source column reads bad, every
       part holding the target column is written with inverted parity, unless
       it already reads bad.
     - bit-vector unit test (copy from a bad part)

Second phase
------------

The plan for cuckoo moves, part repair, the error log and the full-size runs
was read in the same way against the requirements and the design as built.
Its findings are the rows marked SP, and its note on counter reads during a
repair is the row SP note. The second-phase budgets were recomputed with
them: a search adds at most 16 read slots and two slots per move to an
insert, and the area figure counts the flop-built tables as well as the
macros.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SP1
     - A bucket slot whose label bit flips to read 0 counts as free, so the
       next insert overwrites it with good parity or a row clean zeroes it,
       and keys of the damaged prefix fall back to a shorter label with no
       error. A stash entry moved back into a bucket with fresh parity turns
       a flipped label into a clean wrong one.
     - high
     - A slot is free only if its label is 0 and its parity is good. A bad
       entry is never chosen, moved, cleaned or overwritten, and is carried
       verbatim. Moved entries keep their stored parity. A bad slot is zeroed
       only when no label-table location points at it.
     - prefix unit test (parity rule); top-level ``cuckoo_label_zero``,
       ``cuckoo_stash_skip``, ``way_back_bucket``, ``way_back_stash``
   * - SP2
     - A bad bit in the code row that most keys read fills the error log with
       copies, so a second bad row that few keys read is only counted as an
       overflow and never logged or repaired.
     - high
     - A report equal to any entry in the log or in a holding register is a
       repeat and is dropped. Other reports are dropped only when the log is
       full or on lost arbitration, and every drop is counted. The heal runs
       once per distinct logged part. One drop is not counted: a placement
       report of a bad metadata entry that waits in the resolve unit is
       replaced by a newer one, and the next scan or scrub pass reports it
       again (known issues, Protection).
     - host unit test (repeat filter); top-level ``log_hot_cold``
   * - SP3
     - The host resupplies a rule with a stale port range. Labels, codes and
       the MAC flag agree, so the rebuilt part is sealed with good parity and
       the rule silently matches neither spec.
     - high
     - The rebuilt part with fresh parity is written only if it differs from
       the part as read in exactly one bit.
     - bit-vector unit test; top-level ``repair_stale_spec``
   * - SP4
     - A rule whose rule-table entry reads bad can only be deleted, but its
       release needs the labels and codes the bad entry holds. A bad
       label-table entry blocks every take or release of that label until
       reset.
     - high
     - REBUILD_RULE rebuilds the rule-table entry from the host's spec
       (labels by probe, codes by map compare) under the one-bit rule, and
       REBUILD_LABEL rebuilds a label-table entry from its count in the rule
       table and a probe.
     - update-engine and prefix unit tests; top-level ``rebuild_rule``,
       ``rebuild_label``
   * - SP5
     - The range tables hold several bits per column, so a part covers fewer
       than 128 columns and a column can straddle two parts. A host that
       supplies the 128 columns of the part number never completes a repair.
     - medium
     - The specification gives each table's part layout, and each repair
       status names the next column still owed.
     - bit-vector unit test (straddling part); top-level
       ``repair_straddle``
   * - SP note
     - The plan did not say whether a counter read closes an open repair, so
       a host that reads counters between two REPAIR_RULE commands could
       lose the columns it has supplied.
     - low
     - Counter reads, REPAIR_RULE and commands refused with BAD_OPCODE leave
       an open repair as it is. Insert, modify, delete, move and the two
       rebuilds close it.
     - update unit test (counter read in a repair); top-level
       ``repair_open_close``

Dual-lane build
---------------

The plan for the dual-lane build was read in the same way against the
requirements and the design as built. Its findings are the rows marked LW.
The budgets were recomputed with them: two keys at 480 MHz in 7 of every 8
cycles give 840 million keys per second while commands run, against 595.2
million for a 400GbE port at 64-byte frames. The dual build adds no update
slots per command, so the full-load insert time of the single-lane build
holds. Its table bits per rule are about twice the single-lane figure, what
two single-lane instances of the same rule set cost, and the single-lane
build keeps the 8,500-bit target.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LW1
     - A prefix bit flips in copy 0 of a bucket slot that a hot prefix's keys
       read. The first lane-0 key logs it, and the repeat filter drops every
       later report of the part, so a heal queued only from new log entries
       never runs and half the prefix's traffic gets the default action until
       the host acts. The same holds for a hot rule's action entry and
       whenever the log or the heal queue is full.
     - high
     - Every report of a copied table, from a key or an idle slot, asks for a
       copy heal whether or not the log takes it. The heal queue drops only a
       request for a part already waiting or running, and a part whose heal
       found no good copy waits for the pop of its log entry. The log entry
       says when its part was healed from the other copy (interface
       document, Copy heal).
     - top-level ``dual_hot_heal`` and ``dual_copy_flip``; update-engine
       and scrub unit tests (dual build)
   * - LW2
     - A copy pick between the macro read and the pass buffer loads the
       buffer one advance late. With no key waiting the next pass slot comes
       two advances after the read and writes a row from a buffer that still
       holds the row before, with good parity.
     - medium
     - The pass buffer holds both copies' data and partial parity and the
       pick is made at the write, so it is loaded before the next pass slot
       writes in every spacing.
     - top-level ``dual_idle_pass``; bit-vector unit test (dual build,
       back-to-back pass slots)
   * - LW3
     - Copy 0 has a flip in a committed column and copy 1 a flip in a freed
       column of the same part. A heal that picks copy 0 and then clears the
       free columns writes copy 0's fault over copy 1's healable one, and
       both lanes stay flagged.
     - low
     - A heal applies its change to each copy and then writes, part by part,
       a copy whose healed part reads good.
     - top-level ``dual_two_flips``; bit-vector unit test (dual build)
   * - LW4
     - A part is bad in copy 0 only and its heal was dropped. The host runs a
       part repair, the final step compares the rebuilt part with the picked
       good copy, finds no difference and answers MISMATCH, leaving copy 0
       bad.
     - low
     - The final step writes every copy when each copy equals the rebuilt
       part or reads bad and differs from it in exactly one bit, and at
       least one copy differs (interface document, Repair in the dual-lane
       build).
     - top-level ``dual_repair_one_copy``; bit-vector unit test (dual
       build)

Also noted: a stage added for the lane fan-out or the counter sum would apply
to the dual build only. None was needed, and both builds have a latency of 15
cycles.

Code reviews
------------

Reading the design as built against the specification gave the rows marked
CR. Each was shown with a concrete case before it was fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR1
     - An insert that needs shifts takes the first block in search order
       with any free column, and inside it the free column above the gap even
       when a nearer one lies below. In the full build a rule two columns
       from a free column in another block walked up to 63 columns, each a
       column pass of about 4,100 to 4,700 cycles at full key load, and
       updates with moves took 12,600 to 254,000 cycles. The eviction pick
       looked at the first MAC block with a candidate only.
     - medium
     - Placement takes the block and side of least shifts over every block
       the rule may use, ties to the earlier block and the upper side, and
       the eviction candidate of least cost over all MAC blocks, ties to
       the earlier block and then the higher column. STS_PASSES
       shows the column passes of each command (interface document,
       Placement).
     - update unit test (placement and eviction cases, both builds);
       top-level ``place_near_side``, ``place_later_block``,
       ``place_one_block``, ``place_evict_tie``, full-build
       ``place_evict_blocks``; the pass checks of ``full_openflow``
   * - CR2
     - A bit flips in the column metadata of a committed column. A shift or
       eviction that moves that column writes the stored priority and rule
       index into the new column with fresh parity, so a wrong rule index is
       sealed without an error, and the rule-table rebuild takes priority
       and rule index from the same entry.
     - high
     - Placement passes over a block with a bad metadata entry in a
       committed column and reports the entry; with no other block the
       command ends with TABLE_ERROR before any change. REBUILD_RULE ends
       with TABLE_ERROR when the metadata of the rule's column reads bad.
     - update unit test (bad metadata in a column a shift would move, and in
       the rebuild); update checker ``a_shift_source_good``; top-level
       ``place_meta_bad``
   * - CR3
     - A modify whose new prefix has a bad label-table entry gets MAP_FULL,
       because the value-map check runs before the prefix check, so the
       host is told to free a map entry instead of repairing the label.
     - medium
     - Every check runs before a refusal is posted, and the first refusal in
       the order of the status table is posted.
     - update unit test (commands that meet two refusals)
   * - CR4
     - The repair and rebuild tests check their statuses on a path of their
       own, so the command cover group never sees their opcodes and codes,
       and a status code above 15 could never pass the common check.
     - low
     - Every command's status goes through one check and one cover sample,
       and the cover report counts the simulator-only runs too.
     - ``make coverage`` (cover report, ``dv/cover_waivers``)
   * - CR5
     - Placement checks a block's metadata when it scans the block. A bit
       that flips in that block after the scan and before a shift moves its
       column is copied with fresh parity, and the shift writes the rule
       table of the rule index it read.
     - high
     - Every shift and the last step of an eviction read the moved column's
       metadata again just before the move. A bad entry is never copied,
       the command ends with TABLE_ERROR, and moves already made stay
       (interface document, Placement).
     - update unit test (flips after the scan, before each shift and on the
       evicted rule's entry); update checker ``a_shift_source_good``
   * - CR6
     - A shift moves a rule whose rule-table entry reads bad, and writes the
       entry back for its new column with fresh parity, so the fault is
       sealed and REBUILD_RULE can no longer find it.
     - high
     - The shift writes such an entry back with bad parity, so it stays
       flagged until it is rebuilt.
     - update unit test (shifted rule with a bad rule-table entry)
   * - CR7
     - Several units had paths from an input port to an output port through
       logic only (value-map answer, update engine ready and requests,
       prefix engine response, resolve column info and block read, stride
       repair part outputs, stride and range reports). At the top level such a path runs between registers of two
       units and needs two units' share of the cycle.
     - medium
     - Those outputs are registered and their consumers take them a cycle
       later where the interface allows. The update engine sends the block
       of the placement read a cycle ahead, and the resolve unit answers it
       from registers and holds the host column as one-hot selects. Each
       bit-vector stride registers its repair part select and the freed
       bits of that part, so no input reaches its part outputs in the same
       cycle.
     - ``make pnr`` per unit, with no such path left in these units; unit
       tests of the value map, prefix engine, resolve unit, host and update
       engine; bit-vector checker ``held_part_select`` in the bit-vector
       unit test; resolve checker
       ``a_block_read_valid`` and ``a_host_read_valid``
   * - CR8
     - A bit flips in a bucket entry after the cuckoo path search of an
       insert has read it and before the move of that entry reads its bucket
       again. The move copied the entry without a parity check, the owner
       check zeroed the copy, and the label that the flipped bits named was
       pointed at it. The new prefix then overwrote the original slot, so
       the prefix was in no bucket and its keys lost their rule without
       ``res_error``.
     - high
     - Each move checks the parity of the entry it has read, registered in
       the cycle after the read. A bad entry is not moved and the path ends
       without a location update. A copy that an earlier move left in the
       destination slot is zeroed, the new prefix's label goes back, and
       the command ends with TABLE_ERROR (interface document, status codes
       and cuckoo moves).
     - prefix unit tests ``pfx_move_bad`` and ``pfx_move_bad_later``;
       top-level ``cuckoo_move_flip``
   * - CR9
     - A flipped bit in a stash entry that no label uses was never
       rewritten. Every key got ``res_error`` and every cover scan of that
       field gave TABLE_ERROR until a reset, also after every rule was
       deleted.
     - high
     - The manager flags each free stash entry that reads bad and zeroes
       the lowest flagged one in the first update slot of its next command.
       The entry is reported first, by the key or idle slot just ahead of
       the write (interface document, Ways back to good parity).
     - top-level ``stash_free_flip``; prefix unit test ``pfx_free_stash``;
       prefix manager checker ``a_heal_free``
   * - CR10
     - Idle slots did not read the SIP and DIP label tables, so a flipped
       entry reached ERR_INFO only when a command read it and was refused.
     - medium
     - When an idle slot advances and the manager has no command, the
       label-table block reads that row's entry, for labels in use, and
       reports a bad entry as table 31 or 32.
     - top-level ``label_scrub``; prefix manager checker
       ``a_label_scrub_alone``
   * - CR11
     - A label-table entry that turns bad between the release check of a
       modify or delete and the release after its commit ended that release
       with TABLE_ERROR, which the update engine ignores. The count kept the
       released reference, REBUILD_LABEL gave MISMATCH, and the last rule
       holding the label could never be deleted.
     - high
     - The release still counts down and flips the parity bit by the parity
       of the bits it changes, so the entry stays flagged and one bit from
       the rebuilt entry. It never frees the label on a bad read. The
       command posts OK and the entry is logged (interface document,
       Commands).
     - prefix unit tests ``pfx_release_window`` and ``pfx_release_last``;
       top-level ``release_window`` and ``release_label_flip``; prefix
       manager checker ``a_release_bad_keeps`` and ``a_release_bad_flagged``
   * - CR12
     - STS_PASSES bit 16 was set when the evicted rule's search succeeded,
       so an eviction refused at that rule's own move reported one.
     - low
     - The bit is set when the last shift of the evicted rule's walk is
       done.
     - update unit test ``update_evict_refused``; update checker
       ``a_evicted_moved``
   * - CR13
     - A clear of ERR_OVERFLOW in the cycle in which a drop is added left
       IRQ_STATUS bit 3 clear, because the host set it only when the count
       differed from the cycle before.
     - low
     - A clear zeroes the host's copy of the count, so a nonzero count after
       a clear sets bit 3.
     - host unit test ``host_overflow_clear_race``; host checker
       ``a_overflow_irq``
   * - CR14
     - The bit-vector memory and the range unit reported only their lowest
       bad table, and each stride only its lowest bad part. A fault that
       stayed bad hid a fault at the same row of a higher table or part from
       the log and from ERR_OVERFLOW, and kept a higher part's free-column
       fault from being healed.
     - medium
     - Both units and every stride pick their report round robin, starting
       after the table or part reported last (architecture document,
       Protection).
     - top-level ``log_same_row`` and ``log_same_row_parts``; bit-vector
       unit test
   * - CR15
     - esn_resolve, esn_action and esn_vmap reported only the lowest of their
       errors in a slot, so a fault that stayed bad hid the metadata of
       another block at the same index, another action piece of the same
       row, or a protocol-map entry behind a bad EtherType-map entry.
     - medium
     - All three pick their report round robin through the shared pick
       module (architecture document, Protection).
     - top-level ``hidden_meta``, ``hidden_vmap`` and
       ``full_hidden_action``; resolve, vmap and ``action_full`` unit tests;
       report pick checker
   * - CR16
     - A prefix manager holds one label-table report until the pipeline
       advances. A second report while results were held replaced the first
       without a count in ERR_OVERFLOW.
     - low
     - The drop is counted (interface document, Interrupt and error log).
     - top-level ``hidden_pfxmgr``; prefix unit test ``pfx_report_drop``
