// PLACEMENT BY LEAST SHIFTS
// Every insert, modify and move is predicted from the column map and the
// model's priorities, and its status, STS_PASSES and column are checked.
// The table is filled in rank order: the first blocks without MAC strides
// fill first, then the MAC blocks.

// Rank r of the fill gets this priority, so a later rule can always be
// put between two neighbours.
function automatic logic [PrioW-1:0] place_prio(input int unsigned rank);
  /* verilator no_inline_task */
  return PrioW'(60000 - (48000 / NumRules) * rank);
endfunction

function automatic int unsigned place_column(input int unsigned block, input int unsigned local_column);
  /* verilator no_inline_task */
  return block * BlockCols + local_column;
endfunction

// A priority strictly between the rules of a column and the one below it.
function automatic logic [PrioW-1:0] prio_between(input int unsigned upper_column,
                                                   input int unsigned lower_column);
  /* verilator no_inline_task */
  int unsigned upper;
  int unsigned lower;
  require(full_columns[upper_column].valid && full_columns[lower_column].valid,
          $sformatf("columns %0d and %0d must both hold a rule", upper_column, lower_column));
  upper = full_columns[upper_column].prio;
  lower = full_columns[lower_column].prio;
  require(upper >= lower + 2, $sformatf("no priority between columns %0d and %0d", upper_column,
                                        lower_column));
  return PrioW'((upper + lower) / 2);
endfunction

function automatic logic [PrioW-1:0] prio_below(input int unsigned column);
  /* verilator no_inline_task */
  return prio_between(column, column + 1);
endfunction

function automatic esn_spec_t place_spec(input int unsigned rule, input bit mac);
  /* verilator no_inline_task */
  return mac ? dmac_port_spec(rule) : port_spec(rule);
endfunction

// The predictor's choice, checked before a command so that a case tests
// what it is meant to.
task automatic expect_spot(input esn_cmd_t c, input int block, input int side, input int cost,
                           input string what);
  /* verilator no_inline_task */
  ref_place_t p;
  if (!full_columns_known) read_columns();
  p = place_predict(c);
  require(p.code == StOk && p.spot.block == block && p.spot.side == side &&
          int'(p.spot.cost) == cost,
          $sformatf("%s: predicted %s, the case needs block %0d side %0d cost %0d", what,
                    placement_text(p), block, side, cost));
endtask

task automatic place_ok(input esn_cmd_t c, input string what, output ref_place_t p);
  /* verilator no_inline_task */
  esn_status_e code;
  place_step(c, p, code);
  require(code == StOk, $sformatf("%s: status %0d", what, code));
  $display("%s: %s, %s, %0d cycles push to status", test_name, what, placement_text(p), last_duration);
endtask

task automatic place_insert(input int unsigned rule, input logic [PrioW-1:0] prio, input bit mac,
                            input string what);
  /* verilator no_inline_task */
  ref_place_t p;
  place_ok(make_cmd(OpInsert, rule, prio, action_of(rule), place_spec(rule, mac)), what, p);
endtask

// A delete posts 0 in STS_PASSES.
task automatic place_delete(input int unsigned column);
  /* verilator no_inline_task */
  esn_status_e code;
  logic [31:0] passes;
  require(full_columns[column].valid, $sformatf("column %0d holds no rule to delete", column));
  passes_cmd(make_cmd(OpDelete, full_columns[column].rule, 0, 0, any_spec()), code, passes);
  require(code == StOk && passes == 0,
          $sformatf("delete of rule %0d: status %0d, STS_PASSES 0x%08h, expected 0", 
                    full_columns[column].rule, code, passes));
  full_columns[column].valid = 0;
endtask

