Esens-ACL interface
===================

Esens-ACL classifies one key per clock against up to 1,024 rules and returns,
for every key, the highest-priority matching rule and its action. Rules are
loaded and changed through commands written over AXI4-Lite while keys keep
flowing. This document is what is seen at the ports and registers. Together
with the register header it is enough to drive and check the block.

The full build holds 1,024 rules in 16 blocks of 64 columns, 4 of them MAC
blocks, with 16 prefix-length groups per address field. The reduced build used
by most tests holds 256 rules in 4 blocks, 1 of them a MAC block, with 4 groups
per field. CAPS gives these numbers; everything else below is the same in
both builds.

Ports
-----

All ports are synchronous to ``clk``. No input reaches an output
combinationally.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk
     - in
     - 1
     - core clock, 480 MHz
   * - rst_n
     - in
     - 1
     - active-low reset, asserted asynchronously
   * - key_valid, key_ready
     - in, out
     - 1
     - key stream handshake
   * - key_tag
     - in
     - 8
     - returned with the key's result
   * - key
     - in
     - 464
     - key fields, ``esn_key_t``
   * - res_valid, res_ready
     - out, in
     - 1
     - result stream handshake
   * - res_tag
     - out
     - 8
     - tag of the key
   * - res_hit
     - out
     - 1
     - a rule matched
   * - res_rule
     - out
     - 10
     - index of the winning rule, 0 when ``res_hit`` is low
   * - res_action
     - out
     - 32
     - action of the winning rule, else the default action
   * - res_error
     - out
     - 1
     - a parity error was seen in a table entry read for this key
   * - s_axi_*
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data (AW, W, B, AR, R; prot
       ignored)
   * - irq
     - out
     - 1
     - level interrupt

Both streams use the usual valid/ready rules: a transfer happens on a rising
edge where valid and ready are both high, and a source holds valid and its data
until the transfer.

Key fields
----------

``esn_key_t`` is packed in this order, first field in the most significant
bits.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - notes
   * - policy
     - 4
     -
   * - key_type
     - 1
     - 0 IPv4, 1 IPv6
   * - in_port
     - 16
     -
   * - dmac, smac
     - 48 each
     -
   * - ethertype
     - 16
     -
   * - vlan
     - 12
     -
   * - pcp
     - 3
     -
   * - sip, dip
     - 128 each
     - an IPv4 address sits in bits 31:0; bits 127:32 of an IPv4 key are
       ignored
   * - proto
     - 8
     -
   * - dscp
     - 6
     -
   * - sport, dport
     - 16 each
     -
   * - pkt_len
     - 14
     - not matched; added to the byte counter of the winning rule

Results
-------

Every accepted key yields exactly one result, and results leave in the order
the keys were accepted. With ``res_ready`` held high the latency from the
cycle in which a key is accepted to the cycle in which its result is presented
on ``res_valid`` is fixed, whatever the rules, commands and hits. The
specification's limit is 24 cycles; the value measured is in the README.

.. list-table::
   :header-rows: 1

   * - case
     - res_hit
     - res_rule
     - res_action
     - res_error
   * - best matching rule R
     - 1
     - R
     - action of R
     - 0
   * - no rule matches
     - 0
     - 0
     - default action
     - 0
   * - parity error in an entry read for the key
     - 0
     - 0
     - default action
     - 1

The best rule is the valid matching rule with the highest priority; among
rules of equal priority the lower index wins.

The default action applied to a result is the value of DEFAULT_ACTION when the
result is formed. A result whose key is accepted after the B response of a
write to DEFAULT_ACTION carries the new value; one presented on ``res_valid``
before the write's W handshake carries the old value; results in between may
carry either.

Throughput
----------

With no command running and ``res_ready`` high, ``key_ready`` is high in every
cycle. While commands run back to back, ``key_ready`` is high in at least 7 of
every 8 consecutive cycles, as long as ``res_ready`` is high. When results are
held, the whole pipeline stops and ``key_ready`` falls until results drain.
The same holds while free-column heals run (Interrupt and error log).

Rules
-----

A rule has an index (0 to ``NumRules`` - 1), a 16-bit priority, a 32-bit action
and a spec. A key matches a rule when every field matches:

* policy, key_type, in_port, dmac, smac, vlan, pcp, dscp:
  ``(key & mask) == (value & mask)``;
* ethertype and proto: the mask is all ones (exact value) or zero (any value);
* sip and dip: the mask is a prefix of the rule's address family, and
  ``(address & mask) == (value & mask)``; for IPv4 only bits 31:0 take part;
* sport and dport: ``lo <= port <= hi``.

A command's spec is rejected with BAD_SPEC when:

* an address mask has a nonzero bit while key_type_mask is 0 (no family);
* for an IPv6 rule (key_type value 1, mask 1) an address mask is not a run of
  ones from bit 127 followed by zeros;
* for an IPv4 rule (key_type value 0, mask 1) an address mask has a nonzero
  bit in 127:32, or bits 31:0 are not a run of ones from bit 31 followed by
  zeros;
* the EtherType mask is neither 0x0000 nor 0xFFFF, or the protocol mask is
  neither 0x00 nor 0xFF;
* sport_lo > sport_hi or dport_lo > dport_hi.

Value bits outside a mask are ignored. An IPv4 prefix never matches an IPv6 key
and the reverse, because the rule's key type must match.

Register map
------------

