// FULL-SIZE TESTS
// These tests are written for the full build and run there in CI. They
// compile in the reduced build as well, where they scale with NumRules and
// NumGroups.

// COLUMN MIRROR
// A copy of COLUMN_INFO for every column, read while no command runs and
// kept up to date by the commands whose effect on the columns is known.
typedef struct {
  bit               valid;
  int unsigned      rule;
  logic [PrioW-1:0] prio;
} column_t;

column_t     full_columns[NumCols];
bit          full_columns_known;
int          full_bad_column = -1;  // its metadata was flipped to full_bad_rule
int unsigned full_bad_rule;
int unsigned full_true_rule;
duration_t   full_in_place;
duration_t   full_moved;
duration_t   full_evicted;

function automatic bit outranks(input logic [PrioW-1:0] prio_a, input int unsigned rule_a,
                                input logic [PrioW-1:0] prio_b, input int unsigned rule_b);
  /* verilator no_inline_task */
  return prio_a > prio_b || (prio_a == prio_b && rule_a < rule_b);
endfunction

function automatic bit is_mac_rule(input int unsigned rule);
  /* verilator no_inline_task */
  return spec_uses_mac(model.rules[rule].spec);
endfunction

function automatic int column_of(input int unsigned rule);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (full_columns[c]) if (full_columns[c].valid && full_columns[c].rule == rule) return c;
  return -1;
endfunction

// Every committed rule of the model in exactly one column with its
// priority, rules matching a MAC address only in the MAC blocks, and the
// columns of each block in rank order.
function automatic void check_columns();
  /* verilator no_inline_task */
  int where[NumRules];
  int previous;
  /* verilator unroll_disable */
  foreach (where[r]) where[r] = -1;
  /* verilator unroll_disable */
  foreach (full_columns[c]) begin
    if (!full_columns[c].valid) continue;
    if (!model.rules[full_columns[c].rule].valid)
      fail($sformatf("COLUMN_INFO: column %0d holds rule %0d, which is not committed", c,
                     full_columns[c].rule));
    if (full_columns[c].prio != model.rules[full_columns[c].rule].prio)
      fail($sformatf("COLUMN_INFO: column %0d gives rule %0d priority %0d, expected %0d", c,
                     full_columns[c].rule, full_columns[c].prio,
                     model.rules[full_columns[c].rule].prio));
    if (where[full_columns[c].rule] >= 0)
      fail($sformatf("COLUMN_INFO: rule %0d in columns %0d and %0d", full_columns[c].rule,
                     where[full_columns[c].rule], c));
    if (is_mac_rule(full_columns[c].rule) && c >= NumMacCols)
      fail($sformatf("COLUMN_INFO: rule %0d matches a MAC address but sits in column %0d",
                     full_columns[c].rule, c));
    where[full_columns[c].rule] = c;
  end
  /* verilator unroll_disable */
  foreach (model.rules[r])
    if (model.rules[r].valid && where[r] < 0)
      fail($sformatf("COLUMN_INFO: committed rule %0d is in no column", r));
  /* verilator unroll_disable */
  for (int b = 0; b < NumBlocks; b++) begin
    previous = -1;
    /* verilator unroll_disable */
    for (int k = 0; k < BlockCols; k++) begin
      int c;
      c = b * BlockCols + k;
      if (!full_columns[c].valid) continue;
      if (previous >= 0 &&
          !outranks(full_columns[previous].prio, full_columns[previous].rule,
                    full_columns[c].prio, full_columns[c].rule))
        fail($sformatf("COLUMN_INFO: column %0d (rule %0d, priority %0d) ranks above column %0d (rule %0d, priority %0d)",
                       c, full_columns[c].rule, full_columns[c].prio, previous,
                       full_columns[previous].rule, full_columns[previous].prio));
      previous = c;
    end
  end
endfunction

