// STASH FULL
// The crowd of SIP /32 prefixes shares both buckets of one group. The engine's
// own hash only picks the stimulus; outcomes follow from the bucket and stash
// sizes.
task automatic test_stash_full();
  logic [31:0]        crowd[$];
  logic [31:0]        value;
  logic [BucketW-1:0] bucket0;
  logic [BucketW-1:0] bucket1;
  logic [31:0]        status;
  int unsigned        room;
  int unsigned        stashed;
  bit                 known;
  esn_status_e        code;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  room = 2 * SlotsPerBucket + StashDepth;

  // pops of empty queues
  host.write(12'h118, 32'h1);  // STS_POP
  host.write(RegErrPop, 32'h1);
  host.read(RegStatus, status);
  require(status[4:3] == 2'b00 && status[15:8] == 8'h00,
          $sformatf("STATUS 0x%08h after pops of empty queues", status));

  value = {8'($urandom_range(223, 1)), 24'($urandom)};
  bucket0 = esn_pfx_pkg::pfx_hash0({96'b0, value});
  bucket1 = esn_pfx_pkg::pfx_hash1({96'b0, value});
  crowd.push_back(value);
  while (crowd.size() < room + 2) begin
    value = $urandom;
    known = 0;
    foreach (crowd[i]) if (crowd[i] == value) known = 1;
    if (!known && esn_pfx_pkg::pfx_hash0({96'b0, value}) == bucket0 &&
        esn_pfx_pkg::pfx_hash1({96'b0, value}) == bucket1)
      crowd.push_back(value);
  end

  // two buckets, then the stash
  for (int i = 0; i < room; i++) begin
    run_cmd(make_cmd(OpInsert, i, 16'(1000 - i), action_of(i), ipv4_spec(crowd[i], 32, 0, 0)), code);
    require(code == StOk, $sformatf("crowd insert %0d gave status %0d", i, code));
  end

  sink.ready_percent = 85;
  hit_percent = 80;
  start_traffic(KeysMixed);
  run_cycles(300);

  // one more new prefix, by insert and by modify
  reject(make_cmd(OpInsert, room, 16'd10, action_of(room), ipv4_spec(crowd[room], 32, 0, 0)),
         StStashFull);
  reject(make_cmd(OpModify, 0, 16'd1000, action_of(0), ipv4_spec(crowd[room + 1], 32, 0, 0)),
         StStashFull);
  run_cycles(300);

  // free one stash entry and one bucket slot, then fill them again
  stashed = room - 1;
  push_when_room(make_cmd(OpDelete, stashed, 0, 0, any_spec()));
  push_when_room(make_cmd(OpDelete, 2, 0, 0, any_spec()));
  wait_commands();
  run_cycles(300);
  run_cmd(make_cmd(OpInsert, room, 16'd10, action_of(room), ipv4_spec(crowd[room], 32, 0, 0)), code);
  require(code == StOk, $sformatf("insert after the deletes gave status %0d", code));
  run_cmd(make_cmd(OpInsert, 2, 16'd998, action_of(2), ipv4_spec(crowd[room + 1], 32, 0, 0)), code);
  require(code == StOk, $sformatf("second insert after the deletes gave status %0d", code));
  reject(make_cmd(OpInsert, stashed, 16'd5, action_of(stashed),
                  ipv4_spec(crowd[stashed], 32, 0, 0)), StStashFull);
  run_cycles(400);
  drain();
  for (int i = 0; i <= room; i++)
    require(rule_hits[i] > 0, $sformatf("crowd rule %0d never hit", i));
  pass();
endtask

// FIELD FORMS
// Partial masks of policy, in_port and PCP, an IPv6 SIP /128 and an IPv6 DIP
// /64, each the best rule for its own keys.
task automatic test_field_forms();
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
  foreach (indices[i])
    require(rule_hits[indices[i]] > 0, $sformatf("rule %0d never hit", indices[i]));
  pass();
endtask
