// REPORTS THAT HIDE
// Two errors that one unit finds in the same slot, both left bad. Each must
// reach the error log, so neither may keep the other out for good.
localparam int unsigned HiddenKeys = 3000;
localparam int unsigned HiddenSettle = 64;  // cycles of key_ready low that show a stopped pipeline

bit hidden_stalled;
bit hidden_advanced;

// Distinct rule indices that are free in the model.
function automatic void hidden_free_indices(input int unsigned count, output int unsigned indices[$]);
  /* verilator no_inline_task */
  int unsigned all[$];
  indices.delete();
  random_indices(NumRules, all);
  /* verilator unroll_disable */
  foreach (all[i])
    if (!model.rules[all[i]].valid && indices.size() < count) indices.push_back(all[i]);
endfunction

// The log holds exactly these two entries, each once. Both faults stay, so
// an entry popped here comes back behind the other and no third kind may
// show.
task automatic hidden_expect_pair(input logic [31:0] first, input logic [31:0] second,
                                  input string what);
  /* verilator no_inline_task */
  logic [31:0] entries[$];
  read_log(entries);
  $display("%s: %s, log read%s", test_name, what, log_text(entries));
  if (entries.size() < 2 || entries[0] == entries[1] ||
      !(entries[0] == first || entries[0] == second) || !(entries[1] == first || entries[1] == second))
    fail($sformatf("%s: log read%s, expected 0x%08h and 0x%08h once each", what,
                   log_text(entries), first, second));
  /* verilator unroll_disable */
  foreach (entries[i])
    if (entries[i] != first && entries[i] != second)
      fail($sformatf("%s: log entry 0x%08h, expected only 0x%08h and 0x%08h", what, entries[i],
                     first, second));
endtask

// Once both entries sit in the log every report is a repeat, so the count
// must not move.
task automatic hidden_overflow_steady(input int unsigned cycles, input string what,
                                      output int unsigned count);
  /* verilator no_inline_task */
  logic [31:0] first_read;
  logic [31:0] second_read;
  host.read(RegErrOverflow, first_read);
  run_cycles(cycles);
  host.read(RegErrOverflow, second_read);
  require(second_read[15:0] == first_read[15:0],
          $sformatf("%s: ERR_OVERFLOW went from %0d to %0d with no entry popped", what,
                    first_read[15:0], second_read[15:0]));
  count = 32'(second_read[15:0]);
endtask

// Bit 1 for the entries logged, bit 3 exactly when something was counted.
task automatic hidden_expect_irq(input int unsigned overflow, input string what);
  /* verilator no_inline_task */
  logic [31:0] value;
  host.read(RegIrqStatus, value);
  require(value[1], $sformatf("%s: IRQ_STATUS 0x%08h, bit 1 not set", what, value));
  require(value[3] == (overflow != 0),
          $sformatf("%s: IRQ_STATUS 0x%08h with ERR_OVERFLOW %0d", what, value, overflow));
  require(irq, $sformatf("%s: irq low with IRQ_STATUS bit 1 set and enabled", what));
endtask