Addresses are byte offsets, and the two low address bits are ignored. Every
register is 32 bits. Reset values are 0 unless given. Bits outside the listed
fields read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4553_4E41
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0003 (31:16 major, 15:0 minor release number)
   * - 0x008
     - CAPS
     - RO
     - 15:0 rules (``NumRules``), 23:16 prefix groups per engine, 31:24 MAC
       rules / 64
   * - 0x00C
     - BUILD
     - RO
     - 3:0 lane count, 1 in the single-lane build and 2 in the dual-lane
       build (Dual-lane build)
   * - 0x010
     - STATUS
     - RO
     - 0 init done, 1 command engine busy, 2 command queue full, 3 status
       queue not empty, 4 error log not empty, 11:8 command queue level, 15:12
       status queue level
   * - 0x014
     - IRQ_STATUS
     - RW1C
     - 0 status posted, 1 parity error logged, 2 command dropped, 3 error log
       overflow
   * - 0x018
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
   * - 0x01C
     - DEFAULT_ACTION
     - RW
     - 31:0 action of a miss or an error
   * - 0x020
     - CMD_DEQUEUED
     - RO
     - 15:0 commands dequeued by the command engine since reset, which is
       the sequence number of the next command to be dequeued (wraps at 2^16)
   * - 0x040
     - CMD_OP
     - RW
     - 3:0 opcode, 8 clear (counter read), 25:16 rule index
   * - 0x044
     - CMD_PRIORITY
     - RW
     - 15:0 priority
   * - 0x048
     - CMD_ACTION
     - RW
     - 31:0 action
   * - 0x04C
     - CMD_PUSH
     - WO
     - any write pushes the staged command; reads 0
   * - 0x050
     - SPEC_POLICY
     - RW
     - 3:0 value, 19:16 mask
   * - 0x054
     - SPEC_KEY_TYPE
     - RW
     - 0 value, 16 mask
   * - 0x058
     - SPEC_IN_PORT
     - RW
     - 15:0 value, 31:16 mask
   * - 0x05C
     - SPEC_VLAN
     - RW
     - 11:0 value, 27:16 mask
   * - 0x060
     - SPEC_PCP_DSCP
     - RW
     - 2:0 pcp value, 6:4 pcp mask, 21:16 dscp value, 29:24 dscp mask
   * - 0x064
     - SPEC_ETHERTYPE
     - RW
     - 15:0 value, 31:16 mask
   * - 0x068
     - SPEC_PROTO
     - RW
     - 7:0 value, 15:8 mask
   * - 0x06C
     - SPEC_SPORT
     - RW
     - 15:0 lo, 31:16 hi
   * - 0x070
     - SPEC_DPORT
     - RW
     - 15:0 lo, 31:16 hi
   * - 0x074, 0x078
     - SPEC_DMAC_VALUE_LO, _HI
     - RW
     - value bits 31:0, 47:32 (in 15:0)
   * - 0x07C, 0x080
     - SPEC_DMAC_MASK_LO, _HI
     - RW
     - mask bits 31:0, 47:32 (in 15:0)
   * - 0x084 to 0x090
     - SPEC_SMAC_VALUE_LO, _HI, SPEC_SMAC_MASK_LO, _HI
     - RW
     - as for DMAC
   * - 0x094 to 0x0A0
     - SPEC_SIP_VALUE_0 to _3
     - RW
     - address bits 31:0, 63:32, 95:64, 127:96
   * - 0x0A4 to 0x0B0
     - SPEC_SIP_MASK_0 to _3
     - RW
     - mask bits, same order
   * - 0x0B4 to 0x0C0
     - SPEC_DIP_VALUE_0 to _3
     - RW
     - as for SIP
   * - 0x0C4 to 0x0D0
     - SPEC_DIP_MASK_0 to _3
     - RW
     - as for SIP
   * - 0x0D4
     - CMD_TARGET
     - RW
     - repair and rebuild commands: 29:24 table, 20:16 part, 11:0 row, laid
       out as in ERR_INFO, so an ERR_INFO word can be written back unchanged
   * - 0x100
     - STS_INFO
     - RO
     - head of the status queue: 31 valid, 19:16 opcode, 7:0 status code;
       every STS register reads 0 while the queue is empty
   * - 0x104
     - STS_SEQ
     - RO
     - 15:0 sequence number, 25:16 rule index as pushed
   * - 0x108, 0x10C
     - STS_PACKETS_LO, _HI
     - RO
     - packet count bits 31:0, 35:32 (in 3:0); 0 for every status but that
       of a counter read with OK
   * - 0x110, 0x114
     - STS_BYTES_LO, _HI
     - RO
     - byte count bits 31:0, 47:32 (in 15:0); 0 for every status but that of
       a counter read with OK
   * - 0x118
     - STS_POP
     - WO
     - any write removes the head of the status queue; on an empty queue it
       does nothing, also when a status is posted in the cycle in which the
       write takes effect; reads 0
   * - 0x11C
     - STS_COLUMN
     - RO
     - head of the status queue, repair commands: 31 a column is still owed,
       9:0 the next column owed
   * - 0x120
     - ERR_INFO
     - RO
     - head of the error log: 31 valid, 30 healed, 29:24 table, 21 copy,
       20:16 part, 11:0 row; bits 30 and 21 read 0 in the single-lane build
       (Dual-lane build)
   * - 0x124
     - ERR_POP
     - WO
     - any write removes the head of the error log; on an empty log it does
       nothing, also when an entry is added in the cycle in which the write
       takes effect; reads 0
   * - 0x128
     - ERR_OVERFLOW
     - RW1C
     - 15:0 reports dropped because the log was full or because they lost
       arbitration (saturates); writing any value with bit 0 set clears it
   * - 0x12C
     - STS_PASSES
     - RO
     - head of the status queue: 15:0 column passes the command ran, 16 an
       eviction ran (Placement)
   * - 0x130
     - COLUMN_SELECT
     - RW
     - 9:0 column; COLUMN_INFO reads 0 for a column at or above ``NumRules``
   * - 0x134
     - COLUMN_INFO
     - RO
     - 31 column holds a committed rule, 25:16 its rule index, 15:0 its
       priority; reads 0 when bit 31 is 0

COLUMN_INFO shows the metadata of the column at the time of the read. While
a command runs (STATUS bit 1) a read can return the entry from before or after
any step of that command, so a consistent map is read with no command
running.

A read of an address not in the map returns 0 with SLVERR; a write to one is
ignored with SLVERR. A write to a read-only register is ignored with OKAY.
Writes honour WSTRB byte by byte; a write with WSTRB zero changes nothing and
performs no push or pop. Reads have no side effects.

AW and W may arrive in either order or together. The write takes effect on
the edge after both have been accepted, the edge on which BVALID rises, so a
read accepted on that edge returns the value from before the write. One write
and one read can be in progress at once. ARREADY rises only in the cycle after
ARVALID, so a read is accepted one cycle after its address arrives at the
earliest, and RVALID follows in the cycle after the read is accepted. Each
channel accepts at most one transaction until its response has been accepted.

Commands
--------

The host fills the staging registers and writes CMD_PUSH. The staged command
(CMD_OP, CMD_PRIORITY, CMD_ACTION and every SPEC register) is copied into the
command queue, which holds two commands besides the one executing. The status
queue holds four entries. A command that waits for status-queue room stays in
the command queue. A push to a full queue is dropped: no sequence number is
used, IRQ_STATUS bit 2 is set and nothing else changes. The queue counts as
full for a push when STATUS bit 2 would read 1 in the cycle in which the push
takes effect. A command dequeued on the same edge makes no room for it, so
that push is dropped too. The staging registers keep their values, so a
command can be pushed again. Sequence numbers count accepted pushes from 0
after reset and wrap at 2^16.

.. list-table::
   :header-rows: 1

   * - opcode
     - command
     - uses
   * - 1
     - insert
     - rule index, priority, action, spec
   * - 2
     - modify
     - rule index, priority, action, spec
   * - 3
     - delete
     - rule index
   * - 4
     - move
     - rule index, priority (the new one)
   * - 5
     - read counters
     - rule index, clear
   * - 6
     - REPAIR_OPEN
     - CMD_TARGET
   * - 7
     - REPAIR_RULE
     - rule index, spec
   * - 8
     - REBUILD_RULE
     - rule index, spec
   * - 9
     - REBUILD_LABEL
     - CMD_TARGET, spec

Commands execute one at a time, in push order. A command is dequeued only when
the status queue has room, and each command posts exactly one status entry, in
command order.

CMD_DEQUEUED counts the commands that the command engine has dequeued. A
command is dequeued on the rising edge that removes it from the command
queue, and the count includes it from the cycle after that edge, the same
cycle in which STATUS bits 11:8 fall. A read of CMD_DEQUEUED accepted in cycle
*r* returns the number *N* (modulo 2^16) of commands dequeued on edges before
cycle *r*. The commands with sequence numbers from *N* on were still queued
in cycle *r*, so every key accepted in or before cycle *r* sees none of them.

Insert makes a new rule. Modify replaces the priority, action and spec of an
existing rule and keeps its counters. Delete removes a rule. Move gives a rule
a new priority and keeps its spec, action and counters. Read counters returns
the packet and byte counts of a rule and, with clear set, zeroes them. Insert
zeroes the rule's counters. Opcodes 6 to 9 repair a stride or range row part
and rebuild rule-table and label-table entries; they are described under
Repair of a row part and Rebuild of rule and label entries. Every command
carries the staged CMD_TARGET; only opcodes 6 and 9 use it.