task automatic place_setup();
  /* verilator no_inline_task */
  start_up();
  set_default_action(32'hDEF2_0000 | seed[15:0]);
  keys.gap_percent = 20;
  sink.ready_percent = 80;
  hit_percent = 60;
  full_bad_column = -1;
  if (place_model == null) place_model = new();
  place_model.clear();
  read_columns();
  start_traffic(KeysMixed);
endtask

// Inserts back to back and without keys. Each is predicted in turn, must
// find a free column in place, and the map is compared once at the end.
task automatic place_load(input esn_cmd_t cmds[$], input string what);
  /* verilator no_inline_task */
  ref_place_t  p;
  int unsigned ok_before;
  stop_traffic();
  ok_before = code_count[StOk];
  /* verilator unroll_disable */
  foreach (cmds[i]) begin
    place_from_mirror();
    p = place_model.predict(cmds[i].rule, cmds[i].prio, command_mac(cmds[i]));
    require(p.code == StOk && p.passes == 1, $sformatf("%s %0d predicted %s", what, i,
                                                       placement_text(p)));
    place_model.apply(p, cmds[i].rule, cmds[i].prio, command_mac(cmds[i]), 0);
    place_to_mirror();
    push_when_room(cmds[i]);
  end
  wait_commands();
  require(code_count[StOk] - ok_before == cmds.size(),
          $sformatf("%s: %0d of %0d inserts OK", what, code_count[StOk] - ok_before, cmds.size()));
  compare_columns(what);
  start_traffic(KeysMixed);
endtask

// Every column in rank order.
task automatic place_fill();
  /* verilator no_inline_task */
  int unsigned indices[$];
  esn_cmd_t    cmds[$];
  random_indices(NumRules, indices);
  /* verilator unroll_disable */
  for (int unsigned r = 0; r < NumRules; r++)
    cmds.push_back(make_cmd(OpInsert, indices[r], place_prio(r), action_of(indices[r]),
                            port_spec(indices[r])));
  place_load(cmds, "fill");
endtask

// THE PREDICTOR ON ITS OWN
// Hand-worked cases of the Placement section on maps built here. Column
// k of the fill holds rank k in fill order, so its rule index is its rank.
function automatic void model_fill(input esn_place_model m);
  /* verilator no_inline_task */
  int unsigned rank;
  m.clear();
  rank = 0;
  /* verilator unroll_disable */
  for (int b = NumMacBlocks; b < NumBlocks + NumMacBlocks; b++)
    for (int k = 0; k < BlockCols; k++) begin
      m.map[(b % NumBlocks) * BlockCols + k] = '{1, rank, place_prio(rank), 0};
      rank++;
    end
endfunction

function automatic logic [PrioW-1:0] model_between(input esn_place_model m, input int unsigned upper,
                                                   input int unsigned lower);
  /* verilator no_inline_task */
  return PrioW'((int'(m.map[upper].prio) + int'(m.map[lower].prio)) / 2);
endfunction

function automatic void model_case(input esn_place_model m, input int unsigned rule,
                                   input logic [PrioW-1:0] prio, input bit mac, input bit replaces,
                                   input esn_status_e code, input int column, input int cost,
                                   input int side, input int unsigned passes, input string what);
  /* verilator no_inline_task */
  ref_place_t p;
  p = m.predict(rule, prio, mac);
  if (p.code != code || (code == StOk && (p.spot.column != column || int'(p.spot.cost) != cost ||
                                          p.spot.side != side || p.passes != passes)))
    fail($sformatf("predictor: %s gives %s, expected status %0d column %0d cost %0d side %0d passes %0d",
                   what, placement_text(p), code, column, cost, side, passes));
  m.apply(p, rule, prio, mac, replaces);
endfunction

task automatic test_place_model();
  /* verilator no_inline_task */
  esn_place_model   m;
  int unsigned      nb;
  int unsigned      last;
  int unsigned      mac_rule;
  logic [PrioW-1:0] mac_prio;
  ref_place_t       p;
  m = new();
  nb = NumMacBlocks;
  last = NumBlocks - 1;

  // near side, mirrored side and a tie in one block
  model_fill(m);
  m.map[nb * 64 + 10].valid = 0;
  m.map[nb * 64 + 40].valid = 0;
  model_case(m, 1000, model_between(m, nb * 64 + 12, nb * 64 + 13), 0, 0, StOk, nb * 64 + 12, 2, -1,
             3, "lower side two away");
  require(m.map[nb * 64 + 10].rule == 11 && m.map[nb * 64 + 11].rule == 12 && !m.map[nb * 64 + 40].valid,
          "predictor: lower-side shift");
  m.map[nb * 64 + 3].valid = 0;
  model_case(m, 1001, model_between(m, nb * 64 + 37, nb * 64 + 38), 0, 0, StOk, nb * 64 + 38, 2, 1,
             3, "upper side two away");
  require(m.map[nb * 64 + 39].rule == 38 && m.map[nb * 64 + 40].rule == 39, "predictor: upper-side shift");
  m.map[nb * 64 + 20].valid = 0;
  model_case(m, 1002, model_between(m, nb * 64 + 11, nb * 64 + 12), 0, 0, StOk, nb * 64 + 12, 8, 1,
             9, "equal costs on both sides");

  // a move counts its old column as committed
  m.map[nb * 64 + 20].valid = 0;
  model_case(m, m.map[nb * 64 + 50].rule, model_between(m, nb * 64 + 23, nb * 64 + 24), 0, 1, StOk,
             nb * 64 + 23, 3, -1, 4, "move three below its new place");
  require(!m.map[nb * 64 + 50].valid, "predictor: the moved rule's old column is free");

  // later block, equal costs in two blocks, a MAC block in place
  model_fill(m);
  m.map[nb * 64 + 3].valid = 0;
  m.map[(nb + 2) * 64 + 30].valid = 0;
  model_case(m, 1003, model_between(m, (nb + 2) * 64 + 28, (nb + 2) * 64 + 29), 0, 0, StOk,
             (nb + 2) * 64 + 29, 1, 1, 2, "nearest free column in a later block");
  m.map[nb * 64 + 62].valid = 0;
  m.map[(nb + 2) * 64 + 40].valid = 0;
  model_case(m, 1004, model_between(m, (nb + 2) * 64 + 38, (nb + 2) * 64 + 39), 0, 0, StOk,
             nb * 64 + 63, 1, -1, 2, "equal costs in two blocks");
  m.map[20].valid = 0;
  m.map[(nb + 1) * 64 + 10].valid = 0;
  model_case(m, 1005, model_between(m, 19, 21), 0, 0, StOk, 20, 0, 0, 1, "MAC block in place");

  // one block open, then full, then a MAC rule that evicts
  model_fill(m);
  m.map[last * 64 + 63].valid = 0;
  model_case(m, 1006, 16'hFFF0, 0, 0, StOk, last * 64, 63, 1, 64, "one block open");
  model_case(m, 1007, 16'h1234, 0, 0, StRulesFull, 0, 0, 0, 0, "full table");
  model_case(m, 1007, 16'h1234, 1, 0, StMacFull, 0, 0, 0, 0, "MAC rule on a full table");
  m.map[(nb + 1) * 64 + 32].valid = 0;
  p = m.predict(1008, 16'hFFF8, 1);
  require(p.code == StOk && p.evict && p.evicted_from == 0 && p.spot.column == 0 && p.spot.cost == 0 &&
          p.evicted_spot.column == (nb + 1) * 64 + 63 && p.evicted_spot.cost == 31 && p.passes == 33,
          $sformatf("predictor: eviction gives %s", placement_text(p)));
  p = m.predict(1011, model_between(m, 5, 6), 1);
  require(p.code == StOk && p.evict && p.evicted_from == 6 && p.evicted_rule == m.map[6].rule &&
          p.spot.column == 6 && p.spot.cost == 0,
          $sformatf("predictor: two candidates of cost 0 give %s, expected the higher column 6",
                    placement_text(p)));

  // a modify that keeps its priority finds its old column in its gap: the
  // old column and the one above cost 0, the one below costs 1
  model_fill(m);
  m.map[(nb + 1) * 64 + 32].valid = 0;
  mac_rule = m.map[40].rule;
  mac_prio = m.map[40].prio;
  p = m.predict(mac_rule, mac_prio, 1);
  require(p.code == StOk && p.evict && p.evicted_from == 40 && p.evicted_rule == mac_rule &&
          p.spot.column == 40 && p.spot.cost == 0 && p.evicted_spot.cost == 31 && p.passes == 33,
          $sformatf("predictor: eviction of the rule's own old version gives %s", placement_text(p)));
  m.apply(p, mac_rule, mac_prio, 1, 1);
  require(m.map[40].valid && m.map[40].rule == mac_rule && m.map[40].mac &&
          !m.map[(nb + 1) * 64 + 63].valid, "predictor: the evicted old version is freed");
  p = m.predict(mac_rule, mac_prio, 1);
  require(p.code == StOk && p.evict && p.evicted_from == 39 && p.spot.column == 39 &&
          p.spot.cost == 0 && p.passes == 2,
          $sformatf("predictor: MAC rule beside its own old version gives %s, expected column 39",
                    placement_text(p)));

  // bad metadata: passed over, then TABLE_ERROR
  model_fill(m);
  m.map[nb * 64 + 40].valid = 0;
  m.map[(nb + 1) * 64 + 20].valid = 0;
  m.bad_block[nb] = 1;
  model_case(m, 1009, model_between(m, nb * 64 + 43, nb * 64 + 44), 0, 0, StOk, (nb + 1) * 64, 20, 1,
             21, "insert past a block with bad metadata");
  model_case(m, 1010, model_between(m, nb * 64 + 43, nb * 64 + 44), 0, 0, StTableError, 0, 0, 0, 0,
             "no other block");
  // eviction across MAC blocks, built as place_evict_blocks builds it
  if (NumMacBlocks >= 4) begin
    bit plain_rank[int];
    m.clear();
    /* verilator unroll_disable */
    for (int b = NumMacBlocks; b < NumBlocks; b++)
      model_case(m, 2000 + b, PrioW'(100 * (b - NumMacBlocks + 1)), 0, 0, StOk, b * 64, 0, 0, 1,
                 "anchor");
    plain_rank[60] = 1;
    plain_rank[BlockCols + 62] = 1;
    plain_rank[2 * BlockCols + 20] = 1;
    plain_rank[3 * BlockCols + 3] = 1;
    for (int rank = 0; rank < NumMacCols; rank++)
      model_case(m, 3000 + rank, PrioW'(50000 - 100 * rank), !plain_rank.exists(rank), 0, StOk, rank,
                 0, 0, 1, "MAC-block fill");
    p = m.predict(4000, model_between(m, 2 * 64 + 40, 2 * 64 + 41), 1);
    require(p.code == StOk && p.evict && p.evicted_from == BlockCols + 62 && p.spot.cost == 1 &&
            p.spot.column == BlockCols + 63 && p.evicted_spot.column == NumMacBlocks * 64 &&
            p.evicted_spot.cost == 1 && p.passes == 4,
            $sformatf("predictor: least-cost eviction gives %s", placement_text(p)));
    m.apply(p, 4000, model_between(m, 2 * 64 + 40, 2 * 64 + 41), 1, 0);
    p = m.predict(4001, model_between(m, 2 * 64 + 63, 3 * 64), 1);
    require(p.code == StOk && p.evict && p.evicted_from == 60 && p.spot.cost == 3 &&
            p.spot.column == 63 && p.evicted_spot.column == (NumMacBlocks + 1) * 64 &&
            p.evicted_spot.cost == 1 && p.passes == 6,
            $sformatf("predictor: eviction tie gives %s", placement_text(p)));
  end
  $display("place_model: every hand-worked case agrees");
  $display("TEST PASSED");
  $finish;
endtask

// NEAR SIDE AND FAR SIDE
// One block without MAC strides has two free columns, one two columns from
// the new rule's place and one far on the other side, so the near side is
// shifted. The same on the mirrored side, a tie, a move and a modify.
task automatic test_place_near_side();
  /* verilator no_inline_task */
  int unsigned block;
  int unsigned rule;
  esn_cmd_t    c;
  ref_place_t  p;

  place_setup();
  place_fill();
  block = NumMacBlocks;

  // lower side two away, upper side far
  place_delete(place_column(block, 10));
  place_delete(place_column(block, 40));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(block, 12)), action_of(rule), port_spec(rule));
  expect_spot(c, block, -1, 2, "lower side");
  place_ok(c, "lower side two away", p);
  compare_columns("lower side two away");

  // upper side two away, lower side far
  place_delete(place_column(block, 3));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(block, 37)), action_of(rule), port_spec(rule));
  expect_spot(c, block, 1, 2, "upper side");
  place_ok(c, "upper side two away", p);
  compare_columns("upper side two away");

  // equal on both sides goes to the upper side
  place_delete(place_column(block, 20));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(block, 11)), action_of(rule), port_spec(rule));
  expect_spot(c, block, 1, 8, "tie");
  place_ok(c, "equal costs on both sides", p);
  compare_columns("equal costs on both sides");

  // a move: its old column counts as committed
  place_delete(place_column(block, 20));
  rule = full_columns[place_column(block, 50)].rule;
  c = make_cmd(OpMove, rule, prio_below(place_column(block, 23)), 0, any_spec());
  expect_spot(c, block, -1, 3, "move");
  place_ok(c, "move three below its new place", p);
  compare_columns("move");

  // a modify with a new priority below its old column
  rule = full_columns[place_column(block, 30)].rule;
  c = make_cmd(OpModify, rule, prio_below(place_column(block, 55)), action_of(rule) ^ 32'h5,
               port_spec(rule));
  expect_spot(c, block, -1, 5, "modify");
  place_ok(c, "modify five above its old column", p);
  compare_columns("modify");
  pass();
