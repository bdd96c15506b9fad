Esens-ACL architecture
======================

Esens-ACL is one pipeline on one clock. A key enters every cycle, walks
thirteen stages and leaves as a result in the order it came in. Rules are
columns of bit-vector memories that every key reads once. Updates have no
port of their own: the intake now and then withholds a key slot, and the
update engine uses that slot to read or write the tables. The scheme follows
the mapping-encoding bit vectors of the reference paper (MEBV: Resource
Optimization for Packet Classification Based on Mapping Encoding Bit Vectors,
sections 3.2 to 3.7), with exact hashing and run-time prefix groups.

What the ports and registers show is specified in the interface document. This
note is for the people who build and check the units.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - owns
   * - esn_intake
     - key input register, slot scheduler, the advance enable, slot and key
       delay line, output buffer, result assembly
   * - esn_vmap
     - 31 EtherType and 15 protocol entries in flops (value, valid, reference
       count, parity)
   * - esn_pfx (x2)
     - per engine: 16 groups of two 32-bucket tables, 8-entry stash, hashing,
       compare, longest hit
   * - esn_pfxmgr (x2)
     - group configuration, label table, label free list, placement, path
       search and moves, ancestor search, cover vectors, label-table rebuild
   * - esn_bvmem
     - code, label, small and MAC strides with parity and the column pass
   * - esn_range
     - high and low range tables of both ports with parity and the column pass
   * - esn_resolve
     - committed-valid mask, per-column priority and rule index, first hit per
       block, priority tree, block and column reads for placement and host
   * - esn_action
     - column-indexed action store, per-rule packet and byte counters
   * - esn_update
     - command execution, rule table, placement, passes, commits, status
   * - esn_scrub
     - scrub row counter, error log, overflow count
   * - esn_host
     - AXI4-Lite slave, registers, command and status queues, interrupt

Sizes live in ``esn_pkg``. The full build has 16 blocks of 64 columns, 4 MAC
blocks and 16 groups; the reduced build (``ESN_BUILD_SMALL``) has 4 blocks, 1
MAC block and 4 groups and keeps every field kind and every stride.

Pipeline
--------

A slot is in stage *k* while the stage-*k* registers hold it. Work "in stage
*k*" is the logic between the stage-*k* and stage-*k+1* registers. A macro
read in stage *k* takes its address from stage-*k* registers, is clocked on the
advance that moves the slot on, and its data is seen in stage *k+1*.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - key register, slot kind, tag
   * - 1
     - value-map compare, per-group prefix mask and both hashes
   * - 2
     - bucket reads, stash compare
   * - 3
     - slot compare, bucket parity
   * - 4
     - longest hit per engine
   * - 5
     - stride and range reads
   * - 6
     - range combine, AND of all strides, valid mask, row parity; commits
       take effect here
   * - 7
     - first hit per block
   * - 8
     - metadata select; metadata writes land here
   * - 9, 10
     - priority tree, one level of 4-input nodes per stage
   * - 11
     - action store read
   * - 12
     - result into the output buffer; counter pipe starts

The whole pipeline moves on one registered enable, ``intake_adv``. Every
stage register and every macro access is qualified by it, so a macro is only
clocked on an advance and its output holds while the pipeline stands. The
output buffer has room for every result still in flight when the enable falls.

``intake_slot[k]`` is the slot in stage *k*; ``intake_key_s0`` is the key in
stage 0 and each unit carries the fields it needs down its own registers.
The slot parity toggles on every advance; counter bank *p* serves the slots of
parity *p*.

Slots
-----

The intake issues one slot per advance:

* a key slot when a key is taken;
* an update slot when ``update_intake_req.valid`` is high, the requested
  parity (if any) matches and the spacing rule allows it;
* an idle slot otherwise. Its ``arg`` is the scrub row.

Spacing rule: update slots are never issued on two consecutive advances, and
while a key waits an update slot is issued only if none was issued in the
seven advances before. With no key waiting every other slot can carry an
update.

A request is held with its operands until ``intake_update_grant``, which is
high in the cycle whose advance moves the request into stage 0. The requester
changes its request only after the grant.

The prefix managers' requests reach the intake through esn_update, which
registers the running manager's request and sends the grant back from a
register, a cycle after ``intake_update_grant``. The manager still holds the
granted request in that cycle, so the registered copy is kept empty in the
grant cycle and the one after it, and a manager gets at most one slot every
three cycles. This keeps every path through esn_update from an input to an
output behind a register.

After reset the intake issues 256 init slots, one per cycle, with ``arg``
counting 0 to 255. Every table clears row ``arg`` (all banks at once) to zero
with good parity. ``key_ready`` stays low and no update slot is granted until
the last init slot has left stage 12, when ``intake_init_done`` rises.

Update operations (``esn_uop_e``) and where they act:

.. list-table::
   :header-rows: 1

   * - op
     - stage
     - unit
     - operands
   * - UopPass
     - 5
     - bvmem, range
     - ``arg`` step, ``update_pass``, cover vectors, valid mask
   * - UopRowRead, UopRowWrite
     - 5
     - bvmem label stride of ``engine``
     - ``arg`` label row
   * - UopPfxRead, UopPfxWrite, UopPfxProbe, UopPfxScan
     - 2
     - pfx of ``engine``
     - posted by pfxmgr in ``esn_pfx_req_t``
   * - UopValid
     - 6
     - resolve
     - ``update_resolve_commit``
   * - UopMeta
     - 8
     - resolve
     - ``update_resolve_meta``
   * - UopActWrite, UopActRead
     - 11
     - action
     - ``update_action_wr``, ``arg`` column
   * - UopCount
     - 12
     - action, bank of the slot parity
     - ``arg`` {clear, rule}
   * - UopRepAcc
     - 5, 6
     - bvmem or range, table of ``update_repair_target``
     - ``update_repair_target``, ``update_pass``, cover vectors
   * - UopRepWrite
     - 5, 6
     - bvmem or range, table of ``update_repair_target``
     - ``arg`` bit 0: 0 read and compare, 1 write
   * - UopHeal
     - 5, 6
     - bvmem or range, table of ``update_repair_target``
     - ``arg`` bit 0: 0 read, 1 write; ``update_written``, valid mask

