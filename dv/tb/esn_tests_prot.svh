// PROTECTION TESTS
localparam logic [11:0] RegErrOverflow = 12'h128;
localparam logic [11:0] RegColumnSelect = 12'h130;
localparam logic [11:0] RegColumnInfo = 12'h134;

// Keys and results as seen at the ports, for the checks below. A key
// "reads" a bad entry when it reads small stride 0 row prot_small_row, low
// sport row prot_sport_row, or any entry at all while prot_every_key is set.
esn_key_t        prot_key[$];
longint unsigned prot_key_cycle[$];
int              prot_small_row = -1;
int              prot_sport_row = -1;
bit              prot_every_key;
int unsigned     prot_expect;  // 0 no check, 1 readers flagged and only they, 2 nobody flagged
longint unsigned prot_since;  // keys accepted up to here are not checked
int unsigned     prot_flagged;
int unsigned     prot_clean_readers;
bit              prot_watch_on;

localparam int unsigned ExpectNone = 0;
localparam int unsigned ExpectReaders = 1;
localparam int unsigned ExpectClean = 2;

function automatic logic [8:0] small0_slice(input esn_key_t k);
  return {k.policy, k.key_type, k.in_port[15:12]};
endfunction

function automatic bit prot_reads(input esn_key_t k);
  if (prot_every_key) return 1;
  if (prot_small_row >= 0 && int'(small0_slice(k)) == prot_small_row) return 1;
  if (prot_sport_row >= 0 && int'(k.sport[7:0]) == prot_sport_row) return 1;
  return 0;
endfunction

task automatic prot_expect_from_now(input int unsigned expect_kind);
  prot_expect = expect_kind;
  prot_since = cycle;
  prot_flagged = 0;
  prot_clean_readers = 0;
endtask

task automatic prot_watch();
  esn_key_t        k;
  longint unsigned accepted;
  bit              reads;
  forever begin
    @(posedge clk);
    if (!rst_n || !prot_watch_on) begin
      prot_key.delete();
      prot_key_cycle.delete();
      continue;
    end
    if (res_valid && res_ready) begin
      if (prot_key.size() == 0) fail("protection check: result with no key");
      k = prot_key.pop_front();
      accepted = prot_key_cycle.pop_front();
      reads = prot_reads(k);
      if (accepted > prot_since && prot_expect != ExpectNone) begin
        if (res_error) prot_flagged++;
        else if (reads) prot_clean_readers++;
        if (prot_expect == ExpectReaders && res_error != reads)
          fail($sformatf("key accepted at cycle %0d %s the bad entry but res_error is %0b\n  key %s",
                         accepted, reads ? "reads" : "does not read", res_error, key_text(k)));
        if (prot_expect == ExpectClean && res_error)
          fail($sformatf("key accepted at cycle %0d flagged after the entry was rewritten\n  key %s",
                         accepted, key_text(k)));
      end
    end
    if (key_valid && key_ready) begin
      prot_key.push_back(key);
      prot_key_cycle.push_back(cycle);
    end
  end
endtask

task automatic prot_start();
  prot_watch_on = 1;
  prot_expect = ExpectNone;
  fork
    prot_watch();
  join_none
endtask

// ERROR LOG
function automatic logic [31:0] err_word(input int unsigned table_id, input int unsigned row,
                                         input int unsigned part);
  return {1'b1, 1'b0, 6'(table_id), 3'b0, 5'(part), 4'b0, 12'(row)};
endfunction

// Pops the log until it reads empty.
task automatic read_log(output logic [31:0] entries[$]);
  logic [31:0] value;
  entries.delete();
  forever begin
    host.read(RegErrInfo, value);
    if (!value[31]) break;
    entries.push_back(value);
    host.write(RegErrPop, 32'h1);
    if (entries.size() > 64) fail("error log never empties");
  end
endtask

task automatic expect_log(input logic [31:0] wanted[$], input string what);
  logic [31:0] entries[$];
  string       text;
  read_log(entries);
  text = "";
  foreach (entries[i]) text = {text, $sformatf(" 0x%08h", entries[i])};
  if (entries.size() != wanted.size())
    fail($sformatf("%s: %0d log entries (%s ), expected %0d", what, entries.size(), text,
                   wanted.size()));
  foreach (wanted[i])
    if (entries[i] != wanted[i])
      fail($sformatf("%s: log entry %0d is 0x%08h, expected 0x%08h", what, i, entries[i],
                     wanted[i]));
endtask

task automatic expect_irq_logged();
  logic [31:0] value;
  host.read(RegIrqStatus, value);
  require(value[1], "IRQ_STATUS bit 1 not set after a logged parity error");
  require(irq, "irq low after a parity error with bit 1 enabled");
endtask

// RULES AND KEYS
function automatic esn_spec_t plain_spec();
  esn_spec_t s;
  s = gen.openflow_spec();
  s.dmac_mask = '0;
  s.smac_mask = '0;
  s.dmac_value = '0;
  s.smac_value = '0;
  return s;
endfunction

task automatic load_plain_rules(input int unsigned count, output int unsigned indices[$]);
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  random_indices(count, indices);
  foreach (indices[i]) begin
    specs.push_back(plain_spec());
    prios.push_back(PrioW'($urandom_range(65535, 2)));
  end
  load_rules(indices, specs, prios);
  wait_commands();
endtask

function automatic int unsigned unused_index();
  int unsigned index;
  do index = pick(NumRules); while (model.rules[index].valid);
  return index;
endfunction

function automatic esn_key_t live_or_random_key();
  int unsigned live[$];
  foreach (model.rules[i]) if (model.rules[i].valid) live.push_back(i);
  if (live.size() > 0 && chance(70)) return gen.key_for_spec(model.rules[live[pick(live.size())]].spec);
  return gen.random_key();
endfunction

function automatic esn_key_t with_small0(input esn_key_t k, input int unsigned row);
  logic [8:0] slice;
  slice = 9'(row);
  k.policy = slice[8:5];
  k.key_type = slice[4];
  k.in_port[15:12] = slice[3:0];
  return k;
endfunction

function automatic esn_key_t with_sport_low(input esn_key_t k, input int unsigned row);
  k.sport[7:0] = 8'(row);
  return k;
endfunction

task automatic run_and_count(input int unsigned cycles, input string what);
  run_cycles(cycles);
  if (prot_expect == ExpectReaders)
    require(prot_flagged > 0, $sformatf("%s: no key was flagged", what));
  if (prot_expect == ExpectClean)
    require(prot_clean_readers > 0, $sformatf("%s: no key read the rewritten entry", what));
endtask

task automatic prot_setup();
  start_up();
  set_default_action({16'hDEF0, seed[15:0]});
  gen.new_palette(NumGroups);
  host.write(RegIrqStatus, 32'hF);
  host.write(RegIrqEnable, 32'h2);
  errors_allowed = 1;
endtask

// FREE PART HEALED BY A PASS
// Plain rules go to the first block after the MAC blocks, so the upper half
// of small stride 0 holds none. Later plain inserts take priority 1, below
// every loaded rule, so they are appended in that block and never open the
// next one. Low range parts are one block each, so the second flip lands in
// a part that holds rules and is freed by deleting them and inserting a MAC
// rule, which goes to block 0.
task automatic test_heal_free();
`ifdef ESN_FAULT_INJECT
  int unsigned indices[$];
  int unsigned row;
  int unsigned column;
  int unsigned bit_index;
  int unsigned sport_row;
  int unsigned held_column;
  logic [31:0] value;
  logic [31:0] wanted[$];
  esn_key_t    k;
  esn_spec_t   s;

  prot_setup();
  load_plain_rules(8, indices);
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

  // free part of small stride 0
  column = $urandom_range(NumCols - 1, NumCols / 2);
  prot_small_row = row;
  prot_expect_from_now(ExpectReaders);
  fault.inject_flip(3, row, column);
  run_and_count(1000, "free part flipped");
  expect_irq_logged();
  wanted = '{err_word(3, row, column / PartBits)};
  expect_log(wanted, "free part flipped");

  prot_expect_from_now(ExpectNone);
  s = plain_spec();
  insert_rule(unused_index(), 16'd1, 32'hA0A0_0001, s);
  wait_commands();
  require(last_code == StOk, $sformatf("insert after the flip returned %0d", last_code));
  prot_expect_from_now(ExpectClean);
  run_and_count(1000, "free part after a pass");
  wanted.delete();
  expect_log(wanted, "free part after a pass");
  prot_small_row = -1;

  // part of low sport holding rules, the last column of the plain block is free
  held_column = NumMacCols + BlockCols - 1;
  host.write(RegColumnSelect, 32'(held_column));
  host.read(RegColumnInfo, value);
  require(!value[31], $sformatf("column %0d holds a rule", held_column));
  host.write(RegColumnSelect, 32'(NumMacCols));
  host.read(RegColumnInfo, value);
  require(value[31], $sformatf("column %0d holds no rule", NumMacCols));
  bit_index = held_column * LowCodeW + $urandom_range(LowCodeW - 1, 0);
  prot_sport_row = sport_row;
  prot_expect_from_now(ExpectReaders);
  fault.inject_range_low(20, sport_row, bit_index);
  run_and_count(1000, "held part flipped");
  wanted = '{err_word(20, sport_row, bit_index / PartBits)};
  expect_log(wanted, "held part flipped");

  // an insert into the same block leaves it flagged
  insert_rule(unused_index(), 16'd1, 32'hA0A0_0002, plain_spec());
  wait_commands();
  require(last_code == StOk, $sformatf("second insert returned %0d", last_code));
  prot_expect_from_now(ExpectReaders);
  run_and_count(1000, "held part after a pass");

  // empty the plain block, then a MAC rule rewrites the part as free
  foreach (model.rules[i])
    if (model.rules[i].valid) push_when_room(make_cmd(OpDelete, i, 0, 0, any_spec()));
  wait_commands();
  prot_expect_from_now(ExpectReaders);
  run_and_count(500, "held part after the deletes");
  prot_expect_from_now(ExpectNone);
  s = any_spec();
  s.dmac_mask = '1;
  s.dmac_value = random_mac();
  insert_rule(unused_index(), random_prio(), 32'hA0A0_0003, s);
  wait_commands();
  require(last_code == StOk, $sformatf("MAC insert returned %0d", last_code));
  prot_expect_from_now(ExpectClean);
  run_and_count(1000, "freed part after a pass");
  wanted.delete();
  expect_log(wanted, "freed part after a pass");
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// VALUE-MAP PARITY
// Every key compares against every value-map entry, so one bad entry flags
// every key until reset.
task automatic vmap_phase(input int unsigned table_id);
  int unsigned indices[$];
  esn_spec_t   specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned in_use[$];
  int unsigned entry;
  int unsigned bit_index;
  logic [31:0] wanted[$];
  esn_spec_t   s;
  int unsigned errors_before;

  prot_setup();
  errors_before = error_results;
  random_indices(8, indices);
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
  prot_every_key = 1;
  prot_expect_from_now(ExpectReaders);
  fault.inject_vmap(table_id, entry, bit_index);
  run_and_count(1000, $sformatf("table %0d entry %0d flipped", table_id, entry));
  expect_irq_logged();
  wanted = '{err_word(table_id, entry, 0)};
  expect_log(wanted, $sformatf("table %0d entry %0d flipped", table_id, entry));
  $display("vmap_parity: table %0d entry %0d bit %0d, %0d flagged", table_id, entry, bit_index,
           prot_flagged);
  prot_expect_from_now(ExpectNone);
  prot_every_key = 0;
  drain();
endtask

task automatic test_vmap_parity();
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

// STASH PARITY
// Nine /24 prefixes that hash to one bucket in each table fill both
// buckets, so one of them must go to the stash. The source engine is
// checked first, then after a reset the destination engine.
task automatic stash_phase(input int unsigned engine);
  logic [31:0]      found[int][$];
  logic [31:0]      address;
  logic [AddrW-1:0] masked;
  int               pair;
  int               chosen;
  bit               repeated;
  logic [31:0]      crowd[$];
  int unsigned      indices[$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      entry;
  int unsigned      in_use[$];
  logic [31:0]      wanted[$];
  int unsigned      errors_before;

  prot_setup();
  errors_before = error_results;
  chosen = -1;
  while (chosen < 0) begin
    address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
    masked = {96'b0, address};
    pair = int'({esn_pfx_pkg::pfx_hash(masked, 1'b0), esn_pfx_pkg::pfx_hash(masked, 1'b1)});
    if (!found.exists(pair)) found[pair] = {};
    crowd = found[pair];
    repeated = 0;
    foreach (crowd[i]) if (crowd[i] == address) repeated = 1;
    if (repeated) continue;
    crowd.push_back(address);
    found[pair] = crowd;
    if (crowd.size() > 2 * SlotsPerBucket) chosen = pair;
  end
  random_indices(crowd.size(), indices);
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
  prot_every_key = 1;
  prot_expect_from_now(ExpectReaders);
  fault.inject_stash(engine, entry, $urandom_range(31, 8));
  run_and_count(1000, $sformatf("engine %0d stash entry %0d flipped", engine, entry));
  expect_irq_logged();
  wanted = '{err_word(25 + engine, entry, 0)};
  expect_log(wanted, $sformatf("engine %0d stash entry %0d flipped", engine, entry));
  $display("stash_parity: engine %0d entry %0d, %0d flagged", engine, entry, prot_flagged);
  prot_expect_from_now(ExpectNone);
  prot_every_key = 0;
  drain();
endtask

task automatic test_stash_parity();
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
// We read the log rules of the interface document as follows. A key gives
// one report for each bad entry it reads, and a report is logged unless it
// equals the entry logged last. The order of two reports of one key is not
// given, so both orders are allowed. The scrub reads only in slots with no
// key and no command, and keys are offered in every cycle from before the
// flips until the log has been read, so the scrub adds no report in
// between. Row A is in small stride 0 and row B in the low sport table, so
// a key that reads both is seen by two units. Such keys sit between runs of
// B keys, where both orders give the same log, and a key that repeated its
// two reports while stalled would add entries the log must not hold. Each
// round starts its stall one key later, so that one of the rounds holds
// such a key in its check stage.
function automatic void log_outcomes(input int unsigned kinds[$], input logic [31:0] entry_a,
                                     input logic [31:0] entry_b, input logic [31:0] last_in,
                                     output string outcomes[$]);
  string           logs[$];
  logic [31:0]     lasts[$];
  string           next_logs[$];
  logic [31:0]     next_lasts[$];
  logic [31:0]     order[2][$];
  string           text;
  logic [31:0]     last;
  bit              seen;
  logs.push_back("");
  lasts.push_back(last_in);
  foreach (kinds[k]) begin
    order[0].delete();
    order[1].delete();
    case (kinds[k])
      1: begin
        order[0] = '{entry_a};
        order[1] = '{entry_a};
      end
      2: begin
        order[0] = '{entry_b};
        order[1] = '{entry_b};
      end
      3: begin
        order[0] = '{entry_a, entry_b};
        order[1] = '{entry_b, entry_a};
      end
      default: continue;
    endcase
    next_logs.delete();
    next_lasts.delete();
    foreach (logs[l])
      for (int o = 0; o < 2; o++) begin
        text = logs[l];
        last = lasts[l];
        foreach (order[o][r])
          if (order[o][r] != last) begin
            text = {text, $sformatf(" %08h", order[o][r])};
            last = order[o][r];
          end
        seen = 0;
        foreach (next_logs[n]) if (next_logs[n] == text && next_lasts[n] == last) seen = 1;
        if (!seen) begin
          next_logs.push_back(text);
          next_lasts.push_back(last);
        end
      end
    logs = next_logs;
    lasts = next_lasts;
  end
  outcomes = logs;
endfunction

task automatic test_log_stall();
`ifdef ESN_FAULT_INJECT
  localparam int unsigned Rounds = 4;
  localparam int unsigned Gap = 1500;
  int unsigned indices[$];
  int unsigned row_a;
  int unsigned row_b;
  int unsigned column_a;
  int unsigned bit_b;
  int unsigned lead;
  int unsigned start[Rounds];
  int unsigned kinds[Rounds][$];
  logic [31:0] entry_a;
  logic [31:0] entry_b;
  logic [31:0] last;
  logic [31:0] entries[$];
  logic [31:0] none[$];
  logic [31:0] value;
  string       outcomes[$];
  string       text;
  bit          allowed;
  esn_key_t    k;

  prot_setup();
  load_plain_rules(6, indices);
  row_a = $urandom_range(511, 0);
  row_b = $urandom_range(255, 0);
  column_a = $urandom_range(NumCols - 1, 0);
  bit_b = $urandom_range(NumCols * LowCodeW - 1, 0);
  entry_a = err_word(3, row_a, column_a / PartBits);
  entry_b = err_word(20, row_b, bit_b / PartBits);
  prot_small_row = row_a;
  prot_sport_row = row_b;

  // clean keys, then per round a burst of B, clean, A and B, clean
  lead = 400;
  for (int i = 0; i < lead; i++) begin
    do k = live_or_random_key(); while (prot_reads(k));
    key_list.push_back(k);
  end
  for (int r = 0; r < Rounds; r++) begin
    start[r] = key_list.size();
    for (int i = 0; i < 16; i++) kinds[r].push_back((i % 4 == 0) ? 2 : (i % 4 == 2) ? 3 : 0);
    foreach (kinds[r][i]) begin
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
  prot_expect_from_now(ExpectReaders);
  fault.inject_flip(3, row_a, column_a);
  fault.inject_range_low(20, row_b, bit_b);
  require(keys_accepted < lead - 20, "lead keys ran out before the flips");

  last = '0;
  for (int r = 0; r < Rounds; r++) begin
    while (keys_accepted < start[r] + 8 + r) @(posedge clk);
    sink.stall(600);
    while (results_taken < start[r] + 56) @(posedge clk);
    read_log(entries);
    require(keys_accepted + 200 < start[r] + 16 + Gap,
            $sformatf("round %0d: the log was read after the next burst", r));
    log_outcomes(kinds[r], entry_a, entry_b, last, outcomes);
    text = "";
    foreach (entries[i]) text = {text, $sformatf(" %08h", entries[i])};
    allowed = 0;
    foreach (outcomes[o]) if (outcomes[o] == text) allowed = 1;
    if (!allowed) begin
      foreach (outcomes[o]) $display("  allowed:%s", outcomes[o]);
      fail($sformatf("round %0d: log holds%s", r, text));
    end
    if (entries.size() > 0) last = entries[entries.size()-1];
    host.read(RegErrOverflow, value);
    require(value[15:0] == 0, $sformatf("round %0d: ERR_OVERFLOW %0d", r, value[15:0]));
    $display("log_stall: round %0d, %0d log entries", r, entries.size());
  end
  expect_irq_logged();
  $display("log_stall: rows A %0d and B %0d, %0d flagged results", row_a, row_b, error_results);
  prot_expect_from_now(ExpectNone);
  wait_keys_sent();
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// COVER SCAN PARITY
function automatic esn_pfx_pkg::esn_pfx_slot_t slot_of(input logic [esn_pfx_pkg::BucketRowW-1:0] row,
                                                      input int unsigned slot);
  esn_pfx_pkg::esn_pfx_row_t slots;
  slots = row;
  return slots[slot];
endfunction

task automatic test_cover_parity();
`ifdef ESN_FAULT_INJECT
  int unsigned      indices[$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  logic [31:0]      target;
  logic [AddrW-1:0] stored;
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
  foreach (specs[i]) prios.push_back(random_prio());
  load_rules(indices, specs, prios);
  wait_commands();

  // the bucket slot that holds the /16
  fault.snap_buckets();
  where_table = -1;
  stored = {96'b0, target};
  for (int t = 0; t < esn_pfx_pkg::NumTables; t++)
    for (int b = 0; b < NumBuckets; b++)
      for (int s = 0; s < SlotsPerBucket; s++)
        if (slot_of(fault.bucket_image[0][t][b], s).label != 0 &&
            slot_of(fault.bucket_image[0][t][b], s).prefix == stored) begin
          where_table = t;
          where_bucket = b;
          where_slot = s;
        end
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
      for (int i = 0; i < default_b_cycle.size(); i++) if (default_b_cycle[i] < accepted[0]) low = i + 1;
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