endtask

// NEAREST FREE COLUMN IN A LATER BLOCK
// The first block has a free column far from the rule's place and a later
// block one close by, so the later block wins. Equal costs go to the
// earlier block, and a MAC block with a free column in place wins over the
// blocks without MAC strides.
task automatic test_place_later_block();
  /* verilator no_inline_task */
  int unsigned first;
  int unsigned rule;
  esn_cmd_t    c;
  ref_place_t  p;

  place_setup();
  require(NumBlocks - NumMacBlocks >= 3, "the case needs three blocks without MAC strides");
  place_fill();
  first = NumMacBlocks;

  place_delete(place_column(first, 3));
  place_delete(place_column(first + 2, 30));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(first + 2, 28)), action_of(rule),
               port_spec(rule));
  expect_spot(c, first + 2, 1, 1, "later block");
  place_ok(c, "nearest free column in a later block", p);
  compare_columns("later block");

  // equal cost in the first and a later block
  place_delete(place_column(first, 62));
  place_delete(place_column(first + 2, 40));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(first + 2, 38)), action_of(rule),
               port_spec(rule));
  expect_spot(c, first, -1, 1, "equal costs");
  place_ok(c, "equal costs in two blocks", p);
  compare_columns("equal costs in two blocks");

  // a free column in place in a MAC block
  place_delete(place_column(0, 20));
  place_delete(place_column(first + 1, 10));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_between(place_column(0, 19), place_column(0, 21)),
               action_of(rule), port_spec(rule));
  expect_spot(c, 0, 0, 0, "MAC block in place");
  place_ok(c, "free column in place in a MAC block", p);
  compare_columns("MAC block in place");
  pass();
