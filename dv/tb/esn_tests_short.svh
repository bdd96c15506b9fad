// SHORT FULL-SIZE TEST

function automatic void blocks_in_use(output int unsigned blocks, output int unsigned mac_blocks);
  /* verilator no_inline_task */
  bit used;
  blocks = 0;
  mac_blocks = 0;
  /* verilator unroll_disable */
  for (int b = 0; b < NumBlocks; b++) begin
    used = 0;
    /* verilator unroll_disable */
    for (int k = 0; k < BlockCols; k++) used |= full_columns[b * BlockCols + k].valid;
    blocks += used;
    if (b < NumMacBlocks) mac_blocks += used;
  end
endfunction

// A committed rule that is not in avoid, with or without MAC match.
function automatic int unsigned live_rule(input bit mac, input int unsigned avoid[$]);
  /* verilator no_inline_task */
  int unsigned found[$];
  /* verilator unroll_disable */
  foreach (model.rules[r])
    if (model.rules[r].valid && is_mac_rule(r) == mac && !listed(r, avoid)) found.push_back(r);
  if (found.size() == 0) fail($sformatf("no committed rule with MAC match %0d left", mac));
  return found[pick(found.size())];
endfunction

function automatic esn_spec_t openflow_mac_spec();
  /* verilator no_inline_task */
  esn_spec_t s;
  s = gen.openflow_spec();
  if (!spec_uses_mac(s)) begin
    s.dmac_value = random_mac();
    s.dmac_mask = '1;
  end
  return s;
endfunction

task automatic test_full_short();
  /* verilator no_inline_task */
  int unsigned      indices[$];
  int unsigned      touched[$];
  int unsigned      blocks;
  int unsigned      mac_blocks;
  int unsigned      hot;
  int unsigned      rule;
  int unsigned      sip_groups, dip_groups, sip_labels, dip_labels;
  esn_spec_t        s;
  logic [PrioW-1:0] prio;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);
  gen.new_pools(plusarg_or("prefixes", 24));

  // LOAD
  // The inserts go in random order, not in rank order. Each rule then takes
  // the first block whose columns leave it a free column in place, so the
  // rules spread over several blocks with few shifts. The load runs without
  // keys, because its inserts take most of the cycles of the test.
  random_indices(plusarg_or("rules", 24), indices);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    s = (i < 3) ? openflow_mac_spec() : gen.openflow_spec();
    prio = PrioW'($urandom_range(62000, 2000));
    insert_rule(indices[i], prio, action_of(indices[i]), s);
  end
  wait_commands();
  $display("%s: rules loaded by cycle %0d", test_name, cycle);
  require(model.rules_held() == indices.size(),
          $sformatf("%0d of %0d rules loaded", model.rules_held(), indices.size()));
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  read_columns();
  blocks_in_use(blocks, mac_blocks);
  $display("%s: %0d rules in %0d blocks, %0d of them MAC blocks, %0d MAC rules", test_name,
           model.rules_held(), blocks, mac_blocks, model.mac_rules_held());
  require(blocks >= ((NumBlocks < 4) ? NumBlocks : 4),
          $sformatf("the rules sit in %0d blocks only", blocks));
  require(mac_blocks >= 1 && model.mac_rules_held() >= 1, "no MAC rule in a MAC block");

  // BACK-TO-BACK COMMANDS AT FULL KEY LOAD
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  hit_percent = 60;
  start_traffic(KeysMixed);
  run_cycles(100);
  measure_busy_throughput(plusarg_or("rounds", 1));
  require(latency >= 0, "latency not measured");
  $display("TARGET latency cycles=%0d keys=%0d limit=%0d", latency, latency_samples, LatencyLimit);

  // ONE COMMAND OF EACH KIND UNDER BACKPRESSURE
  sink.ready_percent = 80;
  keys.gap_percent = 10;
  run_cycles(200);
  hot = live_rule(0, touched);
  /* verilator unroll_disable */
  foreach (model.rules[r])
    if (model.rules[r].valid && rule_hits[r] > rule_hits[hot]) hot = r;
  require(rule_hits[hot] > 0, "no rule hit before the counter reads");
  touched.push_back(hot);
  read_counters(hot, 0);
  require(last_code == StOk,
          $sformatf("counter read of rule %0d ended with status %0d", hot, last_code));
  read_counters(hot, 1);
  require(last_code == StOk,
          $sformatf("counter read and clear of rule %0d ended with status %0d", hot, last_code));

  rule = unused_rule();
  s = openflow_mac_spec();
  reject(make_cmd(OpInsert, rule, PrioW'($urandom_range(62000, 2000)), action_of(rule), s), StOk);
  touched.push_back(rule);
  reject(make_cmd(OpInsert, rule, PrioW'($urandom_range(62000, 2000)), action_of(rule) ^ 32'h4,
                  gen.openflow_spec()), StExists);

  rule = live_rule(0, touched);
  touched.push_back(rule);
  reject(make_cmd(OpModify, rule, PrioW'($urandom_range(62000, 2000)), $urandom,
                  gen.openflow_spec()), StOk);

  rule = live_rule(1, touched);
  touched.push_back(rule);
  reject(make_cmd(OpMove, rule, PrioW'($urandom_range(62000, 2000)), 0, any_spec()), StOk);

  rule = live_rule(0, touched);
  reject(make_cmd(OpDelete, rule, 0, 0, any_spec()), StOk);

  // END
  run_cycles(200);
  drain();
  read_columns();
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  $display("%s: %0d cycles", test_name, cycle);
  pass();
endtask

// TEST DISPATCH
task automatic run_short_test(input string name, output bit found);
  found = 1;
  case (name)
    "full_short": `ESN_RUN_TEST(test_full_short)
    default: found = 0;
  endcase
endtask