// VALUE MAPS
// Every key compares against every value-map entry, so with an EtherType
// entry and a protocol entry bad every key reads both and is flagged. Keys
// come in every cycle, so no idle slot reads the maps on its own.
task automatic test_hidden_vmap();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
  localparam logic [EthTypeW-1:0] Eth = 16'h0800;
  localparam logic [ProtoW-1:0] Proto = 8'h06;
  esn_spec_t   specs[$];
  esn_spec_t   s;
  int unsigned indices[$];
  int          eth_entry;
  int          proto_entry;
  int unsigned eth_bit;
  int unsigned proto_bit;
  int unsigned overflow;
  esn_key_t    k;

  rep_setup();
  sink.ready_percent = 90;
  for (int i = 0; i < 20; i++) begin
    s = rep_spec(50);
    if (i < 3) begin
      s.key_type_mask = 1'b1;
      s.key_type_value = 1'b0;
      s.sip_mask = s.sip_mask & ipv4_mask(32);
      s.sip_value = s.sip_value & s.sip_mask;
      s.dip_mask = s.dip_mask & ipv4_mask(32);
      s.dip_value = s.dip_value & s.dip_mask;
      s.ethertype_mask = 16'hFFFF;
      s.ethertype_value = Eth;
      s.proto_mask = 8'hFF;
      s.proto_value = Proto;
    end
    specs.push_back(s);
  end
  rep_load(specs, indices);
  for (int i = 0; i < HiddenKeys; i++) begin
    k = rep_key_for(30);
    if (chance(30)) k = gen.key_for_spec(specs[pick(3)]);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
  expect_no_overflow("before the flips");

  eth_entry = rep_vmap_entry(27, 32'(Eth));
  proto_entry = rep_vmap_entry(28, 32'(Proto));
  require(eth_entry >= 0 && proto_entry >= 0,
          $sformatf("no value-map entry for EtherType 0x%04h (%0d) or protocol %0d (%0d)", Eth,
                    eth_entry, Proto, proto_entry));
  eth_bit = $urandom_range(EthTypeW - 1, 0);
  proto_bit = $urandom_range(ProtoW - 1, 0);
  $display("%s: EtherType entry %0d bit %0d, protocol entry %0d bit %0d", test_name, eth_entry,
           eth_bit, proto_entry, proto_bit);
  rep_rows.push_back('{27, eth_entry});
  rep_rows.push_back('{28, proto_entry});
  rep_expect_from_now(RepExpectReaders);
  model.note_value_flip(27, eth_entry, 32'(Eth), eth_bit);
  fault.inject_vmap(27, eth_entry, eth_bit);
  model.note_value_flip(28, proto_entry, 32'(Proto), proto_bit);
  fault.inject_vmap(28, proto_entry, proto_bit);
  rep_run(2000, "both value-map entries flipped");

  hidden_overflow_steady(2000, "both value-map entries bad", overflow);
  hidden_expect_irq(overflow, "both value-map entries bad");
  hidden_expect_pair(err_word(27, eth_entry, 0), err_word(28, proto_entry, 0),
                     "both value-map entries bad");
  $display("%s: ERR_OVERFLOW %0d, %0d flagged results", test_name, overflow, error_results);
  rep_run(500, "after the log was read");
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// COLUMN METADATA
// A key reads, in every block, the metadata of the first column that
// matches it and holds a committed rule. Rule A is inserted and then rule B
// above it, so placement puts both in column 0 of the first two blocks
// without MAC strides. Every key of B also matches A and reads both entries;
// other keys of A read A's alone. The fillers rank below A, never match a
// key of A and fill the columns after it.
task automatic test_hidden_meta();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
  localparam logic [PrioW-1:0] PrioA = 16'd40000;
  localparam logic [PrioW-1:0] PrioB = 16'd50000;
  logic [11:0]      vlan;
  esn_spec_t        spec_a;
  esn_spec_t        spec_b;
  esn_spec_t        specs[$];
  esn_spec_t        s;
  logic [PrioW-1:0] prios[$];
  int unsigned      fillers[$];
  int unsigned      rule_a;
  int unsigned      rule_b;
  int               column_a;
  int               column_b;
  int unsigned      bit_a;
  int unsigned      bit_b;
  int unsigned      overflow;
  int unsigned      both;
  esn_key_t         k;

  rep_setup();
  keys.gap_percent = 10;
  vlan = 12'($urandom_range(4094, 1));
  spec_a = any_spec();
  spec_a.vlan_value = vlan;
  spec_a.vlan_mask = 12'hFFF;
  spec_b = spec_a;
  spec_b.dscp_value = 6'($urandom);
  spec_b.dscp_mask = 6'h3F;
  rule_a = unused_index();
  insert_rule(rule_a, PrioA, action_of(rule_a), spec_a);
  wait_commands();
  rule_b = unused_index();
  insert_rule(rule_b, PrioB, action_of(rule_b), spec_b);
  wait_commands();
  for (int i = 0; i < 20; i++) begin
    s = rep_spec(60);
    s.vlan_mask = 12'hFFF;
    s.vlan_value = vlan ^ 12'($urandom_range(4095, 1));
    specs.push_back(s);
    prios.push_back(PrioW'($urandom_range(30000, 2)));
  end
  hidden_free_indices(specs.size(), fillers);
  load_rules(fillers, specs, prios);
  wait_commands();
  require(model.rules[rule_a].valid && model.rules[rule_b].valid, "rule A or B was not loaded");
  sync_columns();
  column_a = model.column_of(rule_a);
  column_b = model.column_of(rule_b);
  $display("%s: rule A %0d in column %0d, rule B %0d in column %0d", test_name, rule_a, column_a,
           rule_b, column_b);
  require(column_a >= 0 && column_b >= 0 && column_a % BlockCols == column_b % BlockCols &&
          column_a / BlockCols != column_b / BlockCols,
          $sformatf("rules A and B in columns %0d and %0d, not at one index of two blocks",
                    column_a, column_b));

  for (int i = 0; i < HiddenKeys; i++) begin
    if (chance(40)) k = gen.key_for_spec(spec_b);
    else if (chance(35)) k = gen.key_for_spec(spec_a);
    else k = rep_key_for(30);
    key_list.push_back(k);
  end
  both = 0;
  /* verilator unroll_disable */
  foreach (key_list[i])
    if (rep_reads_row(key_list[i], 33, column_a) && rep_reads_row(key_list[i], 33, column_b)) both++;
  require(both > 0, "no key reads both metadata entries");
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
  expect_no_overflow("before the flips");

  bit_a = $urandom_range(RuleW - 1, 0);
  bit_b = $urandom_range(RuleW - 1, 0);
  $display("%s: rule-index bit %0d of column %0d, bit %0d of column %0d, %0d of %0d keys read both",
           test_name, bit_a, column_a, bit_b, column_b, both, key_list.size());
  rep_rows.push_back('{33, column_a});
  rep_rows.push_back('{33, column_b});
  rep_expect_from_now(RepExpectReaders);
  model.note_flip(33, column_a, bit_a);
  rep_flip_meta_rule(column_a, bit_a);
  model.note_flip(33, column_b, bit_b);
  rep_flip_meta_rule(column_b, bit_b);
  rep_run(2000, "both metadata entries flipped");

  hidden_overflow_steady(2000, "both metadata entries bad", overflow);
  hidden_expect_irq(overflow, "both metadata entries bad");
  hidden_expect_pair(err_word(33, column_a, 0), err_word(33, column_b, 0),
                     "both metadata entries bad");
  $display("%s: ERR_OVERFLOW %0d, %0d flagged results", test_name, overflow, error_results);
  rep_run(500, "after the log was read");
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// ACTION STORE
// The action store is cut into pieces of BankRows columns, and an idle slot
// reads one row, the same column of every piece. Only the full build has
// more than one piece. A key reads the action of its best rule alone, so
// two bad entries of one row meet only in the scrub. A MAC rule goes to
// column 0 and a rule without MAC match to the first column of the first
// block without MAC strides, which is the same row of the next piece.
`ifdef ESN_FAULT_INJECT
`ifndef ESN_BUILD_SMALL
task automatic hidden_flip_action(input int unsigned column, input int unsigned bit_index);
  int unsigned row;
  row = column % BankRows;
  @(negedge clk);
  if (fault.off) return;
  case (column / BankRows)
    0: `ESN_FLT_ACTION(0, 0).u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34.u_macro
        .mem[row][bit_index] ^= 1'b1;
    1: `ESN_FLT_ACTION(1, 0).u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34.u_macro
        .mem[row][bit_index] ^= 1'b1;
    2: `ESN_FLT_ACTION(2, 0).u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34.u_macro
        .mem[row][bit_index] ^= 1'b1;
    default: `ESN_FLT_ACTION(3, 0).u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34.u_macro
        .mem[row][bit_index] ^= 1'b1;
  endcase
endtask
`endif
`endif

task automatic test_hidden_action();
`ifdef ESN_FAULT_INJECT
`ifndef ESN_BUILD_SMALL
  esn_spec_t        spec_mac;
  esn_spec_t        spec_plain;
  esn_spec_t        specs[$];
  esn_spec_t        s;
  logic [PrioW-1:0] prios[$];
  int unsigned      fillers[$];
  int unsigned      rule_mac;
  int unsigned      rule_plain;
  int               column_mac;
  int               column_plain;
  int unsigned      bit_mac;
  int unsigned      bit_plain;
  int unsigned      overflow;
  esn_key_t         k;
  esn_key_t         quiet[$];
  esn_key_t         readers[$];

  rep_setup();
  spec_mac = any_spec();
  spec_mac.dmac_value = random_mac();
  spec_mac.dmac_mask = 48'hFFFF_FFFF_FFFF;
  spec_plain = any_spec();
  spec_plain.vlan_value = 12'($urandom_range(4094, 1));
  spec_plain.vlan_mask = 12'hFFF;
  rule_mac = unused_index();
  insert_rule(rule_mac, 16'd50000, action_of(rule_mac), spec_mac);
  wait_commands();
  rule_plain = unused_index();
  insert_rule(rule_plain, 16'd50000, action_of(rule_plain), spec_plain);
  wait_commands();
  for (int i = 0; i < 4; i++) begin
    s = rep_spec(60);
    s.vlan_mask = 12'hFFF;
    s.vlan_value = spec_plain.vlan_value ^ 12'($urandom_range(4095, 1));
    specs.push_back(s);
    prios.push_back(PrioW'($urandom_range(30000, 2)));
  end
  hidden_free_indices(specs.size(), fillers);
  load_rules(fillers, specs, prios);
  wait_commands();
  sync_columns();
  column_mac = model.column_of(rule_mac);
  column_plain = model.column_of(rule_plain);
  $display("%s: MAC rule %0d in column %0d, rule %0d in column %0d", test_name, rule_mac,
           column_mac, rule_plain, column_plain);
  require(column_mac >= 0 && column_plain >= 0 &&
          column_mac % BankRows == column_plain % BankRows &&
          column_mac / BankRows != column_plain / BankRows,
          $sformatf("columns %0d and %0d are not one row of two action-store pieces", column_mac,
                    column_plain));

  // keys that read neither entry, so the scrub alone can find them
  for (int i = 0; i < 1000; i++) begin
    do k = rep_key_for(30); while (rep_reads_row(k, 29, column_mac) ||
                                   rep_reads_row(k, 29, column_plain));
    quiet.push_back(k);
  end
  for (int i = 0; i < 1000; i++) begin
    k = gen.key_for_spec(chance(50) ? spec_mac : spec_plain);
    readers.push_back(k);
  end
  key_list = quiet;
  keys.gap_percent = 50;
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
  expect_no_overflow("before the flips");

  bit_mac = $urandom_range(ActionW, 0);
  bit_plain = $urandom_range(ActionW, 0);
  $display("%s: action bit %0d of column %0d, bit %0d of column %0d", test_name, bit_mac,
           column_mac, bit_plain, column_plain);
  rep_rows.push_back('{29, column_mac});
  rep_rows.push_back('{29, column_plain});
  rep_expect_from_now(RepExpectReaders);
  model.note_flip(29, column_mac, bit_mac);
  hidden_flip_action(column_mac, bit_mac);
  model.note_flip(29, column_plain, bit_plain);
  hidden_flip_action(column_plain, bit_plain);

  // three scrub passes with keys that read neither entry
  run_cycles(6000);
  require(rep_flagged == 0, $sformatf("%0d keys flagged that read neither bad entry", rep_flagged));
  hidden_overflow_steady(3000, "scrub alone", overflow);
  hidden_expect_irq(overflow, "scrub alone");
  hidden_expect_pair(err_word(29, column_mac, 0), err_word(29, column_plain, 0), "scrub alone");
  $display("%s: scrub alone, ERR_OVERFLOW %0d", test_name, overflow);

  // keys of both rules, each flagged
  stop_traffic();
  key_list = readers;
  keys.gap_percent = 20;
  rep_expect_from_now(RepExpectReaders);
  start_traffic(KeysList);
  rep_run(2000, "keys of both rules");
  hidden_overflow_steady(2000, "keys of both rules", overflow);
  hidden_expect_pair(err_word(29, column_mac, 0), err_word(29, column_plain, 0),
                     "keys of both rules");
  $display("%s: keys of both rules, ERR_OVERFLOW %0d, %0d flagged results", test_name, overflow,
           error_results);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// PREFIX MANAGER
// Rules A and B each hold a source /24 of their own, and the label-table
// entries of both labels are flipped. Keys run in every cycle, so no idle
// slot lets the manager scrub its table. Results are then held until
// key_ready has stayed low, and deletes of A and B are pushed. Both are
// refused with TABLE_ERROR before the pipeline moves again, so the second
// report meets the first in the manager: exactly one is logged and
// ERR_OVERFLOW counts the other. Once keys stop, the scrub reads both
// labels and the dropped report comes back.
task automatic test_hidden_pfxmgr();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
  localparam int unsigned Prefixes = 6;
  esn_spec_t        specs[$];
  esn_spec_t        s;
  int unsigned      indices[$];
  logic [31:0]      address;
  int               label[Prefixes];
  int               low;
  int               high;
  int unsigned      bit_low;
  int unsigned      bit_high;
  int unsigned      quiet;
  int unsigned      accepted_before;
  int unsigned      taken_before;
  logic [31:0]      entry_low;
  logic [31:0]      entry_high;
  logic [31:0]      entries[$];
  logic [31:0]      distinct[$];
  logic [31:0]      value;
  longint unsigned  start;
  esn_key_t         k;

  rep_setup();
  sink.ready_percent = 100;
  for (int i = 0; i < Prefixes; i++) begin
    address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
    s = ipv4_spec(address, 24, 0, 0);
    s.dport_lo = 16'(i);
    specs.push_back(s);
  end
  for (int i = 0; i < 10; i++) begin
    s = rep_spec(60);
    s.sip_mask = '0;
    s.sip_value = '0;
    specs.push_back(s);
  end
  rep_load(specs, indices);

  // the labels that the bucket entries of the prefixes hold
  fault.snap_buckets();
  for (int i = 0; i < Prefixes; i++) begin
    label[i] = -1;
    for (int t = 0; t < esn_pfx_pkg::NumTables; t++)
      for (int b = 0; b < NumBuckets; b++)
        for (int slot = 0; slot < SlotsPerBucket; slot++)
          if (slot_of(fault.bucket_image[0][t][b], slot).label != 0 &&
              slot_of(fault.bucket_image[0][t][b], slot).prefix == specs[i].sip_value)
            label[i] = int'(slot_of(fault.bucket_image[0][t][b], slot).label);
  end
  low = -1;
  high = -1;
  for (int i = 0; i < Prefixes; i++) begin
    if (label[i] < 0) continue;
    model.set_label(0, specs[i], label[i]);
    if (low < 0 || label[i] < label[low]) low = i;
    if (high < 0 || label[i] > label[high]) high = i;
  end
  require(low >= 0 && high >= 0 && label[high] > label[low] + 1,
          "fewer than two source prefixes in bucket slots, or their labels are neighbours");
  entry_low = err_word(SipLabelTable, label[low], 0);
  entry_high = err_word(SipLabelTable, label[high], 0);

  for (int i = 0; i < HiddenKeys; i++) begin
    k = rep_key_for(30);
    if (chance(40)) k = gen.key_for_spec(specs[pick(specs.size())]);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);

  bit_low = $urandom_range(RepLabelEntryW - 1, 0);
  bit_high = $urandom_range(RepLabelEntryW - 1, 0);
  $display("%s: rule %0d label %0d entry bit %0d, rule %0d label %0d entry bit %0d", test_name,
           indices[low], label[low], bit_low, indices[high], label[high], bit_high);
  model.note_label_entry_flip(0, label[low]);
  rep_flip_label_entry(0, label[low], bit_low);
  model.note_label_entry_flip(0, label[high]);
  rep_flip_label_entry(0, label[high], bit_high);
  run_cycles(500);
  read_log(entries);
  require(entries.size() == 0, $sformatf("log holds%s before any command read the flipped entries",
                                         log_text(entries)));
  expect_no_overflow("before the deletes");

  // hold results until the pipeline stands
  sink.stall_cycles = 1000000;
  start = cycle;
  quiet = 0;
  while (quiet < HiddenSettle) begin
    @(posedge clk);
    quiet = key_ready ? 0 : quiet + 1;
    if (cycle - start > 5000) fail("key_ready never stayed low with results held");
  end
  accepted_before = keys_accepted;
  taken_before = results_taken;
  hidden_advanced = 0;
  hidden_stalled = 1;
  fork
    while (hidden_stalled) begin
      @(posedge clk);
      if (key_ready || (res_valid && res_ready)) hidden_advanced = 1;
    end
  join_none
  push_when_room(make_cmd(OpDelete, indices[low], 0, 0, any_spec()));
  push_when_room(make_cmd(OpDelete, indices[high], 0, 0, any_spec()));
  start = cycle;
  while (cmd_pending.size() > 0 || cmd_requests.size() > 0) begin
    if (cycle - start > 20000)
      fail("the refused deletes got no status within 20,000 cycles of held results");
    @(posedge clk);
  end
  hidden_stalled = 0;
  require(!hidden_advanced && keys_accepted == accepted_before && results_taken == taken_before,
          "the pipeline moved between the two refused deletes");
  require(code_count[5'(StTableError)] == 2,
          $sformatf("%0d TABLE_ERROR statuses, expected 2", code_count[5'(StTableError)]));
  sink.stall_cycles = 0;

  // keys in every cycle again, so only the commands have reported
  run_cycles(1000);
  host.read(RegErrOverflow, value);
  read_log(entries);
  $display("%s: after the deletes, log read%s, ERR_OVERFLOW %0d", test_name, log_text(entries),
           value[15:0]);
  require(entries.size() == 1 && (entries[0] == entry_low || entries[0] == entry_high) && value[15:0] == 1,
          $sformatf({"two refused deletes while results were held: log read%s and ERR_OVERFLOW ",
                     "%0d, expected one of 0x%08h and 0x%08h and ERR_OVERFLOW 1"},
                    log_text(entries), value[15:0], entry_low, entry_high));
  hidden_expect_irq(32'(value[15:0]), "two refused deletes");

  // the scrub brings back the dropped report
  stop_traffic();
  run_cycles(8000);
  read_log(entries);
  log_distinct(entries, distinct);
  $display("%s: after the scrub, log read%s", test_name, log_text(entries));
  require(distinct.size() == 2 && entry_low inside {distinct} && entry_high inside {distinct},
          $sformatf("after the scrub: log read%s, expected 0x%08h and 0x%08h", log_text(entries),
                    entry_low, entry_high));
  host.read(RegErrOverflow, value);
  require(value[15:0] == 1, $sformatf("ERR_OVERFLOW %0d after the scrub, expected 1", value[15:0]));
  require(error_results == 0, $sformatf("%0d keys flagged for label-table entries", error_results));
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// TEST DISPATCH
task automatic run_hidden_test(input string name, output bit found);
  found = 1;
  case (name)
    "hidden_vmap": `ESN_RUN_TEST(test_hidden_vmap)
    "hidden_meta": `ESN_RUN_TEST(test_hidden_meta)
    "hidden_action": `ESN_RUN_TEST(test_hidden_action)
    "hidden_pfxmgr": `ESN_RUN_TEST(test_hidden_pfxmgr)
    default: found = 0;
  endcase
endtask