Posted operands stay stable from the request of the first slot that uses
them until the last such slot has passed its stage. Responses
(``esn_act_rsp_t``, ``esn_count_rsp_t``) are valid for one cycle, on the
advance that moves the slot out of the stage that produced them. A prefix
engine registers its response, so it is valid in the cycle after that
advance, and its data holds until the engine's next op. The manager reads
the probe hits from it in the cycle after a probe response.

Memories
--------

Rules are columns. Within a block, valid columns are sorted by priority
(higher first), then by rule index (lower first), so the first hit of a block
is its best rule.

.. list-table::
   :header-rows: 1

   * - table
     - row address
     - rows
     - bits per row
   * - code
     - {EtherType code, protocol code}
     - 512
     - 1 per column
   * - SIP label, DIP label
     - label
     - 512
     - 1 per column
   * - small 0, 1
     - 9-bit slices of the small fields
     - 512
     - 1 per column
   * - small 2, 3, 4
     - 8-bit slices
     - 256
     - 1 per column
   * - MAC 0 to 7
     - 9-bit slices of {DMAC, SMAC}
     - 512
     - 1 per MAC-block column
   * - MAC 8 to 10
     - 8-bit slices
     - 256
     - 1 per MAC-block column
   * - sport high, dport high
     - port high byte
     - 256
     - 3 per column
   * - sport low, dport low
     - port low byte
     - 256
     - 2 per column

The small fields are {policy, key_type, in_port, vlan, pcp, dscp}, 42 bits,
cut 9, 9, 8, 8, 8 from the top. The MAC bits are {DMAC, SMAC}, cut into eight
strides of 9 and three of 8 from the top. In blocks without MAC strides the
MAC match is taken as all ones.

Every 128 data bits of a row carry one even-parity bit (a part). Each
512-row table is two banks of 256 rows selected by the top address bit, each
bank its own memory. The parity bits of a bank are a separate array.

Bucket tables are 32 deep and 552 bits wide: four slots of {128-bit prefix,
9-bit label, parity over the slot}. Every group, whatever its length, has
four slots per bucket.

RAMs sit behind ``esn_ram_sp`` (synchronous single port, read data holds when
not enabled and on writes). An array of at most 4,096 bits becomes flops; a
larger one is tiled from the platform macros, and the tiling is the area
figure. ``esn_reset_sync`` is the reset synchronizer.

Column pass
-----------

A column pass writes one column of every stride and range table in 513 update
slots. At step *s* a two-bank table reads row {s[0], s[8:1]} and writes back
the row it read at step *s-1*, which sits in the other bank; a one-bank table
reads row s/2 at even steps and writes it at odd steps. The row read is
modified into the table's pass buffer on the advance that moves the slot out
of stage 6, and the next pass slot writes the buffer. Update slots are never
adjacent, so the buffer is always loaded before the write.

esn_bvmem and esn_range instance the same control block, esn_stride_control.
It decodes the stage-5 slot (key, idle, init, pass, repair and heal) and the
pass schedule of one-bank and two-bank tables, enables the row check after
the last init slot, and decodes the pass target in stage 6. It also holds the
part accumulator and its repair registers, the stage-6 key flag and the
report pick. Each unit keeps its own key rows, repair target decode and
target bits, so a change to the slot encoding or to the init sequence is made
in one place.

The modification keeps every column whose valid bit is set, writes the target
column and clears every other column, so free columns are zeroed by every
pass. The parity of a part is flipped for each data bit that changed, so an
older error stays visible. A part that holds no valid column and not the
target is written as zeros with parity 0, which heals it.

The target bit comes from ``update_pass``:

* code row {e, p}: (eth_any or e = eth_code) and (proto_any or p = proto_code);
* label row *L* of an engine: ``cover[L]`` of that engine's manager;
* small or MAC stride row *v*: ((v xor value slice) and mask slice) = 0;
* high range row *v* with bounds [lo, hi]: 111 for lo.h < v < hi.h, 100 for
  v = hi.h > lo.h, 001 for v = lo.h < hi.h, 010 for v = lo.h = hi.h, else 000;
* low range row *w*: {w <= hi.l, w >= lo.l}.

In copy mode the target bit is the bit of column ``source`` in the same row
(MAC strides give 1 when the source lies outside the MAC blocks). When a part
holding the source column reads with bad parity, each part holding the target
is written with inverted parity unless it already reads bad (as it does when it
also holds the source), so a bit copied from a bad part stays flagged after the
source part is freed. A row copy reads a label row into the buffer verbatim
and writes it whole, parity included, to another row.

A rule matches the ports when its high code is 111, or 100 with the first low
bit, or 001 with the second, or 010 with both (reference paper, section 3.5).

The parity of a loaded part is kept in the pass buffer as a base bit and one
partial sum per 32 changed bits, and the copy-source check keeps the part
syndromes; both are folded into the parity bit when the buffer is written.
This keeps the 128-bit parity trees and the source-column select out of the
cycle that sees the macro read.

The read and write rows, the enables and the init flag of every stride are
registered at the advance into stage 5, from a decode of the stage 4 slot and
the stage 4 key fields in esn_bvmem. The stride control decodes the same slot
again in stage 5 for its own registers. Without this the slot register of
stage 5 drove the row select of every stride and copy, including the
flop-built parity arrays, in the cycle of the read. The label strides still
take their row from the longest hit in stage 5, behind a registered key flag,
and a rebuild write is still gated in stage 5 by the one-bit check.

The row parity is checked on each bank's read data, and the bank is picked
after the parity trees. The key and idle check picks it by a flag per bank
that is registered in stage 5, and the report and the copy-source check by
the bank bit of the row. The bank select fans out to every data bit, so this
keeps it off the key error flag, which runs from the macros through the trees
and the OR of the tables to ``bvmem_resolve_error_s6``.

Part repair and heal
--------------------

The engine keeps ``update_written``, one bit per column that may hold data in
a stride or range row. At the last slot of every column pass it is set to the
valid mask plus the pass target, because the pass has zeroed every other
column; a column freed later stays in the set until the next pass. Columns
outside the set and outside the valid mask are known zeros.

