// PART REPAIR, HEAL, REBUILDS AND THE ERROR LOG
`include "esn_fault_repair.svh"

localparam logic [11:0] RepRegCmdDequeued = 12'h020;
localparam logic [11:0] RepRegCmdTarget = 12'h0D4;
localparam logic [11:0] RepRegStsSeq = 12'h104;
localparam logic [11:0] RepRegStsPop = 12'h118;
localparam logic [11:0] RepRegStsColumn = 12'h11C;

// An EtherType and a protocol that no rule names, so their keys read the
// code row of the two 'anything else' codes.
localparam logic [EthTypeW-1:0] RepEthOther = 16'h88B5;
localparam logic [ProtoW-1:0] RepProtoOther = 8'h2F;
localparam int unsigned RepOtherRow = 32'({EthCodeOther, ProtoCodeOther});
localparam int unsigned RepRuleEntryW = 58;
localparam int unsigned RepLabelEntryW = 28;

// WATCH OF FLAGGED RESULTS
// Keys accepted after rep_since are checked. With RepExpectReaders a key must
// get res_error exactly when it reads one of rep_rows that the model holds
// bad; with RepExpectClean no key may get res_error.
typedef struct {
  int unsigned table_id;
  int unsigned row;
} rep_row_t;

localparam int unsigned RepExpectNone = 0;
localparam int unsigned RepExpectReaders = 1;
localparam int unsigned RepExpectClean = 2;

rep_row_t        rep_rows[$];
esn_key_t        rep_key[$];
longint unsigned rep_key_cycle[$];
int unsigned     rep_expect;
longint unsigned rep_since;
int unsigned     rep_flagged;
int unsigned     rep_clean_readers;
bit              rep_watch_on;
bit              rep_loose;  // only readers of a bad row are checked, others may be flagged
int unsigned     rep_bucket_length;  // prefix length of the group of a watched bucket
int unsigned     rep_bucket_table;

function automatic bit rep_eth_held(input logic [EthTypeW-1:0] value);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid && model.rules[i].spec.ethertype_mask == 16'hFFFF &&
        model.rules[i].spec.ethertype_value == value)
      return 1;
  return 0;
endfunction

function automatic bit rep_proto_held(input logic [ProtoW-1:0] value);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid && model.rules[i].spec.proto_mask == 8'hFF &&
        model.rules[i].spec.proto_value == value)
      return 1;
  return 0;
endfunction

// The key's address hits a labelled prefix of its field.
function automatic bit rep_labelled(input esn_key_t k, input int unsigned field);
  /* verilator no_inline_task */
  esn_spec_t        s;
  logic [AddrW-1:0] address;
  logic [AddrW-1:0] value;
  logic [AddrW-1:0] mask;
  address = (field == 0) ? k.sip : k.dip;
  /* verilator unroll_disable */
  foreach (model.rules[i]) begin
    if (!model.rules[i].valid) continue;
    s = model.rules[i].spec;
    if (!s.key_type_mask || s.key_type_value != k.key_type) continue;
    value = (field == 0) ? s.sip_value : s.dip_value;
    mask = (field == 0) ? s.sip_mask : s.dip_mask;
    if (mask != '0 && ((address ^ value) & mask) == '0) return 1;
  end
  return 0;
endfunction

function automatic logic [8:0] rep_key_slice(input esn_key_t k, input int unsigned stride);
  /* verilator no_inline_task */
  esn_spec_t  s;
  logic [8:0] value;
  logic [8:0] mask;
  s = '0;
  s.policy_value = k.policy;
  s.key_type_value = k.key_type;
  s.in_port_value = k.in_port;
  s.vlan_value = k.vlan;
  s.pcp_value = k.pcp;
  s.dscp_value = k.dscp;
  small_slice(s, stride, value, mask);
  return value;
endfunction

function automatic bit rep_reads_row(input esn_key_t k, input int unsigned table_id,
                                     input int unsigned row);
  /* verilator no_inline_task */
  case (table_id)
    0: begin
      if (row != RepOtherRow) fail($sformatf("code row %0d cannot be predicted from a key", row));
      return !rep_eth_held(k.ethertype) && !rep_proto_held(k.proto);
    end
    1, 2: begin
      if (row != 0) fail($sformatf("label row %0d cannot be predicted from a key", row));
      return !rep_labelled(k, table_id - 1);
    end
    3, 4, 5, 6, 7: return int'(rep_key_slice(k, table_id - 3)) == row;
    23: begin
      logic [AddrW-1:0] masked;
      if (k.key_type) return 0;
      masked = {96'b0, k.sip[31:0]} & ipv4_mask(rep_bucket_length);
      return int'(esn_pfx_pkg::pfx_hash(masked, 1'(rep_bucket_table % 2))) == int'(row % NumBuckets);
    end
    25, 26, 27, 28: return 1;
    33: begin
      // the key reads the metadata of the first column of its block that
      // matches it and holds a committed rule
      int unsigned first;
      first = (row / BlockCols) * BlockCols;
      for (int unsigned c = first; c < row; c++)
        if (model.column_committed(c) && rule_matches(model.rules[model.column_rule[c]].spec, k))
          return 0;
      return model.column_committed(row) &&
             rule_matches(model.rules[model.column_rule[row]].spec, k);
    end
    29: begin
      ref_result_t r;
      r = model.classify(k);
      return r.hit && model.column_of(r.rule) == int'(row);
    end
    19: return int'(k.sport[15:8]) == row;
    20: return int'(k.sport[7:0]) == row;
    21: return int'(k.dport[15:8]) == row;
    22: return int'(k.dport[7:0]) == row;
    default: fail($sformatf("table %0d has no key rule here", table_id));
  endcase
  return 0;
endfunction

task automatic rep_watch();
  /* verilator no_inline_task */
  esn_key_t        k;
  longint unsigned accepted;
  bit              reads;
  bit              bad;
  forever begin
    @(posedge clk);
    if (!rst_n || !rep_watch_on) begin
      rep_key.delete();
      rep_key_cycle.delete();
      continue;
    end
    if (res_valid && res_ready) begin
      if (rep_key.size() == 0) fail("repair watch: result with no key");
      k = rep_key.pop_front();
      accepted = rep_key_cycle.pop_front();
      if (accepted > rep_since && rep_expect != RepExpectNone) begin
        reads = 0;
        bad = 0;
        /* verilator unroll_disable */
        foreach (rep_rows[i])
          if (rep_reads_row(k, rep_rows[i].table_id, rep_rows[i].row)) begin
            reads = 1;
            if (model.row_bad(rep_rows[i].table_id, rep_rows[i].row)) bad = 1;
          end
        if (res_error) rep_flagged++;
        else if (reads) rep_clean_readers++;
        if (rep_expect == RepExpectReaders && res_error != bad && !(rep_loose && res_error))
          fail($sformatf("key accepted at cycle %0d %s a bad row but res_error is %0b\n  key %s",
                         accepted, bad ? "reads" : "does not read", res_error, key_text(k)));
        if (rep_expect == RepExpectClean && res_error)
          fail($sformatf("key accepted at cycle %0d flagged after its rows were repaired\n  key %s",
                         accepted, key_text(k)));
      end
    end
    if (key_valid && key_ready) begin
      rep_key.push_back(key);
      rep_key_cycle.push_back(cycle);
    end
  end
endtask

task automatic rep_expect_from_now(input int unsigned expect_kind);
  /* verilator no_inline_task */
  rep_expect = expect_kind;
  rep_since = cycle;
  rep_flagged = 0;
  rep_clean_readers = 0;
endtask

task automatic rep_run(input int unsigned cycles, input string what);
  /* verilator no_inline_task */
  bit any_bad;
  run_cycles(cycles);
  any_bad = 0;
  /* verilator unroll_disable */
  foreach (rep_rows[i]) if (model.row_bad(rep_rows[i].table_id, rep_rows[i].row)) any_bad = 1;
  if (rep_expect == RepExpectReaders && any_bad)
    require(rep_flagged > 0, $sformatf("%s: no key was flagged", what));
  if (rep_expect != RepExpectNone && rep_rows.size() > 0 && !(rep_expect == RepExpectReaders && any_bad))
    require(rep_clean_readers > 0, $sformatf("%s: no key read a watched row", what));
  $display("%s: %s, %0d flagged, %0d clean readers", test_name, what, rep_flagged,
           rep_clean_readers);
endtask

// SETUP
task automatic rep_setup();
  /* verilator no_inline_task */
  start_up();
  set_default_action({16'hDEF1, seed[15:0]});
  gen.new_palette(NumGroups);
  host.write(RegIrqStatus, 32'hF);
  host.write(RegIrqEnable, 32'h2);
  errors_allowed = 1;
  keys.gap_percent = 0;
  sink.ready_percent = 80;
  rep_rows.delete();
  rep_loose = 0;
  rep_watch_on = 1;
  rep_expect = RepExpectNone;
  fork
    rep_watch();
  join_none
endtask

// Plain rules, most with EtherType and protocol wildcards.
function automatic esn_spec_t rep_spec(input int unsigned wild_percent);
  /* verilator no_inline_task */
  esn_spec_t s;
  s = plain_spec();
  if (chance(wild_percent)) begin
    s.ethertype_mask = '0;
    s.ethertype_value = '0;
    s.proto_mask = '0;
    s.proto_value = '0;
  end
  return s;
endfunction

task automatic rep_load(input esn_spec_t specs[$], output int unsigned indices[$]);
  /* verilator no_inline_task */
  logic [PrioW-1:0] prios[$];
  random_indices(specs.size(), indices);
  /* verilator unroll_disable */
  foreach (specs[i]) prios.push_back(PrioW'($urandom_range(65535, 2)));
  load_rules(indices, specs, prios);
  wait_commands();
  /* verilator unroll_disable */
  foreach (indices[i])
    require(model.rules[indices[i]].valid, $sformatf("rule %0d was not loaded", indices[i]));
endtask

task automatic rep_load_plain(input int unsigned count, input int unsigned wild_percent,
                              output int unsigned indices[$]);
  /* verilator no_inline_task */
  esn_spec_t specs[$];
  for (int i = 0; i < count; i++) specs.push_back(rep_spec(wild_percent));
  rep_load(specs, indices);
endtask

// A key that most often hits a rule, with an EtherType and protocol that
// no rule names in other_percent of the keys.
function automatic esn_key_t rep_key_for(input int unsigned other_percent);
  /* verilator no_inline_task */
  esn_key_t k;
  k = live_or_random_key();
  if (chance(other_percent)) begin
    k.ethertype = RepEthOther;
    k.proto = RepProtoOther;
  end
  return k;
endfunction

// Thirty plain rules, and traffic of which half the keys match the rule of
// highest priority.
task automatic rep_start_on_top_rule(output int unsigned rule, output logic [PrioW-1:0] top);
  /* verilator no_inline_task */
  int unsigned indices[$];
  esn_key_t    k;

  rep_setup();
  keys.gap_percent = 20;
  rep_load_plain(30, 60, indices);
  sync_columns();
  rule = indices[0];
  top = 0;
  /* verilator unroll_disable */
  foreach (indices[i])
    if (model.rules[indices[i]].prio > top) begin
      top = model.rules[indices[i]].prio;
      rule = indices[i];
    end
  for (int i = 0; i < 3000; i++) begin
    k = chance(50) ? gen.key_for_spec(model.rules[rule].spec) : rep_key_for(30);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
endtask

// Two rules on a /16 source prefix, the second with its own destination
// port, and a third /16 that keeps the group, so the keys of a released
// prefix still read the bucket. The other rules hold no source prefix, so
// the /16 always finds a group.
task automatic rep_load_slash16(output logic [31:0] address, output esn_spec_t specs[$],
                                output int unsigned indices[$]);
  /* verilator no_inline_task */
  address = {8'($urandom_range(223, 1)), 8'($urandom), 16'd0};
  for (int i = 0; i < 2; i++) specs.push_back(ipv4_spec(address, 16, 0, 0));
  specs[1].dport_lo = 16'd1024;
  specs.push_back(ipv4_spec(address ^ 32'h0001_0000, 16, 0, 0));
  for (int i = 0; i < 20; i++) begin
    esn_spec_t s;
    s = rep_spec(60);
    s.sip_mask = '0;
    s.sip_value = '0;
    specs.push_back(s);
  end
  rep_load(specs, indices);
endtask

// COMMANDS
function automatic logic [31:0] rep_target_word(input esn_target_t t);
  /* verilator no_inline_task */
  return {2'b0, t.table_id, 3'b0, t.part, 4'b0, t.row};
endfunction

function automatic esn_target_t rep_target(input int unsigned table_id, input int unsigned part,
                                           input int unsigned row);
  /* verilator no_inline_task */
  esn_target_t t;
  t.table_id = 6'(table_id);
  t.part = ErrPartW'(part);
  t.row = ErrRowW'(row);
  return t;
endfunction

function automatic esn_cmd_t rep_cmd(input logic [OpcodeW-1:0] opcode, input int unsigned rule,
                                     input esn_spec_t spec, input esn_target_t t);
  /* verilator no_inline_task */
  esn_cmd_t c;
  c = make_cmd(opcode, rule, 0, 0, spec);
  if (rule < NumRules) begin
    c.prio = model.rules[rule].prio;
    c.action = model.rules[rule].action;
  end
  c.target = t;
  return c;
endfunction

// Repair and rebuild commands are pushed and popped here rather than by the
// status poller, because their status carries a column word. CMD_TARGET is
// staged first. The status goes through the common status check. The rule
// set does not change, so the command still counts as a version for the key
// windows.
task automatic repair_cmd(input esn_cmd_t c, output esn_status_e code);
  /* verilator no_inline_task */
  logic [31:0]     info;
  logic [31:0]     seq_word;
  logic [31:0]     column_word;
  esn_sts_t        sts;
  longint unsigned start;
  wait_commands();
  poller_on = 0;
  while (!poller_idle) @(posedge clk);
  c.seq = next_seq;
  cmd_log.push_back({cmd_text(c), " ", target_text(c.target)});
  if (cmd_log.size() > 12) void'(cmd_log.pop_front());
  cmds_pushed++;
  next_seq++;
  host.write(RepRegCmdTarget, rep_target_word(c.target));
  host.push_cmd(c);
  start = cycle;
  forever begin
    host.read(RegStsInfo, info);
    if (info[31]) break;
    if (cycle - start > 4 * UpdateLimit)
      fail($sformatf("no status %0d cycles after %s", 4 * UpdateLimit, cmd_text(c)));
    repeat (4) @(posedge clk);
  end
  host.read(RepRegStsSeq, seq_word);
  host.read(RepRegStsColumn, column_word);
  host.write(RepRegStsPop, 32'h1);
  status_seen++;
  sts = '0;
  sts.seq = seq_word[15:0];
  sts.rule = seq_word[25:16];
  sts.opcode = info[19:16];
  sts.code = esn_status_e'(info[7:0]);
  check_status(c, sts, keys_accepted);
  code = sts.code;

  // STS_COLUMN names the lowest owed column while a repair is open
  if (c.opcode == OpRepairOpen || c.opcode == OpRepairRule) begin
    if (column_word[31] != model.owed_valid())
      fail($sformatf("STS_COLUMN 0x%08h after status %0d, expected a column owed: %0b", column_word,
                     info[7:0], model.owed_valid()));
    if (column_word[31] && int'(column_word[9:0]) != model.next_owed())
      fail($sformatf("STS_COLUMN names column %0d, expected %0d", column_word[9:0],
                     model.next_owed()));
  end else if (column_word != '0) begin
    fail($sformatf("STS_COLUMN 0x%08h after opcode %0d", column_word, c.opcode));
  end
  poller_on = 1;
endtask

// Runs a command through the ordinary path and requires a code.
task automatic rep_plain_cmd(input esn_cmd_t c, input esn_status_e want, input string what);
  /* verilator no_inline_task */
  esn_status_e code;
  run_cmd(c, code);
  require(code == want, $sformatf("%s returned %0d, expected %0d", what, code, want));
endtask

// Reads the metadata of every column into the model, which checks it
// against the rule set.
task automatic sync_columns();
  /* verilator no_inline_task */
  logic [31:0] value;
  string       why;
  ref_column_t seen[NumCols];
  wait_commands();
  /* verilator unroll_disable */
  for (int c = 0; c < NumCols; c++) begin
    host.write(RegColumnSelect, 32'(c));
    host.read(RegColumnInfo, value);
    model.set_column(c, value[31], value[25:16]);
    seen[c] = '{value[31], int'(value[25:16]), value[15:0], 1'b0};
    if (value[31] && model.rules[value[25:16]].prio != value[15:0])
      fail($sformatf("column %0d holds rule %0d with priority %0d, the rule has %0d", c,
                     value[25:16], value[15:0], model.rules[value[25:16]].prio));
  end
  why = model.check_columns();
  if (why != "") fail({"column map: ", why});
  why = model.read_placement(seen);
  if (why != "") fail({"column map: ", why});
endtask

function automatic void rep_committed(input int unsigned table_id, input int unsigned part,
                                      output int unsigned columns[$]);
  /* verilator no_inline_task */
  int unsigned all[$];
  columns.delete();
  part_columns(table_id, part, all);
  /* verilator unroll_disable */
  foreach (all[i]) if (model.column_committed(all[i])) columns.push_back(all[i]);
endfunction

function automatic void rep_all_committed(output int unsigned columns[$]);
  /* verilator no_inline_task */
  columns.delete();
  /* verilator unroll_disable */
  for (int unsigned c = 0; c < NumCols; c++) if (model.column_committed(c)) columns.push_back(c);
endfunction

// Opens the repair of a part and supplies its rules as STS_COLUMN asks,
// with one rule's spec replaced by another when stale_rule is set.
task automatic repair_part(input esn_target_t t, output esn_status_e code,
                           input int stale_rule = -1, input esn_spec_t stale_spec = '0);
  /* verilator no_inline_task */
  int        rule;
  esn_spec_t spec;
  repair_cmd(rep_cmd(OpRepairOpen, 0, any_spec(), t), code);
  while (code == StRepairOwed) begin
    rule = model.column_rule[model.next_owed()];
    spec = (rule == stale_rule) ? stale_spec : model.rules[rule].spec;
    repair_cmd(rep_cmd(OpRepairRule, rule, spec, t), code);
  end
endtask

// FLIPS
task automatic rep_flip_row_bit(input int unsigned table_id, input int unsigned row,
                                input int unsigned bit_index);
  /* verilator no_inline_task */
  model.note_flip(table_id, row, bit_index);
  if (table_id >= 19) rep_flip_range(table_id, row, bit_index);
  else rep_flip_stride(table_id, row, bit_index);
endtask

task automatic rep_expect_head(input logic [31:0] wanted, input string what);
  /* verilator no_inline_task */
  logic [31:0] value;
  host.read(RegErrInfo, value);
  require(value == wanted, $sformatf("%s: ERR_INFO 0x%08h, expected 0x%08h", what, value, wanted));
endtask

// Waits for an entry that only the scrub can find, which needs idle slots.
task automatic rep_wait_head(input logic [31:0] wanted, input int unsigned limit,
                             input string what);
  /* verilator no_inline_task */
  logic [31:0]     value;
  longint unsigned start;
  start = cycle;
  forever begin
    host.read(RegErrInfo, value);
    if (value == wanted) break;
    if (value[31] || cycle - start > limit)
      fail($sformatf("%s: ERR_INFO 0x%08h after %0d cycles, expected 0x%08h", what, value,
                     cycle - start, wanted));
    run_cycles(50);
  end
endtask

// EXACT COUNTS
// After every rule is deleted, the groups and value-map entries must all be
// free: NumGroups source prefix lengths fit and one more does not, and 31
// EtherTypes fit and a 32nd does not. A label or code still held would
// show here.
task automatic rep_exact_counts();
  /* verilator no_inline_task */
  int unsigned indices[$];
  esn_spec_t   s;
  logic [31:0] address;

  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid) push_when_room(make_cmd(OpDelete, i, 0, 0, any_spec()));
  wait_commands();
  require(model.rules_held() == 0, "rules left after the deletes");

  random_indices(NumGroups + 1, indices);
  for (int g = 0; g <= NumGroups; g++) begin
    address = {8'($urandom_range(223, 1)), 24'($urandom)};
    s = ipv4_spec(address, 8 + 2 * g, 0, 0);
    rep_plain_cmd(make_cmd(OpInsert, indices[g], random_prio(), action_of(indices[g]), s),
                  (g < NumGroups) ? StOk : StGroupsFull, $sformatf("prefix length %0d", 8 + 2 * g));
  end
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid) push_when_room(make_cmd(OpDelete, i, 0, 0, any_spec()));
  wait_commands();

  random_indices(NumEthEntries + 1, indices);
  for (int e = 0; e <= NumEthEntries; e++) begin
    s = any_spec();
    s.ethertype_mask = 16'hFFFF;
    s.ethertype_value = 16'h9100 + 16'(e);
    rep_plain_cmd(make_cmd(OpInsert, indices[e], random_prio(), action_of(indices[e]), s),
                  (e < NumEthEntries) ? StOk : StMapFull, $sformatf("EtherType %0d", e));
  end
endtask

// HOT CODE ROW AND LABEL-0 ROW
// Rules sit in block 1, so part 0 of every 1-bit table holds them all.
task automatic test_repair_hot_rows();
  /* verilator no_inline_task */
  int unsigned indices[$];
  int unsigned columns[$];
  int unsigned code_column;
  int unsigned label_column;
  esn_target_t code_part;
  esn_target_t label_part;
  esn_status_e code;
  logic [31:0] wanted[$];

  rep_setup();
  rep_load_plain(40, 75, indices);
  sync_columns();
  rep_all_committed(columns);
  for (int i = 0; i < 3000; i++) key_list.push_back(rep_key_for(60));
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  code_column = columns[pick(columns.size())];
  label_column = columns[pick(columns.size())];
  code_part = rep_target(0, code_column / PartBits, RepOtherRow);
  label_part = rep_target(1, label_column / PartBits, 0);
  rep_rows.push_back('{0, RepOtherRow});
  rep_rows.push_back('{1, 0});

  rep_expect_from_now(RepExpectReaders);
  rep_flip_row_bit(0, RepOtherRow, code_column);
  rep_run(1500, "code row flipped");
  expect_irq_logged();
  rep_expect_head(err_word(0, RepOtherRow, code_part.part), "code row flipped");
  rep_expect_from_now(RepExpectReaders);
  rep_flip_row_bit(1, 0, label_column);
  rep_run(1500, "label row flipped");

  // keys keep flowing through both repairs
  rep_expect_from_now(RepExpectNone);
  repair_part(code_part, code);
  require(code == StOk, $sformatf("code row repair ended with %0d", code));
  rep_expect_from_now(RepExpectReaders);
  rep_run(1500, "code row repaired");

  rep_expect_from_now(RepExpectNone);
  repair_part(label_part, code);
  require(code == StOk, $sformatf("label row repair ended with %0d", code));
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "both rows repaired");

  wanted = '{err_word(0, RepOtherRow, code_part.part), err_word(1, 0, label_part.part)};
  expect_log(wanted, "after both repairs");
  pass();
endtask

// STALE SPEC
// A rule of the flipped part is supplied with a changed source port range
// that changes its bits in the flipped row, and before that with a MAC mask
// that its entry does not hold. The flip sits in another column, so the
// rebuilt part differs from the stored one in more than one bit.
function automatic esn_spec_t rep_range_spec();
  /* verilator no_inline_task */
  esn_spec_t s;
  int unsigned low;
  int unsigned high;
  s = rep_spec(75);
  low = $urandom_range(200, 0);
  high = $urandom_range(255, low + 1);
  s.sport_lo = {8'(low), 8'($urandom)};
  s.sport_hi = {8'(high), 8'($urandom)};
  return s;
endfunction

task automatic test_repair_stale_spec();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  int unsigned columns[$];
  int unsigned row;
  int unsigned part;
  int unsigned stale_column;
  int unsigned flip_column;
  int          stale_rule;
  esn_spec_t   stale;
  esn_spec_t   differ;
  esn_target_t t;
  esn_status_e code;
  logic [2:0]  right_bits;
  logic [2:0]  stale_bits;
  bit          known;
  esn_key_t    k;
  logic [31:0] wanted[$];

  rep_setup();
  for (int i = 0; i < 40; i++) specs.push_back(rep_range_spec());
  rep_load(specs, indices);
  sync_columns();

  // a row inside the range of some rule, and a part with two rules
  stale_rule = -1;
  for (int tries = 0; tries < 200 && stale_rule < 0; tries++) begin
    row = $urandom_range(200, 1);
    part = $urandom_range(table_parts(19) - 1, 0);
    rep_committed(19, part, columns);
    if (columns.size() < 3) continue;
    stale_column = columns[pick(columns.size())];
    if ((HighCodeW * stale_column) / PartBits != (HighCodeW * stale_column + 2) / PartBits) continue;
    column_bits(19, row, model.rules[model.column_rule[stale_column]].spec, right_bits, known);
    if (right_bits == HighOutside) continue;
    stale_rule = model.column_rule[stale_column];
  end
  require(stale_rule >= 0, "no sport high row and part with a rule inside its range");
  do flip_column = columns[pick(columns.size())]; while (flip_column == stale_column);
  stale = model.rules[stale_rule].spec;
  stale.sport_lo = {8'((row + 128) % 256), 8'h00};
  stale.sport_hi = {8'((row + 128) % 256), 8'hFF};
  column_bits(19, row, stale, stale_bits, known);
  require(stale_bits != right_bits, "the stale range does not change the row");
  differ = model.rules[stale_rule].spec;
  differ.dmac_mask = '1;
  differ.dmac_value = random_mac();

  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(30)) k.sport[15:8] = 8'(row);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  // a bit of the flip column that lies in the part
  t = rep_target(19, part, row);
  rep_rows.push_back('{19, row});
  rep_expect_from_now(RepExpectReaders);
  begin
    int unsigned bit_index;
    do bit_index = HighCodeW * flip_column + $urandom_range(HighCodeW - 1, 0);
    while (bit_index / PartBits != part);
    rep_flip_row_bit(19, row, bit_index);
  end
  rep_run(1000, "sport high row flipped");

  // SPEC_DIFFER, then the stale range
  rep_expect_from_now(RepExpectNone);
  repair_cmd(rep_cmd(OpRepairOpen, 0, any_spec(), t), code);
  require(code == StRepairOwed, $sformatf("REPAIR_OPEN returned %0d", code));
  repair_cmd(rep_cmd(OpRepairRule, stale_rule, differ, t), code);
  require(code == StSpecDiffer, $sformatf("a MAC mask the rule lacks returned %0d", code));
  while (code != StOk && code != StMismatch) begin
    int rule;
    rule = model.column_rule[model.next_owed()];
    repair_cmd(rep_cmd(OpRepairRule, rule, (rule == stale_rule) ? stale : model.rules[rule].spec, t),
               code);
  end
  require(code == StMismatch, $sformatf("the stale range returned %0d", code));

  // nothing was written and the repair is still open
  rep_expect_from_now(RepExpectReaders);
  rep_run(1000, "after MISMATCH");
  rep_expect_from_now(RepExpectNone);
  repair_cmd(rep_cmd(OpRepairRule, stale_rule, model.rules[stale_rule].spec, t), code);
  require(code == StOk, $sformatf("the right spec after MISMATCH returned %0d", code));
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "sport high row repaired");
  wanted = '{err_word(19, row, part)};
  expect_log(wanted, "after the repair");
  pass();
endtask

// STRADDLING COLUMN
// In a high range table column 128m+85 has code bits 1 and 0 in part 3m+1
// and bit 2 in part 3m+2. Both of its parts get a flip, and each repair
// must ask for that column.
task automatic test_repair_straddle();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  int unsigned columns[$];
  int          straddle;
  int unsigned row;
  int unsigned low_part;
  esn_status_e code;
  esn_key_t    k;
  logic [31:0] wanted[$];

  rep_setup();
  for (int i = 0; i < 56; i++) specs.push_back(rep_range_spec());
  rep_load(specs, indices);
  sync_columns();
  straddle = -1;
  /* verilator unroll_disable */
  for (int c = 0; c < NumCols; c++)
    if ((HighCodeW * c) / PartBits != (HighCodeW * c + HighCodeW - 1) / PartBits &&
        model.column_committed(c) && straddle < 0)
      straddle = c;
  require(straddle >= 0, "no committed column straddles two parts of the high tables");
  low_part = (HighCodeW * straddle) / PartBits;
  rep_committed(19, low_part, columns);
  require(columns[columns.size() - 1] == straddle,
          $sformatf("column %0d is not the last committed column of part %0d", straddle, low_part));
  rep_committed(19, low_part + 1, columns);
  require(columns[0] == straddle,
          $sformatf("column %0d is not the first committed column of part %0d", straddle,
                    low_part + 1));

  row = $urandom_range(255, 0);
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(30)) k.sport[15:8] = 8'(row);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  // the straddling column's own bits, one on each side of the boundary
  rep_rows.push_back('{19, row});
  rep_expect_from_now(RepExpectReaders);
  rep_flip_row_bit(19, row, HighCodeW * straddle);
  rep_flip_row_bit(19, row, HighCodeW * straddle + HighCodeW - 1);
  require(model.part_bad(19, row, low_part) && model.part_bad(19, row, low_part + 1),
          "the two flips do not land in two parts");
  rep_run(1000, "straddling column flipped");

  rep_expect_from_now(RepExpectNone);
  repair_part(rep_target(19, low_part, row), code);
  require(code == StOk, $sformatf("repair of part %0d ended with %0d", low_part, code));
  rep_expect_from_now(RepExpectReaders);
  rep_run(1000, "lower part repaired");
  rep_expect_from_now(RepExpectNone);
  repair_part(rep_target(19, low_part + 1, row), code);
  require(code == StOk, $sformatf("repair of part %0d ended with %0d", low_part + 1, code));
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "both parts repaired");
  wanted = '{err_word(19, row, low_part), err_word(19, row, low_part + 1)};
  expect_log(wanted, "after both repairs");
  pass();
endtask

// OPEN AND CLOSE
// Counter reads, a bad opcode and refused REPAIR_RULEs leave a repair
// open; an insert closes it.
task automatic test_repair_open_close();
  /* verilator no_inline_task */
  int unsigned indices[$];
  int unsigned columns[$];
  int unsigned outside[$];
  int unsigned column;
  int          rule;
  esn_target_t t;
  esn_status_e code;
  esn_spec_t   s;

  rep_setup();
  rep_load_plain(72, 100, indices);
  sync_columns();
  rep_committed(0, 0, columns);
  rep_committed(0, 1, outside);
  require(columns.size() >= 4 && outside.size() > 0, "rules do not fill part 0 and reach part 1");
  for (int i = 0; i < 3000; i++) key_list.push_back(rep_key_for(70));
  start_traffic(KeysList);
  run_cycles(300);

  column = columns[pick(columns.size())];
  t = rep_target(0, 0, RepOtherRow);
  rep_rows.push_back('{0, RepOtherRow});
  rep_expect_from_now(RepExpectReaders);
  rep_flip_row_bit(0, RepOtherRow, column);
  rep_run(1000, "code row flipped");
  rep_expect_from_now(RepExpectNone);

  // nothing open yet
  rule = model.column_rule[columns[0]];
  repair_cmd(rep_cmd(OpRepairRule, rule, model.rules[rule].spec, t), code);
  require(code == StNoRepair, $sformatf("REPAIR_RULE with no repair open returned %0d", code));
  repair_cmd(rep_cmd(OpRepairOpen, 0, any_spec(), rep_target(0, PartsPerRow, 0)), code);
  require(code == StBadIndex, $sformatf("REPAIR_OPEN of part %0d returned %0d", PartsPerRow, code));

  // open, take two columns, with counter reads and a bad opcode between
  repair_cmd(rep_cmd(OpRepairOpen, 0, any_spec(), t), code);
  require(code == StRepairOwed, $sformatf("REPAIR_OPEN returned %0d", code));
  rule = model.column_rule[model.next_owed()];
  repair_cmd(rep_cmd(OpRepairRule, rule, model.rules[rule].spec, t), code);
  require(code == StRepairOwed, $sformatf("first REPAIR_RULE returned %0d", code));
  read_counters(rule, 0);
  read_counters(model.column_rule[columns[1]], 1);
  rep_plain_cmd(make_cmd(4'd12, rule, 0, 0, any_spec()), StBadOpcode, "opcode 12");
  rule = model.column_rule[model.next_owed()];
  repair_cmd(rep_cmd(OpRepairRule, rule, model.rules[rule].spec, t), code);
  require(code == StRepairOwed, $sformatf("REPAIR_RULE after counter reads returned %0d", code));

  // refusals keep it open
  rule = model.column_rule[outside[pick(outside.size())]];
  repair_cmd(rep_cmd(OpRepairRule, rule, model.rules[rule].spec, t), code);
  require(code == StNoRepair, $sformatf("REPAIR_RULE for a rule of part 1 returned %0d", code));
  repair_cmd(rep_cmd(OpRepairRule, unused_index(), any_spec(), t), code);
  require(code == StAbsent, $sformatf("REPAIR_RULE for an absent rule returned %0d", code));
  rule = model.column_rule[model.next_owed()];
  repair_cmd(rep_cmd(OpRepairRule, rule, model.rules[rule].spec, t), code);
  require(code == StRepairOwed || code == StOk, $sformatf("REPAIR_RULE after refusals returned %0d",
                                                           code));
  require(code == StRepairOwed, "part 0 was repaired after three rules; it needs more");

  // an insert closes it
  s = rep_spec(100);
  rep_plain_cmd(make_cmd(OpInsert, unused_index(), 16'd1, 32'hA0A0_0001, s), StOk, "insert");
  rule = model.column_rule[columns[columns.size() - 1]];
  repair_cmd(rep_cmd(OpRepairRule, rule, model.rules[rule].spec, t), code);
  require(code == StNoRepair, $sformatf("REPAIR_RULE after an insert returned %0d", code));

  // a second open does the whole repair
  sync_columns();
  repair_part(t, code);
  require(code == StOk, $sformatf("repair after the insert ended with %0d", code));
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "code row repaired");

  // a part that reads good differs in no bit, so it is never written
  rep_expect_from_now(RepExpectNone);
  repair_part(t, code);
  require(code == StMismatch, $sformatf("repair of a good part ended with %0d", code));
  rep_expect_from_now(RepExpectClean);
  rep_run(1000, "good part after MISMATCH");
  pass();
endtask

// FREE-COLUMN HEAL
// A bad bit in a free column of a part that holds rules is cleared by the
// heal that follows its log entry, with no command pushed. Small stride 0
// part 0 holds the rules of block 1 and the free columns of block 0; low
// sport part 1 is block 1, whose last columns are free.
task automatic test_heal_free_column();
  /* verilator no_inline_task */
  int unsigned indices[$];
  int unsigned columns[$];
  int unsigned small_row;
  int unsigned sport_row;
  int unsigned free_column;
  int unsigned bit_index;
  logic [31:0] dequeued_before;
  logic [31:0] dequeued_after;
  logic [31:0] wanted[$];
  esn_key_t    k;

  rep_setup();
  rep_load_plain(40, 60, indices);
  sync_columns();
  small_row = $urandom_range(511, 0);
  sport_row = $urandom_range(255, 0);
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(25)) k = with_small0(k, small_row);
    if (chance(25)) k = with_sport_low(k, sport_row);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
  host.read(RepRegCmdDequeued, dequeued_before);

  // small stride 0, a free column of block 0
  rep_committed(3, 0, columns);
  require(columns.size() > 0, "part 0 holds no rule");
  do free_column = $urandom_range(PartBits - 1, 0); while (model.column_committed(free_column));
  rep_rows.push_back('{3, small_row});
  rep_expect_from_now(RepExpectNone);
  rep_flip_row_bit(3, small_row, free_column);
  run_cycles(200);
  model.heal_part(3, small_row, 0);
  require(!model.part_bad(3, small_row, 0), "the model does not heal the part");
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "small stride part healed");
  wanted = '{err_word(3, small_row, 0)};
  expect_log(wanted, "small stride part healed");

  // low sport, a free column of block 1
  rep_committed(20, 1, columns);
  require(columns.size() > 0, "low sport part 1 holds no rule");
  free_column = BlockCols + BlockCols - 1;
  require(!model.column_committed(free_column), $sformatf("column %0d holds a rule", free_column));
  bit_index = LowCodeW * free_column + $urandom_range(LowCodeW - 1, 0);
  rep_rows.push_back('{20, sport_row});
  rep_expect_from_now(RepExpectNone);
  rep_flip_row_bit(20, sport_row, bit_index);
  run_cycles(200);
  model.heal_part(20, sport_row, 1);
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "low sport part healed");
  wanted = '{err_word(20, sport_row, 1)};
  expect_log(wanted, "low sport part healed");
  host.read(RepRegCmdDequeued, dequeued_after);
  require(dequeued_after == dequeued_before, $sformatf("CMD_DEQUEUED went from %0d to %0d with no command pushed",
                                     dequeued_before, dequeued_after));
  pass();
endtask

// COLUMN FREED AFTER THE LAST PASS
// A rule of block 1 is deleted and a bit of its column flips in a small
// stride row. That column may still hold the rule's bits, so the heal
// clears it with a parity flip and the part stays flagged, as it does after
// the next insert's column pass. A repair with the right specs then counts
// the bad bit as the part's parity bit and writes the part.
task automatic test_heal_freed_column();
  /* verilator no_inline_task */
  int unsigned indices[$];
  int unsigned columns[$];
  int unsigned row;
  int unsigned freed;
  int unsigned added;
  esn_status_e code;
  esn_key_t    k;
  logic [31:0] wanted[$];

  rep_setup();
  rep_load_plain(40, 60, indices);
  sync_columns();
  rep_committed(3, 0, columns);
  freed = columns[columns.size() / 2];
  row = $urandom_range(511, 0);
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(25)) k = with_small0(k, row);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  rep_plain_cmd(make_cmd(OpDelete, model.column_rule[freed], 0, 0, any_spec()), StOk,
                "delete of the rule in the middle column");
  rep_rows.push_back('{3, row});
  rep_expect_from_now(RepExpectReaders);
  rep_flip_row_bit(3, row, freed);
  run_cycles(300);
  model.heal_part(3, row, 0);
  require(model.part_bad(3, row, 0), "the model healed a column freed after the pass");
  rep_expect_from_now(RepExpectReaders);
  rep_run(1000, "freed column flipped and healed");

  // the next column pass keeps the part flagged
  rep_expect_from_now(RepExpectNone);
  added = unused_index();
  rep_plain_cmd(make_cmd(OpInsert, added, 16'd1, 32'hA0A0_0007, rep_spec(60)), StOk, "insert");
  sync_columns();
  require(model.column_of(added) != int'(freed), "the insert took the freed column");
  rep_expect_from_now(RepExpectReaders);
  rep_run(1000, "after the next column pass");

  rep_expect_from_now(RepExpectNone);
  repair_part(rep_target(3, 0, row), code);
  require(code == StOk, $sformatf("repair ended with %0d", code));
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "part repaired");
  wanted = '{err_word(3, row, 0)};
  expect_log(wanted, "after the repair");
  pass();
endtask

// HOT AND COLD ROWS
// Nearly every key reads the code row of the 'anything else' codes and
// about one in fifty reads a low sport row. Both go bad in columns of block
// 2 that hold rules; the log must hold each once, with every later report
// dropped as a repeat. Then the rules of block 2 are deleted and a MAC rule
// is inserted into block 0, so its column pass rewrites code part 1 and low
// sport part 2, which now hold no rule, as zeros with fresh parity. No
// report can follow, and the log is read.
task automatic test_log_hot_cold();
  /* verilator no_inline_task */
  int unsigned indices[$];
  int unsigned columns[$];
  int unsigned hot_column;
  int unsigned cold_column;
  int unsigned cold_row;
  int unsigned cold_bit;
  esn_key_t    k;
  esn_spec_t   s;
  logic [31:0] hot;
  logic [31:0] cold;
  logic [31:0] value;
  logic [31:0] wanted[$];

  rep_setup();
  rep_load_plain(BlockCols + 30, 100, indices);
  sync_columns();
  rep_committed(20, 2, columns);
  require(columns.size() > 0, "block 2 holds no rule");
  cold_row = $urandom_range(255, 0);
  for (int i = 0; i < 4000; i++) begin
    k = rep_key_for(95);
    if (chance(2)) k.sport[7:0] = 8'(cold_row);
    else if (int'(k.sport[7:0]) == cold_row) k.sport[7:0] = 8'(cold_row + 1);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  hot_column = columns[pick(columns.size())];
  cold_column = columns[pick(columns.size())];
  cold_bit = LowCodeW * cold_column + $urandom_range(LowCodeW - 1, 0);
  hot = err_word(0, RepOtherRow, hot_column / PartBits);
  cold = err_word(20, cold_row, cold_bit / PartBits);
  rep_rows.push_back('{0, RepOtherRow});
  rep_rows.push_back('{20, cold_row});
  rep_expect_from_now(RepExpectReaders);
  rep_flip_row_bit(0, RepOtherRow, hot_column);
  run_cycles(200);
  rep_expect_from_now(RepExpectReaders);
  rep_flip_row_bit(20, cold_row, cold_bit);
  rep_run(6000, "hot and cold rows flipped");
  rep_expect_head(hot, "hot and cold rows flipped");
  host.read(RegErrOverflow, value);
  $display("%s: ERR_OVERFLOW %0d", test_name, value[15:0]);

  rep_expect_from_now(RepExpectNone);
  /* verilator unroll_disable */
  foreach (columns[i])
    push_when_room(make_cmd(OpDelete, model.column_rule[columns[i]], 0, 0, any_spec()));
  wait_commands();
  s = rep_spec(100);
  s.dmac_mask = '1;
  s.dmac_value = random_mac();
  rep_plain_cmd(make_cmd(OpInsert, unused_index(), random_prio(), 32'hA0A0_0003, s), StOk,
                "MAC insert after the deletes");
  require(!model.row_bad(0, RepOtherRow) && !model.row_bad(20, cold_row),
          "the model still holds a bad row after the insert");
  rep_expect_from_now(RepExpectClean);
  rep_run(1000, "both rows cleared");
  wanted = '{hot, cold};
  expect_log(wanted, "hot and cold rows");
  pass();
endtask

// RULE-TABLE ENTRY
// Rules A and B share a source prefix. A's entry goes bad: a delete of A
// fails with TABLE_ERROR, REBUILD_RULE with A's spec rebuilds it, and the
// delete then releases A's references without taking B's prefix with it.
task automatic test_rebuild_rule();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  int unsigned rule_a;
  int unsigned rule_b;
  logic [31:0] address;
  esn_spec_t   shared;
  esn_status_e code;
  esn_key_t    k;

  rep_setup();
  address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
  for (int i = 0; i < 2; i++) begin
    shared = rep_spec(50);
    shared.key_type_mask = 1'b1;
    shared.key_type_value = 1'b0;
    shared.sip_mask = ipv4_mask(24);
    shared.sip_value = {96'b0, address};
    if (shared.dip_mask[AddrW-1:Ipv4W] != '0) begin
      shared.dip_mask = '0;
      shared.dip_value = '0;
    end
    if (shared.ethertype_value == 16'h86DD) shared.ethertype_value = 16'h0800;
    specs.push_back(shared);
  end
  for (int i = 0; i < 30; i++) specs.push_back(rep_spec(60));
  rep_load(specs, indices);
  keys.gap_percent = 30;
  rule_a = indices[0];
  rule_b = indices[1];
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(20);
    if (chance(40)) k = gen.key_for_spec(model.rules[indices[pick(2)]].spec);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);

  // the scrub reads the entry and logs it; lookups never read it
  // Lookups never read the entry; commands and the scrub do. Every bit of
  // the entry is flipped in turn, and each time a delete must fail and a
  // rebuild must put it right.
  for (int unsigned flip_bit = 0; flip_bit < RepRuleEntryW; flip_bit++) begin
    model.note_rule_entry_flip(rule_a);
    rep_flip_rule_entry(rule_a, flip_bit);
    run_cycles(50);
    rep_plain_cmd(make_cmd(OpDelete, rule_a, 0, 0, any_spec()), StTableError,
                  $sformatf("delete of A with entry bit %0d flipped", flip_bit));
    if (flip_bit == 0) begin
      rep_wait_head(err_word(RuleTable, rule_a, 0), 20000, "rule entry flipped");
      repair_cmd(rep_cmd(OpRepairRule, rule_a, model.rules[rule_a].spec, rep_target(0, 0, 0)),
                 code);
      require(code == StTableError, $sformatf("REPAIR_RULE of A returned %0d", code));
    end
    repair_cmd(rep_cmd(OpRebuildRule, rule_a, model.rules[rule_a].spec, rep_target(0, 0, 0)), code);
    require(code == StOk, $sformatf("REBUILD_RULE of A with entry bit %0d flipped returned %0d",
                                    flip_bit, code));
  end
  require(error_results == 0, "a lookup was flagged for a rule-table entry");
  repair_cmd(rep_cmd(OpRebuildRule, rule_a, model.rules[rule_a].spec, rep_target(0, 0, 0)), code);
  require(code == StMismatch, $sformatf("REBUILD_RULE of a good entry returned %0d", code));
  rep_plain_cmd(make_cmd(OpDelete, rule_a, 0, 0, any_spec()), StOk, "delete of A after the rebuild");
  run_cycles(2000);

  // B's keys still hit B, which the scoreboard checks; then exact counts
  rep_plain_cmd(make_cmd(OpDelete, rule_b, 0, 0, any_spec()), StOk, "delete of B");
  rep_exact_counts();
  pass();
endtask

// COUNTER READ OF A BAD RULE ENTRY
// A counter read learns from the rule's own entry whether the rule exists,
// so with that entry bad it gets TABLE_ERROR like a delete, and reads again
// once REBUILD_RULE has rebuilt the entry.
task automatic test_counters_bad_entry();
  /* verilator no_inline_task */
  int unsigned indices[$];
  int unsigned rule;
  esn_status_e code;

  rep_setup();
  rep_load_plain(8, 60, indices);
  rule = indices[0];
  start_traffic(KeysMixed, 600);
  wait_keys_sent();

  model.note_rule_entry_flip(rule);
  rep_flip_rule_entry(rule, 0);
  run_cycles(50);
  rep_plain_cmd(make_cmd(OpCounters, rule, 0, 0, any_spec()), StTableError,
                "counter read of a rule with a bad entry");
  repair_cmd(rep_cmd(OpRebuildRule, rule, model.rules[rule].spec, rep_target(0, 0, 0)), code);
  require(code == StOk, $sformatf("REBUILD_RULE returned %0d", code));
  rep_plain_cmd(make_cmd(OpCounters, rule, 0, 0, any_spec()), StOk,
                "counter read after the rebuild");
  pass();
endtask

// LABEL-TABLE ENTRY
// The label of a shared source prefix goes bad: a command that takes or
// releases it fails with TABLE_ERROR until REBUILD_LABEL rebuilds it.
task automatic test_rebuild_label();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  logic [31:0] address;
  logic [AddrW-1:0] stored;
  esn_spec_t   shared;
  esn_spec_t   third;
  int          label;
  int unsigned flip_bit;
  esn_status_e code;
  esn_key_t    k;

  rep_setup();
  address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
  for (int i = 0; i < 2; i++) begin
    shared = ipv4_spec(address, 24, 0, 0);
    shared.sport_lo = 16'(i * 1000);
    specs.push_back(shared);
  end
  for (int i = 0; i < 20; i++) specs.push_back(rep_spec(60));
  rep_load(specs, indices);
  keys.gap_percent = 30;
  third = specs[0];
  third.dport_hi = 16'd1023;
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(20);
    if (chance(40)) k = gen.key_for_spec(specs[pick(2)]);
    key_list.push_back(k);
  end

  // the label that the bucket or stash entry of the prefix holds
  label = -1;
  stored = {96'b0, address};
`ifdef ESN_FAULT_INJECT
  fault.snap_buckets();
  for (int t = 0; t < esn_pfx_pkg::NumTables; t++)
    for (int b = 0; b < NumBuckets; b++)
      for (int s = 0; s < SlotsPerBucket; s++)
        if (slot_of(fault.bucket_image[0][t][b], s).label != 0 &&
            slot_of(fault.bucket_image[0][t][b], s).prefix == stored)
          label = slot_of(fault.bucket_image[0][t][b], s).label;