Status codes of opcodes 1 to 5, in the order in which they are checked (the
order for opcodes 6 to 9 is given with those commands):

.. list-table::
   :header-rows: 1

   * - code
     - name
     - when
   * - 1
     - BAD_OPCODE
     - opcode not 1 to 9
   * - 2
     - BAD_INDEX
     - rule index not below ``NumRules``
   * - 12
     - TABLE_ERROR
     - the rule's own rule-table entry reads with bad parity
   * - 4
     - EXISTS
     - insert on a rule that exists
   * - 5
     - ABSENT
     - modify, delete, move or counter read on a rule that does not exist
   * - 3
     - BAD_SPEC
     - insert or modify with a spec rejected as above
   * - 12
     - TABLE_ERROR
     - a label-table entry (tables 31 and 32) reads with bad parity: that of
       a label the old version holds (modify, delete), or that of a prefix
       of the spec that the engine holds already (insert, modify)
   * - 8
     - MAP_FULL
     - a 32nd distinct exact EtherType value or a 16th distinct exact
       protocol value (a wildcard takes no entry)
   * - 9
     - GROUPS_FULL
     - one more distinct (family, prefix length) pair in one address field
       than it has groups (CAPS bits 23:16)
   * - 10
     - LABELS_FULL
     - a 512th distinct labelled prefix in one address field
   * - 11
     - STASH_FULL
     - a new prefix finds no free slot in its two buckets, no path of moves
       to one within a search of 16 bucket reads, and the stash full
   * - 12
     - TABLE_ERROR
     - insert, modify or move: no block that may take the rule can take it,
       and a block was passed over because a column metadata entry of a
       committed column reads bad, or the metadata entry of a column that a
       shift or eviction is about to move reads bad (Placement)
   * - 7
     - MAC_FULL
     - a rule matching a MAC address (a nonzero DMAC or SMAC mask) finds
       every column of the MAC blocks (CAPS bits 31:24 times 64 columns)
       holding a rule that matches a MAC address, or finds no free column
   * - 6
     - RULES_FULL
     - no free column
   * - 12
     - TABLE_ERROR
     - insert or modify with a nonzero prefix length in an address field: a
       bucket or stash entry of that field reads with bad parity (all of
       them are read to build the prefix's cover vector), or an entry that a
       cuckoo move for a new prefix of that field is about to move reads bad
   * - 0
     - OK
     - done

When a command meets two of these refusals, the first in the table is
posted. So a modify whose new prefix reads a bad label-table entry gets
TABLE_ERROR even when its EtherType would also find the map full. The cover
vector of a prefix can only be built once the prefix holds its label, so the
bad bucket or stash entry of the last row is found after every other check,
and a command that meets another refusal gets that one.

The rule's own rule-table entry is checked before EXISTS and ABSENT because
the existence of a rule is read from that entry, and a bad entry cannot say
whether the rule exists. This holds for all of opcodes 1 to 5, so a counter
read of a rule whose entry reads bad also gets TABLE_ERROR and returns no
counts.

Four more codes belong to the repair and rebuild commands:

.. list-table::
   :header-rows: 1

   * - code
     - name
     - when
   * - 13
     - NO_REPAIR
     - REPAIR_RULE with no repair open, or for a rule that is not committed
       in a column of the open part
   * - 14
     - REPAIR_OWED
     - REPAIR_OPEN or REPAIR_RULE done, and a column of the part is still
       owed (STS_COLUMN names it)
   * - 15
     - MISMATCH
     - a rebuilt part or entry does not differ from the stored one in
       exactly one bit, so nothing was written
   * - 16
     - SPEC_DIFFER
     - REPAIR_RULE with a spec whose labels, codes or MAC flag disagree with
       the rule's entry

Prefixes are counted per address field: each distinct (family, length, masked
value) with a nonzero length is one labelled prefix, shared by every rule that
uses it. A /0 prefix takes no label and no group. For a modify or move the old
version keeps everything it holds until the new one is committed, so the limits
above count the old version's values, prefixes and column as held (a modify on
a full table fails with RULES_FULL, or MAC_FULL for a rule matching a MAC
address). MAP_FULL, GROUPS_FULL, LABELS_FULL and MAC_FULL are exact functions
of the rule set, apart from a label kept by a release that read its entry bad
(below). MAC_FULL is returned only for a rule matching a MAC address,
and only when every MAC-block column holds a rule matching a MAC address or no
column is free. A rule without MAC match that sits in a MAC block is moved out
of the way first, so a MAC rule is not refused while such a column and a free
column elsewhere exist. STASH_FULL and RULES_FULL also depend on placement; the
specification only guarantees that RULES_FULL is not returned while a column is
free in a block that the rule may use, and that STASH_FULL is returned only for
a rule bringing a new prefix. A rejected command changes no rule and no lookup
result. Only a TABLE_ERROR found after the command's first shift leaves the
moves made before it (Placement), and a refused cuckoo move (below) leaves the
entries moved before it. Every other rejected command changes nothing that
lookups or later commands can observe.

A modify or delete releases the labels of the old version after its commit.
When a label-table entry that read good in the check reads bad at that
release, the rule set has already changed, so the command still posts OK and
the entry is logged as table 31 or 32. The release takes its reference off
the count as read, keeps every other field as read, and flips the parity bit
by the parity of the bits it changes, so the entry stays flagged. A count
that reads 0 is left as it is. REBUILD_LABEL with the count of the rules that
still hold the label then finds the stored entry exactly one bit away, unless
the bad bit is a count bit at or below the lowest one bit of the count before
the release (a count of 1 or 2 turned into 0 excepted), in which case it
gives MISMATCH. A release that reads its entry bad never frees the label,
because the count and location it read cannot be trusted. When it held the
last reference, the label, its bucket slot and its group stay taken after the
rebuild, with a count of 0, until a rule with the same prefix is inserted and
deleted again. Until then GROUPS_FULL and LABELS_FULL can come one prefix
earlier than the rule set alone would give.

A new prefix whose two buckets are full costs up to 16 update slots for the
path search in each of the check and take steps, plus two update slots for
every entry it moves (at most 16 cycles each at full key load). Moves change
no lookup result.

Each move reads its entry again just before it moves it. An entry that then
reads with bad parity is not moved, and the command ends with TABLE_ERROR. The
new prefix takes no label, and the entries moved before stay in their new
buckets.

Placement
---------

Block *b* holds columns 64\ *b* to 64\ *b* + 63, and blocks 0 to
``NumMacBlocks`` - 1 are the MAC blocks (four in the full build, one in the
reduced build). Below, a column number is its place in its block, 0 to 63.
Within a block the committed columns are kept in rank order: a rule outranks
another when its priority is higher, or equal with a lower rule index, and a
committed column outranks every committed column above it in the block. Free
columns can lie anywhere between them. For a modify or move the rule's old
column counts as a committed column with its old priority.

To place rule R in block *b*, let *a* be the highest column of *b* whose
committed rule outranks R (-1 when there is none) and *z* the lowest column
whose committed rule R outranks (64 when there is none). The columns *a* + 1
to *z* - 1 are R's gap. A modify or move that keeps the rule's priority finds
its old column in the gap, because R neither outranks its own old version
nor is outranked by it. The cost of *b* for R is:

* 0 when a free column lies in the gap. R takes the lowest free column of the
  gap.