Each of esn_bvmem and esn_range has one 128-bit part accumulator, held in
its esn_stride_control and cleared by ``update_repair_clear``. A UopRepAcc
slot reads the target row of the target table only, and on the advance
that moves it out of stage 6 writes the code bits of column
``update_pass.column`` into the accumulator, computed by the same descriptor
logic as a pass step. Bits of a range column that fall outside
the target part are dropped.

UopRepWrite with ``arg`` bit 0 clear reads the target row. On the advance out
of stage 6 the stride loads its pass buffer with the row as read, the target
part replaced by the accumulator with its fresh parity, and the unit registers
the difference between the accumulator and the part as read (129 bits). The
freed bits (written but not valid) are masked out of the data difference and
folded into the parity bit as read. Each stride registers its part select and
the freed bits of the target part every cycle. Both are held from before the
first slot of a repair or heal is requested, so the copies are current when
that slot reaches stage 6, and no input of the stride reaches its part
outputs in the same cycle. The next cycle registers whether exactly
one bit differs, and that flag gates the write of the UopRepWrite slot with
``arg`` bit 0 set. esn_update asks for that slot only after the read slot has
reached stage 8, so the flag has settled.

UopHeal works the same way with the pass modification: the target part is
loaded with its free columns cleared and no target column, and the parity
chunks count only the cleared bits of freed columns. A part without a valid
column takes zeros and parity 0. The write slot always writes.

Heals are queued (four entries) from ``scrub_update_logged`` for tables 0 to
22, and run between commands. A heal goes ahead of a waiting command, but not
twice in a row while a command waits. ``update_host_cmd_ready`` comes from a
register, so no input of esn_update reaches it in the same cycle. It is set
for the next cycle when the sequencer returns to idle, init is done, the
status queue has room and no heal has the turn. A heal starts in an idle
cycle in which no command is taken. The ready stays low in the cycle after a
status push, because that push may have filled the status queue, so one
idle cycle separates two commands.

esn_host registers a status on its way into the status queue and pushes it
in the next cycle, so that the engine's status logic and the queue's write
enables, which reach every entry bit, are not timed in one cycle. A status
is therefore visible at STS_INFO, and sets IRQ_STATUS bit 0, in the second
cycle after the sequencer's status state. ``host_update_sts_ready`` counts
the registered status as taken, so the room check and the spacing of
commands are the same as with a direct push, and the next command can be
dequeued in the cycle in which the status becomes visible.

The owed columns of an open repair are the valid columns of the part at
REPAIR_OPEN, kept as a 128-bit window at the part's first column with a
bit per supplied column. A high range part starts at column floor(128p / 3),
taken from a constant table. Commands that change the valid mask close the
repair when they are dequeued, so the window stays true while it is open.

REBUILD_RULE finds the rule's column by reading the column metadata one block
per cycle, derives the entry and writes it through the normal rule-table
write. REBUILD_LABEL reads the rule table one entry per cycle, counts the
valid entries holding the label and starts PmRebuild with the count.

Prefix engines
--------------

A group is configured at run time to a family and a length (1 to 32 for IPv4,
1 to 128 for IPv6). A lookup masks the key address to each group's length,
hashes it with two GF(2)-linear hashes to a bucket in each table and compares
all four slots of both buckets and every stash entry. An entry hits only with a
nonzero label and a stored prefix equal to the masked address, and only for
keys of its family. The longest hitting group gives the label; no hit gives
label 0.

Both bucket hashes are GF(2)-linear in the prefix masked to the group's
length, with an IPv4 prefix in bits 31:0 and zeros above. Bit *j* of a bucket
address is the parity of the masked prefix ANDed with row *j* of the table's
hash:

.. list-table::
   :header-rows: 1

   * - bit
     - table 0 row
     - table 1 row
   * - 4
     - ``10842108421084210842108421084210``
     - ``6750ba44a977f5c8fa1d3e8614278770``
   * - 3
     - ``08421084210842108421084210842108``
     - ``0ee1150e4a1214254c2848598f2b2163``
   * - 2
     - ``84210842108421084210842108421084``
     - ``c88b25f0910d485847a65b1a2911f8c8``
   * - 1
     - ``42108421084210842108421084210842``
     - ``4d0ea21b30a122848f1684f6babc322f``
   * - 0
     - ``21084210842108421084210842108421``
     - ``b0cd4432169853d7a16a23887144c48e``

Each engine works from its own copy of its manager's group table, registered
one cycle behind the manager's, and decodes the prefix masks on the way into
the copy. This keeps the manager's register, the wires from it and the mask
decode out of the hash, compare and longest-hit paths. The manager changes
its table in two places only: a group opens in the first cycle of an acquire,
and a group closes two cycles after the last write of a release has left
stage 4. We have checked that the lag changes no result:

* The manager's own op slots never sit in stages 1 to 3 in the cycle after a
  change, because an acquire requests its probe only after the open and a
  release sends no op after its last write. Probes, scans and reads
  therefore hash and compare with the manager's table, and the table holds
  from a probe until the manager has read its hits and found the ancestor.
  The cuckoo path search reads buckets by address and uses no group
  configuration.
* Keys see a change one cycle later than the manager. Every bucket and stash
  write of the manager leaves stage 2 at least two cycles before or after a
  change, so a key still sees each change between the same writes as before.
* Each stash entry keeps its group's settings (prefix length, mask, family)
  in registers of its own, so the stash compare of stage 2 starts from flops
  and not from the group select. A stash write loads the settings of the new
  group in its own cycle, and a change of the group table reaches the stash
  one cycle after the engine's copy, two after the manager. The spacing rule
  above leaves two cycles on each side, so a key still sees each change
  between the same writes.
  A group opens and closes with no labelled entry of good parity, so a key
  that straddles a change can only differ in which bad slot flags it.

The manager keeps, per label, a reference count and the entry's location in
a 512-entry label table:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - value
   * - count
     - 27:17
     - references held by rules
   * - in_stash
     - 16
     - the entry is in the stash
   * - group
     - 15:12
     - group of the prefix
   * - table, bucket, slot
     - 11, 10:6, 5:4
     - bucket location, zero for a stash entry
   * - entry
     - 3:1
     - stash entry, zero for a bucket location
   * - parity
     - 0
     - even over the entry