`endif
  require(label > 0, "the shared prefix is in no bucket slot");
  model.set_label(0, shared, label);
  start_traffic(KeysList);
  run_cycles(300);

  model.note_label_entry_flip(0, label);
  flip_bit = $urandom_range(RepLabelEntryW - 1, 0);
  $display("%s: label %0d entry bit %0d flipped", test_name, label, flip_bit);
  rep_flip_label_entry(0, label, flip_bit);
  run_cycles(500);
  require(error_results == 0, "a lookup was flagged for a label-table entry");

  rep_plain_cmd(make_cmd(OpInsert, unused_index(), random_prio(), 32'hA0A0_0002, third),
                StTableError, "insert taking the bad label");
  rep_plain_cmd(make_cmd(OpDelete, indices[0], 0, 0, any_spec()), StTableError,
                "delete releasing the bad label");
  rep_wait_head(err_word(SipLabelTable, label, 0), 20000, "label entry flipped");
  repair_cmd(rep_cmd(OpRebuildLabel, 0, shared, rep_target(SipLabelTable, 0, 0)), code);
  require(code == StBadIndex, $sformatf("REBUILD_LABEL of label 0 returned %0d", code));
  repair_cmd(rep_cmd(OpRebuildLabel, 0, any_spec(), rep_target(SipLabelTable, 0, label)), code);
  require(code == StBadSpec, $sformatf("REBUILD_LABEL with a /0 prefix returned %0d", code));
  repair_cmd(rep_cmd(OpRebuildLabel, 0, shared, rep_target(SipLabelTable, 0, label)), code);
  require(code == StOk, $sformatf("REBUILD_LABEL returned %0d", code));
  repair_cmd(rep_cmd(OpRebuildLabel, 0, shared, rep_target(SipLabelTable, 0, label)), code);
  require(code == StMismatch, $sformatf("REBUILD_LABEL of a good entry returned %0d", code));

  rep_plain_cmd(make_cmd(OpInsert, unused_index(), random_prio(), 32'hA0A0_0002, third), StOk,
                "insert taking the rebuilt label");
  rep_plain_cmd(make_cmd(OpDelete, indices[0], 0, 0, any_spec()), StOk,
                "delete releasing the rebuilt label");
  run_cycles(2000);
  rep_exact_counts();
  pass();
endtask

// VALUE-MAP ENTRY
// Every key compares against every entry, so a bad entry flags every key. A
// bad entry that rules reference is zeroed by the release of the last of
// them, and an unreferenced one by its first report.
task automatic test_way_back_vmap();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  esn_spec_t   s;
  int          entry;
  int          unused;
  int unsigned bit_index;
  logic [31:0] wanted[$];

  rep_setup();
  for (int i = 0; i < 24; i++) begin
    s = rep_spec(60);
    if (i < 4) begin
      s.key_type_mask = 1'b1;
      s.key_type_value = 1'b0;
      s.sip_mask = s.sip_mask & ipv4_mask(32);
      s.sip_value = s.sip_value & s.sip_mask;
      s.dip_mask = s.dip_mask & ipv4_mask(32);
      s.dip_value = s.dip_value & s.dip_mask;
      s.ethertype_mask = 16'hFFFF;
      s.ethertype_value = 16'h0800;
    end else if (s.ethertype_mask != '0 && s.ethertype_value == 16'h0800) begin
      s.ethertype_value = 16'h0806;
    end
    specs.push_back(s);
  end
  rep_load(specs, indices);
  for (int i = 0; i < 3000; i++) key_list.push_back(rep_key_for(30));
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  entry = rep_vmap_entry(27, 16'h0800);
  require(entry >= 0, "no value-map entry holds EtherType 0x0800");
  bit_index = $urandom_range(EthTypeW - 1, 0);
  rep_rows.push_back('{27, entry});
  rep_expect_from_now(RepExpectReaders);
  model.note_value_flip(27, entry, 16'h0800, bit_index);
  fault.inject_vmap(27, entry, bit_index);
  rep_run(1000, "value-map entry flipped");
  rep_expect_head(err_word(27, entry, 0), "value-map entry flipped");

  // the last release zeroes it
  rep_expect_from_now(RepExpectNone);
  for (int i = 0; i < 4; i++) push_when_room(make_cmd(OpDelete, indices[i], 0, 0, any_spec()));
  wait_commands();
  require(!model.row_bad(27, entry), "the model holds the entry bad after its last release");
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "entry released");
  wanted = '{err_word(27, entry, 0)};
  expect_log(wanted, "entry released");

  // an unreferenced entry is zeroed by its first report
  unused = -1;
  for (int i = 0; i < NumEthEntries; i++) if (!fault.vmap_in_use(27, i) && unused < 0) unused = i;
  require(unused >= 0, "no free value-map entry");
  rep_rows.delete();
  rep_rows.push_back('{27, unused});
  rep_expect_from_now(RepExpectNone);
  model.note_flip(27, unused, 0);
  fault.inject_vmap(27, unused, $urandom_range(EthTypeW - 1, 0));
  run_cycles(300);
  model.clear_entry_flips(27, unused);
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "unreferenced entry after its report");
  wanted = '{err_word(27, unused, 0)};
  expect_log(wanted, "unreferenced entry");
  pass();
endtask

// ACTION STORE ENTRY
// A key whose best rule sits in the bad column is flagged. A move copies
// the action with its bad parity; a modify writes a fresh action into the
// rule's new column. A bad entry of a column without a committed rule is
// zeroed by the next idle slot after its report, so once the log is read
// nothing reports again.
task automatic test_way_back_action();
  /* verilator no_inline_task */
  int unsigned rule;
  int          column;
  int          first_column;
  int unsigned bit_index;
  logic [PrioW-1:0] top;
  logic [31:0] entries[$];
  logic [31:0] none[$];

  rep_start_on_top_rule(rule, top);

  column = model.column_of(rule);
  first_column = column;
  bit_index = $urandom_range(ActionW, 0);
  rep_rows.push_back('{29, column});
  rep_expect_from_now(RepExpectReaders);
  model.note_flip(29, column, bit_index);
  rep_flip_action(column, bit_index);
  rep_run(1000, "action entry flipped");
  rep_expect_head(err_word(29, column, 0), "action entry flipped");

  // a move keeps the bad parity in the new column
  rep_expect_from_now(RepExpectNone);
  rep_plain_cmd(make_cmd(OpMove, rule, PrioW'(top) + 16'd1, 0, any_spec()), StOk, "move");
  sync_columns();
  model.clear_entry_flips(29, column);
  column = model.column_of(rule);
  model.note_flip(29, column, bit_index);
  rep_rows.delete();
  rep_rows.push_back('{29, column});
  rep_expect_from_now(RepExpectReaders);
  rep_run(1000, "action entry moved");

  // a modify gives the rule a fresh action
  rep_expect_from_now(RepExpectNone);
  rep_plain_cmd(make_cmd(OpModify, rule, model.rules[rule].prio, 32'hA0A0_0005,
                         model.rules[rule].spec), StOk, "modify");
  sync_columns();
  model.clear_entry_flips(29, column);
  rep_rows.delete();
  rep_rows.push_back('{29, model.column_of(rule)});
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "rule modified");

  // Each freed bad entry is zeroed in the idle cycle after the scrub reports
  // it. After two scrub rounds the log is read, and nothing reports again.
  run_cycles(6000);
  read_log(entries);
  require(entries.size() > 0, "no log entry for the action store");
  /* verilator unroll_disable */
  foreach (entries[i])
    require(entries[i] == err_word(29, first_column, 0) || entries[i] == err_word(29, column, 0),
            $sformatf("log entry 0x%08h", entries[i]));
  run_cycles(6000);
  expect_log(none, "after the freed entries were zeroed");
  pass();
endtask

// BUCKET SLOT
// A labelled /16 source prefix shared by two rules has a prefix bit of its
// bucket slot flipped. The keys inside the prefix hash to that bucket and
// must be flagged; other keys whose hash meets the bucket may be too. Once
// both rules are deleted no label-table location points at the slot, so it
// is zeroed, and no key is flagged again.
task automatic test_way_back_bucket();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  int unsigned      indices[$];
  logic [31:0]      address;
  int               where_table;
  int               where_bucket;
  int               where_slot;
  int unsigned      row;
  esn_key_t         k;
  logic [31:0]      entries[$];
  logic [31:0]      none[$];

  rep_setup();
  keys.gap_percent = 20;
  rep_load_slash16(address, specs, indices);
  where_table = -1;
`ifdef ESN_FAULT_INJECT
  find_source_slot({96'b0, address}, where_table, where_bucket, where_slot);
`endif
  require(where_table >= 0, "the /16 source prefix is in no bucket slot");
  row = (where_table / 2) << 6 | (where_table % 2) << 5 | where_bucket;
  rep_bucket_length = 16;
  rep_bucket_table = where_table;
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(40)) k = gen.key_for_spec(specs[pick(2)]);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  rep_rows.push_back('{23, row});
  rep_loose = 1;
  rep_expect_from_now(RepExpectReaders);
  model.note_flip(23, row, -1, where_slot);
  fault.inject_bucket(0, where_table, where_bucket, where_slot, 10 + $urandom_range(15, 0) + 16);
  rep_run(1000, "bucket slot flipped");

  rep_expect_from_now(RepExpectNone);
  for (int i = 0; i < 2; i++) push_when_room(make_cmd(OpDelete, indices[i], 0, 0, any_spec()));
  wait_commands();
  run_cycles(3000);
  model.clear_entry_flips(23, row);
  rep_loose = 0;
  rep_expect_from_now(RepExpectClean);
  rep_run(2000, "prefix released");

  // a slot left bad would be reported again after the pop
  read_log(entries);
  run_cycles(4000);
  expect_log(none, "after the release");
  pass();
endtask

// STASH ENTRY
// Nine /24 source prefixes on one bucket pair push one into the stash, and
// a prefix bit of that stash entry is flipped. Every key compares the stash,
// so every key is flagged until the rule of that prefix is deleted, which
// leaves no label-table location pointing at the entry.
task automatic test_way_back_stash();
  /* verilator no_inline_task */
  logic [31:0]      crowd[$];
  logic [AddrW-1:0] in_stash;
  esn_spec_t        specs[$];
  int unsigned      indices[$];
  int               entry;
  logic [31:0]      entries[$];
  logic [31:0]      none[$];

  rep_setup();
  keys.gap_percent = 20;
  crowded_prefixes(crowd);
  /* verilator unroll_disable */
  foreach (crowd[i]) specs.push_back(ipv4_spec(crowd[i], 24, 0, 0));
  rep_load(specs, indices);
  entry = -1;
`ifdef ESN_FAULT_INJECT
  for (int i = 0; i < StashDepth; i++) if (fault.stash_label(0, i) != 0 && entry < 0) entry = i;
`endif
  require(entry >= 0, "no stash entry in use");
  in_stash = rep_stash_prefix(0, entry);
  for (int i = 0; i < 3000; i++) key_list.push_back(rep_key_for(30));
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  rep_rows.push_back('{25, entry});
  rep_expect_from_now(RepExpectReaders);
  model.note_flip(25, entry, 0);
`ifdef ESN_FAULT_INJECT
  fault.inject_stash(0, entry, $urandom_range(31, 8));
`endif
  rep_run(1000, "stash entry flipped");
  rep_expect_head(err_word(25, entry, 0), "stash entry flipped");

  rep_expect_from_now(RepExpectNone);
  /* verilator unroll_disable */
  foreach (specs[i])
    if (specs[i].sip_value == in_stash) push_when_room(make_cmd(OpDelete, indices[i], 0, 0, any_spec()));
  wait_commands();
  run_cycles(3000);
  model.clear_entry_flips(25, entry);
  rep_expect_from_now(RepExpectClean);
  rep_run(2000, "stash prefix released");
  read_log(entries);
  run_cycles(4000);
  expect_log(none, "after the release");
  pass();
endtask

// COLUMN METADATA
// A rule-index bit of the metadata of the best rule's column is flipped.
// Keys whose block reads that entry are flagged, the entry is logged as
// table 33, and COLUMN_INFO shows the flipped index. A modify moves the rule
// to a column with fresh metadata, the old entry is zeroed after its report,
// and nothing reports again.
task automatic test_way_back_meta();
  /* verilator no_inline_task */
  int unsigned      rule;
  int               column;
  int unsigned      bit_index;
  logic [PrioW-1:0] top;
  logic [31:0]      value;
  logic [31:0]      entries[$];
  logic [31:0]      none[$];

  rep_start_on_top_rule(rule, top);

  column = model.column_of(rule);
  bit_index = $urandom_range(RuleW - 1, 0);
  rep_rows.push_back('{33, column});
  rep_expect_from_now(RepExpectReaders);
  model.note_flip(33, column, bit_index);
  rep_flip_meta_rule(column, bit_index);
  rep_run(1000, "metadata entry flipped");
  rep_expect_head(err_word(33, column, 0), "metadata entry flipped");
  host.write(RegColumnSelect, 32'(column));
  host.read(RegColumnInfo, value);
  require(value[31] && value[25:16] == RuleW'(rule ^ (1 << bit_index)) && value[15:0] == top,
          $sformatf("COLUMN_INFO 0x%08h of column %0d after flipping bit %0d of rule %0d", value,
                    column, bit_index, rule));

  // a modify gives the rule fresh metadata in a new column
  rep_expect_from_now(RepExpectNone);
  rep_plain_cmd(make_cmd(OpModify, rule, top, 32'hA0A0_0006, model.rules[rule].spec), StOk,
                "modify");
  sync_columns();
  require(model.column_of(rule) != column, "the modify left the rule in its column");
  model.clear_entry_flips(33, column);
  rep_rows.delete();
  rep_rows.push_back('{33, model.column_of(rule)});
  rep_expect_from_now(RepExpectClean);
  rep_run(1500, "rule modified");

  // the freed entry is zeroed after a report and then stays quiet
  run_cycles(6000);
  read_log(entries);
  /* verilator unroll_disable */
  foreach (entries[i])
    require(entries[i] == err_word(33, column, 0), $sformatf("log entry 0x%08h", entries[i]));
  run_cycles(6000);
  expect_log(none, "after the freed entry was zeroed");
  pass();
endtask

// THE MODEL ON ITS OWN
// Hand-worked cases of part geometry, column bits and repair statuses, from
// the interface document's Part layout and Repair of a row part.
function automatic void rep_model_expect(input esn_ref_model m, input esn_cmd_t c,
                                         input esn_status_e want, input string what,
                                         input bit exact = 1);
  /* verilator no_inline_task */
  ref_codes_t codes;
  codes = m.expected_codes(c);
  if (exact ? codes != (32'b1 << want) : !codes[want])
    fail($sformatf("model: %s gives codes 0x%08h, expected only %0d", what, codes, want));
  m.apply(c, want, 0);
endfunction

task automatic test_repair_model();
  /* verilator no_inline_task */
  esn_ref_model m;
  esn_spec_t    a;
  esn_spec_t    b;
  esn_spec_t    stale;
  esn_spec_t    mac;
  esn_cmd_t     c;
  esn_target_t  t;
  int unsigned  columns[$];
  logic [2:0]   bits;
  bit           known;
  logic [8:0]   value;
  logic [8:0]   mask;

  // part layout
  require(table_parts(0) == NumCols / PartBits, "code table parts");
  require(table_parts(19) == HighCodeW * NumCols / PartBits, "sport high parts");
  require(table_parts(20) == LowCodeW * NumCols / PartBits, "sport low parts");
  require(table_parts(8) == (NumMacCols + PartBits - 1) / PartBits, "MAC parts");
  part_columns(19, 0, columns);
  require(columns[0] == 0 && columns[columns.size()-1] == 42, "sport high part 0 is not 0 to 42");
  part_columns(19, 1, columns);
  require(columns[0] == 42 && columns[columns.size()-1] == 85 && columns.size() == 44,
          "sport high part 1 is not 42 to 85");
  part_columns(19, 2, columns);
  require(columns[0] == 85 && columns[columns.size()-1] == 127, "sport high part 2 is not 85 to 127");
  part_columns(20, 1, columns);
  require(columns[0] == 64 && columns[columns.size()-1] == 127, "sport low part 1 is not 64 to 127");

  // column bits
  a = any_spec();
  a.sport_lo = 16'h0310;
  a.sport_hi = 16'h05FF;
  column_bits(19, 2, a, bits, known);
  require(bits == 3'b000, "high code below the range");
  column_bits(19, 3, a, bits, known);
  require(bits == 3'b001, "high code at the lower byte");
  column_bits(19, 4, a, bits, known);
  require(bits == 3'b111, "high code inside");
  column_bits(19, 5, a, bits, known);
  require(bits == 3'b100, "high code at the upper byte");
  a.sport_lo = 16'h0710;
  a.sport_hi = 16'h0720;
  column_bits(19, 7, a, bits, known);
  require(bits == 3'b010, "high code at both bytes");
  column_bits(20, 8'h15, a, bits, known);
  require(bits == 3'b011, "low code inside");
  column_bits(20, 8'h05, a, bits, known);
  require(bits == 3'b010, "low code below the lower byte");
  column_bits(20, 8'h30, a, bits, known);
  require(bits == 3'b001, "low code above the upper byte");
  a = any_spec();
  a.policy_value = 4'hA;
  a.policy_mask = 4'hF;
  a.key_type_mask = 1'b1;
  a.key_type_value = 1'b1;
  a.in_port_value = 16'h3456;
  a.in_port_mask = 16'hF000;
  small_slice(a, 0, value, mask);
  require(value == 9'h153 && mask == 9'h1FF, "small stride 0 slice");
  column_bits(3, 9'h153, a, bits, known);
  require(bits == 3'b001 && known, "small stride 0 row of the slice");
  column_bits(3, 9'h152, a, bits, known);
  require(bits == 3'b000 && known, "small stride 0 other row");
  column_bits(0, RepOtherRow, a, bits, known);
  require(bits == 3'b001 && known, "code row of the other codes, wildcards");
  a.ethertype_mask = 16'hFFFF;
  a.ethertype_value = 16'h0800;
  column_bits(0, RepOtherRow, a, bits, known);
  require(bits == 3'b000 && known, "code row of the other codes, exact EtherType");
  column_bits(0, 0, a, bits, known);
  require(!known, "code row of an engine code is not known");
  column_bits(1, 0, a, bits, known);
  require(bits == 3'b001 && known, "label-0 row of a /0 rule");

  // rules A (column 64) and B (column 65) in sport high part 1
  m = new();
  m.reset();
  a = any_spec();
  a.sport_lo = 16'h0310;
  a.sport_hi = 16'h05FF;
  b = any_spec();
  b.sport_lo = 16'h0400;
  b.sport_hi = 16'h04FF;
  rep_model_expect(m, make_cmd(OpInsert, 10, 100, 1, a), StOk, "insert A");
  rep_model_expect(m, make_cmd(OpInsert, 20, 90, 2, b), StOk, "insert B");
  m.set_column(64, 1, 10);
  m.set_column(65, 1, 20);
  require(m.check_columns() == "", "column map of A and B");
  t = rep_target(19, 1, 4);
  m.note_flip(19, 4, HighCodeW * 65 + 1);
  require(m.part_bad(19, 4, 1) && !m.part_bad(19, 4, 0), "flip lands in part 1");

  c = rep_cmd(OpRepairRule, 10, a, t);
  rep_model_expect(m, c, StNoRepair, "REPAIR_RULE with nothing open");
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), rep_target(19, table_parts(19), 4)),
                   StBadIndex, "part past the last");
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), rep_target(19, 1, 256)), StBadIndex,
                   "row 256 of a range table");
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), rep_target(23, 0, 0)), StBadIndex,
                   "bucket table");
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), t), StRepairOwed, "open");
  require(m.owed_valid() && m.next_owed() == 64, "open owes column 64 first");
  rep_model_expect(m, rep_cmd(OpRepairRule, 30, a, t), StAbsent, "absent rule");
  mac = a;
  mac.dmac_mask = '1;
  rep_model_expect(m, rep_cmd(OpRepairRule, 10, mac, t), StSpecDiffer, "MAC flag differs");
  rep_model_expect(m, make_cmd(OpCounters, 10, 0, 0, any_spec()), StOk, "counter read");
  rep_model_expect(m, rep_cmd(OpRepairRule, 20, b, t), StRepairOwed, "B first");
  require(m.owed_valid() && m.next_owed() == 64, "A still owed");

  // A stale in three bits of its own column: 5 bits differ
  stale = a;
  stale.sport_lo = 16'h0600;
  stale.sport_hi = 16'h06FF;
  rep_model_expect(m, rep_cmd(OpRepairRule, 10, stale, t), StMismatch, "A stale");
  require(m.repair_open && !m.owed_valid(), "open with nothing owed after MISMATCH");

  // B stale in the flipped bit and one more bit of its column: with A
  // right the part differs in one bit only, so the stale B would be sealed
  stale = b;
  stale.sport_lo = 16'h0300;
  rep_model_expect(m, rep_cmd(OpRepairRule, 20, stale, t), StMismatch, "A and B stale");
  c = rep_cmd(OpRepairRule, 10, a, t);
  require(m.expected_codes(c) == (32'b1 << StOk), "a change of the bad bit and one more passes");
  rep_model_expect(m, rep_cmd(OpRepairRule, 20, b, t), StMismatch, "B right, A stale");
  rep_model_expect(m, rep_cmd(OpRepairRule, 10, a, t), StOk, "A right");
  require(!m.repair_open && !m.part_bad(19, 4, 1), "OK closes and cleans the part");

  // a flipped parity bit is one bit of difference with the right specs
  m.note_flip(19, 4, -1, 1);
  require(m.part_bad(19, 4, 1), "a parity flip makes the part bad");
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), t), StRepairOwed, "open, parity flip");
  rep_model_expect(m, rep_cmd(OpRepairRule, 10, a, t), StRepairOwed, "A, parity flip");
  rep_model_expect(m, rep_cmd(OpRepairRule, 20, b, t), StOk, "B, parity flip");

  // a stale B that changes exactly the bad bit (code 010 to 000 at row 4)
  // passes as well: the stored data is kept and given fresh parity
  m.note_flip(19, 4, HighCodeW * 65 + 1);
  stale = b;
  stale.sport_lo = 16'h0500;
  stale.sport_hi = 16'h05FF;
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), t), StRepairOwed, "open, B stale");
  rep_model_expect(m, rep_cmd(OpRepairRule, 10, a, t), StRepairOwed, "A before a stale B");
  rep_model_expect(m, rep_cmd(OpRepairRule, 20, stale, t), StOk, "a stale B equal to the bad bit");

  // an empty part goes to the write step at once
  t = rep_target(19, 5, 4);
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), t), StMismatch, "good empty part");
  m.note_flip(19, 4, HighCodeW * 250);
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), t), StOk, "bad empty part");

  // table-changing commands close, counter reads and bad opcodes do not
  t = rep_target(19, 1, 4);
  m.note_flip(19, 4, HighCodeW * 64);
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), t), StRepairOwed, "reopen");
  rep_model_expect(m, make_cmd(4'd12, 10, 0, 0, any_spec()), StBadOpcode, "bad opcode");
  require(m.repair_open, "a bad opcode closed the repair");
  rep_model_expect(m, make_cmd(OpInsert, 10, 5, 5, a), StExists, "rejected insert");
  require(!m.repair_open, "a rejected insert left the repair open");

  // rule and label entries
  m.note_rule_entry_flip(10);
  rep_model_expect(m, make_cmd(OpDelete, 10, 0, 0, any_spec()), StTableError, "delete of a bad entry");
  rep_model_expect(m, rep_cmd(OpRepairRule, 10, a, t), StTableError, "REPAIR_RULE of a bad entry");
  rep_model_expect(m, rep_cmd(OpRebuildLabel, 0, ipv4_spec(32'h0A000000, 8, 0, 0),
                              rep_target(SipLabelTable, 0, 3)), StTableError,
                   "label rebuild while a rule entry is bad");
  rep_model_expect(m, rep_cmd(OpRebuildRule, 10, a, t), StOk, "rebuild of a bad entry");
  rep_model_expect(m, rep_cmd(OpRebuildRule, 10, a, t), StMismatch, "rebuild of a good entry");
  rep_model_expect(m, rep_cmd(OpRebuildLabel, 0, a, rep_target(SipLabelTable, 0, 3)), StBadSpec,
                   "label rebuild of a /0 prefix");
  rep_model_expect(m, rep_cmd(OpRebuildLabel, 0, a, rep_target(SipLabelTable, 0, 0)), StBadIndex,
                   "label rebuild of label 0");
  rep_model_expect(m, rep_cmd(OpRebuildLabel, 0, a, rep_target(RuleTable, 0, 3)), StBadIndex,
                   "label rebuild of table 30");
  b = ipv4_spec(32'h0A000000, 8, 0, 0);
  rep_model_expect(m, make_cmd(OpInsert, 40, 70, 3, b), StOk, "insert of a /8", 0);
  m.set_label(0, b, 3);
  m.note_label_entry_flip(0, 3);
  rep_model_expect(m, make_cmd(OpInsert, 41, 60, 4, b), StTableError, "insert taking a bad label");
  rep_model_expect(m, rep_cmd(OpRebuildLabel, 0, b, rep_target(SipLabelTable, 0, 3)), StOk,
                   "label rebuild");
  rep_model_expect(m, make_cmd(OpInsert, 41, 60, 4, b), StOk, "insert after the label rebuild", 0);
  // a flip in a column freed after the last pass survives the heal and
  // the next pass, and then counts as a parity flip in the repair
  m = new();
  m.reset();
  a = any_spec();
  a.sport_lo = 16'h0310;
  a.sport_hi = 16'h05FF;
  b = any_spec();
  b.sport_lo = 16'h0400;
  b.sport_hi = 16'h04FF;
  rep_model_expect(m, make_cmd(OpInsert, 10, 100, 1, a), StOk, "insert A again");
  rep_model_expect(m, make_cmd(OpInsert, 20, 90, 2, b), StOk, "insert B again");
  m.set_column(64, 1, 10);
  m.set_column(65, 1, 20);
  require(m.check_columns() == "", "column map of A and B again");
  m.note_flip(19, 4, HighCodeW * 65 + 2);
  m.note_flip(19, 4, HighCodeW * 66);
  rep_model_expect(m, make_cmd(OpDelete, 20, 0, 0, any_spec()), StOk, "delete B");
  m.heal_part(19, 4, 1);
  require(m.part_bad(19, 4, 1), "a flip in a column freed after the pass was healed");
  require(m.flips.size() == 1 && m.flips[0].bit_index == -1, "the heal kept one parity flip");
  rep_model_expect(m, make_cmd(OpInsert, 30, 50, 3, b), StOk, "insert C");
  m.set_column(66, 1, 30);
  require(m.check_columns() == "", "column map of A and C");
  require(m.part_bad(19, 4, 1), "the pass healed the part");
  t = rep_target(19, 1, 4);
  rep_model_expect(m, rep_cmd(OpRepairOpen, 0, any_spec(), t), StRepairOwed, "open after the pass");
  rep_model_expect(m, rep_cmd(OpRepairRule, 10, a, t), StRepairOwed, "A after the pass");
  rep_model_expect(m, rep_cmd(OpRepairRule, 30, b, t), StOk, "C after the pass");

  $display("repair_model: every case agrees");
  $display("TEST PASSED");
  $finish;
endtask

// TEST DISPATCH
task automatic run_repair_test(input string name, output bit found);
  found = 1;
`ifdef ESN_FAULT_INJECT
  case (name)
    "repair_model": `ESN_RUN_TEST(test_repair_model)
    "repair_hot_rows": `ESN_RUN_TEST(test_repair_hot_rows)
    "repair_stale_spec": `ESN_RUN_TEST(test_repair_stale_spec)
    "repair_straddle": `ESN_RUN_TEST(test_repair_straddle)
    "repair_open_close": `ESN_RUN_TEST(test_repair_open_close)
    "heal_free_column": `ESN_RUN_TEST(test_heal_free_column)
    "heal_freed_column": `ESN_RUN_TEST(test_heal_freed_column)
    "log_hot_cold": `ESN_RUN_TEST(test_log_hot_cold)
    "rebuild_rule": `ESN_RUN_TEST(test_rebuild_rule)
    "counters_bad_entry": `ESN_RUN_TEST(test_counters_bad_entry)
    "rebuild_label": `ESN_RUN_TEST(test_rebuild_label)
    "way_back_vmap": `ESN_RUN_TEST(test_way_back_vmap)
    "way_back_action": `ESN_RUN_TEST(test_way_back_action)
    "way_back_bucket": `ESN_RUN_TEST(test_way_back_bucket)
    "way_back_stash": `ESN_RUN_TEST(test_way_back_stash)
    "way_back_meta": `ESN_RUN_TEST(test_way_back_meta)
    "release_window": `ESN_RUN_TEST(test_release_window)
    "label_scrub": `ESN_RUN_TEST(test_label_scrub)
    default: found = 0;
  endcase
`else
  found = 0;
`endif
endtask