endtask

// EVERY BLOCK BUT ONE FULL
// The only free column is at the far end of its block, so the whole block
// shifts. Then RULES_FULL, MAC_FULL for a MAC rule on the full table, the
// MAC block as the last block open to a rule without MAC match, and a MAC
// rule that must evict.
task automatic test_place_one_block();
  /* verilator no_inline_task */
  int unsigned open_block;
  int unsigned rule;
  esn_cmd_t    c;
  ref_place_t  p;
  esn_status_e code;

  place_setup();
  place_fill();
  open_block = NumBlocks - 1;

  place_delete(place_column(open_block, BlockCols - 1));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, 16'hFFF0, action_of(rule), port_spec(rule));
  expect_spot(c, open_block, 1, BlockCols - 1, "one block open");
  place_ok(c, "top rule into the only free column, at the far end", p);
  compare_columns("one block open");

  // full table
  // Every rule index then holds a rule, so a modify takes the place of an
  // insert: the old version keeps its column until the commit.
  rule = full_columns[place_column(NumMacBlocks, 3)].rule;
  c = make_cmd(OpModify, rule, 16'h1234, action_of(rule), port_spec(rule));
  place_step(c, p, code);
  require(code == StRulesFull, $sformatf("modify on a full table gave status %0d", code));
  rule = full_columns[place_column(NumMacBlocks, 5)].rule;
  place_step(make_cmd(OpMove, rule, model.rules[rule].prio - 16'd1, 0, any_spec()), p, code);
  require(code == StRulesFull, $sformatf("move on a full table gave status %0d", code));
  rule = full_columns[place_column(NumMacBlocks, 7)].rule;
  c = make_cmd(OpModify, rule, model.rules[rule].prio, action_of(rule), dmac_port_spec(rule));
  place_step(c, p, code);
  require(code == StMacFull, $sformatf("MAC modify on a full table gave status %0d", code));

  // only a MAC block open
  place_delete(place_column(0, 0));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(0, 5)), action_of(rule), port_spec(rule));
  expect_spot(c, 0, -1, 5, "MAC block open");
  place_ok(c, "rule without MAC match into the only open block, a MAC block", p);
  compare_columns("MAC block open");

  // a MAC rule above every rule of the MAC blocks evicts the top one
  place_delete(place_column(NumMacBlocks + 1, 32));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, 16'hFFF8, action_of(rule), dmac_port_spec(rule));
  p = place_predict(c);
  require(p.code == StOk && p.evict && p.evicted_from == 0,
          $sformatf("eviction case predicted %s", placement_text(p)));
  place_ok(c, "MAC rule with an eviction", p);
  compare_columns("eviction");
  pass();
endtask

// EVICTION ACROSS MAC BLOCKS
// One rule per block without MAC strides sits in its first column, with a
// low priority, so a rule without MAC match that ranks above it costs one
// shift there and goes to a MAC block with a free column in place. The MAC
// blocks are then filled in rank order, each with one such rule at a chosen
// column. A MAC rule must evict one of them, and the candidate of least
// cost is taken.
task automatic test_place_evict_blocks();
  /* verilator no_inline_task */
  bit          plain_rank[int];
  int unsigned wanted[$];
  int unsigned indices[$];
  int unsigned rule;
  int unsigned rank;
  esn_cmd_t    c;
  esn_cmd_t    cmds[$];
  ref_place_t  p;

  place_setup();
  require(NumMacBlocks >= 4, "the case needs four MAC blocks");
  random_indices(NumMacCols + NumBlocks, indices);

  // low anchors, one per block, in rising priority, then the MAC blocks in
  // rank order with rules without MAC match at block 0 column 60, block 1
  // column 62, block 2 column 20 and block 3 column 3
  /* verilator unroll_disable */
  for (int b = NumMacBlocks; b < NumBlocks; b++) begin
    rule = indices.pop_front();
    cmds.push_back(make_cmd(OpInsert, rule, PrioW'(100 * (b - NumMacBlocks + 1)), action_of(rule),
                            port_spec(rule)));
  end
  wanted = '{60, BlockCols + 62, 2 * BlockCols + 20, 3 * BlockCols + 3};
  /* verilator unroll_disable */
  foreach (wanted[i]) plain_rank[wanted[i]] = 1;
  for (rank = 0; rank < NumMacCols; rank++) begin
    rule = indices.pop_front();
    cmds.push_back(make_cmd(OpInsert, rule, PrioW'(50000 - 100 * rank), action_of(rule),
                            place_spec(rule, !plain_rank.exists(rank))));
  end
  place_load(cmds, "anchors and MAC-block fill");
  /* verilator unroll_disable */
  for (int b = NumMacBlocks; b < NumBlocks; b++)
    require(full_columns[b * BlockCols].valid && !full_columns[b * BlockCols + 1].valid,
            $sformatf("the anchor of block %0d is not alone in its first column", b));
  /* verilator unroll_disable */
  foreach (wanted[i])
    require(!is_mac_rule(full_columns[wanted[i]].rule),
            $sformatf("column %0d holds a MAC rule", wanted[i]));

  // candidates cost 3, 1, 20 and 3: block 1 is taken
  rule = indices.pop_front();
  c = make_cmd(OpInsert, rule, prio_below(place_column(2, 40)), action_of(rule), dmac_port_spec(rule));
  p = place_predict(c);
  require(p.evict && p.evicted_from == BlockCols + 62 && p.spot.cost == 1 &&
          p.evicted_spot.block == NumMacBlocks && p.evicted_spot.cost == 1,
          $sformatf("least-cost eviction predicted %s", placement_text(p)));
  place_ok(c, "eviction of the least-cost candidate", p);
  compare_columns("least-cost eviction");

  // candidates cost 3, 43 and 3: the earlier block is taken
  rule = indices.pop_front();
  c = make_cmd(OpInsert, rule, prio_below(place_column(2, 63)), action_of(rule),
               dmac_port_spec(rule));
  p = place_predict(c);
  require(p.evict && p.evicted_from == 60 && p.spot.cost == 3 &&
          p.evicted_spot.block == NumMacBlocks + 1,
          $sformatf("eviction tie predicted %s", placement_text(p)));
  place_ok(c, "eviction with equal costs in two MAC blocks", p);
  compare_columns("eviction tie");
  pass();
endtask

// EVICTION TIE
// After the fill the MAC block holds rules without MAC match only. A MAC
// rule that ranks between two of them finds both at cost 0, and the higher
// column, the one it outranks, is evicted. A modify that turns a rule of the
// MAC block into such a MAC rule does the same, and its old column, a
// candidate of higher cost, is freed by the commit. A modify or move of a
// MAC rule that keeps its priority finds its old column in its gap, so the
// column above costs 0 and the column below costs 1.
task automatic test_place_evict_tie();
  /* verilator no_inline_task */
  int unsigned rule;
  int unsigned moved;
  esn_cmd_t    c;
  ref_place_t  p;

  place_setup();
  require(NumBlocks - NumMacBlocks >= 3, "the case needs three blocks without MAC strides");
  place_fill();

  place_delete(place_column(NumMacBlocks, BlockCols - 1));
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(0, 20)), action_of(rule), dmac_port_spec(rule));
  p = place_predict(c);
  require(p.code == StOk && p.evict && p.evicted_from == place_column(0, 21) &&
          p.spot.column == place_column(0, 21) && p.spot.cost == 0,
          $sformatf("insert tie predicted %s", placement_text(p)));
  place_ok(c, "MAC rule between two rules without MAC match", p);
  compare_columns("insert tie");

  place_delete(place_column(NumMacBlocks + 1, BlockCols - 1));
  rule = full_columns[place_column(0, 40)].rule;
  c = make_cmd(OpModify, rule, prio_below(place_column(0, 10)), action_of(rule) ^ 1,
               dmac_port_spec(rule));
  p = place_predict(c);
  require(p.code == StOk && p.evict && p.evicted_from == place_column(0, 11) &&
          p.spot.column == place_column(0, 11) && p.spot.cost == 0,
          $sformatf("modify tie predicted %s", placement_text(p)));
  place_ok(c, "modify to a MAC rule between two rules without MAC match", p);
  compare_columns("modify tie");
  require(!full_columns[place_column(0, 40)].valid, "the modified rule's old column is not free");

  // same priority, old column in the gap
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_between(place_column(0, 39), place_column(0, 41)),
               action_of(rule), dmac_port_spec(rule));
  expect_spot(c, 0, 0, 0, "refill");
  place_ok(c, "MAC rule into the freed column", p);
  place_delete(place_column(NumMacBlocks + 2, BlockCols - 1));
  rule = full_columns[place_column(0, 21)].rule;
  c = make_cmd(OpModify, rule, model.rules[rule].prio, action_of(rule) ^ 2, dmac_port_spec(rule));
  p = place_predict(c);
  require(p.code == StOk && p.evict && p.evicted_from == place_column(0, 20) &&
          p.spot.column == place_column(0, 20) && p.spot.cost == 0,
          $sformatf("same-priority modify predicted %s", placement_text(p)));
  place_ok(c, "modify of a MAC rule with its own priority", p);
  compare_columns("same-priority modify");
  require(!full_columns[place_column(0, 21)].valid, "the modified rule's old column is not free");

  // the same for a move, below it a rule without MAC match
  moved = rule;
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_between(place_column(0, 20), place_column(0, 22)),
               action_of(rule), port_spec(rule));
  expect_spot(c, 0, 0, 0, "refill without MAC match");
  place_ok(c, "rule without MAC match into the freed column", p);
  place_delete(place_column(NumMacBlocks, BlockCols - 1));
  c = make_cmd(OpMove, moved, model.rules[moved].prio, 0, any_spec());
  p = place_predict(c);
  require(p.code == StOk && p.evict && p.evicted_from == place_column(0, 19) &&
          p.spot.column == place_column(0, 19) && p.spot.cost == 0,
          $sformatf("same-priority move predicted %s", placement_text(p)));
  place_ok(c, "move of a MAC rule to its own priority", p);
  compare_columns("same-priority move");
  require(!full_columns[place_column(0, 20)].valid, "the moved rule's old column is not free");
  pass();