A new prefix goes to the bucket with more free slots (table 0 on a tie), in
its lowest free slot. Before a new entry becomes visible, the row of its
longest labelled ancestor (label 0 when none) is copied to the new label's
row, so adding a label changes no result.

Free slots and parity
~~~~~~~~~~~~~~~~~~~~~

One rule holds for every writer of buckets and stash: placement, search,
moves, release and re-placement. A slot is free only when its label is 0 and
its parity is good. A slot with bad parity is never chosen, moved or
overwritten by another entry, and every row write carries it as read, so a damaged entry stays
where its own keys read it and keeps flagging them. A free slot with good
parity is written as zeros.

A slot that reads bad is zeroed only when no label in use points at it.
Before each bucket write the manager reads, for every bad slot of the row, the
label-table entries of the stored label and of the nine labels one bit away
from it that are in use (the command's own label excepted). The slot is zeroed
when none of them has that slot as its location, and kept when one has or when
one reads bad. The release of a label zeroes its own slot whatever the slot
reads. Stash occupancy is kept in flops, so a free stash entry is taken
whatever it reads, which heals a bad bit in it.

A free stash entry that reads bad is also zeroed without waiting for a
placement. The manager registers a flag per entry, set when the entry is free
and the parity of the engine's stash flops is bad. An op that starts with a
flag set first writes the lowest flagged entry as zeros (MgHealReq,
MgHealWait) and then runs as usual. The write takes the op's first update
slot, because esn_update passes a manager's slot requests to the intake only
while it runs an op of that manager. The slot issued on the advance before
the write is a key or idle slot, which reads every stash entry in stage 2, so
the entry has been reported before it is zeroed.

Cuckoo path search
~~~~~~~~~~~~~~~~~~

When both buckets of a new prefix have no free slot, the manager searches for
a path of moves breadth-first. The search tree is held in registers, one node
per bucket (table, bucket, parent node, slot of the moving entry in the
parent):

* Nodes 0 and 1 are the prefix's buckets in tables 0 and 1, read by the
  probe.
* Expanding a node walks its slots 0 to 3. A slot with a nonzero label and
  good parity adds a child node for the entry's bucket in the other table
  (the other table's hash of its stored prefix), unless that bucket is already
  in the tree. Node 0 is expanded before node 1.
* Nodes 2 onwards are read in the order they were added, one update slot each.
  The first node read with a free slot ends the search, with its lowest free
  slot as the free end. Otherwise the node is expanded.
* The tree holds at most 18 nodes, so a search reads at most 16 buckets and
  never one bucket twice. A search that runs out of nodes or reaches the
  bound has found no path.

The result is a shortest path within the bound. The search only reads. It
runs in the check step of an insert or modify, and again in the take step,
where it finds the same path because only the running command writes the
tables. A prefix with no path goes to the lowest free stash entry, and with the
stash full the check step fails the command with STASH_FULL before anything
has changed.

Filled with random /32 prefixes, a group held 251 of its 256 bucket slots
(98.0%) when the first STASH_FULL came, with 16 placements of one move and 5
of two (prefix unit test ``pfx_fill``, seed 1, run by ``make test``).

Moves
~~~~~

A path is executed from its free end back to the prefix's bucket. Each move
reads the source bucket, writes the destination row with the moving entry in
its free slot, as stored and parity included, and then rewrites the moving
label's location. The location update flips the parity bit by the parity of
the bits it changes, so a label-table entry that read bad stays bad for a
later rebuild. For a while the entry sits in both buckets with the same
label, which gives the same lookup result. The next move, or finally the new
prefix, overwrites the source slot. At every advance each labelled prefix is
therefore present in one of its buckets or the stash.

A move costs two update slots (source read and destination write), so a
prefix whose buckets are full costs up to 16 read slots in each of the check
and take steps plus two slots per move.

An entry can turn bad after the search has read it. Each move therefore
checks the parity of the entry it has read, from the row register in the
cycle after the read, while the owner check runs. An entry that reads bad is
not moved, and the path ends there without a location update:

* At the free end of the path nothing is written.
* Further up, the destination slot still holds the copy that the previous
  move left, and its label already points one bucket further. The
  destination row is written with that slot zeroed, so no copy remains that
  a later reuse of the label would make visible.

The manager then gives back the label it took for the new prefix and ends
the acquire with TABLE_ERROR. The entries moved before stay where they are.

The manager's bucket row register sits in esn_pfxmgr_take, together with the
path search (esn_pfxmgr_path), the moves (esn_pfxmgr_move) and the placement
write-back (esn_pfxmgr_place), which covers the row copy, the entry write and
the wait for the write to leave stage 4. Each of these, the probe and the
release offers its next row with a load of its own, and the register takes
their OR under a single enable. The clears of an owner check are applied when
the check ends, whichever sequence started it. The moves and the placement
run as sub-sequences of esn_pfxmgr, which waits in one state for each. A
move sequence that ends without a step to the parent has refused its path.

The steps that take a prefix are decided in esn_pfxmgr_acquire: the probe
decision, the end of the path search, the label taken for a new prefix and
the hand-over from the moves to the placement. It holds the group table
(esn_pfxmgr_group), the label free list (esn_pfxmgr_free), the probe decode
(esn_pfxmgr_probe), the stash occupancy flags and the location registers
that the moves, the placement, the label table and the engine operands read.
A heal, a rebuild and a release load these registers through it as well.
The state register stays in esn_pfxmgr, with one state per step, and takes
its next state from esn_pfxmgr_acquire. The label, status and fresh
registers also stay there and are loaded from it.

Release and re-placement
~~~~~~~~~~~~~~~~~~~~~~~~

When a label's last reference goes, its bucket row is read and written back
with its slot cleared, or its stash entry is written as zeros. A freed bucket
slot is taken in the same write by the lowest used stash entry of the group
that has good parity and whose bucket in that table it is. The stash entry's
stored parity is kept, with the parity of its group bits taken out for the
slot format. The label's location is then rewritten, and only after that the
stash entry is cleared, so the stash stays free for collisions. A stash entry
with bad parity stays where it is.

The release sequence (label read, bucket read-modify-write, stash pick, label
write, location update and clear) runs in esn_pfxmgr_release. While it runs,
its own location registers drive the label table and the engine operands, and
it loads the manager's row register. The manager's group register takes the
group of the label's location in the cycle the release reads it, so the group
select of the engine's free-slot flags comes straight from a register. The
stash entries
that may move back are flagged from the stash registers and the hash in every
cycle of the bucket read, and the flags are registered. The cycle after the
response picks the lowest flagged entry from that register, so the hash and
the row register are in different cycles. The stash does not change in
between, because only the running command writes it.

A label-table entry can turn bad between the release check of a modify or
delete and the release after its commit. The release then ends with
TABLE_ERROR, which the manager logs and the update engine does not post,
because the commit is made. It still writes the count as read minus one,
with the other fields as read, and flips the parity bit by the parity of the
bits it changes, as a location update does. The entry therefore stays bad,
and unless a low count bit flipped it differs from the one that REBUILD_LABEL
derives in the flipped bit only (interface document, Commands). A count that reads 0 is not written. Such a
release never takes the last-release path, because a flipped count bit can
make a count of 3 read 1 and a flipped location bit names another slot.

Label-table rebuild
~~~~~~~~~~~~~~~~~~~

A label-table entry that reads bad is rebuilt from a count supplied by the
update engine (from its rule table) and a location found by probing the
engine with the label's prefix. The location is the lowest slot of the
probed table-0 bucket, else of the table-1 bucket, else the lowest used stash
entry of the group, that holds the label with that prefix, whatever its
parity. The rebuilt entry (with fresh parity) is written only when the probe
finds the label and the entry differs from the stored one (as read, parity
included) in exactly one bit. Otherwise
the status is MISMATCH and nothing is written, so a stale count or a wrong
prefix is never sealed under good parity. A good entry is left alone with
MISMATCH.

The count step of an acquire that finds its prefix, the label-table write
after a placement and the rebuild run in esn_pfxmgr_count, while the manager
waits in one state. The label-table scrub reads and the manager's report
register sit in esn_pfxmgr_report (see Protection).

Cover vectors
~~~~~~~~~~~~~

The cover vector of prefix *P* marks every label whose stored prefix *P*
covers: same family, at least as long, equal to *P* in *P*'s length. A /0
prefix covers every label, label 0 included; label 0 is covered only by /0.
It is built by a scan that reads bucket *b* of every table in one slot, for
*b* from 0 to 31, plus the stash. A parity error seen by the scan fails the
command with TABLE_ERROR. esn_pfxmgr_cover requests the scan slots itself and
folds each response in before it requests the next.

Update order
------------

An insert or modify:

1. checks opcode, index, the rule table parity, rule state, spec, on modify
   the label-table entries of the labels the old version holds (release
   check op), value-map room, both prefixes (check op), the label-table
   entries of the prefixes the engines hold already (release check op on the
   labels the check op found) and a column;
2. takes the value-map entries;
3. takes both prefixes (acquire op), which may move entries, copy rows and
   place entries; a TABLE_ERROR of a refused move releases what step 2 and
   the other prefix took;
4. builds both cover vectors (cover op); a TABLE_ERROR here releases what
   steps 2 and 3 took;
5. runs the column pass in write mode;
6. writes the column's metadata and action and, on insert, clears both
   counter banks of the rule;
7. commits with one UopValid slot (set new column, clear old one on modify);
8. waits until that slot has left stage 12, releases what the old version
   held and posts the status.

A failed check does not end step 1 at once. Both prefixes are checked
whatever the first one found, and the code kept is the one that comes first
in the interface's status order, so a full value map found before a bad
label-table entry does not hide it. The rule-table, spec and label-table
checks end the command as soon as they fail, because no later check ranks
above them.

A delete is the release check of the labels the rule holds, one UopValid
slot that clears the column, the wait, the release and the status. A release
after the commit cannot refuse the command, so the check comes before any
change, and a release that still reads its entry bad counts down as described
under Release and re-placement. A move copies the column (pass in copy mode, metadata with the
new priority, action read and write) and commits like a modify. A counter read
issues one UopCount slot of each parity and sums the two partial counts.

Placement scans the blocks allowed for the rule in search order, one block
per cycle, through the block read port of esn_resolve. Each block's cost is
the number of shifts it needs: 0 for a free column in the rule's gap,
otherwise the fewer of the shifts toward the nearest free column above the gap
and toward the nearest one below it, with a tie going to the upper side. The
block of least cost wins, and a tie stays with the earlier block. The scan is
a six-stage pipeline, so that no stage holds more than one wide step:

1. esn_resolve registers the block's metadata and valid bits as they stand
   after the edge, and the answer arrives;
2. every column is compared with the rule (outranks, outranked, free,
   evictable) and the bad bits are registered;
3. the gap masks are formed by prefix ORs;
4. priority encoders find the lowest free column in the gap, the nearest free
   and evictable columns on either side, the targets *a* and *a* + 1 and the
   lowest bad column;
5. the two side costs are subtracted and compared, giving the block's cost,
   target and starting free column;
6. the block cost is compared with the best so far.

The result is taken one cycle after the last block, so a placement takes the
number of blocks searched plus seven cycles. When the cost is not 0 the walk
starts at the chosen free column and moves the neighbour next to it into it,
one shift at a time, until the target is free. Each shift is a copy pass,
metadata and action copy and a commit, so shifts toward either side cost the
same per column. The neighbour column is a register, loaded in every cycle
from the next cursor and the next target, so the block address that placement
sends to esn_resolve comes from flops through two muxes and not through the
compare and increment of the cursor.

When a MAC rule finds no free column in the MAC blocks, the same scan also
costs every MAC-block column whose rule does not match a MAC address, the old
column of a modify or move included. Each is costed as if it were its block's
only free column, with its rule still counted for *a* and *z*, and the
cheapest is kept, ties going to the earlier block and then to the higher
column. Two candidates in columns *a* and *a* + 1 therefore tie at cost 0,
and the one in *a* + 1 is evicted. esn_update keeps one bit per
MAC-block column for this, written with the rule table and moved with every
shift. The chosen rule is then placed in the blocks without MAC strides by
the same scan, shifted there if needed, and moved by a copy pass, action copy,
metadata write and commit that keep its priority, as a move does. The MAC rule
is placed again afterwards and finds the freed column. When the evicted rule
finds no column, the command ends with MAC_FULL, or with TABLE_ERROR when the
search for either rule passed over a block (below). Both are found before the
first shift, so such a command changes nothing.

The read port also returns a bad bit per column, set when a committed
column's metadata fails parity. A block with any bad bit is passed over: it
has no cost, gives no eviction candidate and is never shifted, so a shift
never copies a bad entry under fresh parity. Stage 5 of the scan sends the
lowest bad column of such a block to esn_resolve, which reports it as table 33
through its own error source on the next advance that carries no key or scrub
report. A newer placement report replaces one still waiting. When no block
can take the rule and one was passed over, the command ends with TABLE_ERROR.

A bit can flip in a block after its scan. Each shift therefore reads the
entry of the column it moves once more: SeqShiftStart selects the column's
block, the first cycle of SeqShiftCheck registers the entry with its bad bit,
and the second starts the copy pass or, for a bad entry, posts TABLE_ERROR
and drops the walk. The final step of an eviction is a shift of the same
kind. The evicted rule's priority and index are taken in the cycle after its
search starts, and a bad bit read with them ends that search with
TABLE_ERROR before anything moves. Both reads send a bad entry to esn_resolve
as a placement report. Moves made before the refusal stay, and STS_PASSES
counts them (interface document, Placement).

A shift rewrites the moved rule's rule-table entry with its new column, from
the entry it has just read. An entry that read bad is written with inverted
parity, so the flipped bit stays flagged. Keeping the old column would leave
two bits wrong and the entry beyond REBUILD_RULE.

esn_update_post counts the column passes of each command and the eviction
flag, and both go into the status entry (STS_PASSES). The flag is set when
the last shift of the evicted rule's walk is done, so an eviction refused at
that rule's own move leaves it clear.

Counter pipe
------------

A hit key or a UopCount slot reads its bank on the advance that moves it out
of stage 12. The next advance registers the value read, or the sum still in
the sum register when the previous operation of that bank was on the same
rule. The advance after that registers the new sum, and the third writes it
back in a slot of the other parity. The read stage also registers the
increment of each half of the packet count and of the byte count above the
14 length bits, with the carry out of each lower half, so the add stage only
adds the length to the low 14 bits and picks the upper bits by the carries.
Counters wrap at 2^36 packets and 2^48 bytes.

Protection
----------

Every row, bucket slot, stash entry, value-map entry and column metadata entry
has parity. A key whose slot reads a bad row gets ``res_error`` with the
default action, no hit and rule 0. Idle slots read row ``arg`` of every table
and check it the same way. A unit reports at most one error per slot, on the
advance that moves the slot out of its check stage, as an ``esn_err_rpt_t``.
Key and idle slots report; update and init slots do not. The value map, the
prefix engines, esn_resolve and the rule table of esn_update register their
reports, so these reach esn_scrub one cycle after that advance and the
advance enable does not run through those units to the scrubber.

Keys do not read the label tables. Each manager reads the label-table entry
of an idle slot's row (its ``arg`` as the slot leaves stage 0) in the next
cycle, when it had no op in the cycle of that advance. No op uses the table's
single port in the cycle after it starts, so the read never meets an op's
own. Only labels in use are read, because the entry of a label that has never
been taken is unknown after reset. The parity is registered with the row in
the cycle after the data arrives, and the manager's report register takes it
as table 31 or 32. The register holds one report until an advance. A scrub
report that finds another report waiting is dropped, and an op's own report
replaces a waiting one. Each such drop is counted in the overflow count unless
the two reports are equal, and the next pass reads the row again. A scrub read
starts only while the manager is idle, so its report comes before any report
of the next op and the two never arrive in one cycle. The label tables are
therefore scrubbed only between the ops of their manager.

esn_bvmem and esn_range also report one cycle later. Each stride and range
table registers its own error, part and row on that advance, and the unit
picks one table among those registers in esn_stride_control, through the
shared round-robin pick esn_report_pick. This keeps the macro read and the row
parity off the report port. The report is valid for that one cycle only,
whether or not the pipeline advances again, so a stall neither repeats nor
loses it.

When a slot finds more than one error, the pick is round-robin. A stride
reports the first bad part after the part it reported last, and esn_bvmem
and esn_range the first reporting table after the table they reported last,
wrapping to the lowest. esn_resolve picks among its blocks, esn_action among
the pieces of the row that an idle slot reads, and the value map among its
entries, with the protocol entries following the EtherType entries in one
order. A part, table, block, piece or entry that stays bad therefore cannot
keep another error of the same slot out of the log. A lone error is
reported as it is. The stride's part register doubles as its pointer,
because it loads only with a report, and the unit keeps the tables above
its last report as a registered mask. Both masks are ready early in the
cycle, so each pick gains one AND and a second priority encoder, whose
results are merged by one more level. After reset every pick starts at the
lowest part, table, block, piece or entry.

esn_resolve, esn_action and the value map use the shared pick module
(esn_report_pick). It keeps the sources above its last grant as a registered
mask in the same way and moves the mask in every cycle with a request. A key
in esn_action reads one piece, and its report names that piece and moves the
pointer like any other. esn_resolve and esn_action request only in the first
cycle that a slot spends in its check stage and hold the picked column or
piece until the slot leaves. The pointer therefore moves once per slot and
the advance enable does not reach the pick. This is safe because their check
bits do not change while the slot is held. The value map's entries can
change while a slot is held, so its requests carry the advance, and its pick
lies between the entry registers and the report register. Reports from
placement do not move the pointer of esn_resolve.

esn_scrub registers each report, then compares it with every holding
register, the candidate register, every valid log entry and the reports of
lower-numbered units that arrive in the same cycle. A match is a repeat and
is dropped uncounted. A fresh report waits in its
unit's holding register, and the waiting registers are served round-robin
into the candidate register, one per cycle, so a unit that reports every
cycle cannot hold back another. A fresh report that finds its unit's register
still holding a different entry loses arbitration. The candidate is pushed
into the log unless the log is full. Lost arbitrations, full-log drops and the
drops flagged by the two prefix managers are registered and then added to the
saturating overflow count; the host's clear only selects between the
registered drops and the sum.

The log is a ring of 16 entries, each with a valid bit, so that all of them
can be compared at once. When an entry is pushed, ``scrub_host_logged`` and
``scrub_update_logged`` (the entry, valid for one cycle) rise in the next
cycle, when the entry is visible in the log.

The value map answers the update engine's query (hit, room and code) from a
register, in the cycle after the value is presented, so no path runs through
the value map from the update engine's value to its answer. The answer
reflects the entries as they read in the cycle of the query. A hit compares
the entry's valid bit, value and parity bit with those that a take of the
value would write, which is the same as a good valid entry of that value
with the parity tree on the requested value.

A value-map take or release is written one cycle after its pulse. At the
pulse the map registers the one-hot entry select, the new count with its
parity bit, and for a take or a last release the valid bit, value and parity
bit. The new count is taken from the hit or released entry through one-hot
selects, and each entry computes its count plus and minus one from both
copies and picks the good copy's result last, so the count parity check runs
beside the adders. Each entry register then loads through one select from
registers, which keeps the value compare, the parity checks and the count
arithmetic off the entry registers. The update engine sends no take or drop
in the cycle after a take or drop, which the value-map checker asserts (the
update engine's checker asserts it after a take), and no command reads the
answer again before the write has landed. The engine loads the taken codes
into the new rule entry in the cycle after the take, from the answer the
value map registered in the take cycle, so the value compare does not reach
the entry's enable logic.
In the same way the prefix manager updates a group's reference count one
cycle after it picks the group, and decides a probe placement one cycle after
the probe response, from registered rows and free flags.

A value-map entry with bad parity is neither hit nor free for a take, so a
take never seals a damaged value under fresh parity and never reuses an entry
that rules may still reference. Releases still count it down, and the last
one zeroes it. An entry with a reference count of 0 that reads bad is zeroed
in the cycle after the advance that reports it.

A reported entry is corrected (zeroed, or its bad count copy rewritten) one
cycle after its report. What to do (zero, count from copy, copy from count)
is decided for every entry in every cycle, from the entry as it reads, and
held in registers of that entry. The registered report grant then selects
the entry to correct. This keeps the entry parity and the report pick off
these registers and off the write enables of every entry. A take or release written to the same entry at the
report edge cancels the correction, and one written at the correction edge
wins over it, because either writes both count copies from the good one, and
a take the valid bit, value and parity too. In the cycle between, the entry
still reads bad. A key slot that advances through stage 1 then is flagged,
a take does not pick the entry, and a key or idle slot can report it once
more, which the scrub drops as a repeat. The value-map checker asserts the
first two.

The reference count of a value-map entry is kept twice, each copy with its own
parity bit (``count`` with ``count_parity`` and ``count_copy`` with
``copy_parity`` in ``eth_entry_q`` and ``proto_entry_q``). Parity alone would
detect a flipped count bit but leave no safe release: a count that reads low
frees an entry that rules still use, and one that reads high never frees it. A
take or release computes from the good copy and writes both, and a bad copy
(part 1) is rewritten from the other in the cycle after its report. Keys are not
flagged for a count error. A count with both copies bad is lost: the entry is
still hit by takes of its value, is never free and is never zeroed, and takes
and releases leave it as it is.

Each column's metadata entry (priority, rule index and one even-parity bit,
``meta_q`` in esn_resolve) is written with fresh parity by UopMeta and zeroed
by init slots. The stage 8 select reads the parity bit with the entry, and
stage 9 checks it beside the first tree level, so the select path is unchanged
and no stage is added. A key checks the entry of each block's first hit. An
idle slot reads column ``arg`` mod 64 of every block instead of
a first hit, so the scrub covers all metadata in 64 idle slots without a
second read port. A bad entry flags a key like a bad stride row and is
reported as table 33 through its own error source, the blocks taking turns.

The entry named by the last report is zeroed on the next advance if its column
is not in the valid mask. Keys read metadata two stages after the valid mask,
and a column leaves the mask only on an advance, so no key that still selects
the column reads it after the heal. The heal is held from a UopMeta slot in
stage 8 until a UopValid slot has passed stage 8, because the written column
is not yet valid and zeroing it would commit the rule with priority 0 and rule
index 0 under good parity. The reported column is also registered as one-hot
block and column selects, and each entry is zeroed on its own valid bit and
these selects, so no column decode or valid mask select lies in front of the
entry write enables. Placement and shifts read the metadata through
``resolve_update_block_info`` with a bad bit per column (see Update order).

esn_update sends the block it will read in the next cycle, and esn_resolve
answers from registers, so no path runs from ``update_resolve_block`` to the
answer within a cycle. The registers hold the block's stored entries and
valid bits, a flag per column for a metadata write or a zeroing on the same
edge, and the written priority and rule. The flags pick the answer after the
register, so the answer shows the mask and metadata as they stand after that
edge. A written or zeroed entry has good parity, so the parity tree, which
also sits after the register, checks only the stored entries.

The host reads one column's metadata and valid bit through
``resolve_host_column_info``. esn_host sends the column that COLUMN_SELECT
holds from the next cycle, and esn_resolve registers it as one-hot block and
column selects, so the write strobe's merge in esn_host only reaches these
selects. The answer is an AND-OR of the selects with the valid mask and the
metadata as they stand, so a read of COLUMN_INFO answers for the column
selected when the read is accepted. A command's status is posted several
cycles after its commit, so a read that follows the status sees the commit.

The action store writes an action with inverted parity when the action read
just before it, with no commit in between, found its entry bad. The update
engine reads an action only to copy it (moves, shifts and evictions), so a copied bad
action stays flagged. When an idle slot reports a bad entry whose column is
not in the valid mask, esn_action arms a heal of that column, and the next
idle slot writes the entry to zero with good parity in its piece instead of
reading it there; that piece is left out of the slot's own check. An action
write to the column disarms the heal, and a heal whose column has become
valid is dropped. The heal waits while a UopValid slot is in stages 7 to 10,
because keys ahead of a commit that frees the column still read its action in
stage 11, and from an action write until the next UopValid slot has left
stage 11, because the written column is not yet valid and may hold a copied
bad action on purpose.

Dual-lane build
---------------

The dual-lane build (``ESN_BUILD_DUAL``, ``NumLanes`` = 2 in ``esn_pkg``)
takes a beat of two keys per advance on one rule set. It exists at both
sizes, and the single-lane build is the same RTL with one lane. Every lane
loop reduces to the single-lane logic, so that build keeps its ports, its
latency of 15 cycles, its tables and its behaviour.

Slots and keys
~~~~~~~~~~~~~~

The intake still issues one slot per advance, and the spacing rule counts
beats. A key slot carries the beat: ``slot.lanes`` has a bit per lane that
holds a key (lane 0 in every key slot) and ``slot.tag`` a tag per lane. Update,
idle and init slots carry no lanes. ``intake_key_s0`` and every lookup-path
port between units is a packed array over lanes. Lane 1's key registers load
only when lane 1 holds a key. The output buffer holds beats, and the fields of
an empty lane are zeroed before the buffer. The two keys of a beat pass stage
6 on the same advance, so they always see the same valid mask.

Copies
~~~~~~

A single-port macro gives one read per advance, so every table that keys read
from a macro has one copy per lane: the stride and range tables, the bucket
tables and the action store. Lane *k* reads copy *k* at its own address.
Flop tables (value maps, stash, group table, column metadata, committed-valid
mask) keep one copy with a read path per lane. The rule and label tables,
which keys never read, keep one copy. In the strides and range tables copy 0
keeps the instance path of the single-lane build and copy 1 sits beside it
under ``gen_copy[1]``. The bucket tables and the action store place every copy
under ``g_copy[c]`` in the dual-lane build.

An update slot carries no key, so every copy is free in it. A write goes to
every copy with the same data and parity. A read reads every copy and takes,
part by part, the first copy that reads good, or copy 0 when none does:

* esn_bvmem and esn_range keep every copy's modified row in the pass buffer,
  with its partial parity sums and syndromes, and pick each 128-bit part when
  the buffer is written. The pick works from registered values, so the parity
  trees stay out of the cycle that sees the macro read, and the buffer is
  ready for a pass slot two advances after the read. A copy-mode pass takes
  the copied bits from the first copy whose source part reads good, and flags
  them as in the single-lane build only when the source part is bad in every
  copy.
* esn_pfx registers every copy's bucket row with the parity of every slot in
  stage 3, and the response to the prefix manager picks slot by slot on
  those registers. The response reaches the manager in the same cycle as in
  the single-lane build. Probe hits are formed from the picked slots.
* esn_action answers an action read one advance after it leaves stage 12, from
  a buffer that holds both copies' entries and parity, which keeps the pick
  out of the macro read cycle.

So an update never carries a part that is bad in one copy into the other.

Per-lane lookup
~~~~~~~~~~~~~~~

Each lane has its own value-map compares, address masks and hashes (the
prefix engines keep a copy of the group masks per lane to cut the fan-out),
slot and stash compares, longest hit, stride and range reads, range combine,
AND across strides, first hit per block, metadata read and priority tree
(``esn_resolve_lane``), and action read. The committed-valid mask is shared,
so a commit takes effect in both lanes on the same advance. An empty lane
takes no hit, checks nothing and reports nothing.

Errors and reports
~~~~~~~~~~~~~~~~~~

Every report carries the copy whose read found it: the lane for a key, the
copy read for an idle slot, and 0 for tables with one copy. Each copy is
checked on its own, and a key is flagged only for its own lane. A unit with
several reports in one slot sends one through its round-robin pick, which
runs over tables or pieces and copies, and the others come back with the next
read of their rows.

Copy heal
~~~~~~~~~

esn_scrub passes one report of a copied table per cycle to esn_update
(``scrub_update_heal_req``), picked round robin ahead of the repeat filter, so
a part is healed even when the log drops its report as a repeat or for want
of room. ``esn_update_heal`` replaces the single-lane heal queue: four
entries, a record of the running heal from its start until its status
returns, and four blocked parts. A request equal to a queued, running or
blocked part is dropped.

A heal reads the part in every copy in one update slot and writes it in a
later one. esn_bvmem and esn_range clear the free columns in each copy and
write the first copy whose healed part reads good to every copy, or each
copy's own cleared data when none does. esn_pfx and esn_action write the
first copy that reads good, as read, to every copy, and nothing when none
does. The owning unit returns an ``esn_heal_sts_t``: healed when a part that
read bad in one copy was written from a good one, unhealed when the part
reads bad in every copy. A healed status sets the healed flag of the log
entries of that part, and of a report of it that still waits in its report
register, its holding register or the candidate register, so that its entry
is pushed flagged. A report picked in the cycle of the notice is compared with
a registered copy of the notice one cycle later, as the candidate, to keep
the compare off the pick. An unhealed status blocks the part until the host
pops a log entry of it (``scrub_update_popped``). The action store writes a heal in
stage 11, so in the dual-lane build the sequencer holds the heal target until
the write slot reaches stage 12, and the status is in before the next heal.

A part repair writes the rebuilt part to every copy when each copy equals it
or reads bad and differs from it in exactly one bit, and at least one copy
differs.

Counters
~~~~~~~~

``esn_action_count`` holds the counter pipe of one lane, with its own two
banks and forwarding, and esn_action has one per lane. A hit of lane *k* goes
to lane *k*'s bank of the slot parity, so the two hits of one beat never meet
in a bank. A counter operation runs in every lane's pipe in the same slot, and
the response is the sum of the lanes' data registers.

Cost
~~~~

The dual-lane build holds about twice the table bits of the single-lane one,
which is what two single-lane instances of the same rule set cost. Besides
the copies it adds a second pass buffer copy with its syndromes in every
stride, a registered copy of each bucket row in the prefix engines (about
5,000 flops per engine at full size) and a second lookup lane in esn_resolve.

Latency and throughput
----------------------

A key's result enters the output buffer thirteen advances after the key was
taken. With results unheld the latency is fixed whatever the rules, commands
and hits. With no commands one key is taken per cycle; with commands back to
back at least seven of every eight cycles take keys.