// Reads every column. No command may be queued or running.
task automatic read_columns();
  /* verilator no_inline_task */
  logic [31:0] value;
  int unsigned delay_before;
  ref_column_t seen[NumCols];
  string       why;
  wait_commands();
  delay_before = host.max_delay;
  host.max_delay = 0;
  /* verilator unroll_disable */
  for (int c = 0; c < NumCols; c++) begin
    host.write(RegColumnSelect, 32'(c));
    host.read(RegColumnInfo, value);
    if (c == full_bad_column) begin
      if (!value[31] || value[25:16] != 10'(full_bad_rule))
        fail($sformatf("COLUMN_INFO 0x%08h of column %0d, expected the flipped rule index %0d",
                       value, c, full_bad_rule));
      value[25:16] = 10'(full_true_rule);
    end
    full_columns[c] = '{value[31], int'(value[25:16]), value[15:0]};
    seen[c] = '{value[31], int'(value[25:16]), value[15:0], 1'b0};
  end
  host.max_delay = delay_before;
  check_columns();
  why = model.read_placement(seen);
  if (why != "") fail({"COLUMN_INFO: ", why});
  full_columns_known = 1;
endtask

// PASS COUNTS
// A command pushed alone, with the status poller held. Its STS_PASSES word
// is returned and goes through the status check with the status.
localparam logic [11:0] PassRegStsSeq = 12'h104;
localparam logic [11:0] PassRegPacketsLo = 12'h108;
localparam logic [11:0] PassRegPacketsHi = 12'h10C;
localparam logic [11:0] PassRegBytesLo = 12'h110;
localparam logic [11:0] PassRegBytesHi = 12'h114;
localparam logic [11:0] PassRegStsPop = 12'h118;
localparam logic [11:0] PassRegStsPasses = 12'h12C;
localparam int unsigned PassesEvicted = 16;  // STS_PASSES bit of an eviction

esn_place_model place_model;
duration_t      full_by_shifts[$];  // updates by the number of shifts they ran

task automatic passes_cmd(input esn_cmd_t c, output esn_status_e code, output logic [31:0] passes);
  /* verilator no_inline_task */
  esn_sts_t        sts;
  logic [31:0]     info;
  logic [31:0]     seq_word;
  logic [31:0]     packets_lo, packets_hi, bytes_lo, bytes_hi;
  logic [1:0]      resp;
  longint unsigned start;
  wait_commands();
  poller_on = 0;
  while (!poller_idle) @(posedge clk);
  c.seq = next_seq;
  push_cmd(c);
  start = cycle;
  forever begin
    host.read(RegStsInfo, info);
    if (info[31]) break;
    if (cycle - start > 400 * UpdateLimit)
      fail($sformatf("no status %0d cycles after %s", 400 * UpdateLimit, cmd_text(c)));
    repeat (2) @(posedge clk);
  end
  host.read(PassRegStsSeq, seq_word);
  host.read(PassRegPacketsLo, packets_lo);
  host.read(PassRegPacketsHi, packets_hi);
  host.read(PassRegBytesLo, bytes_lo);
  host.read(PassRegBytesHi, bytes_hi);
  host.read_resp(PassRegStsPasses, passes, resp);
  if (resp != 2'b00)
    fail($sformatf("STS_PASSES read with response %0d after %s", resp, cmd_text(c)));
  host.write(PassRegStsPop, 32'h1);
  sts = '0;
  sts.seq = seq_word[15:0];
  sts.rule = seq_word[25:16];
  sts.opcode = info[19:16];
  sts.code = esn_status_e'(info[7:0]);
  sts.packets = {packets_hi[3:0], packets_lo};
  sts.bytes = {bytes_hi[15:0], bytes_lo};
  status_seen++;
  resolve_status(sts, keys_accepted, longint'(passes));
  code = sts.code;
  poller_on = 1;
endtask

// The predictor works on a copy of the mirror, with each rule's MAC flag
// from the model.
function automatic void place_from_mirror();
  /* verilator no_inline_task */
  if (place_model == null) place_model = new();
  /* verilator unroll_disable */
  foreach (full_columns[c])
    place_model.map[c] = '{full_columns[c].valid, full_columns[c].rule, full_columns[c].prio,
                           full_columns[c].valid && is_mac_rule(full_columns[c].rule)};
endfunction

function automatic void place_to_mirror();
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (full_columns[c])
    full_columns[c] = '{place_model.map[c].valid, place_model.map[c].rule, place_model.map[c].prio};
endfunction

function automatic bit command_mac(input esn_cmd_t c);
  /* verilator no_inline_task */
  return (c.opcode == OpMove) ? is_mac_rule(c.rule) : spec_uses_mac(c.spec);
endfunction

function automatic ref_place_t place_predict(input esn_cmd_t c);
  /* verilator no_inline_task */
  place_from_mirror();
  return place_model.predict(c.rule, c.prio, command_mac(c));
endfunction

function automatic string spot_text(input ref_spot_t s);
  /* verilator no_inline_task */
  return $sformatf("block %0d column %0d cost %0d %s", s.block, s.column, s.cost,
                   s.side > 0 ? "upper side" : s.side < 0 ? "lower side" : "in the gap");
endfunction

function automatic string placement_text(input ref_place_t p);
  /* verilator no_inline_task */
  if (p.code != StOk) return $sformatf("status %0d, passes 0", p.code);
  if (!p.evict) return $sformatf("%s, passes %0d", spot_text(p.spot), p.passes);
  return $sformatf("rule %0d evicted from column %0d to %s, then %s, passes %0d", p.evicted_rule,
                   p.evicted_from, spot_text(p.evicted_spot), spot_text(p.spot), p.passes);
endfunction

// Predicts a command from the mirror, runs it, and checks its status,
// STS_PASSES and the columns the prediction names. The mirror then holds
// the predicted map. Without exact, fewer passes than predicted also pass.
task automatic place_step(input esn_cmd_t c, output ref_place_t p, output esn_status_e code,
                          input bit exact = 1);
  /* verilator no_inline_task */
  logic [31:0] passes;
  logic [31:0] wanted;
  logic [31:0] value;
  if (!full_columns_known) read_columns();
  p = place_predict(c);
  c.seq = next_seq;  // for the messages below
  passes_cmd(c, code, passes);
  if (code != p.code)
    fail($sformatf("status %0d for %s, predicted %s", code, cmd_text(c), placement_text(p)));
  wanted = (code == StOk) ? {15'b0, p.evict, 16'(p.passes)} : '0;
  if (exact ? passes != wanted : (passes[PassesEvicted] != wanted[PassesEvicted] ||
                                  passes[15:0] > wanted[15:0]))
    fail($sformatf("STS_PASSES 0x%08h for %s, expected 0x%08h (%s)", passes, cmd_text(c), wanted,
                   placement_text(p)));
  if (code != StOk) return;
  place_model.apply(p, c.rule, c.prio, command_mac(c), c.opcode != OpInsert);
  place_to_mirror();
  host.write(RegColumnSelect, 32'(p.spot.column));
  host.read(RegColumnInfo, value);
  if (!value[31] || value[25:16] != 10'(c.rule) || value[15:0] != c.prio)
    fail($sformatf("column %0d reads 0x%08h after %s, expected rule %0d priority %0d (%s)",
                   p.spot.column, value, cmd_text(c), c.rule, c.prio, placement_text(p)));
  if (p.evict) begin
    host.write(RegColumnSelect, 32'(p.evicted_spot.column));
    host.read(RegColumnInfo, value);
    if (!value[31] || value[25:16] != 10'(p.evicted_rule))
      fail($sformatf("column %0d reads 0x%08h, expected the evicted rule %0d (%s)",
                     p.evicted_spot.column, value, p.evicted_rule, placement_text(p)));
  end
endtask

// Reads every column and compares the map with the mirror's prediction.
task automatic compare_columns(input string what);
  /* verilator no_inline_task */
  column_t wanted[NumCols];
  wanted = full_columns;
  read_columns();
  /* verilator unroll_disable */
  foreach (wanted[c])
    if (wanted[c].valid != full_columns[c].valid ||
        (wanted[c].valid && (wanted[c].rule != full_columns[c].rule ||
                             wanted[c].prio != full_columns[c].prio)))
      fail($sformatf("%s: column %0d holds %0d/rule %0d/priority %0d, predicted %0d/rule %0d/priority %0d",
                     what, c, full_columns[c].valid, full_columns[c].rule, full_columns[c].prio,
                     wanted[c].valid, wanted[c].rule, wanted[c].prio));
endtask

function automatic void add_by_shifts(input int unsigned shifts);
  /* verilator no_inline_task */
  duration_t stats;
  while (full_by_shifts.size() <= shifts) full_by_shifts.push_back('{0, 0, 0});
  stats = full_by_shifts[shifts];
  add_duration(stats);
  full_by_shifts[shifts] = stats;
endfunction

// PLACEMENT RULE
// From the architecture document (Update order): among the blocks allowed
// for the rule, the first whose valid columns leave a free column between
// the last column that outranks the rule and the first one it outranks. MAC
// rules may use the MAC blocks only, other rules try the other blocks first.
// Gives the free columns of that gap, none when the rule needs moves.
function automatic void gap_for(input int unsigned rule, input logic [PrioW-1:0] prio,
                                input bit mac, output int unsigned gap[$]);
  /* verilator no_inline_task */
  int unsigned order[$];
  int          last_above;
  int          first_below;
  gap.delete();
  if (!mac) for (int b = NumMacBlocks; b < NumBlocks; b++) order.push_back(b);
  for (int b = 0; b < NumMacBlocks; b++) order.push_back(b);
  /* verilator unroll_disable */
  foreach (order[i]) begin
    last_above = -1;
    /* verilator unroll_disable */
    for (int k = 0; k < BlockCols; k++) begin
      column_t col;
      col = full_columns[order[i] * BlockCols + k];
      if (col.valid && outranks(col.prio, col.rule, prio, rule)) last_above = k;
    end
    first_below = BlockCols;
    /* verilator unroll_disable */
    for (int k = BlockCols - 1; k > last_above; k--)
      if (full_columns[order[i] * BlockCols + k].valid) first_below = k;
    /* verilator unroll_disable */
    for (int k = last_above + 1; k < first_below; k++) gap.push_back(order[i] * BlockCols + k);
    if (gap.size() > 0) return;
  end
endfunction

function automatic bit column_allowed(input int unsigned c, input bit mac);
  /* verilator no_inline_task */
  return !mac || c < NumMacCols;
endfunction

// A priority strictly between the neighbours of a free column, for which
// the placement rule finds a free column in place. Avoids the columns in
// taken, so commands queued together aim at different gaps.
function automatic bit in_place_prio(input int unsigned rule, input bit mac,
                                     input bit taken[NumCols], output logic [PrioW-1:0] prio,
                                     output int unsigned gap[$]);
  /* verilator no_inline_task */
  int unsigned frees[$];
  int          above;
  int          below;
  int          c;
  /* verilator unroll_disable */
  foreach (full_columns[i])
    if (!full_columns[i].valid && !taken[i] && column_allowed(i, mac)) frees.push_back(i);
  frees.shuffle();
  /* verilator unroll_disable */
  foreach (frees[i]) begin
    c = frees[i];
    above = 65536;
    below = -1;
    /* verilator unroll_disable */
    for (int k = c - 1; k >= (c / BlockCols) * BlockCols; k--)
      if (full_columns[k].valid) begin
        above = full_columns[k].prio;
        break;
      end
    /* verilator unroll_disable */
    for (int k = c + 1; k < (c / BlockCols + 1) * BlockCols; k++)
      if (full_columns[k].valid) begin
        below = full_columns[k].prio;
        break;
      end
    if (above - below < 2) continue;
    prio = PrioW'($urandom_range(above - 1, below + 1));
    gap_for(rule, prio, mac, gap);
    if (gap.size() > 0) return 1;
  end
  return 0;
endfunction

// A priority between two adjacent valid columns a few columns from a free
// one, for which the placement rule finds no free column in place.
function automatic bit moving_prio(input int unsigned rule, input bit mac,
                                   output logic [PrioW-1:0] prio);
  /* verilator no_inline_task */
  int unsigned frees[$];
  ref_place_t  p;
  int          a;
  /* verilator unroll_disable */
  foreach (full_columns[i])
    if (!full_columns[i].valid && column_allowed(i, mac)) frees.push_back(i);
  frees.shuffle();
  /* verilator unroll_disable */
  foreach (frees[i])
    for (int distance = 2; distance <= 5; distance++)
      for (int side = -1; side <= 1; side += 2) begin
        a = int'(frees[i]) + side * distance;
        if (a < 0 || a + 1 >= NumCols || a / BlockCols != (a + 1) / BlockCols) continue;
        if (!full_columns[a].valid || !full_columns[a + 1].valid) continue;
        if (int'(full_columns[a].prio) - int'(full_columns[a + 1].prio) < 2) continue;
        prio = PrioW'($urandom_range(full_columns[a].prio - 1, full_columns[a + 1].prio + 1));
        place_from_mirror();
        p = place_model.predict(rule, prio, mac);
        if (p.code == StOk && p.spot.cost > 0) return 1;
      end
  return 0;
endfunction

// After an OK insert, modify or move predicted in place: the rule must sit
// in one of the gap's columns and its old column must be free.
task automatic confirm_in_place(input int unsigned rule, input logic [PrioW-1:0] prio,
                                input int unsigned gap[$], input int old_column);
  /* verilator no_inline_task */
  logic [31:0] value;
  int          found;
  found = -1;
  /* verilator unroll_disable */
  foreach (gap[i]) begin
    host.write(RegColumnSelect, 32'(gap[i]));
    host.read(RegColumnInfo, value);
    if (value[31] && value[25:16] == 10'(rule) && value[15:0] == prio) found = gap[i];
  end
  if (found < 0)
    fail($sformatf("rule %0d with priority %0d is in none of the free columns in place (%0d to %0d)",
                   rule, prio, gap[0], gap[gap.size()-1]));
  full_columns[found] = '{1'b1, rule, prio};
  if (old_column >= 0) begin
    host.write(RegColumnSelect, 32'(old_column));
    host.read(RegColumnInfo, value);
    require(!value[31], $sformatf("old column %0d of rule %0d still holds a rule after the commit",
                                  old_column, rule));
    full_columns[old_column].valid = 0;
  end
endtask

function automatic void add_duration(inout duration_t stats);
  /* verilator no_inline_task */
  stats.count++;
  stats.total += last_duration;
  if (last_duration > stats.worst) stats.worst = last_duration;
endfunction

function automatic void print_target(input string name, input duration_t stats,
                                     input int unsigned limit);
  /* verilator no_inline_task */
  $display("TARGET %s count=%0d worst=%0d mean=%0d limit=%0d", name, stats.count, stats.worst,
           (stats.count > 0) ? stats.total / stats.count : 0, limit);
endfunction

// RULE PICKS
function automatic bit listed(input int unsigned rule, input int unsigned rules[$]);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (rules[i]) if (rules[i] == rule) return 1;
  return 0;
endfunction

// A rule index of a command not yet resolved.
function automatic bit rule_in_flight(input int unsigned rule);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (cmd_pending[i]) if (cmd_pending[i].rule == rule) return 1;
  /* verilator unroll_disable */
  foreach (cmd_requests[i]) if (cmd_requests[i].rule == rule) return 1;
  return 0;
endfunction

function automatic int unsigned unused_rule();
  /* verilator no_inline_task */
  int unsigned free_rules[$];
  /* verilator unroll_disable */
  foreach (model.rules[r]) if (!model.rules[r].valid) free_rules.push_back(r);
  if (free_rules.size() == 0) fail("no unused rule index");
  return free_rules[pick(free_rules.size())];
endfunction

// A committed rule without MAC match, in a column at or above from.
function automatic int unsigned plain_rule_from(input int unsigned from);
  /* verilator no_inline_task */
  int unsigned found[$];
  /* verilator unroll_disable */
  for (int c = from; c < NumCols; c++)
    if (full_columns[c].valid && !is_mac_rule(full_columns[c].rule))
      found.push_back(full_columns[c].rule);
  if (found.size() == 0) fail($sformatf("no rule without MAC match from column %0d", from));
  return found[pick(found.size())];
endfunction

function automatic esn_spec_t mac_spec();
  /* verilator no_inline_task */
  esn_spec_t s;
  s = plain_spec();
  s.dmac_value = random_mac();
  s.dmac_mask = '1;
  return s;
endfunction

// LOADING
// Inserts count rules of the generator's shape in priority order, then
// gives every rejected index a new spec, until the table holds count rules.
task automatic load_openflow(input int unsigned count, input logic [PrioW-1:0] prio_low,
                             input logic [PrioW-1:0] prio_high);
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  int unsigned      retry[$];
  longint unsigned  start;
  start = cycle;
  random_indices(count, indices);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    specs.push_back(gen.openflow_spec());
    prios.push_back(PrioW'($urandom_range(prio_high, prio_low)));
  end
  load_rules(indices, specs, prios);
  wait_commands();
  for (int round = 0; round < 4 && model.rules_held() < count; round++) begin
    retry.delete();
    /* verilator unroll_disable */
    foreach (indices[i]) if (!model.rules[indices[i]].valid) retry.push_back(i);
    /* verilator unroll_disable */
    foreach (retry[i])
      insert_rule(indices[retry[i]], prios[retry[i]], action_of(indices[retry[i]]), plain_spec());
    wait_commands();
  end
  $display("%s: %0d rules loaded in %0d cycles, %0d placement rejects", test_name,
           model.rules_held(), cycle - start, model.placement_rejects);
endtask

function automatic void print_resources(output int unsigned sip_groups,
                                        output int unsigned dip_groups,
                                        output int unsigned sip_labels,
                                        output int unsigned dip_labels);
  /* verilator no_inline_task */
  int unsigned eth_count, proto_count;
  esn_spec_t   none;
  none = any_spec();
  model.count_resources(none, eth_count, proto_count, sip_groups, dip_groups, sip_labels,
                        dip_labels);
  $display("%s: %0d rules, %0d EtherType and %0d protocol values, groups %0d and %0d, labels %0d and %0d (SIP and DIP)",
           test_name, model.rules_held(), eth_count, proto_count, sip_groups, dip_groups,
           sip_labels, dip_labels);
endfunction

// THROUGHPUT
task automatic measure_idle_throughput(input int unsigned cycles);
  /* verilator no_inline_task */
  int unsigned ready_count;
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  start_traffic(KeysMixed);
  run_cycles(100);
  ready_count = 0;
  repeat (cycles) begin
    @(posedge clk);
    ready_count += key_ready;
  end
  $display("TARGET idle_throughput ready=%0d cycles=%0d rules=%0d", ready_count, cycles,
           model.rules_held());
  require(ready_count == cycles,
          $sformatf("key_ready low in %0d of %0d cycles with no command", cycles - ready_count,
                    cycles));
endtask

// Commands of every kind back to back, counter reads included, each aimed
// at a free column in place where it needs one. key_ready is sampled from
// the first push until the last status is read.
task automatic measure_busy_throughput(input int unsigned rounds);
  /* verilator no_inline_task */
  bit               ready_log[$];
  bit               sampling;
  bit               taken[NumCols];
  int unsigned      worst;
  int unsigned      window;
  int unsigned      ready_count;
  int unsigned      kinds[5];
  esn_cmd_t         batch[$];
  int unsigned      rule;
  logic [PrioW-1:0] prio;
  int unsigned      gap[$];
  int unsigned      busy_rules[$];

  /* verilator unroll_disable */
  foreach (taken[i]) taken[i] = 0;
  /* verilator unroll_disable */
  foreach (kinds[i]) kinds[i] = 0;
  for (int i = 0; i < 5 * rounds; i++) begin
    esn_cmd_t c;
    case (i % 5)
      0: begin
        rule = unused_rule();
        while (listed(rule, busy_rules)) rule = unused_rule();
        if (!in_place_prio(rule, 0, taken, prio, gap)) prio = random_prio();
        c = make_cmd(OpInsert, rule, prio, action_of(rule), plain_spec());
      end
      1: begin
        rule = plain_rule_from(NumMacCols);
        while (listed(rule, busy_rules)) rule = plain_rule_from(NumMacCols);
        if (!in_place_prio(rule, 0, taken, prio, gap) || prio == model.rules[rule].prio)
          prio = model.rules[rule].prio;
        c = make_cmd(OpModify, rule, prio, $urandom, plain_spec());
      end
      2: begin
        rule = plain_rule_from(NumMacCols);
        while (listed(rule, busy_rules)) rule = plain_rule_from(NumMacCols);
        if (!in_place_prio(rule, 0, taken, prio, gap)) prio = model.rules[rule].prio + 1;
        c = make_cmd(OpMove, rule, prio, 0, any_spec());
      end
      3: begin
        rule = plain_rule_from(0);
        c = make_cmd(OpCounters, rule, 0, 0, any_spec());
        c.clear = chance(50);
      end
      default: begin
        rule = plain_rule_from(NumMacCols);
        while (listed(rule, busy_rules)) rule = plain_rule_from(NumMacCols);
        c = make_cmd(OpDelete, rule, 0, 0, any_spec());
      end
    endcase
    /* verilator unroll_disable */
    foreach (gap[g]) taken[gap[g]] = 1;
    gap.delete();
    busy_rules.push_back(rule);
    batch.push_back(c);
  end

  sampling = 0;
  fork
    begin
      /* verilator unroll_disable */
      foreach (batch[i]) begin
        push_when_room(batch[i]);
        sampling = 1;
      end
    end
    begin
      while (!sampling) @(posedge clk);
      while (cmd_pending.size() > 0 || cmd_requests.size() > 0) begin
        @(posedge clk);
        ready_log.push_back(key_ready);
      end
    end
  join
  worst = 8;
  ready_count = 0;
  /* verilator unroll_disable */
  foreach (ready_log[i]) begin
    ready_count += ready_log[i];
    if (i >= 7) begin
      window = 0;
      for (int j = i - 7; j <= i; j++) window += ready_log[j];
      if (window < worst) worst = window;
    end
  end
  $display("TARGET busy_throughput worst=%0d of 8 ready=%0d cycles=%0d commands=%0d", worst,
           ready_count, ready_log.size(), batch.size());
  require(worst >= 7, $sformatf("only %0d of 8 cycles took keys while commands ran back to back",
                                worst));
  full_columns_known = 0;
endtask

// UPDATE TIMES
// One command at a time at full key load with results unheld.
task automatic timed_in_place(input int unsigned count);
  /* verilator no_inline_task */
  bit               taken[NumCols];
  int unsigned      rule;
  logic [PrioW-1:0] prio;
  int unsigned      gap[$];
  int               old_column;
  esn_cmd_t         c;
  esn_status_e      code;
  ref_place_t       p;
  /* verilator unroll_disable */
  foreach (taken[i]) taken[i] = 0;
  for (int i = 0; i < count; i++) begin
    if (!full_columns_known) read_columns();
    old_column = -1;
    if (i % 2 == 0) begin
      rule = unused_rule();
      if (!in_place_prio(rule, 0, taken, prio, gap)) fail("no free column to insert into");
      c = make_cmd(OpInsert, rule, prio, action_of(rule), plain_spec());
    end else begin
      rule = plain_rule_from(NumMacCols);
      do begin
        if (!in_place_prio(rule, 0, taken, prio, gap)) fail("no free column to modify into");
      end while (prio == model.rules[rule].prio);
      old_column = column_of(rule);
      c = make_cmd(OpModify, rule, prio, $urandom, plain_spec());
    end
    place_step(c, p, code, 0);
    if (code != StOk) continue;
    add_duration(full_in_place);
    add_by_shifts(p.spot.cost);
    confirm_in_place(rule, prio, gap, old_column);
  end
endtask

task automatic timed_moves(input int unsigned count);
  /* verilator no_inline_task */
  int unsigned      rule;
  logic [PrioW-1:0] prio;
  esn_cmd_t         c;
  esn_status_e      code;
  ref_place_t       p;
  for (int i = 0; i < count; i++) begin
    if (!full_columns_known) read_columns();
    case (i % 3)
      0: begin
        rule = unused_rule();
        if (!moving_prio(rule, 0, prio)) continue;
        c = make_cmd(OpInsert, rule, prio, action_of(rule), plain_spec());
      end
      1: begin
        rule = plain_rule_from(NumMacCols);
        if (!moving_prio(rule, 0, prio)) continue;
        c = make_cmd(OpModify, rule, prio, $urandom, plain_spec());
      end
      default: begin
        rule = plain_rule_from(NumMacCols);
        if (!moving_prio(rule, 0, prio)) continue;
        c = make_cmd(OpMove, rule, prio, 0, any_spec());
      end
    endcase
    place_step(c, p, code, 0);
    $display("%s: %s with moves, status %0d, %0d cycles push to status, %s", test_name,
             c.opcode == OpInsert ? "insert" : c.opcode == OpModify ? "modify" : "move", code,
             last_duration, placement_text(p));
    if (code == StOk) begin
      add_duration(full_moved);
      add_by_shifts(p.spot.cost);
    end
    compare_columns("after an update with moves");
  end
endtask

// A MAC rule while every MAC-block column is taken and some hold rules
// without MAC match, so one of those must be evicted first.
task automatic timed_evictions(input int unsigned count);
  /* verilator no_inline_task */
  int unsigned      rule;
  logic [PrioW-1:0] prio;
  int unsigned      gap[$];
  bit               movable;
  esn_cmd_t         c;
  esn_status_e      code;
  ref_place_t       p;
  for (int i = 0; i < count; i++) begin
    if (!full_columns_known) read_columns();
    movable = 0;
    for (int col = 0; col < NumMacCols; col++)
      if (full_columns[col].valid && !is_mac_rule(full_columns[col].rule)) movable = 1;
    rule = unused_rule();
    prio = random_prio();
    gap_for(rule, prio, 1, gap);
    if (!movable || gap.size() > 0 || model.rules_held() >= NumRules) begin
      $display("%s: eviction %0d not set up (movable %0d, gap %0d, rules %0d)", test_name, i,
               movable, gap.size(), model.rules_held());
      continue;
    end
    c = make_cmd(OpInsert, rule, prio, action_of(rule), mac_spec());
    place_step(c, p, code, 0);
    $display("%s: MAC insert with an eviction, status %0d, %0d cycles push to status, %s",
             test_name, code, last_duration, placement_text(p));
    compare_columns("after an eviction");
    if (code == StOk) begin
      add_duration(full_moved);
      add_duration(full_evicted);
    end
  end
endtask

// RANDOM COMMANDS
// Commands of every kind queued back to back. Priorities aim at free
// columns of the last mirror, so most commands find their column close by.
task automatic random_commands(input int unsigned count);
  /* verilator no_inline_task */
  bit               taken[NumCols];
  int unsigned      rule;
  int unsigned      kind;
  int unsigned      live[$];
  logic [PrioW-1:0] prio;
  int unsigned      gap[$];
  esn_cmd_t         c;
  esn_spec_t        s;
  if (!full_columns_known) read_columns();
  /* verilator unroll_disable */
  foreach (taken[i]) taken[i] = 0;
  repeat (count) begin
    kind = $urandom_range(99, 0);
    live.delete();
    /* verilator unroll_disable */
    foreach (model.rules[i]) if (model.rules[i].valid) live.push_back(i);
    rule = live[pick(live.size())];
    s = gen.openflow_spec();
    if (kind < 25) begin
      rule = unused_rule();
      if (!in_place_prio(rule, spec_uses_mac(s), taken, prio, gap)) prio = random_prio();
      c = make_cmd(OpInsert, rule, prio, action_of(rule) ^ 32'h1, s);
    end else if (kind < 45) begin
      if (!in_place_prio(rule, spec_uses_mac(s), taken, prio, gap)) prio = random_prio();
      c = make_cmd(OpModify, rule, prio, $urandom, s);
    end else if (kind < 60) begin
      if (!in_place_prio(rule, is_mac_rule(rule), taken, prio, gap)) prio = random_prio();
      c = make_cmd(OpMove, rule, prio, 0, any_spec());
    end else if (kind < 80) begin
      c = make_cmd(OpCounters, rule, 0, 0, any_spec());
      c.clear = chance(50);
    end else begin
      c = make_cmd(OpDelete, rule, 0, 0, any_spec());
    end
    /* verilator unroll_disable */
    foreach (gap[g]) taken[gap[g]] = 1;
    gap.delete();
    push_when_room(c);
  end
  wait_commands();
  full_columns_known = 0;
endtask

// OPENFLOW-SHAPED SET AT FULL SIZE
// Load, RULES_FULL, idle throughput on the full table, then at full key
// load with results unheld the busy throughput and the update times, and
// last random commands under random result backpressure.
task automatic test_full_openflow();
  /* verilator no_inline_task */
  int unsigned      sip_groups, dip_groups, sip_labels, dip_labels;
  int unsigned      rule;
  int unsigned      frees;
  int unsigned      deleted;
  int               col;
  esn_cmd_t         c;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);
  gen.new_pools(plusarg_or("prefixes", 320));
  full_in_place = '{0, 0, 0};
  full_moved = '{0, 0, 0};
  full_evicted = '{0, 0, 0};

  // LOAD
  load_openflow(NumRules, 16'd2000, 16'd62000);
  require(model.rules_held() == NumRules,
          $sformatf("only %0d of %0d rules loaded", model.rules_held(), NumRules));
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  read_columns();

  // RULES_FULL on a full table, for a modify and a move
  rule = plain_rule_from(0);
  c = make_cmd(OpModify, rule, model.rules[rule].prio ^ 16'h1, action_of(rule) ^ 32'h2,
               model.rules[rule].spec);
  reject(c, StRulesFull);
  reject(make_cmd(OpMove, rule, model.rules[rule].prio ^ 16'h1, 0, any_spec()), StRulesFull);

  // IDLE THROUGHPUT
  $display("%s: full table at cycle %0d", test_name, cycle);
  measure_idle_throughput(plusarg_or("cycles", 2000));

  // FREE COLUMNS OUTSIDE THE MAC BLOCKS
  // No keys here, because this phase is not measured.
  stop_traffic();
  frees = plusarg_or("frees", 24);
  deleted = 0;
  while (deleted < frees) begin
    col = $urandom_range(NumCols - 1, NumMacCols);
    if (!full_columns[col].valid) continue;
    push_when_room(make_cmd(OpDelete, full_columns[col].rule, 0, 0, any_spec()));
    full_columns[col].valid = 0;
    deleted++;
  end
  wait_commands();
  read_columns();

  // TARGETS AT FULL KEY LOAD
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  hit_percent = 50;
  start_traffic(KeysMixed);
  run_cycles(100);
  measure_busy_throughput(plusarg_or("rounds", 2));
  timed_in_place(plusarg_or("timed", 8));
  timed_moves(plusarg_or("moves", 2));
  timed_evictions(plusarg_or("evictions", 1));
  $display("%s: targets measured by cycle %0d", test_name, cycle);
  print_target("update_in_place", full_in_place, UpdateLimit);
  print_target("update_moved", full_moved, 0);
  /* verilator unroll_disable */
  foreach (full_by_shifts[k])
    if (full_by_shifts[k].count > 0)
      print_target($sformatf("update_shifts_%0d", k), full_by_shifts[k], 0);
  print_target("update_evicted", full_evicted, 0);
  require(full_in_place.count > 0, "no insert or modify with a free column in place completed");
  require(full_in_place.worst <= UpdateLimit,
          $sformatf("an update with a free column in place took %0d cycles, limit %0d",
                    full_in_place.worst, UpdateLimit));
  require(latency >= 0, "latency not measured");
  $display("TARGET latency cycles=%0d keys=%0d limit=%0d", latency, latency_samples, LatencyLimit);

  // RANDOM COMMANDS UNDER BACKPRESSURE
  sink.ready_percent = 70;
  random_commands(plusarg_or("commands", 12));
  run_cycles(200);
  drain();
  read_columns();
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  $display("%s: %0d cycles", test_name, cycle);
  pass();
endtask

// ADVERSARIAL SET AT FULL SIZE
// Nested chains over every group of both fields, GROUPS_FULL, SIP labels
// to LABELS_FULL, a crowd of DIP prefixes on one bucket pair to
// STASH_FULL, the table filled with rules that reuse those prefixes, MAC
// rules that must evict rules from full MAC blocks, and RULES_FULL.
task automatic test_full_adversarial();
  /* verilator no_inline_task */
  int unsigned      lengths[$];
  logic [31:0]      chains[2][$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  logic [31:0]      crowd[$];
  esn_spec_t        reuse[$];
  esn_spec_t        s;
  esn_cmd_t         c;
  esn_status_e      code;
  esn_key_t         k;
  int unsigned      sip_groups, dip_groups, sip_labels, dip_labels;
  int unsigned      rule;
  int unsigned      stored;
  int               stash_full_at;
  int unsigned      spare;
  int unsigned      deleted;
  int               col;
  logic [PrioW-1:0] fill_prio;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  full_in_place = '{0, 0, 0};
  full_moved = '{0, 0, 0};
  full_evicted = '{0, 0, 0};
  for (int g = 0; g < NumGroups; g++) lengths.push_back(32 * (g + 1) / NumGroups);

  // NESTED CHAINS
  for (int field = 0; field < 2; field++)
    for (int i = 0; i < 2; i++) begin
      chains[field].push_back({8'($urandom_range(223, 1)), 24'($urandom)});
      /* verilator unroll_disable */
      foreach (lengths[l]) begin
        specs.push_back(nested_spec(chains[field][i], lengths[l], field == 1));
        prios.push_back(PrioW'($urandom_range(62000, 40000)));
      end
    end
  random_indices(specs.size(), indices);
  load_rules(indices, specs, prios);
  wait_commands();
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  require(sip_groups == NumGroups && dip_groups == NumGroups,
          $sformatf("chains use %0d and %0d groups, expected %0d", sip_groups, dip_groups,
                    NumGroups));
  require(model.rules_held() == specs.size(),
          $sformatf("%0d of %0d chain rules loaded", model.rules_held(), specs.size()));

  // GROUPS_FULL on both fields, IPv4 and IPv6
  reject(make_cmd(OpInsert, unused_rule(), 16'd100, 0, ipv4_spec(32'h0A00_0000, 31, 0, 0)),
         StGroupsFull);
  reject(make_cmd(OpInsert, unused_rule(), 16'd100, 0, ipv4_spec(0, 0, 32'h0A00_0000, 31)),
         StGroupsFull);
  reject(make_cmd(OpInsert, unused_rule(), 16'd100, 0, ipv6_spec({16'h2001, 112'h0}, 64, '0, 0)),
         StGroupsFull);

  // SIP LABELS TO THE LIMIT
  // New /12 to /32 source prefixes, loaded in priority order below the
  // chains. A STASH_FULL only leaves its prefix out, so rounds repeat until
  // the count is reached.
  if (NumRules > MaxLabels + 64) begin
    for (int round = 0; round < 6 && sip_labels < MaxLabels; round++) begin
      bit          named[string];
      int unsigned length;
      specs.delete();
      prios.delete();
      while (specs.size() < MaxLabels - sip_labels) begin
        length = lengths[$urandom_range(lengths.size() - 1, lengths.size() / 3)];
        s = ipv4_spec({8'($urandom_range(223, 1)), 24'($urandom)}, length, 0, 0);
        if (!model.brings_new_prefix(s) || named.exists(label_name(0, length, s.sip_value, s.sip_mask)))
          continue;
        named[label_name(0, length, s.sip_value, s.sip_mask)] = 1;
        specs.push_back(s);
        prios.push_back(PrioW'($urandom_range(39000, 20000)));
      end
      indices.delete();
      /* verilator unroll_disable */
      foreach (specs[i]) begin
        rule = unused_rule();
        while (listed(rule, indices)) rule = unused_rule();
        indices.push_back(rule);
      end
      load_rules(indices, specs, prios);
      wait_commands();
      print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
    end
    require(sip_labels == MaxLabels, $sformatf("%0d SIP labels held, expected %0d", sip_labels,
                                               MaxLabels));
    do s = ipv4_spec({8'($urandom_range(223, 1)), 24'($urandom)}, 24, 0, 0);
    while (!model.brings_new_prefix(s));
    reject(make_cmd(OpInsert, unused_rule(), 16'd100, 0, s), StLabelsFull);
  end else begin
    $display("%s: LABELS_FULL not run, it needs more than %0d rules", test_name, MaxLabels + 64);
  end

  // CROWDED BUCKET PAIR
  // Sixteen slots at most hold prefixes of one bucket pair: eight in the
  // two buckets and eight in the stash. So the seventeenth must fail.
  crowd_prefixes(32, 2 * SlotsPerBucket + StashDepth + 1, crowd);
  stash_full_at = -1;
  stored = 0;
  /* verilator unroll_disable */
  foreach (crowd[i]) begin
    rule = unused_rule();
    run_cmd(make_cmd(OpInsert, rule, PrioW'(19900 - 10 * i), action_of(rule),
                     ipv4_spec(0, 0, crowd[i], 32)), code);
    if (code == StStashFull) begin
      stash_full_at = i;
      break;
    end
    require(code == StOk, $sformatf("crowd insert %0d gave status %0d", i, code));
    stored++;
  end
  $display("%s: %0d crowd prefixes on one bucket pair stored, STASH_FULL at member %0d", test_name,
           stored, stash_full_at);
  require(stash_full_at >= 0, "the crowd never got STASH_FULL");
  require(stored >= 1, "no crowd prefix stored");

  // FILL, REUSING PREFIXES
  // Every fill rule ranks below the rules so far and they come in falling
  // priority, so the fill appends. The last ones land in the MAC blocks.
  /* verilator unroll_disable */
  foreach (model.rules[r])
    if (model.rules[r].valid) begin
      s = plain_spec();
      s.key_type_mask = 1'b1;
      s.key_type_value = 1'b0;
      s.ethertype_value = 16'h0800;
      s.sip_value = model.rules[r].spec.sip_value;
      s.sip_mask = model.rules[r].spec.sip_mask;
      s.dip_value = model.rules[r].spec.dip_value;
      s.dip_mask = model.rules[r].spec.dip_mask;
      reuse.push_back(s);
    end
  spare = plusarg_or("spare", 6);
  fill_prio = 16'd19000;
  while (model.rules_held() + cmd_pending.size() + cmd_requests.size() < NumRules - spare) begin
    s = reuse[pick(reuse.size())];
    if (chance(50)) s = reuse[pick(reuse.size())];
    rule = unused_rule();
    while (rule_in_flight(rule)) rule = unused_rule();
    c = make_cmd(OpInsert, rule, fill_prio, action_of(rule), s);
    fill_prio -= 16'd1 + 16'($urandom_range(10, 0));
    push_when_room(c);
  end
  wait_commands();
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  read_columns();

  // MAC BLOCKS FULL, THEN EVICTIONS
  // The spare columns are taken by MAC rules, then a few rules outside
  // the MAC blocks are deleted, so every further MAC rule must evict.
  for (int i = 0; i < NumMacCols; i++) begin
    bit free_mac;
    free_mac = 0;
    for (int col_index = 0; col_index < NumMacCols; col_index++)
      if (!full_columns[col_index].valid) free_mac = 1;
    if (!free_mac || model.rules_held() >= NumRules) break;
    rule = unused_rule();
    run_cmd(make_cmd(OpInsert, rule, fill_prio, action_of(rule), mac_spec()), code);
    fill_prio -= 16'd1;
    read_columns();
  end
  deleted = 0;
  while (deleted < 3 && model.rules_held() > 0) begin
    col = $urandom_range(NumCols - 1, NumMacCols);
    if (!full_columns[col].valid) continue;
    push_when_room(make_cmd(OpDelete, full_columns[col].rule, 0, 0, any_spec()));
    full_columns[col].valid = 0;
    deleted++;
  end
  wait_commands();
  read_columns();

  key_list.delete();
  /* verilator unroll_disable */
  foreach (chains[field])
    foreach (chains[field][i])
      for (int bit_index = 0; bit_index < 32; bit_index += 2) begin
        k = gen.random_key();
        k.key_type = 1'b0;
        k.ethertype = 16'h0800;
        if (field == 0) k.sip[31:0] = chains[field][i] ^ (32'h1 << bit_index);
        else k.dip[31:0] = chains[field][i] ^ (32'h1 << bit_index);
        key_list.push_back(k);
      end
  /* verilator unroll_disable */
  foreach (crowd[i]) key_list.push_back(ipv4_key($urandom, crowd[i]));
  for (int i = 0; i < 128; i++) key_list.push_back(live_or_random_key());
  key_list.shuffle();
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  start_traffic(KeysList);
  run_cycles(100);
  timed_evictions(plusarg_or("evictions", 1));
  print_target("update_evicted", full_evicted, 0);
  require(full_evicted.count > 0, "no MAC rule was placed by eviction");

  // RULES_FULL
  // The last free columns are filled without keys, each aimed at a gap.
  stop_traffic();
  while (model.rules_held() < NumRules) begin
    bit          taken[NumCols];
    int unsigned gap[$];
    logic [PrioW-1:0] prio;
    /* verilator unroll_disable */
    foreach (taken[i]) taken[i] = 0;
    read_columns();
    rule = unused_rule();
    if (!in_place_prio(rule, 0, taken, prio, gap)) prio = fill_prio;
    insert_rule(rule, prio, action_of(rule), reuse[pick(reuse.size())]);
    wait_commands();
  end
  rule = plain_rule_from(0);
  reject(make_cmd(OpModify, rule, model.rules[rule].prio ^ 16'h1, action_of(rule),
                  model.rules[rule].spec), StRulesFull);
  reject(make_cmd(OpMove, rule, model.rules[rule].prio ^ 16'h1, 0, any_spec()), StRulesFull);
  c = make_cmd(OpModify, rule, model.rules[rule].prio, action_of(rule), mac_spec());
  run_cmd(c, code);
  require(code == StMacFull, $sformatf("MAC modify on a full table gave status %0d", code));

  // LOOKUPS UNDER BACKPRESSURE
  sink.ready_percent = 75;
  stop_traffic();
  start_traffic(KeysList, plusarg_or("keys", 4000));
  wait_keys_sent();
  drain();
  read_columns();
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  $display("%s: %0d cycles", test_name, cycle);
  pass();
endtask

// TEST DISPATCH
task automatic run_full_test(input string name, output bit found);
  found = 1;
  case (name)
    "full_openflow": `ESN_RUN_TEST(test_full_openflow)
    "full_adversarial": `ESN_RUN_TEST(test_full_adversarial)
    default: found = 0;
  endcase
endtask
