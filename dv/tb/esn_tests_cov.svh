// STASH FULL
// Crowd X holds SIP /32 prefixes on one bucket pair and crowd Y prefixes on
// another pair of the same group, found with the testbench's own copy of the
// bucket hashes. Every entry of a crowd has its other bucket in the same
// pair, so no displacement path exists: Y fills its two buckets, X fills its
// two buckets and the stash. A release of a bucket entry brings a stashed
// entry of that bucket back into it, which frees a stash entry for the other
// crowd.
task automatic test_stash_full();
  /* verilator no_inline_task */
  logic [AddrW-1:0] taken[$];
  logic [AddrW-1:0] crowd_x[$];
  logic [AddrW-1:0] crowd_y[$];
  int unsigned      x0;
  int unsigned      x1;
  int unsigned      y0;
  int unsigned      y1;
  logic [31:0]      status;
  int unsigned      room;
  esn_status_e      code;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  room = 2 * SlotsPerBucket + StashDepth;

  // pops of empty queues
  host.write(12'h118, 32'h1);  // STS_POP
  host.write(RegErrPop, 32'h1);
  host.read(RegStatus, status);
  require(status[4:3] == 2'b00 && status[15:8] == 8'h00,
          $sformatf("STATUS 0x%08h after pops of empty queues", status));

  x0 = pick(NumBuckets);
  x1 = pick(NumBuckets);
  do y0 = pick(NumBuckets); while (y0 == x0);
  do y1 = pick(NumBuckets); while (y1 == x1);
  for (int i = 0; i < room + 3; i++) begin
    crowd_x.push_back(cuckoo_find(0, 32, x0, x1, taken));
    taken.push_back(crowd_x[i]);
  end
  for (int i = 0; i < 2 * SlotsPerBucket + 2; i++) begin
    crowd_y.push_back(cuckoo_find(0, 32, y0, y1, taken));
    taken.push_back(crowd_y[i]);
  end

  // Y fills its buckets, X its buckets and then the stash
  for (int i = 0; i < 2 * SlotsPerBucket; i++) begin
    run_cmd(make_cmd(OpInsert, 100 + i, 16'(500 - i), action_of(100 + i),
                     ipv4_spec(crowd_y[i][31:0], 32, 0, 0)), code);
    require(code == StOk, $sformatf("Y insert %0d gave status %0d", i, code));
  end
  for (int i = 0; i < room; i++) begin
    run_cmd(make_cmd(OpInsert, i, 16'(1000 - i), action_of(i), ipv4_spec(crowd_x[i][31:0], 32, 0, 0)),
            code);
    require(code == StOk, $sformatf("X insert %0d gave status %0d", i, code));
  end

  sink.ready_percent = 85;
  hit_percent = 80;
  start_traffic(KeysMixed);
  run_cycles(300);

  // one more new prefix of either crowd, by insert and by modify
  reject(make_cmd(OpInsert, room, 16'd10, action_of(room), ipv4_spec(crowd_x[room][31:0], 32, 0, 0)),
         StStashFull);
  reject(make_cmd(OpModify, 0, 16'd1000, action_of(0), ipv4_spec(crowd_x[room + 1][31:0], 32, 0, 0)),
         StStashFull);
  reject(make_cmd(OpInsert, 108, 16'd490, action_of(108), ipv4_spec(crowd_y[8][31:0], 32, 0, 0)),
         StStashFull);
  run_cycles(300);

  // X rule 2 sits in a bucket, so its release brings a stashed X entry back
  // and the stash takes the Y prefix
  push_when_room(make_cmd(OpDelete, 2, 0, 0, any_spec()));
  wait_commands();
  run_cycles(300);
  run_cmd(make_cmd(OpInsert, 108, 16'd490, action_of(108), ipv4_spec(crowd_y[8][31:0], 32, 0, 0)),
          code);
  require(code == StOk, $sformatf("Y insert after an X bucket entry was released gave status %0d", code));
  reject(make_cmd(OpInsert, room, 16'd10, action_of(room), ipv4_spec(crowd_x[room][31:0], 32, 0, 0)),
         StStashFull);

  // another X release makes room for X again
  push_when_room(make_cmd(OpDelete, room - 1, 0, 0, any_spec()));
  wait_commands();
  run_cmd(make_cmd(OpInsert, room, 16'd10, action_of(room), ipv4_spec(crowd_x[room][31:0], 32, 0, 0)),
          code);
  require(code == StOk, $sformatf("X insert after a second X release gave status %0d", code));
  reject(make_cmd(OpInsert, 109, 16'd489, action_of(109), ipv4_spec(crowd_y[9][31:0], 32, 0, 0)),
         StStashFull);

  // a Y release brings the stashed Y entry back to its bucket
  push_when_room(make_cmd(OpDelete, 100, 0, 0, any_spec()));
  wait_commands();
  run_cmd(make_cmd(OpInsert, room + 1, 16'd9, action_of(room + 1),
                   ipv4_spec(crowd_x[room + 1][31:0], 32, 0, 0)), code);
  require(code == StOk, $sformatf("X insert after a Y release gave status %0d", code));
  reject(make_cmd(OpInsert, room + 2, 16'd8, action_of(room + 2),
                  ipv4_spec(crowd_x[room + 2][31:0], 32, 0, 0)), StStashFull);
  run_cycles(400);
  drain();
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid) require(rule_hits[i] > 0, $sformatf("crowd rule %0d never hit", i));
  pass();
endtask

// FIELD FORMS
// Partial masks of policy, in_port and PCP, an IPv6 SIP /128 and an IPv6 DIP
// /64, each the best rule for its own keys.
task automatic test_field_forms();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  esn_spec_t        s;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  s = any_spec();
  s.policy_value = 4'h4;
  s.policy_mask = 4'hC;
  specs.push_back(s);
  s = any_spec();
  s.in_port_value = 16'h1200;
  s.in_port_mask = 16'hFF00;
  specs.push_back(s);
  s = any_spec();
  s.pcp_value = 3'b100;
  s.pcp_mask = 3'b110;
  specs.push_back(s);
  specs.push_back(ipv6_spec({32'h2001_0DB8, 32'h0, 32'h0, 32'h0000_0042}, 128, '0, 0));
  specs.push_back(ipv6_spec('0, 0, {32'h2001_0DB8, 32'hAB00_0000, 64'h0}, 64));
  /* verilator unroll_disable */
  foreach (specs[i]) begin
    prios.push_back(16'(600 - 10 * i));
    indices.push_back(20 + i);
  end
  load_rules(indices, specs, prios);
  wait_commands();

  sink.ready_percent = 90;
  hit_percent = 90;
  start_traffic(KeysMixed, plusarg_or("keys", 2000));
  wait_keys_sent();
  drain();
  /* verilator unroll_disable */
  foreach (indices[i])
    require(rule_hits[indices[i]] > 0, $sformatf("rule %0d never hit", indices[i]));
  pass();
endtask