* Otherwise the least of *u* - *a* - 1, where *u* is the lowest free column
  above *a*, and *a* - *d*, where *d* is the highest free column below
  *a* + 1. A side without a free column does not count, and on a tie the
  upper side is taken. For the upper side the columns *a* + 1 to *u* - 1 each
  move one column up, from the top down, and R takes column *a* + 1. For the
  lower side the columns *d* + 1 to *a* each move one column down, from the
  bottom up, and R takes column *a*.
* A block without a free column cannot take R.

Each one-column move is a shift: a column pass that copies the column, a
metadata and action copy, and a commit, so keys see the rule in one of its
two columns at every cycle. R is placed in the block of least cost, ties going
to the earlier block in the search order:

* a rule matching a MAC address: blocks 0 to ``NumMacBlocks`` - 1;
* any other rule: blocks ``NumMacBlocks`` to ``NumBlocks`` - 1, then 0 to
  ``NumMacBlocks`` - 1;
* a rule being evicted (below): blocks ``NumMacBlocks`` to ``NumBlocks`` - 1
  only.

When a rule matching a MAC address finds no free column in the MAC blocks, and
a MAC-block column holds a committed rule that matches no MAC address, one
such rule E is evicted. For each candidate column *e*, *a* and *z* are found
as above in the block of *e* with E still in column *e*, and the cost is then
computed as if *e* were that block's only free column. The candidate of least
cost is taken, ties going to the earlier block and then to the higher column.
Two candidates of one block tie at cost 0 when R ranks between two adjacent
rules without MAC match, and the lower-ranked one, in the higher column, is
then evicted. Of two candidates of equal nonzero cost in one block, the one on
the upper side is the higher column.

The old column of a modify or move is a candidate like any other. When it lies
in R's gap, a candidate in column *a* and the old column cost 0, and a
candidate in column *z* costs 1 because the old column would have to move up.
An old version without MAC match is therefore evicted rather than the rule in
column *a*, and the column it is moved to is freed by the commit.

E is placed by the rule above in the blocks without MAC strides, with its own
priority and index, and moved there like a move, after any shifts that its
place needs. R is then placed in the column freed. When E finds no column,
the command ends with MAC_FULL.

A command posts in STS_PASSES the number of column passes it ran: for an
insert, modify or move with cost *k* this is *k* + 1, and with an eviction
*k*\ :sub:`E` + 1 + *k*\ :sub:`R` + 1, where *k*\ :sub:`E` is E's cost in
its new block and *k*\ :sub:`R` R's cost once E has left, which no longer
counts E for *a* and *z* and can be less than the cost that picked the
candidate. Bit 16 tells that an eviction ran. Other commands post 0. Every
refusal of the status table but TABLE_ERROR is found before the first shift,
so such a command posts 0 and changes nothing.

A block in which a committed column's metadata entry (table 33) reads bad
when the placement reads it is passed over: no rule is placed in it, and no
rule is evicted from it. The placement reports the lowest such column of the
block to the error log like a lookup does. When no other block can take the
rule, the command ends with TABLE_ERROR, whether or not the passed-over block
had room. A rule matching a MAC address counts as taken when an eviction from
a block that was not passed over frees a column for it. When the evicted rule
E finds no column and a block was passed over in the search for R or for E,
the command ends with TABLE_ERROR instead of MAC_FULL.

An entry can also turn bad after the placement has read its block. Every
shift and the eviction of E therefore read the metadata entry of the column
they move once more, just before the move, and E's entry is read again when
E's search starts. A column whose entry reads bad then is never moved, and
its rule-table entry is not written. The command ends with TABLE_ERROR before
that move, and the entry is reported like a placement reports it:

* the shifts and the eviction already made stay. Each was a complete move
  that keeps the rule set, so no key sees a change, but COLUMN_INFO shows the
  rules in their new columns;
* STS_PASSES counts the column passes run, and bit 16 is set when E had been
  moved;
* E's entry read bad when its search starts ends the command before any
  move, with STS_PASSES 0.

R is placed again after E has left by a new search of the MAC blocks, which
passes over a block as above. When an entry of the block that E left turns
bad before that search and no other MAC block can take R, the command ends
with TABLE_ERROR after the eviction, and E stays in its new column. The
eviction is not undone, because moving E back would be a move into the block
that now reads bad. In the full build that search can also evict a second rule from
another MAC block, as the first search would have.

The cover-vector check of a new prefix (Commands) also runs after the shifts,
so its TABLE_ERROR leaves them in the same way. A command whose refusal
leaves moves is told apart by a nonzero STS_PASSES.

Consistency with traffic
------------------------

A key accepted before a command is dequeued sees the rule set from before the
command. A key accepted after the command's status is posted (the status entry
is visible at STS_INFO) sees the rule set after it. A key accepted in between
sees one of the two, never a mix: its result is the result of the old rule set
or of the new one. A rejected command has no effect on any key.

Counters
--------

Each rule has a 36-bit packet counter and a 48-bit byte counter, which wrap.
A result with ``res_hit`` high for rule R adds 1 and the key's ``pkt_len`` to
R's counters; a miss or an error counts nothing.

The counters are kept as two partial counts, one for keys in even pipeline
slots and one for keys in odd slots, and a counter read takes the two parts at
two different points between the command's dequeue and its status. A read
therefore returns at least the hits whose results were presented before the
command was pushed and at most the hits of keys accepted before its status was
posted, but the keys it counts need not be a prefix of the result stream. With
clear set, each part restarts from zero at the point where it was read, so
across any sequence of reads no hit is lost or counted twice: the sum of all
reads with clear plus a final read equals the hits. The counters of a deleted
rule keep their value until the next insert of that index, but can only be
read while the rule exists.

An insert zeroes the counters, and every hit on the inserted rule is counted
in the new counters. A key that saw the index's earlier rule, from before
its delete, can still be in flight when the insert runs. Its hit is counted
in the old counters, and so zeroed, when its result was presented before the
insert was pushed. A later result may or may not be counted in the new
counters, and the order is free.

Interrupt and error log
-----------------------

``irq`` is high in the cycle after one in which any bit of IRQ_STATUS &
IRQ_ENABLE is set. Bit 0 is set whenever a status entry is posted, bit 1 when
an entry is added to the error log, bit 2 when a push is dropped, bit 3 when
ERR_OVERFLOW changes to a nonzero value. When an event sets a bit in the cycle
in which a write clears it, the bit stays set, so no event is lost to a clear.

Every table entry a lookup reads carries parity. A stride or range row is read
whole, so a key that reads a row with any bad part, or any other entry with
bad parity, gets ``res_error`` (see Results). Of the column metadata (priority
and rule index of each column) a key reads one entry per block: that of the
lowest-numbered column of the block that matches the key and holds a committed
rule. A bad entry of any other column leaves the key's result unchanged. The
block also reads every table entry in turn in cycles with no key and no
command work (scrub). Each error found by a key or by the scrub is reported to
the error log with the table, row and part. The log holds 16 entries and
ERR_INFO shows the oldest.

The scrub reads a label-table entry only between the commands that use its
prefix engine (see Ways back to good parity), and only for a label in use,
because the entry of a free label holds nothing. A bad entry is reported as
table 31 or 32 with the label as its row.

Every key reads, in every group of both prefix engines, the two buckets
that its address selects under that group's length, whatever the group's
family and whether or not the group is in use, and it reads every stash
entry. A bad slot in any bucket or stash entry that a key reads therefore
flags the key, also when the group belongs to the other family.

