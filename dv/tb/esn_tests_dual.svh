// DUAL-LANE TESTS
// Every key of both lanes goes through the scoreboard of the testbench,
// which also holds the two keys of a beat to one rule set.

localparam int unsigned DualLatency = 15;  // the single-lane latency, which the dual-lane build keeps

// HELPERS
function automatic void require_lane_keys();
  /* verilator no_inline_task */
  for (int lane = 1; lane < NumLanes; lane++)
    require(lane_keys[lane] > 0 && lane_hits[lane] > 0,
            $sformatf("lane %0d carried %0d keys and %0d hits", lane, lane_keys[lane],
                      lane_hits[lane]));
  require(sink.lane_taken[0] >= lane_keys[0], "fewer lane 0 results than keys");
endfunction

function automatic void require_lane_latency();
  /* verilator no_inline_task */
  require(latency >= 0, "latency not measured");
  for (int lane = 0; lane < NumLanes; lane++)
    require(lane_latency_samples[lane] > 0 && lane_latency[lane] == latency,
            $sformatf("lane %0d latency %0d cycles over %0d keys, lane 0 %0d", lane,
                      lane_latency[lane], lane_latency_samples[lane], latency));
  require(latency <= LatencyLimit, $sformatf("latency %0d cycles, limit %0d", latency, LatencyLimit));
  require(latency == DualLatency,
          $sformatf("latency %0d cycles, the single-lane build takes %0d", latency, DualLatency));
endfunction

