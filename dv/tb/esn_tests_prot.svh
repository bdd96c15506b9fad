// PROTECTION TESTS
localparam logic [11:0] RegErrOverflow = 12'h128;
localparam logic [11:0] RegColumnSelect = 12'h130;
localparam logic [11:0] RegColumnInfo = 12'h134;

localparam int unsigned HealCycles = 64;  // heal queued, run and written, after its entry is logged

// Keys and results as seen at the ports, for the checks below. A key
// "reads" a bad entry when it reads small stride 0 row prot_small_row, low
// sport row prot_sport_row, or any entry at all while prot_every_key is set.
// Results are kept with the cycle their key was accepted in, so a window is
// checked once its bounds are known.
typedef struct {
  esn_key_t        key;
  longint unsigned accepted;
  logic            error;
} prot_seen_t;

esn_key_t        prot_key[$];
longint unsigned prot_key_cycle[$];
prot_seen_t      prot_seen[$];
int              prot_small_row = -1;
int              prot_sport_row = -1;
bit              prot_every_key;
bit              prot_watch_on;

localparam int unsigned ExpectReaders = 1;  // readers flagged and only they
localparam int unsigned ExpectClean = 2;  // nobody flagged

function automatic logic [8:0] small0_slice(input esn_key_t k);
  /* verilator no_inline_task */
  return {k.policy, k.key_type, k.in_port[15:12]};
endfunction