A report that equals an entry in the log, or a report still waiting to enter
it, is a repeat and is dropped without being counted. So the log never holds
the same table, part and row twice, and a row that is read by every key
cannot keep a rarely read bad row out of the log. Once the host has popped an
entry, the next report of that row is logged again. Every other report is
logged unless one of these drops it, and each such drop adds one to
ERR_OVERFLOW:

* the log is full when the report reaches it;
* the report loses arbitration, which happens when the unit that found it
  still has a different report waiting for the log. Up to ten reports can
  arrive in one cycle and the log takes one per cycle;
* the report meets a different one still waiting in its prefix manager. A
  prefix manager holds one label-table report until the pipeline advances,
  so while results are held a second one (two commands refused on bad
  label-table entries, or a scrub read beside a command's report) drops one
  of the two. A command's report replaces a waiting scrub report, and a
  scrub report is dropped while any report waits. A report equal to the one
  waiting is a repeat. The manager does not see the log, so a report dropped
  here is counted even when it equals a log entry.

When a unit finds several errors in one slot, it reports one of them, the
first after the one it reported last in its own order of tables, parts,
blocks or entries, and the next read reports the next. So an error that
stays bad cannot keep another error of the same unit out of the log.

Two cases at one edge are left open, because a dropped report comes back:

* a report that reaches a full log in the cycle in which an ERR_POP takes
  effect is either logged or dropped and counted;
* a report of the entry that an ERR_POP removes in that same cycle is either
  dropped as a repeat or logged again.

A drop counted in the cycle in which a write clears ERR_OVERFLOW is either
lost or counted after the clear. A count that is nonzero just after a clear
has changed from the cleared value, so it sets bit 3 even when it equals the
count before the clear. A dropped report is not lost for good, because the
next key or scrub read of that row reports it again. A parity error never
stops or fails a command except TABLE_ERROR above. Table numbers:

.. list-table::
   :header-rows: 1

   * - table
     - number
     - row
   * - code stride
     - 0
     - {EtherType code, protocol code}
   * - SIP label, DIP label strides
     - 1, 2
     - label
   * - small-field strides 0 to 4
     - 3 to 7
     - slice value
   * - MAC strides 0 to 10
     - 8 to 18
     - slice value
   * - sport high, sport low, dport high, dport low
     - 19 to 22
     - port byte
   * - SIP, DIP buckets
     - 23, 24
     - {group, table, bucket}, part = slot
   * - SIP, DIP stash
     - 25, 26
     - entry
   * - EtherType, protocol map
     - 27, 28
     - entry, part 0 = valid bit and value, part 1 = reference count
   * - action store
     - 29
     - column
   * - rule table, SIP and DIP label tables
     - 30 to 32
     - rule index or label
   * - column metadata
     - 33
     - column

A row part (see Part layout below) that holds no committed rule is rewritten
as zeros with fresh parity by the next command that writes that row, which
clears a bad bit there. Otherwise every command write flips the parity bit of
a part only for the bits it changes, so a bad bit stays flagged until the part
is healed (Free-column heal), repaired (Repair of a row part) or every rule of
the part has been deleted, modified or moved out and the part is rewritten.

A column pass (the step of an insert, modify or move that writes a column in
every row) sets every column that is neither valid nor its own target to
zeros. A column that has been free since the last column pass therefore holds
zeros in every row unless a bit flipped there. A column freed after the last
pass (by a delete, or as the old column of a modify, move or shift) keeps its
old bits until the next pass.

Free-column heal
~~~~~~~~~~~~~~~~

Each entry added to the error log for a stride or range part (tables 0 to 22)
queues a heal of that part. Up to four heals wait; a heal queued while four
wait is dropped, and its part is healed only when it is logged again. When no
command executes, the engine takes the oldest heal before it dequeues the next
command, but while a command waits at most one heal runs between two commands.
A heal reads the logged row in one update slot and writes it back in a later
one with that part changed as follows:

* when the part holds a committed rule, every column of the part whose
  committed-valid bit is clear is set to zeros. Clearing a column that has
  been free since the last column pass does not change the parity bit, so a
  bad bit there is healed. For a column freed after the last pass the parity
  bit is flipped once for each bit cleared, so a bad bit there stays flagged,
  as does a bad bit in a column holding a rule or in the parity bit itself;
* when the part holds no committed rule, it is written as zeros with parity 0,
  which heals it whatever bit was bad.

The other parts of the row are written back with their data and parity as
read. A heal never changes a bit of a column holding a rule, so no lookup
result changes except ``res_error``: a key that reads the row behind the write
slot sees the healed part, a key ahead of it the part as it was. A part is
healed once for each time it is added to the log. Heal slots are update slots
and follow the same spacing, so ``key_ready`` stays high in at least 7 of
every 8 cycles while heals and commands run. While a heal runs, STATUS bit 1
(busy) is set and the command queue waits. A heal takes two update slots and
keeps the engine busy for at most 40 cycles at full key load.

Part layout
~~~~~~~~~~~

A stride or range row is cut into parts of 128 data bits, each with one
even-parity bit (the XOR of the part's data bits, so a part of zeros has
parity 0). Column *c* of a table with *k* bits per column holds row bits
*k·c* to *k·c + k - 1*, with bit *j* of its code in row bit *k·c + j*, and part
*p* holds row bits *128p* to *128p + 127*. The code bits are those of the
column pass: a high range code is 111, 100, 001, 010 or 000 as its bits 2 to
0; a low range code has bit 1 for "row at or below the upper bound's low byte"
and bit 0 for "row at or above the lower bound's low byte".

.. list-table::
   :header-rows: 1

   * - tables
     - bits per column
     - parts, full build
     - parts, reduced build
     - columns of part *p*
   * - 0 to 7 (code, SIP and DIP label, small 0 to 4)
     - 1
     - 8
     - 2
     - *128p* to *128p + 127*
   * - 8 to 18 (MAC 0 to 10)
     - 1
     - 2
     - 1
     - *128p* to *128p + 127* of the MAC-block columns (reduced build: part 0
       holds the 64 columns 0 to 63)
   * - 19, 21 (sport high, dport high)
     - 3
     - 24
     - 6
     - floor(*128p* / 3) to floor((*128p* + 127) / 3)
   * - 20, 22 (sport low, dport low)
     - 2
     - 16
     - 4
     - *64p* to *64p + 63*

In the high range tables a column whose three bits cross a part boundary
belongs to both parts. These are the columns *128m + 42* (in parts *3m* and
*3m + 1*) and *128m + 85* (in parts *3m + 1* and *3m + 2*). For example part 1
holds columns 42 to 85: column 42 has code bits 1 and 0 in part 0 (row bits
127 and 126) and code bit 2 in part 1 (row bit 128).

The rows of tables 0 to 4 and 8 to 15 are 0 to 511; the rows of tables 5 to 7,
16 to 18 and 19 to 22 are 0 to 255.

Repair of a row part
--------------------

A part whose bad bit sits in a column holding a rule keeps its error, because
column passes only flip parity for the bits they change. The host holds every
rule's spec, so it can have the engine rebuild such a part. The engine
accepts the rebuilt part only if it differs from the part as stored in exactly
one bit, parity bit included, so a spec that differs from the stored part in
more than one bit is never sealed under good parity.

* REPAIR_OPEN (opcode 6) names the part in CMD_TARGET, in the layout of
  ERR_INFO (table 29:24, part 20:16, row 11:0), so a log entry can be copied
  into it. The engine clears its part accumulator and records which columns
  of the part hold committed rules; these columns are owed. The rule index,
  priority, action and spec are not used.
* REPAIR_RULE (opcode 7) supplies one committed rule of the open part: its
  rule index and spec. The rule must be committed in a column of the part, and
  the spec must agree with what the engine's own tables hold for the rule: the
  label of each address prefix (found by probing the prefix engine; a /0
  prefix and a prefix the engine does not hold have label 0), the EtherType and
  protocol codes (a wildcard or the value's entry in the value map) and the MAC
  flag (a nonzero DMAC or SMAC mask). The engine then computes that column's
  bits in the logged row exactly as a column pass would and puts them into the
  accumulator. For a label table it first builds the cover vector of the rule's
  prefix, as a pass does. Priority and action are not used. A rule can be
  supplied again, for example after MISMATCH, and its bits are then replaced.
* When no column is owed any more, the same command goes on to the write step:
  the engine reads the row, compares the rebuilt part (the accumulator, in
  which free columns are zeros, with fresh parity) with the part as read, and
  writes the row back with the rebuilt part only if the two differ in exactly
  one bit, parity bit included. Columns freed after the last column pass are
  left out of the data compare, and their bits as read are counted into the
  parity bit of the part as read. The other parts of the row are written with
  their data and parity as read. The status is then OK and the repair is
  closed. Otherwise the status is MISMATCH, nothing is written and the repair
  stays open, with nothing owed. A part that already reads good therefore
  always gets MISMATCH. REPAIR_OPEN of a part that holds no committed rule goes
  to the write step at once, with a part of zeros.

The one-bit rule refuses a spec that differs from the stored part in two or
more bits of the part. Note that a spec that differs in exactly one bit is
accepted when the fault sat in that same bit, in the parity bit or in a column
freed after the last pass, because these cases cannot be told apart from a
single flipped bit.

The write is hitless: a key whose slot is ahead of the write slot sees the
part as it was (flagged), a key behind it the repaired part, so a key accepted
after the OK status is posted sees the repaired part. Nothing else changes
for any key.

While a repair is open, STS_COLUMN of every REPAIR_OPEN and REPAIR_RULE status
gives the lowest owed column of the part (bit 31 set, 9:0 the column). When no
column is owed or no repair is open, STS_COLUMN reads 0, and so it does for
every other status.

Only one repair is open at a time. Insert, modify, delete, move, REBUILD_RULE
and REBUILD_LABEL close an open repair when they are dequeued, whatever their
status, without writing anything. REPAIR_OPEN closes the open repair and then
opens its own (it stays closed when REPAIR_OPEN is rejected). Counter reads,
REPAIR_RULE and commands rejected with BAD_OPCODE leave it open. A reset closes
it. A free-column heal does not affect an open repair.

Status codes of REPAIR_OPEN, in the order in which they are checked:

.. list-table::
   :header-rows: 1

   * - code
     - when
   * - BAD_INDEX
     - the table is not 0 to 22, or the part or row is outside that table
       (Part layout)
   * - REPAIR_OWED
     - the part holds a committed rule, so the repair opens with its
       columns owed
   * - OK, MISMATCH
     - the part holds no committed rule: result of the write step

Status codes of REPAIR_RULE, in the order in which they are checked:

.. list-table::
   :header-rows: 1

   * - code
     - when
   * - BAD_INDEX
     - rule index not below ``NumRules``
   * - TABLE_ERROR
     - the rule's rule-table entry reads with bad parity
   * - ABSENT
     - the rule does not exist
   * - BAD_SPEC
     - the spec is rejected as for an insert
   * - NO_REPAIR
     - no repair is open, or the rule's column is not one of the part's
       columns holding a committed rule, or that column's metadata does not
       name the rule
   * - SPEC_DIFFER
     - EtherType code, protocol code or MAC flag disagree, then the labels
   * - TABLE_ERROR
     - the cover scan of a label-table repair read a bucket with bad parity
   * - REPAIR_OWED
     - the column was taken and columns are still owed
   * - OK, MISMATCH
     - the column was taken and nothing is owed: result of the write step

Every status but REPAIR_OWED, OK and MISMATCH leaves the accumulator and the
owed columns as they were.

Finding the rules of a part
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The columns of a part follow from Part layout. For each column *c*, the host
writes *c* to COLUMN_SELECT and reads COLUMN_INFO: bit 31 tells whether the
column holds a committed rule and bits 25:16 give its rule index. The host can
also just follow STS_COLUMN: after each status it reads the metadata of the
owed column and supplies that rule next.

Example
~~~~~~~

In the reduced build the log holds ERR_INFO 0x9401_0035: table 20 (sport low),
part 1, row 0x35. Part 1 holds columns 64 to 127, and columns 70 and 100 hold
rules 12 and 40. The host repairs it with three commands:

.. list-table::
   :header-rows: 1

   * - step
     - host
     - STS_INFO code
     - STS_COLUMN
   * - 1
     - CMD_TARGET = 0x1401_0035, CMD_OP = 0x0000_0006, CMD_PUSH
     - 14 (REPAIR_OWED)
     - 0x8000_0046 (column 70)
   * - 2
     - COLUMN_SELECT = 70, COLUMN_INFO reads rule 12; stage rule 12's spec,
       CMD_OP = 0x000C_0007, CMD_PUSH
     - 14 (REPAIR_OWED)
     - 0x8000_0064 (column 100)
   * - 3
     - COLUMN_SELECT = 100, COLUMN_INFO reads rule 40; stage rule 40's spec,
       CMD_OP = 0x0028_0007, CMD_PUSH
     - 0 (OK)
     - 0x0000_0000

Had rule 40's spec carried a stale port range, step 3 would have returned
MISMATCH with nothing written, and the host could supply rule 40 again with
the right spec.

Cost
~~~~

The counts below are in update slots, each at most 8 cycles apart at full key
load, plus a few cycles of bookkeeping per command.

.. list-table::
   :header-rows: 1

   * - command
     - update slots
   * - REPAIR_OPEN
     - none, or 2 for the write step when nothing is owed
   * - REPAIR_RULE
     - 1 probe per address with a nonzero prefix length, 32 for the cover
       scan of a label table, 1 accumulate, 2 for the write step after the
       last owed column
   * - heal
     - 2

Rebuild of rule and label entries
---------------------------------

The rule table and the two label tables are read by commands before they
change anything, so an entry with bad parity fails a command with TABLE_ERROR
(a delete of such a rule too). The host rebuilds the entry from the spec it
holds and can then delete the rule or keep it. Like a part repair, a rebuilt
entry with fresh parity is written only if it differs from the stored entry in
exactly one bit, parity bit included; otherwise the status is MISMATCH and
nothing is written, so an entry that reads good always gets MISMATCH.

REBUILD_RULE (opcode 8) rebuilds the rule-table entry of the rule index from
the staged spec. The entry holds the rule's column, priority, the labels of
its two prefixes, its EtherType and protocol codes and its MAC flag. The
engine derives them as follows:

* column and priority from the column metadata: the committed column whose
  metadata names the rule index (the same as COLUMN_INFO), found by a scan of
  one block of 64 columns per cycle;
* each label by probing the prefix engine with the spec's prefix (label 0 for
  a /0 prefix or a prefix the engine does not hold);
* each code by comparing the spec's value with the value map (wildcard, or the
  code of the value's entry);
* the MAC flag from the DMAC and SMAC masks.

A rule index with no committed column derives the empty entry, so a deleted
rule whose entry reads bad is rebuilt as empty. Priority and action of the
command are not used. Column and priority are only as good as the metadata
they come from, so the command ends with TABLE_ERROR and writes nothing when
the metadata entry (table 33) reads bad in the column that the scan finds, or
in the committed column named by a stored entry whose valid bit is set. The
latter is checked because a bad bit in a rule index keeps the scan from
finding the rule. Status codes in the order checked: BAD_INDEX (rule index
not below ``NumRules``), BAD_SPEC, TABLE_ERROR, then OK or MISMATCH. Cost: at
most 16 cycles of metadata scan, one probe slot per address with a nonzero
prefix length, and a few cycles.

REBUILD_LABEL (opcode 9) rebuilds a label-table entry. CMD_TARGET names table
31 (SIP label table) or 32 (DIP label table) and, in its row field, the label
(1 to 511); the part field is not used. The spec's SIP (table 31) or DIP
(table 32) value and mask name the labelled prefix, and the other fields are
checked as for an insert but not used. The engine counts the valid rule-table
entries that hold this label for that address, one entry per cycle
(``NumRules`` + 2 cycles, 1,026 at full size), and the prefix manager rewrites
the label-table entry from this count and the prefix's location found by a
probe, under the exactly-one-bit rule above. Status codes in the order checked:

.. list-table::
   :header-rows: 1

   * - code
     - when
   * - BAD_INDEX
     - table not 31 or 32, or label 0 or above 511
   * - BAD_SPEC
     - the spec is rejected as for an insert, or that address has prefix
       length 0
   * - TABLE_ERROR
     - a rule-table entry read with bad parity during the count (rebuild it
       first with REBUILD_RULE)
   * - OK, MISMATCH
     - result of the prefix manager's rebuild

Ways back to good parity
------------------------

Every entry that can read bad has a way back to good parity through commands,
or the block rewrites it on its own, so no bad entry is left that only a
reset clears. The host learns of a bad entry from ERR_INFO and knows it is
gone when the scrub stops reporting it. The table gives the way back for each
table, by its number in ERR_INFO.

.. list-table::
   :header-rows: 1

   * - table
     - what the host does
     - what the block does
     - what the host sees
   * - stride and range row parts (0 to 22), free columns only
     - nothing
     - rewrites the free columns of the part as zeros, flipping parity for
       each bit it clears
     - the entry is not logged again
   * - stride and range row parts (0 to 22), committed columns
     - REPAIR_OPEN (6) with CMD_TARGET from ERR_INFO, then REPAIR_RULE (7)
       with the spec of each committed rule of the part; or delete, modify or
       move every rule of the part
     - rebuilds the part and writes it only if it differs from the part as
       read in exactly one bit
     - OK when the part is written; REPAIR_OWED (14), NO_REPAIR (13) or
       MISMATCH (15) otherwise
   * - SIP and DIP buckets (23, 24), stash entries (25, 26) that a label
       uses
     - deletes or modifies every rule whose prefix is stored in the entry
       (the prefix of the logged group that hashes to the logged bucket)
     - never chooses, moves or overwrites a bad entry, and zeroes it once no
       label-table location points at it, which the release of the prefix's
       last rule does
     - OK for each release
   * - SIP and DIP stash entries (25, 26) that no label uses
     - nothing; a command that uses the prefix engine of that field (below)
       has it zeroed sooner, and REBUILD_LABEL (9) of any label of that
       field's table does so without changing anything else
     - zeroes the entry at the start of the next command that uses that
       prefix engine, before the command's own work there; until then every
       key gets ``res_error``
     - the entry is not reported after the zeroing
   * - rule table (30)
     - REBUILD_RULE (8) with the rule index and its spec, or delete of the
       rule
     - derives the entry from the spec and the engine's own tables and
       writes it only if it differs from the stored entry in exactly one bit
     - OK, or MISMATCH (15)
   * - SIP and DIP label tables (31, 32)
     - REBUILD_LABEL (9) with CMD_TARGET naming the table and the label
     - rebuilds the reference count from the rule table and the location by
       a probe, and writes the entry only if it differs from the stored entry
       in exactly one bit
     - OK, or MISMATCH (15)
   * - EtherType and protocol maps (27, 28), entry no rule refers to
     - nothing
     - zeroes the entry in the cycle after the advance that reports it, so
       the key of the next advance can still get ``res_error`` and the entry
       can be reported once more, as a repeat
     - the entry is not reported after that
   * - EtherType and protocol maps (27, 28), entry rules refer to
     - modifies, or deletes and inserts again, every rule with an exact
       match on that field
     - never hits or reuses a bad entry when a rule takes a value, so each
       modify moves its rule to a good entry, and zeroes the bad entry at its
       last release
     - OK; MAP_FULL when no good entry is free for the value, in which case
       the rules are deleted first and inserted again
   * - EtherType and protocol maps (27, 28), part 1
     - nothing
     - keeps each reference count twice, each copy with a parity bit, and
       rewrites the bad copy from the other in the cycle after a key or the
       scrub reports it; a take or release of the entry rewrites both copies
       first
     - the entry is not reported after the rewrite
   * - action store (29), column without a committed rule
     - nothing
     - zeroes the entry in an idle cycle soon after the scrub reports it
     - the entry is not reported again
   * - action store (29), committed column
     - modifies the rule (the column is found with COLUMN_SELECT and
       COLUMN_INFO), or deletes it
     - writes the action into a new column; the old column is freed and then
       zeroed as above. A move copies the entry with its bad parity.
     - OK
   * - column metadata (33), column without a committed rule
     - nothing
     - zeroes the entry a few cycles after its report, unless a command has
       then written metadata that it has not committed yet; the entry is then
       zeroed after a later report
     - the entry is not reported again
   * - column metadata (33), committed column
     - modifies or moves the rule (its index and priority are those shown by
       COLUMN_INFO for the logged column, or one bit away from them), or
       deletes it
     - writes the metadata of the rule's new column with fresh parity; the
       old column is freed and then zeroed as above
     - OK

A stash entry can only be rewritten in an update slot of its prefix engine,
and the block issues those only for a command that uses that engine. An
insert, modify, REPAIR_RULE or REBUILD_RULE uses it when its spec has a
nonzero prefix length in that field, a delete or modify when the rule holds a
label of that field, and a REBUILD_LABEL (its spec must have a nonzero prefix
length there) when it names that field's table, each once it has passed the
checks that come before. A REBUILD_LABEL of a label whose entry reads good
gives MISMATCH and writes nothing. The zeroing comes first, so an insert whose
cover scan would have failed on the bad entry is not refused for it. Moves,
counter reads and REPAIR_OPEN do not use a prefix engine.

While the valid bit or value of a value-map entry is bad (part 0) every key
gets ``res_error``, because a damaged value could give any key a wrong code. A
value whose entry is bad takes a second entry when a rule is inserted with it,
so MAP_FULL can come earlier than the rule set alone would give until the bad
entry is released. A bad
reference count never flags a key, because no key reads it.

The column metadata of a column is written with fresh parity by every command
step that places a rule in the column (insert, modify, move, and the shifts
and evictions they cause). A column that gets metadata is committed by the
same command, and a heal of a free column waits from the metadata write until
that commit, so a heal never zeroes a column that is about to hold a rule.
Placement passes over a block with a bad metadata entry in a committed
column, and every shift and eviction reads the entry of the column it moves
just before the move and ends the command with TABLE_ERROR when it reads bad
(Placement), so a shift or eviction never copies a bad entry under fresh
parity. A shift also rewrites the moved rule's rule-table entry with the new
column. When that entry reads bad it is written with bad parity, so it stays
flagged and REBUILD_RULE can rebuild it. REBUILD_RULE ends with TABLE_ERROR
and writes nothing when the metadata entry of the rule's column reads bad.

Dual-lane build
---------------

The dual-lane build (``NumLanes`` = 2) classifies a beat of up to two keys per
clock against one rule set, for a port that needs more than one key per clock.
Both keys of a beat are matched against the same rules, with the latency and
the behaviour under commands of the single-lane build, and a hit in either
lane counts for its rule. BUILD reads the lane count. Everything in this
document holds for the dual-lane build with a beat in place of a key, except
where this section says otherwise.

Ports
~~~~~

The key and result ports below replace those of the port table, and every
other port is unchanged. Lane *k* of a packed port sits above lane *k*-1, so
lane 0 is in the low bits. The single-lane build has the same ports with one
lane and without ``key_lane_valid`` and ``res_lane_valid``, whose lane 0 is
implied by the handshake.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - key_valid, key_ready
     - in, out
     - 1
     - key beat handshake
   * - key_lane_valid
     - in
     - 2
     - bit *k* set when lane *k* holds a key
   * - key_tag
     - in
     - 2 x 8
     - tag of each lane, returned with its result
   * - key
     - in
     - 2 x 464
     - key of each lane, ``esn_key_t``
   * - res_valid, res_ready
     - out, in
     - 1
     - result beat handshake
   * - res_lane_valid
     - out
     - 2
     - lanes of the beat that hold a result
   * - res_tag
     - out
     - 2 x 8
     - tag of each lane's key
   * - res_hit, res_error
     - out
     - 2
     - per lane, as ``res_hit`` and ``res_error``
   * - res_rule
     - out
     - 2 x 10
     - per lane, as ``res_rule``
   * - res_action
     - out
     - 2 x 32
     - per lane, as ``res_action``

The beats follow these rules:

* One transfer on ``key_valid`` and ``key_ready`` moves one beat. Bit 0 of
  ``key_lane_valid`` must be set in every beat. A beat with lane 1 alone is a
  protocol error, which the testbench's checker flags.
* The key and tag of an empty lane are ignored.
* Every key beat yields exactly one result beat, in the order the beats were
  accepted, and ``res_lane_valid`` equals the ``key_lane_valid`` of that beat.
  Within a beat, lane 0 counts as accepted before lane 1.
* Every field of an empty result lane reads 0.
* Latency is 15 cycles in both lanes, as in the single-lane build. With no
  command running ``key_ready`` is high in every cycle, and while commands
  run back to back it is high in at least 7 of every 8 cycles, counted in
  beats (Throughput).
* The two keys of a beat always see the same rule set, so the consistency
  rules (Consistency with traffic) hold per beat.

Copies and errors
~~~~~~~~~~~~~~~~~

Every table that keys read from a macro has one copy per lane: the stride
and range tables (0 to 22), the bucket tables (23, 24) and the action store
(29). Lane *k* reads copy *k*. Commands write every copy with the same data,
and a command that reads a table reads every copy and takes, part by part
(stride or range part, bucket slot, action entry), the first copy that reads
good. So a part that is bad in one copy is never carried into the other copy
by a command. The other tables have one copy, which both lanes read.

A key that reads a bad part in its own lane's copy gets ``res_error`` with the
default action, no hit and rule 0, exactly as in the single-lane build. The
other lane's key of the same beat is judged on its own copy. The error is
logged and raises the interrupt as in Interrupt and error log.

The copy bit of ERR_INFO names the copy whose read found the error (the lane
of the key, or the copy the scrub read), and it is 0 for tables with one copy.
Reports of the two copies of one part are different entries for the repeat
filter, so the log can hold both. ERR_OVERFLOW and its drop rules are
unchanged.

Copy heal
~~~~~~~~~

In the dual-lane build every report of a copied table, from a key or from the
scrub, asks for a heal of that part, whether the report is logged, dropped as
a repeat or dropped by a full log. This replaces the free-column heal of the
single-lane build, which is queued only by new log entries:

* at most one request is taken per cycle, and a request that loses comes back
  with the next read of that row;
* up to four heals wait; a request for a part that is waiting or being healed,
  or that finds four waiting, is dropped;
* heals run between commands as in Free-column heal, with the same slot
  spacing, and at most one runs between two commands while a command waits;
* a heal reads the part in every copy. For a stride or range part it clears
  the free columns of each copy as in Free-column heal, and then writes, part
  by part, the first copy whose healed part reads good to every copy. For a
  bucket slot or an action entry it writes the first copy that reads good, as
  read, to every copy, and writes nothing when none reads good;
* when a heal leaves the part good in every copy, whether the cleared free
  columns or the other copy made it good, every log entry of that table,
  part and row (either copy) is marked healed, which ERR_INFO bit 30 shows.
  A bucket slot or an action entry is marked only when the heal wrote a copy
  that read bad from one that read good;
* when the part still reads bad in every copy after its heal, no further heal
  of it is queued until the host pops a log entry with the same table, part
  and row. Up to four such parts are held back, and a fifth is healed again
  on each report, which rewrites the same data.

An entry with bit 30 set needs no command, because the part already holds the
good copy's data, and it can simply be popped. A part bad in every copy needs
the usual repair (Repair of a row part), and popping its entry lets the block
try a heal of it again. A heal never changes a bit of a column holding a rule,
so no lookup result changes except ``res_error``.

Repair in the dual-lane build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The final step of a part repair compares the rebuilt part with each copy. It
writes the rebuilt part to every copy, and posts OK, when each copy either
equals it or reads bad and differs from it in exactly one bit, and at least
one copy differs. Otherwise it writes nothing and posts MISMATCH. So a part
bad in one copy only is repaired with OK, and a stale spec is still refused.

Counters in the dual-lane build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane has its own pair of partial counts, one per slot parity, and a hit
in lane *k* is counted in lane *k*'s part of its slot's parity. A counter read
takes, at each of its two points, the part of that parity in every lane and
returns the sum, and a read with clear clears each of them at that point. The
rules of Counters hold with the hits of both lanes: no hit is lost or counted
twice, and the sum of all reads with clear plus a final read equals the hits
of both lanes. An empty lane counts nothing.

Reset
-----

There is one clock and one reset. While ``rst_n`` is low every output is held
at its reset value: ``key_ready``, ``res_valid``, ``irq``, every AXI ready and
valid output low. The block leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. From the next cycle the AXI slave takes requests and
the registers read their reset values. AWREADY and WREADY first rise in the
cycle after that, so a write offered in that first cycle is accepted one cycle
later, as a read is. All rules, queues, counters, logs and the default action
are cleared by a reset. The block then clears its tables, and ``key_ready``
first rises at most 300 cycles after ``rst_n`` rises.
Commands pushed before then wait in the queue. A key or a result in flight
when ``rst_n`` falls is lost, and a pending AXI transaction is dropped without
a response.