endtask

// BAD METADATA IN PLACEMENT
// A metadata bit is flipped in a committed column that the cheapest
// placement would shift. The insert goes to another block; with no other
// block left the next one ends TABLE_ERROR and changes nothing. The rule is
// then moved out, which frees the column, and the entry is zeroed and stops
// reporting.
logic [RuleW+ActionW+1:0] place_capture[$];
bit                        place_capture_on;

task automatic place_watch();
  /* verilator no_inline_task */
  forever begin
    @(posedge clk);
    if (rst_n && place_capture_on && res_valid && res_ready)
      place_capture.push_back({res_hit, res_rule, res_action, res_error});
  end
endtask

task automatic place_sweep(input esn_key_t sweep[$], output logic [RuleW+ActionW+1:0] seen[$]);
  /* verilator no_inline_task */
  wait_commands();
  stop_traffic();
  while (flight.size() > 0) @(posedge clk);
  place_capture.delete();
  place_capture_on = 1;
  key_list = sweep;
  start_traffic(KeysList, sweep.size());
  wait_keys_sent();
  while (flight.size() > 0) @(posedge clk);
  place_capture_on = 0;
  seen = place_capture;
  require(seen.size() == sweep.size(), $sformatf("sweep of %0d keys gave %0d results", sweep.size(),
                                                 seen.size()));