function automatic bit prot_reads(input esn_key_t k);
  /* verilator no_inline_task */
  if (prot_every_key) return 1;
  if (prot_small_row >= 0 && int'(small0_slice(k)) == prot_small_row) return 1;
  if (prot_sport_row >= 0 && int'(k.sport[7:0]) == prot_sport_row) return 1;
  return 0;
endfunction

task automatic prot_watch();
  /* verilator no_inline_task */
  prot_seen_t seen;
  forever begin
    @(posedge clk);
    if (!rst_n || !prot_watch_on) begin
      prot_key.delete();
      prot_key_cycle.delete();
      prot_seen.delete();
      continue;
    end
    if (res_valid && res_ready) begin
      if (prot_key.size() == 0) fail("protection check: result with no key");
      seen.key = prot_key.pop_front();
      seen.accepted = prot_key_cycle.pop_front();
      seen.error = res_error;
      prot_seen.push_back(seen);
    end
    if (key_valid && key_ready) begin
      prot_key.push_back(key);
      prot_key_cycle.push_back(cycle);
    end
  end
endtask

task automatic prot_start();
  /* verilator no_inline_task */
  prot_watch_on = 1;
  fork
    prot_watch();
  join_none
endtask

task automatic prot_rows(input int small_row, input int sport_row, input bit every_key);
  /* verilator no_inline_task */
  prot_small_row = small_row;
  prot_sport_row = sport_row;
  prot_every_key = every_key;
endtask

// Checks the results of the keys accepted in cycles from to upto - 1, once
// all of them are out, and forgets older results. Unless need_some is
// clear, a window with nobody flagged or no clean reader fails.
task automatic prot_check(input longint unsigned from, input longint unsigned upto,
                          input int unsigned expect_kind, input string what,
                          input bit need_some = 1);
  /* verilator no_inline_task */
  int unsigned flagged;
  int unsigned clean_readers;
  bit          reads;
  prot_seen_t  kept[$];
  while (prot_key_cycle.size() > 0 && prot_key_cycle[0] < upto) @(posedge clk);
  flagged = 0;
  clean_readers = 0;
  /* verilator unroll_disable */
  foreach (prot_seen[i]) begin
    if (prot_seen[i].accepted >= upto) kept.push_back(prot_seen[i]);
    if (prot_seen[i].accepted < from || prot_seen[i].accepted >= upto) continue;
    reads = prot_reads(prot_seen[i].key);
    if (prot_seen[i].error) flagged++;
    else if (reads) clean_readers++;
    if (expect_kind == ExpectReaders && prot_seen[i].error != reads)
      fail($sformatf("%s: key accepted at cycle %0d %s the bad entry but res_error is %0b\n  key %s",
                     what, prot_seen[i].accepted, reads ? "reads" : "does not read",
                     prot_seen[i].error, key_text(prot_seen[i].key)));
    if (expect_kind == ExpectClean && prot_seen[i].error)
      fail($sformatf("%s: key accepted at cycle %0d flagged after the entry was rewritten\n  key %s",
                     what, prot_seen[i].accepted, key_text(prot_seen[i].key)));
  end
  prot_seen = kept;
  if (!need_some) return;
  if (expect_kind == ExpectReaders)
    require(flagged > 0, $sformatf("%s: no key was flagged", what));
  if (expect_kind == ExpectClean)
    require(clean_readers > 0, $sformatf("%s: no key read the rewritten entry", what));
endtask

// Runs for some cycles and checks the keys accepted meanwhile.
task automatic run_and_check(input int unsigned cycles, input int unsigned expect_kind,
                             input string what);
  /* verilator no_inline_task */
  longint unsigned from;
  from = cycle;
  run_cycles(cycles);
  prot_check(from, cycle, expect_kind, what);
endtask

// ERROR LOG
function automatic logic [31:0] err_word(input int unsigned table_id, input int unsigned row,
                                         input int unsigned part);
  /* verilator no_inline_task */
  return {1'b1, 1'b0, 6'(table_id), 3'b0, 5'(part), 4'b0, 12'(row)};
endfunction

// Pops the log until it reads empty. A popped entry is logged again at its
// next report, so a persistent error comes back after each pop. An entry
// met a third time is left in the log.
task automatic read_log(output logic [31:0] entries[$]);
  /* verilator no_inline_task */
  logic [31:0] value;
  int unsigned times;
  entries.delete();
  forever begin
    host.read(RegErrInfo, value);
    if (!value[31]) break;
    times = 0;
    /* verilator unroll_disable */
    foreach (entries[i]) if (entries[i] == value) times++;
    if (times >= 2) break;
    entries.push_back(value);
    host.write(RegErrPop, 32'h1);
    if (entries.size() > 64) fail("error log never empties");
  end
endtask

function automatic string log_text(input logic [31:0] entries[$]);
  /* verilator no_inline_task */
  string text;
  text = "";
  /* verilator unroll_disable */
  foreach (entries[i]) text = {text, $sformatf(" 0x%08h", entries[i])};
  return text;
endfunction

function automatic void log_distinct(input logic [31:0] entries[$], output logic [31:0] distinct[$]);
  /* verilator no_inline_task */
  bit seen;
  distinct.delete();
  /* verilator unroll_disable */
  foreach (entries[i]) begin
    seen = 0;
    /* verilator unroll_disable */
    foreach (distinct[d]) if (distinct[d] == entries[i]) seen = 1;
    if (!seen) distinct.push_back(entries[i]);
  end
endfunction

function automatic void compare_log(input logic [31:0] entries[$], input logic [31:0] wanted[$],
                                    input string what);
  /* verilator no_inline_task */
  if (entries.size() != wanted.size())
    fail($sformatf("%s: %0d log entries (%s ), expected %0d (%s )", what, entries.size(),
                   log_text(entries), wanted.size(), log_text(wanted)));
  /* verilator unroll_disable */
  foreach (wanted[i])
    if (entries[i] != wanted[i])
      fail($sformatf("%s: log entry %0d is 0x%08h, expected 0x%08h", what, i, entries[i],
                     wanted[i]));
endfunction

// The log holds exactly these entries and none comes back after its pop.
task automatic expect_log(input logic [31:0] wanted[$], input string what);
  /* verilator no_inline_task */
  logic [31:0] entries[$];
  read_log(entries);
  compare_log(entries, wanted, what);
endtask

// For errors that stay: the entries in order of first appearance, each of
// which may come back after its pop.
task automatic expect_log_persistent(input logic [31:0] wanted[$], input string what);
  /* verilator no_inline_task */
  logic [31:0] entries[$];
  logic [31:0] distinct[$];
  read_log(entries);
  log_distinct(entries, distinct);
  compare_log(distinct, wanted, what);
endtask

// The log holds some of these entries, each at most once.
task automatic expect_log_within(input logic [31:0] allowed[$], input string what,
                                 output logic [31:0] entries[$]);
  /* verilator no_inline_task */
  bit known;
  logic [31:0] distinct[$];
  read_log(entries);
  log_distinct(entries, distinct);
  if (distinct.size() != entries.size())
    fail($sformatf("%s: an entry came back after its pop:%s", what, log_text(entries)));
  /* verilator unroll_disable */
  foreach (entries[i]) begin
    known = 0;
    /* verilator unroll_disable */
    foreach (allowed[a]) if (allowed[a] == entries[i]) known = 1;
    if (!known) fail($sformatf("%s: log holds%s, allowed only%s", what, log_text(entries),
                               log_text(allowed)));
  end
endtask

task automatic expect_no_overflow(input string what);
  /* verilator no_inline_task */
  logic [31:0] value;
  host.read(RegErrOverflow, value);
  require(value[15:0] == 0, $sformatf("%s: ERR_OVERFLOW %0d", what, value[15:0]));
endtask

task automatic expect_irq_logged();
  /* verilator no_inline_task */
  logic [31:0] value;
  host.read(RegIrqStatus, value);
  require(value[1], "IRQ_STATUS bit 1 not set after a logged parity error");
  require(irq, "irq low after a parity error with bit 1 enabled");
endtask

// IRQ_STATUS bit 1 alone is enabled, so irq rises when an entry is logged.
// It is sampled a cycle late and lags the log by one more cycle at most.
task automatic clear_logged_irq();
  /* verilator no_inline_task */
  host.write(RegIrqStatus, 32'h2);
  run_cycles(2);
  require(!irq, "irq still high after IRQ_STATUS bit 1 was cleared");
endtask

task automatic wait_logged(input int unsigned limit, input string what,
                           output longint unsigned logged_at);
  /* verilator no_inline_task */
  longint unsigned start;
  start = cycle;
  while (!irq) begin
    if (cycle - start > limit) fail($sformatf("%s: nothing logged within %0d cycles", what, limit));
    @(posedge clk);
  end
  logged_at = cycle - 2;
endtask

// COLUMNS
task automatic committed_columns(output int unsigned columns[$]);
  /* verilator no_inline_task */
  logic [31:0] value;
  columns.delete();
  /* verilator unroll_disable */
  for (int c = 0; c < NumCols; c++) begin
    host.write(RegColumnSelect, 32'(c));
    host.read(RegColumnInfo, value);
    if (value[31]) columns.push_back(c);
  end
endtask

function automatic bit column_held(input int unsigned held[$], input int unsigned column);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (held[i]) if (held[i] == column) return 1;
  return 0;
endfunction

// FREE-COLUMN HEAL
// Flips a bit in a column that has been free since the last column pass.
// A key accepted before the entry is logged is ahead of the heal's write
// slot and must be flagged; a key accepted HealCycles after it must not.
task automatic free_heal_phase(input int unsigned table_id, input int unsigned row,
                               input int unsigned bit_index, input string what);
  /* verilator no_inline_task */
  longint unsigned flipped_at;
  longint unsigned logged_at;
  logic [31:0]     wanted[$];
  logic [31:0]     none[$];
  int unsigned     part;
  int              last_flagged;

  part = bit_index / PartBits;
  if (table_id == 3) prot_rows(row, -1, 0);
  else prot_rows(-1, row, 0);
  clear_logged_irq();
  flipped_at = cycle;
  if (table_id == 3) fault.inject_flip(3, row, bit_index);
  else fault.inject_range_low(table_id, row, bit_index);
  wait_logged(2000, what, logged_at);
  run_cycles(HealCycles + 1500);
  last_flagged = -1;
  /* verilator unroll_disable */
  foreach (prot_seen[i]) if (prot_seen[i].error) last_flagged = int'(prot_seen[i].accepted - logged_at);
  prot_check(flipped_at, logged_at, ExpectReaders, {what, ", before the log"}, 0);
  prot_check(logged_at + HealCycles, cycle, ExpectClean, {what, ", after the heal"});
  wanted = '{err_word(table_id, row, part)};
  expect_log(wanted, what);
  run_cycles(500);
  expect_log(none, {what, ", after the pop"});
  expect_no_overflow(what);
  $display("heal: %s, table %0d row %0d bit %0d, logged %0d cycles after the flip, last key flagged %0d cycles after the log",
           what, table_id, row, bit_index, logged_at - flipped_at, last_flagged);
  prot_rows(-1, -1, 0);
endtask

// RULES AND KEYS
function automatic esn_spec_t plain_spec();
  /* verilator no_inline_task */
  esn_spec_t s;
  s = gen.openflow_spec();
  s.dmac_mask = '0;
  s.smac_mask = '0;
  s.dmac_value = '0;
  s.smac_value = '0;
  return s;
endfunction

task automatic load_plain_rules(input int unsigned count, output int unsigned indices[$]);
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  random_indices(count, indices);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    specs.push_back(plain_spec());
    prios.push_back(PrioW'($urandom_range(65535, 2)));
  end
  load_rules(indices, specs, prios);
  wait_commands();
endtask

function automatic int unsigned unused_index();
  /* verilator no_inline_task */
  int unsigned index;
  do index = pick(NumRules); while (model.rules[index].valid);
  return index;
endfunction

function automatic esn_key_t live_or_random_key();
  /* verilator no_inline_task */
  int unsigned live[$];
  /* verilator unroll_disable */
  foreach (model.rules[i]) if (model.rules[i].valid) live.push_back(i);
  if (live.size() > 0 && chance(70)) return gen.key_for_spec(model.rules[live[pick(live.size())]].spec);
  return gen.random_key();
endfunction

function automatic esn_key_t with_small0(input esn_key_t k, input int unsigned row);
  /* verilator no_inline_task */
  logic [8:0] slice;
  slice = 9'(row);
  k.policy = slice[8:5];
  k.key_type = slice[4];
  k.in_port[15:12] = slice[3:0];
  return k;
endfunction

function automatic esn_key_t with_sport_low(input esn_key_t k, input int unsigned row);
  /* verilator no_inline_task */
  k.sport[7:0] = 8'(row);
  return k;
endfunction

task automatic prot_setup();
  /* verilator no_inline_task */
  start_up();
  set_default_action({16'hDEF0, seed[15:0]});
  gen.new_palette(NumGroups);
  host.write(RegIrqStatus, 32'hF);
  host.write(RegIrqEnable, 32'h2);
  errors_allowed = 1;
endtask

// FREE-COLUMN HEAL AND HELD COLUMNS
// Only inserts have run before the flips, so every free column has been
// free since the last column pass and holds zeros. A flipped bit there is
// healed once it is logged. A flipped bit in a column holding a rule stays
// flagged through the heal and an insert, and is healed only when the part
// holds no rule and the entry is logged again after a pop.
task automatic test_heal_free();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  int unsigned     indices[$];
  int unsigned     held[$];
  int unsigned     free[$];
  int unsigned     row;
  int unsigned     sport_row;
  int unsigned     column;
  int unsigned     held_column;
  int unsigned     bit_index;
  int unsigned     part;
  bit              part_empty;
  longint unsigned flipped_at;
  longint unsigned logged_at;
  longint unsigned popped_at;
  logic [31:0]     value;
  logic [31:0]     wanted[$];
  logic [31:0]     none[$];
  esn_key_t        k;

  prot_setup();
  load_plain_rules(8, indices);
  committed_columns(held);
  require(held.size() == indices.size(), $sformatf("%0d committed columns for %0d rules",
                                                   held.size(), indices.size()));
  row = $urandom_range(511, 0);
  sport_row = $urandom_range(255, 0);
  for (int i = 0; i < 600; i++) begin
    k = live_or_random_key();
    if (chance(30)) k = with_small0(k, row);
    if (chance(30)) k = with_sport_low(k, sport_row);
    key_list.push_back(k);
  end
  prot_start();
  sink.ready_percent = 80;
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  // small stride 0, a free column, in a part without rules where there is one
  /* verilator unroll_disable */
  for (int p = 0; p < NumCols / PartBits; p++) begin
    part_empty = 1;
    /* verilator unroll_disable */
    foreach (held[i]) if (held[i] / PartBits == p) part_empty = 0;
    if (part_empty) for (int c = p * PartBits; c < (p + 1) * PartBits; c++) free.push_back(c);
  end
  if (free.size() == 0)
    for (int c = 0; c < NumCols; c++) if (!column_held(held, c)) free.push_back(c);
  column = free[pick(free.size())];
  free_heal_phase(3, row, column, "small stride free column");

  // low sport, a free column of a part that holds a rule
  held_column = held[pick(held.size())];
  part = held_column * LowCodeW / PartBits;
  free.delete();
  for (int c = part * PartBits / LowCodeW; c < (part + 1) * PartBits / LowCodeW; c++)
    if (!column_held(held, c)) free.push_back(c);
  require(free.size() > 0, $sformatf("low sport part %0d has no free column", part));
  column = free[pick(free.size())];
  bit_index = column * LowCodeW + $urandom_range(LowCodeW - 1, 0);
  free_heal_phase(20, sport_row, bit_index, "low sport free column of a held part");

  // low sport, a column holding a rule
  bit_index = held_column * LowCodeW + $urandom_range(LowCodeW - 1, 0);
  wanted = '{err_word(20, sport_row, part)};
  prot_rows(-1, sport_row, 0);
  clear_logged_irq();
  flipped_at = cycle;
  fault.inject_range_low(20, sport_row, bit_index);
  wait_logged(2000, "held column flipped", logged_at);
  run_cycles(1500);
  prot_check(flipped_at, cycle, ExpectReaders, "held column, through its heal");
  expect_log_persistent(wanted, "held column");
  expect_no_overflow("held column");

  // an insert into the same part leaves it flagged
  insert_rule(unused_index(), 16'd1, 32'hA0A0_0002, plain_spec());
  wait_commands();
  require(last_code == StOk, $sformatf("insert into the held part returned %0d", last_code));
  committed_columns(held);
  require(column_held(held, held_column), "the flipped column no longer holds its rule");
  run_and_check(1000, ExpectReaders, "held column after an insert");

  // with every rule deleted the entry stays in the log, so no heal is queued
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid) push_when_room(make_cmd(OpDelete, i, 0, 0, any_spec()));
  wait_commands();
  run_and_check(500, ExpectReaders, "held part after the deletes");
  host.read(RegErrInfo, value);
  require(value == wanted[0], $sformatf("ERR_INFO 0x%08h after the deletes, expected 0x%08h",
                                        value, wanted[0]));

  // popped, the entry is logged again and its heal zeroes the part
  clear_logged_irq();
  host.write(RegErrPop, 32'h1);
  popped_at = cycle;
  wait_logged(2000, "emptied part popped", logged_at);
  run_cycles(HealCycles + 1500);
  prot_check(popped_at, logged_at, ExpectReaders, "emptied part, before it is logged again", 0);
  prot_check(logged_at + HealCycles, cycle, ExpectClean, "emptied part, after its heal");
  expect_log(wanted, "emptied part logged again");
  run_cycles(500);
  expect_log(none, "emptied part after its heal");
  expect_no_overflow("emptied part");
  prot_rows(-1, -1, 0);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// VALUE-MAP PARITY
// Every key compares against every value-map entry, so one bad entry flags
// every key. The entry is referenced by rules, so its way back is a modify
// of every rule with an exact match on that field: each takes a good entry
// and the last release zeroes the bad one.
task automatic vmap_phase(input int unsigned table_id);
  /* verilator no_inline_task */
  int unsigned      indices[$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      in_use[$];
  int unsigned      entry;
  int unsigned      bit_index;
  int unsigned      modified;
  longint unsigned  flipped_at;
  longint unsigned  logged_at;
  longint unsigned  done_at;
  logic [31:0]      wanted[$];
  logic [31:0]      none[$];
  logic [31:0]      entries[$];
  esn_spec_t        s;
  int unsigned      errors_before;
  string            what;

  prot_setup();
  errors_before = error_results;
  random_indices(8, indices);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    s = plain_spec();
    s.ethertype_mask = 16'hFFFF;
    s.ethertype_value = (i % 2 == 1) ? 16'h86DD : 16'h0800;
    s.key_type_mask = 1'b1;
    s.key_type_value = 1'(i % 2);
    s.sip_mask = '0;
    s.sip_value = '0;
    s.dip_mask = '0;
    s.dip_value = '0;
    s.proto_mask = 8'hFF;
    s.proto_value = (i % 3 == 0) ? 8'd17 : 8'd6;
    specs.push_back(s);
    prios.push_back(random_prio());
  end
  load_rules(indices, specs, prios);
  wait_commands();
  sink.ready_percent = 75;
  hit_percent = 60;
  start_traffic(KeysMixed);
  run_cycles(300);
  require(error_results == errors_before, "res_error before any flip");

  for (int i = 0; i < (table_id == 27 ? NumEthEntries : NumProtoEntries); i++)
    if (fault.vmap_in_use(table_id, i)) in_use.push_back(i);
  require(in_use.size() > 0, $sformatf("no entry in use in table %0d", table_id));
  entry = in_use[pick(in_use.size())];
  bit_index = $urandom_range(table_id == 27 ? EthTypeW - 1 : ProtoW - 1, 0);
  what = $sformatf("table %0d entry %0d flipped", table_id, entry);
  prot_rows(-1, -1, 1);
  clear_logged_irq();
  flipped_at = cycle;
  fault.inject_vmap(table_id, entry, bit_index);
  wait_logged(1000, what, logged_at);
  run_cycles(1000);
  prot_check(flipped_at + 1, cycle, ExpectReaders, what);
  expect_irq_logged();
  wanted = '{err_word(table_id, entry, 0)};
  expect_log_persistent(wanted, what);
  expect_no_overflow(what);

  // way back
  modified = 0;
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid && (table_id == 27 ? model.rules[i].spec.ethertype_mask != 0 :
                                                  model.rules[i].spec.proto_mask != 0)) begin
      push_when_room(make_cmd(OpModify, i, model.rules[i].prio, 32'hB0B0_0000 | 32'(i),
                              model.rules[i].spec));
      modified++;
    end
  wait_commands();
  done_at = cycle;
  require(code_count.sum() == code_count[StOk],
          $sformatf("%s: a command of the way back did not return OK", what));
  run_cycles(300);
  expect_log_within(wanted, {what, ", after the modifies"}, entries);
  run_cycles(1000);
  prot_check(done_at, cycle, ExpectClean, {what, ", after the modifies"});
  expect_log(none, {what, ", after the modifies and a pop"});
  expect_no_overflow({what, ", after the modifies"});
  $display("vmap_parity: table %0d entry %0d bit %0d, %0d rules modified", table_id, entry,
           bit_index, modified);

  // an entry no rule refers to is zeroed on the advance that reports it
  in_use.delete();
  for (int i = 0; i < (table_id == 27 ? NumEthEntries : NumProtoEntries); i++)
    if (!fault.vmap_in_use(table_id, i)) in_use.push_back(i);
  require(in_use.size() > 0, $sformatf("no free entry in table %0d", table_id));
  entry = in_use[pick(in_use.size())];
  bit_index = $urandom_range(table_id == 27 ? EthTypeW - 1 : ProtoW - 1, 0);
  what = $sformatf("table %0d free entry %0d flipped", table_id, entry);
  clear_logged_irq();
  flipped_at = cycle;
  fault.inject_vmap(table_id, entry, bit_index);
  wait_logged(1000, what, logged_at);
  run_cycles(1000);
  prot_check(logged_at, cycle, ExpectClean, {what, ", after the report"});
  wanted = '{err_word(table_id, entry, 0)};
  expect_log(wanted, what);
  run_cycles(500);
  expect_log(none, {what, ", after the pop"});
  expect_no_overflow(what);
  prot_rows(-1, -1, 0);
  drain();
endtask

task automatic test_vmap_parity();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  prot_start();
  vmap_phase(27);
  vmap_phase(28);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// Distinct /24 prefixes that hash to one bucket in each table, one more
// than the two buckets hold.
function automatic void crowded_prefixes(output logic [31:0] crowd[$]);
  /* verilator no_inline_task */
  logic [31:0]      found[int][$];
  logic [31:0]      address;
  logic [AddrW-1:0] masked;
  int               pair;
  int               chosen;
  bit               repeated;

  chosen = -1;
  while (chosen < 0) begin
    address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
    masked = {96'b0, address};
    pair = int'({esn_pfx_pkg::pfx_hash(masked, 1'b0), esn_pfx_pkg::pfx_hash(masked, 1'b1)});
    if (!found.exists(pair)) found[pair] = {};
    crowd = found[pair];
    repeated = 0;
    /* verilator unroll_disable */
    foreach (crowd[i]) if (crowd[i] == address) repeated = 1;
    if (repeated) continue;
    crowd.push_back(address);
    found[pair] = crowd;
    if (crowd.size() > 2 * SlotsPerBucket) chosen = pair;
  end
endfunction

// STASH PARITY
// Nine /24 prefixes that hash to one bucket in each table fill both
// buckets, so one of them must go to the stash. The source engine is
// checked first, then after a reset the destination engine.
task automatic stash_phase(input int unsigned engine);
  /* verilator no_inline_task */
  logic [31:0]      crowd[$];
  int unsigned      indices[$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      entry;
  int unsigned      in_use[$];
  logic [31:0]      wanted[$];
  int unsigned      errors_before;
  longint unsigned  flipped_at;

  prot_setup();
  errors_before = error_results;
  crowded_prefixes(crowd);
  random_indices(crowd.size(), indices);
  /* verilator unroll_disable */
  foreach (crowd[i]) begin
    if (engine == 0) specs.push_back(ipv4_spec(crowd[i], 24, 0, 0));
    else specs.push_back(ipv4_spec(0, 0, crowd[i], 24));
    prios.push_back(random_prio());
  end
  load_rules(indices, specs, prios);
  wait_commands();

  for (int i = 0; i < StashDepth; i++) if (fault.stash_label(engine, i) != 0) in_use.push_back(i);
  require(in_use.size() > 0, $sformatf("no stash entry of engine %0d in use after %0d colliding prefixes",
                                       engine, crowd.size()));
  entry = in_use[pick(in_use.size())];

  sink.ready_percent = 75;
  hit_percent = 70;
  start_traffic(KeysMixed);
  run_cycles(300);
  require(error_results == errors_before, "res_error before any flip");
  prot_rows(-1, -1, 1);
  flipped_at = cycle;
  fault.inject_stash(engine, entry, $urandom_range(31, 8));
  run_cycles(1000);
  prot_check(flipped_at + 1, cycle, ExpectReaders,
             $sformatf("engine %0d stash entry %0d flipped", engine, entry));
  expect_irq_logged();
  wanted = '{err_word(25 + engine, entry, 0)};
  expect_log_persistent(wanted, $sformatf("engine %0d stash entry %0d flipped", engine, entry));
  $display("stash_parity: engine %0d entry %0d", engine, entry);
  prot_rows(-1, -1, 0);
  drain();
endtask

task automatic test_stash_parity();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  prot_start();
  stash_phase(0);
  stash_phase(1);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// LOG UNDER A STALL
// Rows A (small stride 0) and B (low sport) each get a flipped bit in a
// column holding a rule, so the heals their entries queue leave both
// flagged. Keys are offered in every cycle from before the flips until the
// last round is read, so the scrub, which reads only in slots with no key
// and no command, adds no report. Each round sends B keys and keys that
// read both rows, and stalls the results in the middle of the burst, one
// key later each round, so that one round holds a reading key in its check
// stage. While the stall holds, the log is popped and must then stay empty,
// because a stalled key has made its report already. After the burst the
// log holds what the rest of the burst reported, each entry once.
task automatic test_log_stall();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  localparam int unsigned Rounds = 4;
  localparam int unsigned Gap = 1500;
  localparam int unsigned StallCycles = 600;
  int unsigned     indices[$];
  int unsigned     held[$];
  int unsigned     row_a;
  int unsigned     row_b;
  int unsigned     column_a;
  int unsigned     bit_b;
  int unsigned     lead;
  int unsigned     start[Rounds];
  int unsigned     kinds[Rounds][$];
  logic [31:0]     entry_a;
  logic [31:0]     entry_b;
  logic [31:0]     both[$];
  logic [31:0]     stalled[$];
  logic [31:0]     after[$];
  logic [31:0]     none[$];
  logic [31:0]     value;
  longint unsigned flipped_at;
  longint unsigned popped_at;
  bit              read_a;
  bit              read_b;
  bit              seen_a;
  bit              seen_b;
  esn_key_t        k;

  prot_setup();
  load_plain_rules(6, indices);
  committed_columns(held);
  require(held.size() == indices.size(), $sformatf("%0d committed columns for %0d rules",
                                                   held.size(), indices.size()));
  row_a = $urandom_range(511, 0);
  row_b = $urandom_range(255, 0);
  column_a = held[pick(held.size())];
  bit_b = held[pick(held.size())] * LowCodeW + $urandom_range(LowCodeW - 1, 0);
  entry_a = err_word(3, row_a, column_a / PartBits);
  entry_b = err_word(20, row_b, bit_b / PartBits);
  both = '{entry_a, entry_b};
  prot_rows(row_a, row_b, 0);

  // clean keys, then per round a burst of B, clean, A and B, clean
  lead = 400;
  for (int i = 0; i < lead; i++) begin
    do k = live_or_random_key(); while (prot_reads(k));
    key_list.push_back(k);
  end
  for (int r = 0; r < Rounds; r++) begin
    start[r] = key_list.size();
    for (int i = 0; i < 16; i++) kinds[r].push_back((i % 4 == 0) ? 2 : (i % 4 == 2) ? 3 : 0);
    /* verilator unroll_disable */
    for (int i = 0; i < kinds[r].size(); i++) begin
      do k = live_or_random_key(); while (prot_reads(k));
      if (kinds[r][i] == 3) k = with_small0(k, row_a);
      if (kinds[r][i] >= 2) begin
        k = with_sport_low(k, row_b);
        if (kinds[r][i] == 2)
          while (int'(small0_slice(k)) == row_a) k.in_port[15:12]++;
      end
      key_list.push_back(k);
    end
    for (int i = 0; i < Gap; i++) begin
      do k = live_or_random_key(); while (prot_reads(k));
      key_list.push_back(k);
    end
  end

  expect_log(none, "before the flips");
  prot_start();
  keys.gap_percent = 0;
  sink.ready_percent = 85;
  start_traffic(KeysList, key_list.size());
  while (keys_accepted < lead / 2) @(posedge clk);
  flipped_at = cycle;
  fault.inject_flip(3, row_a, column_a);
  fault.inject_range_low(20, row_b, bit_b);
  require(keys_accepted < lead - 20, "lead keys ran out before the flips");
  run_cycles(100);
  expect_log(none, "flipped rows not yet read");

  seen_a = 0;
  seen_b = 0;
  for (int r = 0; r < Rounds; r++) begin
    while (keys_accepted < start[r] + 8 + r) @(posedge clk);
    sink.stall_cycles = StallCycles;
    run_cycles(150);
    expect_log_within(both, $sformatf("round %0d, in the stall", r), stalled);
    popped_at = cycle;
    for (int i = 0; i < 8; i++) begin
      run_cycles(40);
      host.read(RegErrInfo, value);
      require(!value[31], $sformatf("round %0d: ERR_INFO 0x%08h logged while results stall", r,
                                    value));
    end
    require(sink.stall_cycles > 0, $sformatf("round %0d: the stall ended before the log was checked",
                                             r));
    while (results_taken < start[r] + 56) @(posedge clk);
    expect_log_within(both, $sformatf("round %0d, after the burst", r), after);
    require(keys_accepted + 200 < start[r] + 16 + Gap,
            $sformatf("round %0d: the log was read after the next burst", r));
    // a key accepted after the pops reports after them
    read_a = 0;
    read_b = 0;
    /* verilator unroll_disable */
    foreach (prot_seen[i])
      if (prot_seen[i].accepted > popped_at) begin
        read_a |= int'(small0_slice(prot_seen[i].key)) == row_a;
        read_b |= int'(prot_seen[i].key.sport[7:0]) == row_b;
      end
    require(!read_a || entry_a inside {after}, $sformatf("round %0d: row A read after the pops but not logged", r));
    require(!read_b || entry_b inside {after}, $sformatf("round %0d: row B read after the pops but not logged", r));
    /* verilator unroll_disable */
    foreach (stalled[i]) begin
      seen_a |= stalled[i] == entry_a;
      seen_b |= stalled[i] == entry_b;
    end
    /* verilator unroll_disable */
    foreach (after[i]) begin
      seen_a |= after[i] == entry_a;
      seen_b |= after[i] == entry_b;
    end
    require(stalled.size() + after.size() > 0, $sformatf("round %0d: nothing logged", r));
    expect_no_overflow($sformatf("round %0d", r));
    $display("log_stall: round %0d, %0d entries in the stall (%s ), %0d after (%s ), rows read after the pops: A %0b, B %0b",
             r, stalled.size(), log_text(stalled), after.size(), log_text(after), read_a, read_b);
  end
  require(seen_a && seen_b, "the rounds did not log both rows");
  $display("log_stall: rows A %0d and B %0d, %0d flagged results", row_a, row_b, error_results);
  prot_check(flipped_at, cycle - 100, ExpectReaders, "rows A and B");
  wait_keys_sent();
  prot_rows(-1, -1, 0);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// COVER SCAN PARITY
function automatic esn_pfx_pkg::esn_pfx_slot_t slot_of(input logic [esn_pfx_pkg::BucketRowW-1:0] row,
                                                      input int unsigned slot);
  /* verilator no_inline_task */
  esn_pfx_pkg::esn_pfx_row_t slots;
  slots = row;
  return slots[slot];
endfunction

`ifdef ESN_FAULT_INJECT
// The source bucket slot that holds a prefix, where_table -1 when none does.
task automatic find_source_slot(input logic [AddrW-1:0] stored, output int where_table,
                                output int where_bucket, output int where_slot);
  /* verilator no_inline_task */
  where_table = -1;
  fault.snap_buckets();
  for (int t = 0; t < esn_pfx_pkg::NumTables; t++)
    for (int b = 0; b < NumBuckets; b++)
      for (int s = 0; s < SlotsPerBucket; s++)
        if (slot_of(fault.bucket_image[0][t][b], s).label != 0 &&
            slot_of(fault.bucket_image[0][t][b], s).prefix == stored) begin
          where_table = t;
          where_bucket = b;
          where_slot = s;
        end
endtask
`endif

task automatic test_cover_parity();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  int unsigned      indices[$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  logic [31:0]      target;
  int               where_table;
  int               where_bucket;
  int               where_slot;
  logic [31:0]      entries[$];
  logic [31:0]      wanted;
  bit               logged;
  esn_status_e      code;
  esn_cmd_t         c;
  esn_spec_t        spec;

  prot_setup();
  target = {8'($urandom_range(223, 1)), 8'($urandom), 16'd0};
  specs.push_back(ipv4_spec(target, 16, 0, 0));
  specs.push_back(ipv4_spec(target | 32'h0000_0100, 24, 0, 0));
  specs.push_back(ipv4_spec({8'($urandom_range(223, 1)), 24'($urandom)}, 20, 0, 0));
  specs.push_back(ipv4_spec(0, 0, {8'($urandom_range(223, 1)), 24'($urandom)}, 16));

  // no other source prefix length, so the /8 below finds a free group
  for (int i = 0; i < 2; i++) begin
    spec = plain_spec();
    spec.sip_mask = '0;
    spec.sip_value = '0;
    specs.push_back(spec);
  end
  random_indices(specs.size(), indices);
  /* verilator unroll_disable */
  foreach (specs[i]) prios.push_back(random_prio());
  load_rules(indices, specs, prios);
  wait_commands();

  // the bucket slot that holds the /16
  find_source_slot({96'b0, target}, where_table, where_bucket, where_slot);
  require(where_table >= 0, "the /16 source prefix is in no bucket slot");

  sink.ready_percent = 80;
  hit_percent = 70;
  start_traffic(KeysMixed);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
  model.table_error_allowed = 1;
  fault.inject_bucket(0, where_table, where_bucket, where_slot, 10 + $urandom_range(31, 16));
  run_cycles(600);

  // a /8 over the /16 needs the scan, which reads the bad slot
  c = make_cmd(OpInsert, unused_index(), random_prio(), 32'hA0A0_0004,
               ipv4_spec(target, 8, 0, 0));
  run_cmd(c, code);
  require(code == StTableError, $sformatf("insert covering the bad slot returned %0d", code));
  run_cycles(500);

  // keys inside the /8 and outside the /16 must still see the old rule set
  stop_traffic();
  for (int i = 0; i < 200; i++) begin
    key_list.push_back(ipv4_key({target[31:24], 24'($urandom)}, $urandom));
    key_list.push_back(live_or_random_key());
  end
  start_traffic(KeysList, 2 * key_list.size());
  wait_keys_sent();

  wanted = err_word(23, (where_table / 2) << 6 | (where_table % 2) << 5 | where_bucket, where_slot);
  read_log(entries);
  logged = 0;
  /* verilator unroll_disable */
  foreach (entries[i]) if (entries[i] == wanted) logged = 1;
  require(logged, $sformatf("no log entry 0x%08h for the bad slot", wanted));
  expect_irq_logged();
  $display("cover_parity: table %0d bucket %0d slot %0d, %0d flagged results", where_table,
           where_bucket, where_slot, error_results);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// DEFAULT_ACTION UNDER TRAFFIC
// The window of interface document, Results: a key accepted after the B
// response carries the new value, a result presented before the W
// handshake the old one. Misses are checked here and the model is handed
// the value accepted, so the scoreboard checks everything else.
logic [ActionW-1:0] default_value[$];
longint unsigned    default_w_cycle[$];
longint unsigned    default_b_cycle[$];
bit                 default_writing;
int unsigned        default_old_seen;
int unsigned        default_new_seen;

task automatic default_watch();
  /* verilator no_inline_task */
  longint unsigned presented[$];
  longint unsigned accepted[$];
  longint unsigned ready_at;
  int              low;
  int              high;
  bit              allowed;
  fork
    forever begin
      @(posedge clk);
      if (default_writing && wvalid && wready) default_w_cycle.push_back(cycle);
      if (default_writing && bvalid && bready) default_b_cycle.push_back(cycle);
      if (res_valid && res_ready) begin
        if (accepted.size() > 0) void'(accepted.pop_front());
        if (presented.size() > 0) void'(presented.pop_front());
      end else if (res_valid && presented.size() == 0) begin
        presented.push_back(cycle);
      end
      if (key_valid && key_ready) accepted.push_back(cycle);
    end
    forever begin
      @(negedge clk);
      if (!(res_valid && res_ready && !res_hit)) continue;
      if (accepted.size() == 0) fail("default action check: result with no key");
      ready_at = (presented.size() > 0) ? presented[0] : cycle;
      low = 0;
      high = 0;
      /* verilator unroll_disable */
      for (int i = 0; i < default_b_cycle.size(); i++) if (default_b_cycle[i] < accepted[0]) low = i + 1;
      /* verilator unroll_disable */
      for (int i = 0; i < default_w_cycle.size(); i++) if (default_w_cycle[i] <= ready_at) high = i + 1;
      allowed = 0;
      for (int i = low; i <= high; i++) if (res_action == default_value[i]) allowed = 1;
      if (!allowed)
        fail($sformatf("miss accepted at cycle %0d, presented at %0d carries 0x%08h, allowed writes %0d to %0d",
                       accepted[0], ready_at, res_action, low, high));
      if (res_action == default_value[high] && high > low) default_new_seen++;
      if (res_action == default_value[low] && high > low) default_old_seen++;
      model.default_action = res_action;
    end
  join_none
endtask

task automatic test_default_action_traffic();
  /* verilator no_inline_task */
  int unsigned        indices[$];
  logic [ActionW-1:0] value;
  logic [31:0]        read_back;
  int unsigned        writes;

  start_up();
  value = {16'hDEF0, seed[15:0]};
  set_default_action(value);
  default_value.push_back(value);
  gen.new_palette(NumGroups);
  load_plain_rules(8, indices);
  default_writing = 0;
  default_watch();
  sink.ready_percent = 70;
  hit_percent = 30;
  start_traffic(KeysMixed);
  run_cycles(200);

  writes = plusarg_or("writes", 12);
  for (int i = 0; i < writes; i++) begin
    value = {8'hDA, 8'(i), 16'($urandom)};
    default_value.push_back(value);
    default_writing = 1;
    host.write(RegDefaultAction, value);
    @(posedge clk);
    default_writing = 0;
    require(default_w_cycle.size() == i + 1 && default_b_cycle.size() == i + 1,
            "DEFAULT_ACTION write not seen on W and B");
    host.read(RegDefaultAction, read_back);
    require(read_back == value, $sformatf("DEFAULT_ACTION reads 0x%08h after writing 0x%08h",
                                          read_back, value));
    run_cycles($urandom_range(60, 4));
  end
  run_cycles(300);
  stop_traffic();
  drain();
  require(default_new_seen + default_old_seen > 0, "no miss inside a write window");
  $display("default_action_traffic: %0d writes, misses in a window with the old value %0d, new %0d",
           writes, default_old_seen, default_new_seen);
  pass();
endtask