// A command of any kind on the rules of the model. A command still queued
// can make a pick stale, which only turns it into a reject.
function automatic esn_cmd_t random_command();
  /* verilator no_inline_task */
  int unsigned live[$];
  int unsigned rule;
  int unsigned kind;
  esn_cmd_t    c;
  kind = $urandom_range(99, 0);
  rule = pick(NumRules);
  if (kind >= 30) begin
    /* verilator unroll_disable */
    foreach (model.rules[i]) if (model.rules[i].valid) live.push_back(i);
    if (live.size() > 0) rule = live[pick(live.size())];
  end
  if (kind < 30) c = make_cmd(OpInsert, rule, random_prio(), action_of(rule) ^ 32'h1, gen.openflow_spec());
  else if (kind < 55) c = make_cmd(OpModify, rule, random_prio(), $urandom, gen.openflow_spec());
  else if (kind < 72) c = make_cmd(OpDelete, rule, 0, 0, any_spec());
  else if (kind < 88) c = make_cmd(OpMove, rule, random_prio(), 0, any_spec());
  else begin
    c = make_cmd(OpCounters, rule, 0, 0, any_spec());
    c.clear = chance(50);
  end
  return c;
endfunction

// Samples key_ready and the lanes taken for cycles cycles at full key load.
task automatic measure_dual_idle(input int unsigned cycles, output int unsigned ready_count,
                                 output int unsigned full_beats);
  /* verilator no_inline_task */
  ready_count = 0;
  full_beats = 0;
  repeat (cycles) begin
    @(posedge clk);
    ready_count += key_ready;
    if (key_valid && key_ready && key_lanes == '1) full_beats++;
  end
endtask

// SMOKE
task automatic test_dual_smoke();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  esn_spec_t        s;
  esn_key_t         k;
  logic [31:0]      value;

  start_up();
  host.read(RegVersion, value);
  require(value == 32'h0001_0003, $sformatf("VERSION reads 0x%08h", value));
  host.read(RegBuild, value);
  require(value == 32'(NumLanes), $sformatf("BUILD reads 0x%08h in a build of %0d lanes", value, NumLanes));
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);

  // one rule per field kind
  for (int i = 0; i < 8; i++) begin
    s = any_spec();
    case (i)
      0: begin s.in_port_value = 16'h0007; s.in_port_mask = 16'hFFFF; end
      1: begin s.dmac_value = 48'h0200_0000_0001; s.dmac_mask = '1; end
      2: begin s.vlan_value = 12'h0AB; s.vlan_mask = 12'hFFF; end
      3: s = ipv4_spec(32'hC0A8_0100, 24, 0, 0);
      4: s = ipv6_spec('0, 0, {32'h2001_0DB8, 32'h0, 32'h0, 32'h0000_0001}, 128);
      5: begin s.proto_value = 8'd17; s.proto_mask = 8'hFF; end
      6: begin s.sport_lo = 16'd1000; s.sport_hi = 16'd2000; end
      default: begin s.dport_lo = 16'd443; s.dport_hi = 16'd443; end
    endcase
    specs.push_back(s);
    prios.push_back(16'(100 + i));
    indices.push_back(i * 5 + 1);
  end
  load_rules(indices, specs, prios);
  wait_commands();
  require(code_count[StOk] == 8, $sformatf("%0d of 8 inserts OK", code_count[StOk]));

  // both lanes in every beat, then lane 1 in some
  hit_percent = 60;
  lane_percent = 100;
  sink.ready_percent = 100;
  start_traffic(KeysMixed, plusarg_or("keys", 600));
  wait_keys_sent();
  lane_percent = 50;
  keys.gap_percent = 20;
  sink.ready_percent = 80;
  start_traffic(KeysMixed, plusarg_or("keys", 600));
  wait_keys_sent();

  // A list of odd length puts each key in lane 0 and lane 1 in turn, so a
  // hit sits next to a miss of the other lane in both orders.
  lane_percent = 100;
  /* verilator unroll_disable */
  foreach (specs[i]) begin
    key_list.push_back(gen.key_for_spec(specs[i]));
    k = gen.random_key();
    key_list.push_back(k);
  end
  key_list.push_back(gen.key_for_spec(specs[3]));
  start_traffic(KeysList, 4 * key_list.size());
  wait_keys_sent();
  drain();

  /* verilator unroll_disable */
  foreach (indices[i])
    for (int lane = 0; lane < NumLanes; lane++)
      require(lane_rule_hits[lane][indices[i]] > 0,
              $sformatf("rule %0d never hit in lane %0d", indices[i], lane));
  require(model_misses > 0, "no miss seen");
  require_lane_keys();
  for (int lane = 0; lane < NumLanes; lane++)
    require(sink.lane_taken[lane] == keys.lane_accepted[lane],
            $sformatf("lane %0d: %0d results for %0d keys", lane, sink.lane_taken[lane],
                      keys.lane_accepted[lane]));
  pass();
endtask

// RANDOM
// Lane 1 occupancy and result backpressure change every few hundred
// cycles while commands of every kind run.
task automatic test_dual_random();
  /* verilator no_inline_task */
  int unsigned indices[$];
  bit          commands_done;

  start_openflow(plusarg_or("rules", NumRules / 2), indices);

  keys.gap_percent = 10;
  hit_percent = 50;
  host.max_delay = 2;
  start_traffic(KeysMixed);
  commands_done = 0;
  fork
    begin
      while (!commands_done) begin
        lane_percent = $urandom_range(100, 0);
        sink.ready_percent = $urandom_range(100, 30);
        if (chance(15)) sink.stall($urandom_range(200, 20));
        run_cycles($urandom_range(500, 100));
      end
    end
    begin
      run_cycles(200);
      repeat (plusarg_or("commands", 24)) begin
        push_when_room(random_command());
        if (chance(30)) wait_commands();
        run_cycles($urandom_range(150, 0));
      end
      wait_commands();
      run_cycles(300);
      commands_done = 1;
    end
  join
  drain();
  require_lane_keys();
  pass();
endtask

// UPDATES AT FULL KEY LOAD
// Both lanes full and results unheld: two keys per cycle with no command,
// key_ready in 7 of every 8 cycles while commands of every kind run back
// to back, and one latency in both lanes.
task automatic test_dual_updates();
  /* verilator no_inline_task */
  int unsigned cycles;
  int unsigned ready_count;
  int unsigned full_beats;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);
  load_openflow(plusarg_or("rules", NumRules / 2), 16'd2000, 16'd62000);
  read_columns();

  lane_percent = 100;
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  hit_percent = 50;
  start_traffic(KeysMixed);
  run_cycles(100);
  cycles = plusarg_or("cycles", 1000);
  measure_dual_idle(cycles, ready_count, full_beats);
  $display("dual_updates: key_ready in %0d and two keys taken in %0d of %0d cycles with no command",
           ready_count, full_beats, cycles);
  require(ready_count == cycles && full_beats == cycles,
          "fewer than two keys per cycle with no command running");

  measure_busy_throughput(plusarg_or("rounds", 3));
  read_columns();
  repeat (plusarg_or("commands", 10)) push_when_room(random_command());
  wait_commands();
  run_cycles(100);
  drain();
  require_lane_latency();
  require_lane_keys();
  pass();
endtask

// COUNTERS
// Every key of both lanes hits the one rule. Keys of an empty lane hit it
// as well and must not be counted.
task automatic test_dual_counters();
  /* verilator no_inline_task */
  int unsigned hot;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  hot = 3;
  hot_spec = ipv4_spec(32'h0A00_0000, 8, 0, 0);
  insert_rule(hot, 16'd7, action_of(hot), hot_spec);
  wait_commands();

  lane_percent = 100;
  sink.ready_percent = 90;
  start_traffic(KeysHot);
  repeat (plusarg_or("reads", 10)) begin
    run_cycles($urandom_range(800, 100));
    read_counters(hot, 1);
  end
  lane_percent = 40;
  repeat (plusarg_or("reads", 10) / 2) begin
    run_cycles($urandom_range(800, 100));
    read_counters(hot, 1);
  end
  drain();
  read_counters(hot, 0);
  drain();
  require(rule_hits[hot] == keys_accepted,
          $sformatf("%0d hits on the one rule for %0d keys", rule_hits[hot], keys_accepted));
  require(counter_packets_read == rule_hits[hot],
          $sformatf("reads add up to %0d packets, %0d hits", counter_packets_read, rule_hits[hot]));
  require(counter_bytes_read == rule_bytes[hot],
          $sformatf("reads add up to %0d bytes, hits carried %0d", counter_bytes_read,
                    rule_bytes[hot]));
  require_lane_keys();
  $display("dual_counters: %0d hits (%0d in lane 0), %0d bytes, all read back", rule_hits[hot],
           lane_hits[0], rule_bytes[hot]);
  pass();
endtask

// RESET UNDER TRAFFIC
// A beat of two keys waits from the edge on which rst_n rises, so it is
// offered from the first cycle out of reset and taken once the tables are
// cleared.
task automatic test_dual_reset();
  /* verilator no_inline_task */
  esn_spec_t                     specs[$];
  logic [PrioW-1:0]              prios[$];
  int unsigned                   indices[$];
  logic [31:0]                   value;
  longint unsigned               rise;
  longint unsigned               ready_rise;
  bit                            taken;
  esn_key_t [NumLanes-1:0]       beat_keys;
  logic [NumLanes-1:0][TagW-1:0] beat_tags;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);
  random_indices(8, indices);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    specs.push_back(gen.openflow_spec());
    prios.push_back(random_prio());
  end
  load_rules(indices, specs, prios);
  wait_commands();
  lane_percent = 100;
  sink.ready_percent = 90;
  start_traffic(KeysMixed);
  run_cycles(300);
  push_when_room(make_cmd(OpInsert, indices[0] ^ 1, 16'd99, action_of(indices[0] ^ 1),
                          gen.openflow_spec()));
  poller_on = 0;
  while (!poller_idle) @(posedge clk);
  run_cycles($urandom_range(200, 20));

  // reset in mid-traffic, with a command running
  rst_n <= 1'b0;
  keys.abort = 1;
  traffic_on = 0;
  @(posedge clk);
  repeat (8) begin
    @(posedge clk);
    if (key_ready || res_valid || irq || awready || wready || bvalid || arready || rvalid)
      fail("an output is not held at its reset value while rst_n is low");
  end
  while (!traffic_idle) @(posedge clk);
  clear_tb_state();
  model.default_action = '0;
  rst_n <= 1'b1;
  @(posedge clk);
  rise = cycle;

  host.max_delay = 0;
  keys.abort = 0;
  for (int lane = 0; lane < NumLanes; lane++) begin
    beat_keys[lane] = gen.key_for_spec(specs[lane]);
    beat_keys[lane].pkt_len = 14'd64;
    beat_tags[lane] = (lane == 0) ? next_tag : lane_tag[lane];
  end
  keys.send_beat(beat_keys, beat_tags, '1, taken);
  next_tag++;
  for (int lane = 1; lane < NumLanes; lane++) lane_tag[lane]++;
  @(posedge clk);
  fork
    begin
      @(negedge clk);
      require(key_valid, "the beat is not offered in the first cycle out of reset");
    end
    host.read(RegId, value);
  join
  while (keys.pending() > 0) begin
    if (cycle - rise > InitLimit + 10) break;
    @(posedge clk);
  end
  require(value == 32'h4553_4E41, $sformatf("ID reads 0x%08h after reset", value));
  require(keys.pending() == 0 && keys_accepted == NumLanes, "first beat after reset not taken");
  ready_rise = keys.accept_cycle[0] - rise;
  $display("dual_reset: beat of %0d keys taken %0d cycles after rst_n rose", NumLanes, ready_rise);
  require(ready_rise <= InitLimit,
          $sformatf("key_ready rose %0d cycles after rst_n, limit %0d", ready_rise, InitLimit));
  host.read(RegDefaultAction, value);
  require(value == 0, "DEFAULT_ACTION not cleared by reset");
  host.read(RegStsInfo, value);
  require(!value[31], "status queue not empty after reset");

  // every rule is gone, and the block works again
  poller_on = 1;
  lane_percent = 60;
  start_traffic(KeysMixed);
  run_cycles(300);
  insert_rule(indices[0], 16'd1, action_of(indices[0]), specs[0]);
  wait_commands();
  run_cycles(300);
  drain();
  require(lane_keys[NumLanes-1] > 1, "no key in the upper lane after reset");
  pass();
endtask

// MODIFY AND DELETE OF THE HOT RULE
// Every key of both lanes hits the rule, and every modify changes its
// action, so each key tells the old rule set from the new.
task automatic test_dual_modify_hot();
  /* verilator no_inline_task */
  esn_spec_t   s;
  esn_cmd_t    c;
  int unsigned hot;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  hot = 5;
  insert_rule(0, 16'd1, action_of(0), ipv4_spec(0, 0, 0, 0));
  hot_spec = ipv4_spec(32'h0A00_0000, 8, 0, 0);
  hot_spec.proto_value = 8'd6;
  hot_spec.proto_mask = 8'hFF;
  hot_spec.dport_lo = 16'd80;
  hot_spec.dport_hi = 16'd80;
  insert_rule(hot, 16'd100, action_of(hot), hot_spec);
  wait_commands();

  lane_percent = 100;
  sink.ready_percent = 85;
  start_traffic(KeysHot);
  run_cycles(200);
  for (int i = 0; i < plusarg_or("commands", 12); i++) begin
    s = hot_spec;
    case (i % 4)
      0: ;
      1: begin s.dport_lo = 16'd79; s.dport_hi = 16'd81; end
      2: begin s.sip_mask = ipv4_mask(16); s.sip_value = {96'b0, 32'h0A01_0000}; end
      default: s.proto_value = 8'd17;
    endcase
    c = make_cmd(OpModify, hot, 16'($urandom_range(200, 50)), $urandom, s);
    push_when_room(c);
    if (i % 2) wait_commands();
    run_cycles($urandom_range(60, 0));
  end
  push_when_room(make_cmd(OpModify, hot, 16'd100, action_of(hot), hot_spec));
  wait_commands();
  run_cycles(200);

  // delete, insert and delete again, the last with results held
  push_when_room(make_cmd(OpDelete, hot, 0, 0, any_spec()));
  wait_commands();
  run_cycles(200);
  insert_rule(hot, 16'd50, action_of(hot) ^ 32'h4, hot_spec);
  wait_commands();
  run_cycles(200);
  fork
    sink.stall(plusarg_or("stall", 1000));
    begin
      run_cycles(20);
      push_when_room(make_cmd(OpDelete, hot, 0, 0, any_spec()));
    end
  join
  wait_commands();
  run_cycles(200);
  drain();
  for (int lane = 0; lane < NumLanes; lane++)
    require(lane_rule_hits[lane][hot] > 0 && lane_rule_hits[lane][0] > 0,
            $sformatf("hot or background rule never hit in lane %0d", lane));
  pass();
endtask

// FULL SIZE
// Load to a full table, two keys per cycle with no command, then at full
// load of both lanes with results unheld the busy throughput, the update
// times with a free column in place and the latency, and last random
// commands under random backpressure and lane 1 occupancy.
task automatic test_full_dual();
  /* verilator no_inline_task */
  int unsigned sip_groups, dip_groups, sip_labels, dip_labels;
  int unsigned frees;
  int unsigned deleted;
  int unsigned cycles;
  int unsigned ready_count;
  int unsigned full_beats;
  int          col;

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

  // IDLE THROUGHPUT
  lane_percent = 100;
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  hit_percent = 50;
  start_traffic(KeysMixed);
  run_cycles(100);
  cycles = plusarg_or("cycles", 2000);
  measure_dual_idle(cycles, ready_count, full_beats);
  $display("TARGET dual_idle_throughput ready=%0d beats=%0d keys=%0d cycles=%0d rules=%0d", ready_count,
           full_beats, NumLanes * full_beats, cycles, model.rules_held());
  require(ready_count == cycles && full_beats == cycles,
          $sformatf("two keys taken in %0d of %0d cycles with no command", full_beats, cycles));

  // FREE COLUMNS OUTSIDE THE MAC BLOCKS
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

  // TARGETS AT FULL KEY LOAD OF BOTH LANES
  start_traffic(KeysMixed);
  run_cycles(100);
  measure_busy_throughput(plusarg_or("rounds", 2));
  timed_in_place(plusarg_or("timed", 8));
  $display("%s: targets measured by cycle %0d", test_name, cycle);
  print_target("dual_update_in_place", full_in_place, UpdateLimit);
  require(full_in_place.count > 0, "no insert or modify with a free column in place completed");
  require(full_in_place.worst <= UpdateLimit,
          $sformatf("an update with a free column in place took %0d cycles, limit %0d",
                    full_in_place.worst, UpdateLimit));
  require(latency >= 0, "latency not measured");
  $display("TARGET dual_latency cycles=%0d lane0=%0d lane1=%0d keys=%0d limit=%0d", latency,
           lane_latency[0], lane_latency[NumLanes-1], latency_samples, LatencyLimit);
  require_lane_latency();

  // RANDOM COMMANDS UNDER BACKPRESSURE
  sink.ready_percent = 70;
  lane_percent = 70;
  random_commands(plusarg_or("commands", 12));
  run_cycles(200);
  drain();
  read_columns();
  require_lane_keys();
  print_resources(sip_groups, dip_groups, sip_labels, dip_labels);
  $display("%s: %0d cycles", test_name, cycle);
  pass();
endtask

// TEST DISPATCH
task automatic run_dual_test(input string name, output bit found);
  found = 1;
  case (name)
    "dual_smoke": `ESN_RUN_TEST(test_dual_smoke)
    "dual_random": `ESN_RUN_TEST(test_dual_random)
    "dual_updates": `ESN_RUN_TEST(test_dual_updates)
    "dual_counters": `ESN_RUN_TEST(test_dual_counters)
    "dual_reset": `ESN_RUN_TEST(test_dual_reset)
    "dual_modify_hot": `ESN_RUN_TEST(test_dual_modify_hot)
    "full_dual": `ESN_RUN_TEST(test_full_dual)
    default: found = 0;
  endcase
endtask