endtask

task automatic test_place_meta_bad();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  int unsigned      block;
  int unsigned      bad_column;
  int unsigned      true_rule;
  int unsigned      bit_index;
  int unsigned      rule;
  int unsigned      flagged;
  logic [31:0]      value;
  logic [31:0]      entries[$];
  logic [31:0]      empty[$];
  logic [PrioW-1:0] prio;
  esn_key_t         sweep[$];
  logic [RuleW+ActionW+1:0] seen_before[$];
  logic [RuleW+ActionW+1:0] seen_after[$];
  column_t          map_before[NumCols];
  esn_cmd_t         c;
  ref_place_t       p;
  esn_status_e      code;

  place_setup();
  errors_allowed = 1;
  model.table_error_allowed = 1;
  fork
    place_watch();
  join_none
  place_fill();
  block = NumMacBlocks;
  place_delete(place_column(block, 40));
  place_delete(place_column(block + 1, 20));

  // without the flip the rule would shift columns 41 to 43 of the block
  bad_column = place_column(block, 42);
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(block, 43)), action_of(rule), port_spec(rule));
  expect_spot(c, block, -1, 3, "before the flip");

  true_rule = full_columns[bad_column].rule;
  bit_index = $urandom_range(RuleW - 1, 0);
  rep_flip_meta_rule(bad_column, bit_index);
  full_bad_column = bad_column;
  full_true_rule = true_rule;
  full_bad_rule = true_rule ^ (1 << bit_index);
  place_model.bad_block[block] = 1;
  run_cycles(200);

  // the insert goes to the next block, and the entry is logged
  expect_spot(c, block + 1, 1, 20, "after the flip");
  place_ok(c, "insert past a block with bad metadata", p);
  host.read(RegErrInfo, value);
  require(value == err_word(33, bad_column, 0),
          $sformatf("ERR_INFO 0x%08h after the insert, expected 0x%08h", value,
                    err_word(33, bad_column, 0)));
  compare_columns("insert past bad metadata");

  // no other block: TABLE_ERROR and nothing changed
  /* verilator unroll_disable */
  for (int i = 0; i < NumCols; i++)
    if (full_columns[i].valid) sweep.push_back(gen.key_for_spec(model.rules[full_columns[i].rule].spec));
  for (int i = 0; i < 64; i++) sweep.push_back(gen.random_key());
  place_sweep(sweep, seen_before);
  map_before = full_columns;
  start_traffic(KeysMixed);
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(block, 44)), action_of(rule), port_spec(rule));
  p = place_predict(c);
  require(p.code == StTableError, $sformatf("TABLE_ERROR case predicted %s", placement_text(p)));
  place_step(c, p, code);
  cover_meta_table_error(code);
  rule = full_columns[place_column(block, 5)].rule;
  place_step(make_cmd(OpMove, rule, model.rules[rule].prio - 16'd1, 0, any_spec()), p, code);
  require(code == StTableError, $sformatf("move in the passed-over block gave status %0d", code));
  cover_meta_table_error(code);
  place_sweep(sweep, seen_after);
  /* verilator unroll_disable */
  foreach (seen_before[i])
    if (seen_before[i] != seen_after[i])
      fail($sformatf("key %0d of the sweep gave 0x%0h before the refused commands, 0x%0h after", i,
                     seen_before[i], seen_after[i]));
  compare_columns("after TABLE_ERROR");
  /* verilator unroll_disable */
  foreach (map_before[i])
    require(map_before[i].valid == full_columns[i].valid && map_before[i].rule == full_columns[i].rule &&
            map_before[i].prio == full_columns[i].prio,
            $sformatf("column %0d changed by a refused command", i));
  host.read(RegErrInfo, value);
  require(value == err_word(33, bad_column, 0), $sformatf("ERR_INFO 0x%08h after TABLE_ERROR", value));

  // way back: move the rule into a free column in place in another block
  start_traffic(KeysMixed);
  place_delete(place_column(block + 2, 10));
  prio = prio_between(place_column(block + 2, 9), place_column(block + 2, 11));
  c = make_cmd(OpMove, true_rule, prio, 0, any_spec());
  place_ok(c, "move of the rule whose metadata reads bad", p);
  require(p.spot.block == int'(block + 2), "the way-back move stayed in the passed-over block");
  full_bad_column = -1;
  place_model.bad_block[block] = 0;
  run_cycles(3000);
  compare_columns("after the way back");
  read_log(entries);
  /* verilator unroll_disable */
  foreach (entries[i])
    require(entries[i] == err_word(33, bad_column, 0), $sformatf("log entry 0x%08h", entries[i]));
  run_cycles(6000);
  expect_log(empty, "after the freed entry was zeroed");
  flagged = error_results;
  run_cycles(3000);
  drain();
  require(error_results == flagged, $sformatf("%0d keys flagged after the way back",
                                              error_results - flagged));

  // the block takes rules again
  start_traffic(KeysMixed);
  rule = unused_index();
  c = make_cmd(OpInsert, rule, prio_below(place_column(block, 43)), action_of(rule), port_spec(rule));
  expect_spot(c, block, -1, 1, "after the way back");
  place_ok(c, "insert into the block after the way back", p);
  compare_columns("block in use again");
  pass();
`else
  $fatal(1, "place_meta_bad needs the fault injection of the testbench");
`endif
endtask
