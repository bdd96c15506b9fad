// SPEC BUILDERS
function automatic esn_spec_t ipv4_spec(logic [31:0] sip, int unsigned sip_length,
                                        logic [31:0] dip, int unsigned dip_length);
  /* verilator no_inline_task */
  esn_spec_t s;
  s = any_spec();
  s.key_type_mask = 1'b1;
  s.key_type_value = 1'b0;
  s.sip_mask = ipv4_mask(sip_length);
  s.sip_value = {96'b0, sip} & s.sip_mask;
  s.dip_mask = ipv4_mask(dip_length);
  s.dip_value = {96'b0, dip} & s.dip_mask;
  return s;
endfunction

function automatic esn_spec_t ipv6_spec(logic [AddrW-1:0] sip, int unsigned sip_length,
                                        logic [AddrW-1:0] dip, int unsigned dip_length);
  /* verilator no_inline_task */
  esn_spec_t s;
  s = any_spec();
  s.key_type_mask = 1'b1;
  s.key_type_value = 1'b1;
  s.sip_mask = ipv6_mask(sip_length);
  s.sip_value = sip & s.sip_mask;
  s.dip_mask = ipv6_mask(dip_length);
  s.dip_value = dip & s.dip_mask;
  return s;
endfunction

function automatic esn_key_t ipv4_key(logic [31:0] sip, logic [31:0] dip);
  /* verilator no_inline_task */
  esn_key_t k;
  k = gen.random_key();
  k.key_type = 1'b0;
  k.ethertype = 16'h0800;
  k.sip[31:0] = sip;
  k.dip[31:0] = dip;
  return k;
endfunction

function automatic esn_key_t ipv6_key(logic [AddrW-1:0] sip, logic [AddrW-1:0] dip);
  /* verilator no_inline_task */
  esn_key_t k;
  k = gen.random_key();
  k.key_type = 1'b1;
  k.ethertype = 16'h86DD;
  k.sip = sip;
  k.dip = dip;
  return k;
endfunction

task automatic run_cycles(input int unsigned n);
  /* verilator no_inline_task */
  repeat (n) @(posedge clk);
endtask

function automatic void require(input bit condition, input string what);
  /* verilator no_inline_task */
  if (!condition) fail(what);
endfunction

function automatic int unsigned plusarg_or(input string name, input int unsigned value);
  /* verilator no_inline_task */
  int unsigned given;
  if ($value$plusargs({name, "=%d"}, given)) return given;
  return value;
endfunction

// Distinct random rule indices below NumRules.
function automatic void random_indices(input int unsigned count, output int unsigned indices[$]);
  /* verilator no_inline_task */
  bit used[NumRules];
  int unsigned index;
  indices.delete();
  /* verilator unroll_disable */
  foreach (used[i]) used[i] = 0;
  while (indices.size() < count) begin
    index = pick(NumRules);
    if (!used[index]) begin
      used[index] = 1;
      indices.push_back(index);
    end
  end
endfunction

// Start-up, then count rules of the generator's shape at random indices
// and priorities.
task automatic start_openflow(input int unsigned count, output int unsigned indices[$]);
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);
  random_indices(count, indices);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    specs.push_back(gen.openflow_spec());
    prios.push_back(random_prio());
  end
  load_rules(indices, specs, prios);
  wait_commands();
endtask

// REFERENCE MODEL ON ITS OWN
// Expected values here are worked out by hand from the interface rules.
task automatic test_ref_model();
  /* verilator no_inline_task */
  esn_spec_t   s;
  esn_key_t    k;
  esn_cmd_t    c;
  ref_codes_t  codes;
  ref_result_t r;
  string       why;
  int unsigned limit;
  int unsigned version_before;

  model.reset();
  model.default_action = 32'hDEF0_0001;

  // spec checks
  s = any_spec();
  require(spec_valid(s), "wildcard spec rejected");
  s.sip_mask = 128'hFF00_0000;
  require(!spec_valid(s), "address mask without family accepted");
  s.key_type_mask = 1'b1;
  require(spec_valid(s), "IPv4 /8 rejected");
  s.sip_mask = 128'hFF00_FF00;
  require(!spec_valid(s), "IPv4 mask with a hole accepted");
  s.sip_mask = {96'h1, 32'hFFFF_FFFF};
  require(!spec_valid(s), "IPv4 mask with bit 32 accepted");
  s.sip_mask = 128'hFFFF_FFFF;
  require(spec_valid(s), "IPv4 /32 rejected");
  s.sip_mask = 128'h7FFF_FFFF;
  require(!spec_valid(s), "IPv4 mask not from bit 31 accepted");
  s.key_type_value = 1'b1;
  require(!spec_valid(s), "IPv6 mask from bit 31 accepted");
  s.sip_mask = {64'hFFFF_FFFF_FFFF_FFFF, 64'h0};
  require(spec_valid(s), "IPv6 /64 rejected");
  s.dip_mask = {32'hFFFF_FFFF, 32'h0, 32'hFFFF_FFFF, 32'h0};
  require(!spec_valid(s), "IPv6 mask with a hole accepted");
  s.dip_mask = '1;
  require(spec_valid(s), "IPv6 /128 rejected");
  s = any_spec();
  s.ethertype_mask = 16'h00FF;
  require(!spec_valid(s), "EtherType mask 0x00FF accepted");
  s = any_spec();
  s.proto_mask = 8'h0F;
  require(!spec_valid(s), "protocol mask 0x0F accepted");
  s = any_spec();
  s.sport_lo = 16'd10;
  s.sport_hi = 16'd9;
  require(!spec_valid(s), "sport lo above hi accepted");
  s = any_spec();
  s.dport_lo = 16'd10;
  s.dport_hi = 16'd9;
  require(!spec_valid(s), "dport lo above hi accepted");
  s.dport_hi = 16'd10;
  require(spec_valid(s), "single-value dport rejected");

  // match rules
  s = ipv4_spec(32'h0A01_0000, 16, 32'h0, 0);
  k = '0;
  k.key_type = 1'b0;
  k.sip = {96'hDEAD_BEEF_0123_4567_89AB_CDEF, 32'h0A01_0203};
  require(rule_matches(s, k), "IPv4 /16 misses a key with junk in bits 127:32");
  k.key_type = 1'b1;
  require(!rule_matches(s, k), "IPv4 rule matches an IPv6 key");
  k.key_type = 1'b0;
  k.sip[31:0] = 32'h0A02_0001;
  require(!rule_matches(s, k), "IPv4 /16 matches outside the prefix");
  s = any_spec();
  s.dport_lo = 16'h00FF;
  s.dport_hi = 16'h0100;
  k = '0;
  k.dport = 16'h00FE;
  require(!rule_matches(s, k), "port below range matches");
  k.dport = 16'h00FF;
  require(rule_matches(s, k), "port at lo misses");
  k.dport = 16'h0100;
  require(rule_matches(s, k), "port at hi misses");
  k.dport = 16'h0101;
  require(!rule_matches(s, k), "port above range matches");
  s = any_spec();
  s.vlan_value = 12'h123;
  s.vlan_mask = 12'hFF0;
  k = '0;
  k.vlan = 12'h12F;
  require(rule_matches(s, k), "masked VLAN misses");
  k.vlan = 12'h133;
  require(!rule_matches(s, k), "masked VLAN matches a different value");
  s = any_spec();
  s.ethertype_value = 16'h0806;
  s.ethertype_mask = 16'hFFFF;
  k.ethertype = 16'h0806;
  require(rule_matches(s, k), "exact EtherType misses");
  k.ethertype = 16'h0800;
  require(!rule_matches(s, k), "exact EtherType matches another value");

  // priority, tie and versions
  k = '0;
  model.apply(make_cmd(OpInsert, 5, 16'd10, 32'hA5, any_spec()), StOk, 0);
  model.apply(make_cmd(OpInsert, 3, 16'd10, 32'hA3, any_spec()), StOk, 0);
  model.apply(make_cmd(OpInsert, 7, 16'd9, 32'hA7, any_spec()), StOk, 0);
  model.apply(make_cmd(OpInsert, 9, 16'd11, 32'hA9, any_spec()), StOk, 0);
  r = model.classify_at(k, 0);
  require(!r.hit && r.rule == 0 && r.action == 32'hDEF0_0001, "version 0 is not a miss");
  r = model.classify_at(k, 1);
  require(r.hit && r.rule == 5 && r.action == 32'hA5, "version 1 does not give rule 5");
  r = model.classify_at(k, 2);
  require(r.hit && r.rule == 3, "priority tie does not go to the lower index");
  r = model.classify_at(k, 3);
  require(r.hit && r.rule == 3, "lower priority rule wins");
  r = model.classify(k);
  require(r.hit && r.rule == 9 && r.action == 32'hA9, "highest priority rule loses");
  model.apply(make_cmd(OpDelete, 9, 0, 0, any_spec()), StOk, 0);
  model.apply(make_cmd(OpMove, 7, 16'd12, 0, any_spec()), StOk, 0);
  model.apply(make_cmd(OpModify, 3, 16'd13, 32'hB3, any_spec()), StStashFull, 0);
  r = model.classify(k);
  require(r.hit && r.rule == 7 && r.action == 32'hA7, "move to a higher priority not seen");
  r = model.classify_at(k, 4);
  require(r.hit && r.rule == 9, "version 4 lost the deleted rule");
  r = model.classify_at(k, 5);
  require(r.hit && r.rule == 3, "version 5 is wrong");
  require(model.version == 7, "version count is wrong");

  // status order
  c = make_cmd(4'd0, 1000, 0, 0, any_spec());
  codes = model.expected_codes(c);
  require(codes == (16'b1 << StBadOpcode), "opcode 0 with a bad index is not BAD_OPCODE");
  c = make_cmd(4'd12, 3, 0, 0, any_spec());
  require(model.expected_codes(c) == (16'b1 << StBadOpcode), "opcode 12 is not BAD_OPCODE");
  if (NumRules < 1024) begin
    c = make_cmd(OpInsert, NumRules, 0, 0, any_spec());
    c.spec.proto_mask = 8'h01;
    require(model.expected_codes(c) == (16'b1 << StBadIndex), "index NumRules is not BAD_INDEX");
  end
  c = make_cmd(OpInsert, 3, 0, 0, any_spec());
  c.spec.proto_mask = 8'h01;
  require(model.expected_codes(c) == (16'b1 << StExists), "insert on a rule is not EXISTS first");
  c.opcode = OpModify;
  c.rule = 4;
  require(model.expected_codes(c) == (16'b1 << StAbsent), "modify of no rule is not ABSENT first");
  c.opcode = OpInsert;
  require(model.expected_codes(c) == (16'b1 << StBadSpec), "bad spec is not BAD_SPEC");
  c = make_cmd(OpDelete, 3, 0, 0, any_spec());
  c.spec.proto_mask = 8'h01;
  require(model.expected_codes(c) == (16'b1 << StOk), "delete looks at the spec");
  c = make_cmd(OpCounters, 3, 0, 0, any_spec());
  require(model.expected_codes(c) == (16'b1 << StOk), "counter read is not OK");
  c = make_cmd(OpMove, 4, 0, 0, any_spec());
  require(model.expected_codes(c) == (16'b1 << StAbsent), "move of no rule is not ABSENT");

  // value map limits, counting the old version of a modify
  model.reset();
  for (int i = 0; i < MaxEthValues; i++) begin
    s = any_spec();
    s.ethertype_value = 16'h9000 + 16'(i);
    s.ethertype_mask = 16'hFFFF;
    c = make_cmd(OpInsert, i, 16'(i), 0, s);
    require(model.expected_codes(c) == (16'b1 << StOk), $sformatf("EtherType value %0d rejected", i + 1));
    model.apply(c, StOk, 0);
  end
  s.ethertype_value = 16'h9FFF;
  c = make_cmd(OpInsert, 100, 0, 0, s);
  require(model.expected_codes(c) == (16'b1 << StMapFull), "32nd EtherType value is not MAP_FULL");
  c.opcode = OpModify;
  c.rule = 0;
  require(model.expected_codes(c) == (16'b1 << StMapFull), "modify to a 32nd value is not MAP_FULL");
  s.ethertype_value = 16'h9001;
  c.spec = s;
  require(model.expected_codes(c) == (16'b1 << StOk), "modify to a value in use is rejected");
  s.ethertype_mask = 16'h0000;
  c = make_cmd(OpInsert, 100, 0, 0, s);
  require(model.expected_codes(c) == (16'b1 << StOk), "wildcard EtherType counted as a value");
  for (int i = 0; i < MaxProtoValues; i++) begin
    s = any_spec();
    s.proto_value = 8'(i);
    s.proto_mask = 8'hFF;
    c = make_cmd(OpInsert, 100 + i, 0, 0, s);
    require(model.expected_codes(c) == (16'b1 << StOk), $sformatf("protocol value %0d rejected", i + 1));
    model.apply(c, StOk, 0);
  end
  s.proto_value = 8'hFE;
  c = make_cmd(OpInsert, 200, 0, 0, s);
  require(model.expected_codes(c) == (16'b1 << StMapFull), "16th protocol value is not MAP_FULL");

  // prefix groups and labels
  model.reset();
  for (int i = 0; i < MaxGroups; i++) begin
    c = make_cmd(OpInsert, i, 0, 0, ipv4_spec(32'h0A00_0000 + 32'(i), 17 + i, 0, 0));
    require(model.expected_codes(c) == (16'b1 << StOk | 16'b1 << StStashFull),
            $sformatf("SIP group %0d rejected", i + 1));
    model.apply(c, StOk, 0);
  end
  c = make_cmd(OpInsert, 50, 0, 0, ipv4_spec(32'h0B00_0000, 16, 0, 0));
  require(model.expected_codes(c) == (16'b1 << StGroupsFull), "new SIP length is not GROUPS_FULL");
  c = make_cmd(OpInsert, 50, 0, 0, ipv6_spec('0, 17, '0, 0));
  require(model.expected_codes(c) == (16'b1 << StGroupsFull), "IPv6 pair of a used length is not new");
  c = make_cmd(OpInsert, 50, 0, 0, ipv4_spec(32'h0B00_0000, 17, 32'h0C00_0000, 16));
  require(model.expected_codes(c) == (16'b1 << StOk | 16'b1 << StStashFull),
          "used SIP length with a new DIP length is rejected");
  c = make_cmd(OpInsert, 50, 0, 0, ipv4_spec(32'h0A00_0000, 17, 0, 0));
  require(model.expected_codes(c) == (16'b1 << StOk), "shared prefix counted as a new prefix");
  c = make_cmd(OpInsert, 50, 0, 0, ipv4_spec(32'h0, 0, 32'h0, 0));
  require(model.expected_codes(c) == (16'b1 << StOk), "/0 prefixes take a group");
  if (NumRules >= 512) begin
    model.reset();
    for (int i = 0; i < MaxLabels; i++) model.apply(make_cmd(OpInsert, i, 0, 0,
                                                       ipv4_spec(32'(i) << 8, 24, 0, 0)), StOk, 0);
    c = make_cmd(OpInsert, MaxLabels, 0, 0, ipv4_spec(32'hFFFF_FF00, 24, 0, 0));
    require(model.expected_codes(c) == (16'b1 << StLabelsFull), "512th label is not LABELS_FULL");
  end else begin
    $display("ref_model: LABELS_FULL case not run, it needs 512 rules and the build has %0d",
             NumRules);
  end

  // placement codes
  model.reset();
  /* verilator unroll_disable */
  for (int i = 0; i < NumRules; i++) model.apply(make_cmd(OpInsert, i, 0, 0, any_spec()), StOk, 0);
  c = make_cmd(OpModify, 0, 0, 0, any_spec());
  require(model.expected_codes(c) == (16'b1 << StRulesFull), "modify on a full table is not RULES_FULL");
  c.opcode = OpMove;
  require(model.expected_codes(c) == (16'b1 << StRulesFull), "move on a full table is not RULES_FULL");
  model.apply(make_cmd(OpDelete, 5, 0, 0, any_spec()), StOk, 0);
  c = make_cmd(OpInsert, 5, 0, 0, any_spec());
  require(model.expected_codes(c) == (16'b1 << StOk), "insert with a free column is rejected");
  c.spec.dmac_mask = 48'hFFFF_FFFF_FFFF;
  require(model.expected_codes(c) == (16'b1 << StOk), "MAC rule with a free column allows MAC_FULL");
  model.reset();
  for (int i = 0; i < NumMacCols; i++) model.apply(make_cmd(OpInsert, i, 0, 0, c.spec), StOk, 0);
  c.rule = RuleW'(NumMacCols);
  require(model.expected_codes(c) == (16'b1 << StMacFull), "MAC rule past the MAC columns is not MAC_FULL");

  // counters
  model.reset();
  model.apply(make_cmd(OpInsert, 2, 0, 0, any_spec()), StOk, 0);
  model.count_hit(2, 0, 100);
  model.count_hit(2, 1, 200);
  model.count_hit(2, 5, 300);
  require(model.check_counter_read(2, 1, 6, 36'd2, 48'd400, 0, why),
          {"read of two hits that are not a prefix: ", why});
  require(!model.check_counter_read(2, 1, 6, 36'd2, 48'd600, 0, why),
          "read of two hits with the bytes of three accepted");
  require(model.check_counter_read(2, 1, 6, 36'd2, 48'd300, 1, why), {"read of 2 hits: ", why});
  require(!model.check_counter_read(2, 6, 7, 36'd1, 48'd301, 0, why), "wrong byte count accepted");
  require(!model.check_counter_read(2, 6, 7, 36'd0, 48'd0, 0, why), "lost hit accepted");
  require(model.check_counter_read(2, 6, 7, 36'd1, 48'd300, 0, why), {"read after clear: ", why});
  model.apply(make_cmd(OpDelete, 2, 0, 0, any_spec()), StOk, 0);
  model.apply(make_cmd(OpInsert, 2, 0, 0, any_spec()), StOk, 10);
  model.count_hit(2, 8, 50);
  model.count_hit(2, 11, 60);
  require(model.check_counter_read(2, 12, 12, 36'd1, 48'd60, 0, why), {"read after insert: ", why});

  // a hit on the earlier rule whose result follows the next insert's push
  // may or may not be counted by the new rule
  version_before = model.version;
  model.apply(make_cmd(OpDelete, 2, 0, 0, any_spec()), StOk, 0);
  model.apply(make_cmd(OpInsert, 2, 0, 0, any_spec()), StOk, 20, 14);
  model.count_hit(2, 12, 90, version_before);
  model.count_hit(2, 15, 80, version_before);
  model.count_hit(2, 21, 40);
  require(model.check_counter_read(2, 22, 22, 36'd1, 48'd40, 0, why),
          {"read without the earlier rule's hit: ", why});
  require(model.check_counter_read(2, 22, 22, 36'd2, 48'd120, 0, why),
          {"read with the earlier rule's hit: ", why});
  require(!model.check_counter_read(2, 22, 22, 36'd2, 48'd130, 0, why),
          "hit taken before the insert's push counted by the new rule");
  require(!model.check_counter_read(2, 22, 22, 36'd0, 48'd0, 0, why), "lost hit of the new rule accepted");

  // the sums wrap at the counter widths
  model.cleared_packets[2] = (64'd1 << PktCountW) - 1;
  model.cleared_bytes[2] = (64'd1 << ByteCountW) - 40;
  require(model.check_counter_read(2, 22, 22, 36'd2, 48'd80, 0, why), {"wrapped read: ", why});
  require(!model.check_counter_read(2, 22, 22, 36'd1, 48'd80, 0, why), "wrapped read one packet short");

  model.reset();
  $display("TEST PASSED");
  $finish;
endtask

// SMOKE
task automatic test_smoke();
  /* verilator no_inline_task */
  esn_spec_t       specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned     indices[$];
  esn_spec_t       s;
  logic [31:0]     value;

  start_up();
  host.read(RegId, value);
  require(value == 32'h4553_4E41, $sformatf("ID reads 0x%08h", value));
  host.read(RegVersion, value);
  require(value == 32'h0001_0003, $sformatf("VERSION reads 0x%08h", value));
  host.read(RegBuild, value);
  require(value[3:0] == NumLanes, $sformatf("BUILD reads 0x%08h, %0d lanes in this build", value, NumLanes));
  host.read(RegCaps, value);
  require(value[15:0] == NumRules && value[23:16] == NumGroups &&
          value[31:24] == NumMacCols / 64, $sformatf("CAPS reads 0x%08h", value));
  host.read(RegDefaultAction, value);
  require(value == 0, $sformatf("DEFAULT_ACTION resets to 0x%08h", value));
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);

  // one rule per field kind
  for (int i = 0; i < 16; i++) begin
    s = any_spec();
    case (i)
      0: begin s.policy_value = 4'h5; s.policy_mask = 4'hF; end
      1: begin s.key_type_value = 1'b1; s.key_type_mask = 1'b1; end
      2: begin s.in_port_value = 16'h0007; s.in_port_mask = 16'hFFFF; end
      3: begin s.dmac_value = 48'h0200_0000_0001; s.dmac_mask = '1; end
      4: begin s.smac_value = 48'h0200_0000_0002; s.smac_mask = 48'hFFFF_FFFF_FF00; end
      5: begin s.ethertype_value = 16'h0806; s.ethertype_mask = 16'hFFFF; end
      6: begin s.vlan_value = 12'h0AB; s.vlan_mask = 12'hFFF; end
      7: begin s.pcp_value = 3'd5; s.pcp_mask = 3'h7; end
      8: s = ipv4_spec(32'hC0A8_0100, 24, 0, 0);
      9: s = ipv6_spec({32'h2001_0DB8, 96'h0}, 64, '0, 0);
      10: s = ipv4_spec(0, 0, 32'h0A09_0807, 32);
      11: s = ipv6_spec('0, 0, {32'h2001_0DB8, 32'h0, 32'h0, 32'h0000_0001}, 128);
      12: begin s.proto_value = 8'd17; s.proto_mask = 8'hFF; end
      13: begin s.dscp_value = 6'd46; s.dscp_mask = 6'h3F; end
      14: begin s.sport_lo = 16'd1000; s.sport_hi = 16'd2000; end
      default: begin s.dport_lo = 16'd443; s.dport_hi = 16'd443; end
    endcase
    specs.push_back(s);
    prios.push_back(16'(100 + i));
    indices.push_back(i * 3);
  end
  load_rules(indices, specs, prios);
  wait_commands();
  require(code_count[StOk] == 16, $sformatf("%0d of 16 inserts OK", code_count[StOk]));

  keys.gap_percent = 20;
  sink.ready_percent = 80;
  hit_percent = 60;
  host.max_delay = 3;
  start_traffic(KeysMixed, plusarg_or("keys", 1500));
  wait_keys_sent();
  drain();
  /* verilator unroll_disable */
  foreach (indices[i])
    require(rule_hits[indices[i]] > 0, $sformatf("rule %0d never hit", indices[i]));
  require(model_misses > 0, "no miss seen");
  pass();
endtask

// RANDOM
task automatic test_random();
  /* verilator no_inline_task */
  int unsigned indices[$];

  start_openflow(plusarg_or("rules", NumRules / 2), indices);

  keys.gap_percent = 10;
  sink.ready_percent = 70;
  hit_percent = 50;
  start_traffic(KeysMixed, plusarg_or("keys", 6000));
  wait_keys_sent();
  pass();
endtask

// ADVERSARIAL SET
// Nested DIP chains, one rule per length, next to a crowded SIP group of
// many /24 prefixes that crowds the buckets of one group.
task automatic test_adversarial();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  int unsigned      lengths[$];
  logic [31:0]      chains[$];
  int unsigned      chain_rules;
  int unsigned      crowded;
  esn_key_t         k;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  if (NumGroups >= 8) lengths = '{4, 8, 12, 16, 20, 24, 28, 32};
  else lengths = '{8, 16, 24, 32};
  for (int i = 0; i < 6; i++) chains.push_back({8'($urandom_range(223, 1)), 24'($urandom)});
  /* verilator unroll_disable */
  foreach (chains[c])
    foreach (lengths[l]) begin
      specs.push_back(nested_spec(chains[c], lengths[l], 1));
      prios.push_back(random_prio());
    end
  chain_rules = specs.size();
  crowded = plusarg_or("rules", NumRules / 2);
  for (int i = 0; i < crowded; i++) begin
    specs.push_back(crowded_spec(24, i));
    prios.push_back(random_prio());
  end
  random_indices(specs.size(), indices);
  load_rules(indices, specs, prios);
  wait_commands();

  // keys along the chains, on crowded prefixes, and random
  /* verilator unroll_disable */
  foreach (chains[c])
    for (int bit_index = 0; bit_index < 32; bit_index += 3) begin
      k = gen.random_key();
      k.key_type = 1'b0;
      k.ethertype = 16'h0800;
      k.dip[31:0] = chains[c] ^ (32'h1 << bit_index);
      key_list.push_back(k);
    end
  for (int i = 0; i < 64; i++) begin
    k = gen.key_for_spec(specs[chain_rules + pick(crowded)]);
    key_list.push_back(k);
    key_list.push_back(gen.random_key());
  end
  sink.ready_percent = 80;
  keys.gap_percent = 5;
  start_traffic(KeysList, plusarg_or("keys", 4 * key_list.size()));
  wait_keys_sent();
  pass();
endtask

// UPDATES UNDER TRAFFIC
task automatic test_updates();
  /* verilator no_inline_task */
  int unsigned      indices[$];
  int unsigned      rule;
  int unsigned      kind;
  esn_cmd_t         c;

  start_openflow(plusarg_or("rules", 32), indices);

  sink.ready_percent = 80;
  hit_percent = 70;
  host.max_delay = 2;
  start_traffic(KeysMixed);
  run_cycles(200);

  // The model picks targets from the rules it holds. A command still queued
  // can make a pick stale, which only turns it into a reject.
  repeat (plusarg_or("commands", 12)) begin
    kind = $urandom_range(99, 0);
    rule = pick(NumRules);
    if (kind >= 30) begin
      int unsigned live[$];
      /* verilator unroll_disable */
      foreach (model.rules[i]) if (model.rules[i].valid) live.push_back(i);
      if (live.size() > 0) rule = live[pick(live.size())];
    end
    if (kind < 30) c = make_cmd(OpInsert, rule, random_prio(), action_of(rule) ^ 32'h1, gen.openflow_spec());
    else if (kind < 60) c = make_cmd(OpModify, rule, random_prio(), $urandom, gen.openflow_spec());
    else if (kind < 80) c = make_cmd(OpDelete, rule, 0, 0, any_spec());
    else c = make_cmd(OpMove, rule, random_prio(), 0, any_spec());
    push_when_room(c);
  end
  wait_commands();
  run_cycles(200);
  pass();
endtask

// NESTED PREFIXES
task automatic test_nested_prefix();
  /* verilator no_inline_task */
  esn_spec_t   s;
  logic [31:0] dips[$];

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  insert_rule(1, 16'd10, action_of(1), ipv4_spec(0, 0, 32'h0A00_0000, 8));
  insert_rule(2, 16'd30, action_of(2), ipv4_spec(0, 0, 32'h0A01_0200, 24));
  wait_commands();

  dips = '{32'h0A01_0205, 32'h0A01_02FF, 32'h0A01_0300, 32'h0A01_FFFF, 32'h0A01_0000,
           32'h0A00_FFFF, 32'h0A02_0201, 32'h0AFF_FFFF, 32'h0B01_0205, 32'h0901_0205};
  /* verilator unroll_disable */
  foreach (dips[i]) key_list.push_back(ipv4_key($urandom, dips[i]));
  key_list.push_back(ipv6_key(random_addr(), {96'h0, 32'h0A01_0205}));
  sink.ready_percent = 90;
  start_traffic(KeysList);
  run_cycles(300);

  // /16 between them, under traffic
  insert_rule(3, 16'd20, action_of(3), ipv4_spec(0, 0, 32'h0A01_0000, 16));
  wait_commands();
  run_cycles(300);
  require(rule_hits[3] > 0 || to_check.size() > 0, "the /16 is never hit");

  // the same /16 above the /24
  push_when_room(make_cmd(OpDelete, 3, 0, 0, any_spec()));
  insert_rule(3, 16'd40, action_of(3) ^ 32'h1, ipv4_spec(0, 0, 32'h0A01_0000, 16));
  wait_commands();
  run_cycles(300);
  push_when_room(make_cmd(OpDelete, 2, 0, 0, any_spec()));
  wait_commands();
  run_cycles(200);
  pass();
endtask

// PORT RANGES
task automatic test_port_ranges();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  esn_spec_t        s;
  esn_key_t         k;
  logic [15:0]      bounds[$];
  logic [15:0]      lo[9], hi[9];
  bit               on_sport[9];

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  lo = '{16'h00FF, 16'h1234, 16'h8000, 16'h0000, 16'h0100, 16'h12FF, 16'hFFFF, 16'h0000, 16'h00FE};
  hi = '{16'h0100, 16'h1234, 16'h8000, 16'hFFFF, 16'h01FF, 16'h1300, 16'hFFFF, 16'h0000, 16'h0201};
  on_sport = '{0, 1, 0, 1, 1, 0, 1, 0, 1};
  for (int i = 0; i < 9; i++) begin
    s = any_spec();
    if (on_sport[i]) begin
      s.sport_lo = lo[i];
      s.sport_hi = hi[i];
    end else begin
      s.dport_lo = lo[i];
      s.dport_hi = hi[i];
    end
    if (i == 3) begin
      s.dport_hi = 16'hFFFF;
      s.proto_value = 8'd17;
      s.proto_mask = 8'hFF;
    end
    specs.push_back(s);
    prios.push_back(16'(50 - 3 * i));
    indices.push_back(10 + i);
  end
  load_rules(indices, specs, prios);
  wait_commands();

  // keys at and around every bound, on both ports
  for (int i = 0; i < 9; i++) begin
    bounds.push_back(lo[i] - 16'd1);
    bounds.push_back(lo[i]);
    bounds.push_back(lo[i] + 16'd1);
    bounds.push_back(hi[i] - 16'd1);
    bounds.push_back(hi[i]);
    bounds.push_back(hi[i] + 16'd1);
  end
  /* verilator unroll_disable */
  foreach (bounds[i]) begin
    k = gen.random_key();
    k.sport = bounds[i];
    k.dport = 16'($urandom);
    k.proto = chance(50) ? 8'd17 : 8'd6;
    key_list.push_back(k);
    k = gen.random_key();
    k.dport = bounds[i];
    k.sport = 16'($urandom);
    k.proto = chance(50) ? 8'd17 : 8'd6;
    key_list.push_back(k);
  end
  sink.ready_percent = 90;
  start_traffic(KeysList, 3 * key_list.size());
  wait_keys_sent();
  drain();
  /* verilator unroll_disable */
  foreach (indices[i])
    require(rule_hits[indices[i]] > 0, $sformatf("port rule %0d never hit", indices[i]));
  pass();
endtask

// PREFIX EDGES
task automatic test_prefix_edges();
  /* verilator no_inline_task */
  logic [AddrW-1:0] address6;
  logic [AddrW-1:0] low6;
  logic [31:0]      address4;
  esn_spec_t        s;
  esn_key_t         k;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  address6 = {32'h2001_0DB8, 32'h1234_5678, 32'h9ABC_DEF0, 32'hC0A8_0A0A};
  address4 = address6[31:0];
  low6 = {32'h2001_0DB8, 96'h1};

  s = ipv4_spec(0, 0, 0, 0);  // IPv4 with /0 on both
  s.dport_lo = 16'd7;
  s.dport_hi = 16'd7;
  insert_rule(0, 16'd5, action_of(0), s);
  insert_rule(1, 16'd40, action_of(1), ipv6_spec('0, 0, address6, 128));
  insert_rule(2, 16'd30, action_of(2), ipv4_spec(0, 0, address4, 32));
  s = ipv6_spec('0, 0, '0, 0);
  s.proto_value = 8'd6;
  s.proto_mask = 8'hFF;
  insert_rule(3, 16'd6, action_of(3), s);
  insert_rule(4, 16'd25, action_of(4), ipv4_spec(32'hC0A8_0101, 32, 0, 0));
  insert_rule(5, 16'd20, action_of(5), ipv6_spec({1'b1, 127'b0}, 1, '0, 0));
  insert_rule(6, 16'd21, action_of(6), ipv6_spec(low6, 127, '0, 0));
  wait_commands();

  key_list.push_back(ipv6_key(random_addr(), address6));
  key_list.push_back(ipv6_key(random_addr(), address6 ^ 128'h1));
  key_list.push_back(ipv6_key(random_addr(), address6 ^ {1'b1, 127'b0}));
  key_list.push_back(ipv6_key(random_addr(), {96'h0, address4}));
  key_list.push_back(ipv4_key($urandom, address4));
  k = ipv4_key($urandom, address4);
  k.dip[127:32] = address6[127:32];
  key_list.push_back(k);
  k = ipv4_key($urandom, address4 ^ 32'h1);
  k.dport = 16'd7;
  key_list.push_back(k);
  key_list.push_back(ipv4_key(32'hC0A8_0101, $urandom));
  key_list.push_back(ipv4_key(32'hC0A8_0100, $urandom));
  key_list.push_back(ipv6_key({96'h0, 32'hC0A8_0101}, random_addr()));
  key_list.push_back(ipv6_key(low6, random_addr()));
  key_list.push_back(ipv6_key(low6 ^ 128'h1, random_addr()));
  key_list.push_back(ipv6_key(low6 ^ 128'h2, random_addr()));
  key_list.push_back(ipv6_key({1'b1, 127'b0}, random_addr()));
  key_list.push_back(ipv6_key('0, random_addr()));
  key_list.push_back(ipv6_key('1, random_addr()));
  // rule 3 is hit only by an IPv6 key of protocol 6 that no rule above it takes
  k = ipv6_key('0, random_addr());
  k.proto = 8'd6;
  key_list.push_back(k);
  sink.ready_percent = 90;
  start_traffic(KeysList, 8 * key_list.size());
  wait_keys_sent();
  drain();
  /* verilator unroll_disable */
  foreach (rule_hits[i])
    if (i < 7) require(rule_hits[i] > 0, $sformatf("edge rule %0d never hit", i));
  pass();
endtask

// ZERO ADDRESS
task automatic test_zero_address();
  /* verilator no_inline_task */
  logic [31:0] sips[$];

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  insert_rule(0, 16'd10, action_of(0), ipv4_spec(32'h0000_0000, 8, 0, 0));
  insert_rule(1, 16'd20, action_of(1), ipv4_spec(32'h0A00_0000, 16, 0, 0));
  wait_commands();

  sips = '{32'h0000_0000, 32'h0000_0001, 32'h0000_0100, 32'h0000_00FF, 32'h00FF_FFFF,
           32'h0100_0000, 32'h0A00_0000, 32'h0A00_FFFF, 32'h0A01_0000};
  /* verilator unroll_disable */
  foreach (sips[i]) key_list.push_back(ipv4_key(sips[i], $urandom));
  key_list.push_back(ipv4_key(0, 0));
  key_list.push_back(ipv6_key('0, '0));
  key_list.push_back(ipv6_key('0, random_addr()));
  key_list.push_back(ipv6_key({64'h0, 64'h1}, random_addr()));
  sink.ready_percent = 90;
  start_traffic(KeysList);
  run_cycles(300);

  insert_rule(2, 16'd30, action_of(2), ipv4_spec(32'h0000_0000, 24, 0, 0));
  wait_commands();
  run_cycles(300);
  insert_rule(3, 16'd15, action_of(3), ipv6_spec('0, 64, '0, 0));
  wait_commands();
  run_cycles(300);
  drain();
  for (int i = 0; i < 4; i++) require(rule_hits[i] > 0, $sformatf("zero rule %0d never hit", i));
  pass();
endtask

// MODIFY THE HOT RULE
task automatic test_modify_hot();
  /* verilator no_inline_task */
  esn_spec_t s;
  esn_cmd_t  c;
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

  sink.ready_percent = 85;
  start_traffic(KeysHot);
  run_cycles(200);
  for (int i = 0; i < plusarg_or("commands", 8); i++) begin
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
    run_cycles($urandom_range(100, 0));
  end
  push_when_room(make_cmd(OpModify, hot, 16'd100, action_of(hot), hot_spec));
  wait_commands();
  run_cycles(200);
  drain();
  require(rule_hits[hot] > 0, "hot rule never hit");
  pass();
endtask

// DELETE THE HOT RULE
task automatic test_delete_hot();
  /* verilator no_inline_task */
  int unsigned hot;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  hot = 9;
  insert_rule(0, 16'd1, action_of(0), ipv4_spec(0, 0, 0, 0));
  hot_spec = ipv4_spec(32'hC0A8_0000, 16, 32'h0A00_0001, 32);
  insert_rule(hot, 16'd50, action_of(hot), hot_spec);
  wait_commands();

  sink.ready_percent = 100;
  start_traffic(KeysHot);
  run_cycles(200);
  push_when_room(make_cmd(OpDelete, hot, 0, 0, any_spec()));
  wait_commands();
  run_cycles(200);

  // again, with results held across the delete
  insert_rule(hot, 16'd50, action_of(hot), hot_spec);
  wait_commands();
  run_cycles(200);
  fork
    sink.stall(plusarg_or("stall", 3000));
    begin
      run_cycles(20);
      push_when_room(make_cmd(OpDelete, hot, 0, 0, any_spec()));
    end
  join
  wait_commands();
  run_cycles(200);
  drain();
  require(rule_hits[hot] > 0 && rule_hits[0] > 0, "hot or background rule never hit");
  pass();
endtask

// COUNTERS UNDER LOAD
task automatic test_counters_hot();
  /* verilator no_inline_task */
  int unsigned hot;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  hot = 3;
  hot_spec = ipv4_spec(32'h0A00_0000, 8, 0, 0);
  insert_rule(hot, 16'd7, action_of(hot), hot_spec);
  wait_commands();

  sink.ready_percent = 90;
  start_traffic(KeysHot);
  repeat (plusarg_or("reads", 10)) begin
    run_cycles($urandom_range(800, 100));
    read_counters(hot, 1);
  end
  drain();
  read_counters(hot, 0);
  drain();
  require(counter_packets_read == rule_hits[hot],
          $sformatf("reads add up to %0d packets, %0d hits", counter_packets_read, rule_hits[hot]));
  require(counter_bytes_read == rule_bytes[hot],
          $sformatf("reads add up to %0d bytes, hits carried %0d", counter_bytes_read,
                    rule_bytes[hot]));
  $display("counters_hot: %0d hits, %0d bytes, all read back", rule_hits[hot], rule_bytes[hot]);
  pass();
endtask

// REJECTED COMMANDS
task automatic reject(input esn_cmd_t c, input esn_status_e want);
  /* verilator no_inline_task */
  esn_status_e code;
  run_cmd(c, code);
  if (code != want)
    fail($sformatf("status %0d, wanted %0d for %s", code, want, cmd_text(c)));
endtask

task automatic test_rejects();
  /* verilator no_inline_task */
  esn_spec_t   s;
  esn_spec_t   base;
  esn_cmd_t    c;
  int unsigned rule;
  int unsigned lengths[$];

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  base = ipv4_spec(32'h0A00_0000, 8, 0, 0);
  base.ethertype_value = 16'h0800;
  base.ethertype_mask = 16'hFFFF;
  base.proto_value = 8'd6;
  base.proto_mask = 8'hFF;
  insert_rule(0, 16'd10, action_of(0), base);
  s = ipv6_spec('0, 0, '0, 0);
  s.ethertype_value = 16'h86DD;
  s.ethertype_mask = 16'hFFFF;
  s.proto_value = 8'd17;
  s.proto_mask = 8'hFF;
  insert_rule(1, 16'd5, action_of(1), s);
  wait_commands();

  keys.gap_percent = 20;
  sink.ready_percent = 90;
  hit_percent = 60;
  start_traffic(KeysMixed);

  // opcode, index and rule state
  reject(make_cmd(4'd0, 0, 0, 0, base), StBadOpcode);
  for (int op = 10; op < 15; op++) reject(make_cmd(4'(op), pick(1024), 0, 0, base), StBadOpcode);
  reject(make_cmd(4'd15, 1023, 0, 0, base), StBadOpcode);
  if (NumRules < 1024) begin
    reject(make_cmd(OpInsert, NumRules, 0, 0, base), StBadIndex);
    reject(make_cmd(OpDelete, 1023, 0, 0, base), StBadIndex);
  end else begin
    $display("rejects: BAD_INDEX not run, every 10-bit index is a rule in this build");
  end
  reject(make_cmd(OpInsert, 0, 0, 0, base), StExists);
  reject(make_cmd(OpModify, 50, 0, 0, base), StAbsent);
  reject(make_cmd(OpDelete, 50, 0, 0, base), StAbsent);
  reject(make_cmd(OpMove, 50, 0, 0, base), StAbsent);
  reject(make_cmd(OpCounters, 50, 0, 0, base), StAbsent);

  // spec checks
  for (int i = 0; i < 9; i++) begin
    s = base;
    case (i)
      0: s.key_type_mask = 1'b0;
      1: begin s.key_type_value = 1'b1; s.dip_mask = {64'h0, 64'hFFFF_FFFF_FFFF_FFFF}; end
      2: s.sip_mask = {96'h1, 32'hFF00_0000};
      3: s.dip_mask = 128'hFFFF_00FF;
      4: s.ethertype_mask = 16'hFF00;
      5: s.proto_mask = 8'h0F;
      6: begin s.sport_lo = 16'd2; s.sport_hi = 16'd1; end
      7: begin s.dport_lo = 16'hFFFF; s.dport_hi = 16'h0; end
      default: begin s.key_type_value = 1'b1; s.sip_mask = {1'b0, 127'h1}; end
    endcase
    reject(make_cmd(OpInsert, 60, 0, 0, s), StBadSpec);
    if (i == 4) reject(make_cmd(OpModify, 0, 0, 0, s), StBadSpec);
  end
  reject(make_cmd(OpInsert, 0, 0, 0, s), StExists);

  // EtherType map: fill without traffic, reject under traffic
  stop_traffic();
  rule = 100;
  forever begin
    s = any_spec();
    s.ethertype_value = 16'h9000 + 16'(rule);
    s.ethertype_mask = 16'hFFFF;
    c = make_cmd(OpInsert, rule, 16'd2, action_of(rule), s);
    if (model.expected_codes(c)[StMapFull]) break;
    push_when_room(c);
    wait_commands();
    rule++;
  end
  start_traffic(KeysMixed);
  reject(c, StMapFull);
  s.ethertype_value = 16'h9FFF;
  reject(make_cmd(OpModify, 100, 16'd2, 0, s), StMapFull);
  stop_traffic();
  for (int r = 100; r < rule; r++) push_when_room(make_cmd(OpDelete, r, 0, 0, any_spec()));
  wait_commands();

  // protocol map
  rule = 100;
  forever begin
    s = any_spec();
    s.proto_value = 8'h20 + 8'(rule);
    s.proto_mask = 8'hFF;
    c = make_cmd(OpInsert, rule, 16'd2, action_of(rule), s);
    if (model.expected_codes(c)[StMapFull]) break;
    push_when_room(c);
    wait_commands();
    rule++;
  end
  start_traffic(KeysMixed);
  reject(c, StMapFull);
  stop_traffic();
  for (int r = 100; r < rule; r++) push_when_room(make_cmd(OpDelete, r, 0, 0, any_spec()));
  wait_commands();

  // SIP prefix groups
  lengths = '{12, 20, 28, 30, 31, 29, 27, 26, 25, 23, 22, 21, 19, 18, 17, 15, 14};
  rule = 100;
  /* verilator unroll_disable */
  foreach (lengths[i]) begin
    c = make_cmd(OpInsert, rule, 16'd3, action_of(rule), ipv4_spec(32'h0B00_0000 + 32'(rule), lengths[i], 0, 0));
    if (model.expected_codes(c)[StGroupsFull]) break;
    push_when_room(c);
    wait_commands();
    rule++;
  end
  start_traffic(KeysMixed);
  reject(c, StGroupsFull);
  reject(make_cmd(OpInsert, rule, 16'd3, 0, ipv6_spec('0, 8, '0, 0)), StGroupsFull);
  c = make_cmd(OpInsert, rule, 16'd3, action_of(rule), ipv4_spec(32'h0C00_0000, 12, 32'h0D00_0000, 30));
  push_when_room(c);
  wait_commands();
  require(last_code == StOk || last_code == StStashFull,
          $sformatf("DIP group next to a full SIP side gave status %0d", last_code));

  if (NumRules >= 512) begin
    $display("rejects: LABELS_FULL not run in this test, it takes 512 inserts");
  end else begin
    $display("rejects: LABELS_FULL not run, one field needs 512 distinct prefixes and the build holds %0d rules",
             NumRules);
  end

  wait_commands();
  run_cycles(200);
  /* verilator unroll_disable */
  foreach (code_count[i])
    if (i >= 1 && i <= 5 || i == 8 || i == 9)
      if (!(i == StBadIndex && NumRules >= 1024))
        require(code_count[i] > 0, $sformatf("status code %0d never seen", i));
  pass();
endtask

// COMMAND QUEUE FULL
task automatic test_queue_full();
  /* verilator no_inline_task */
  logic [31:0] status;
  logic [31:0] irq_status;
  int unsigned pushed;
  esn_cmd_t    c;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  insert_rule(0, 16'd1, action_of(0), ipv4_spec(0, 0, 0, 0));
  wait_commands();
  host.write(RegIrqStatus, 32'hF);
  host.write(RegIrqEnable, 32'h4);
  start_traffic(KeysMixed);

  // statuses are left unread, so the engine stops and the queue fills
  poller_on = 0;
  while (!poller_idle) @(posedge clk);
  c = make_cmd(OpDelete, 7, 0, 0, any_spec());
  pushed = 0;
  forever begin
    host.read(RegStatus, status);
    if (status[2]) break;
    if (pushed > 16) fail("command queue never reads full");
    push_cmd(c);
    pushed++;
    run_cycles(30);
  end
  $display("queue_full: full after %0d pushes, STATUS 0x%08h", pushed, status);
  require(status[11:8] >= CmdQueueDepth, $sformatf("queue level %0d when full", status[11:8]));
  host.read(RegIrqStatus, irq_status);
  require(!irq_status[2], "drop flagged before any drop");
  require(!irq, "irq high before any drop");

  // the dropped push: staging unchanged, no sequence number
  host.push();
  run_cycles(4);
  host.read(RegIrqStatus, irq_status);
  require(irq_status[2], "dropped push not flagged in IRQ_STATUS");
  require(irq, "irq low after a dropped push with bit 2 enabled");
  host.read(RegStatus, irq_status);
  require(irq_status[11:8] == status[11:8], "dropped push changed the queue level");

  // statuses come back with consecutive sequence numbers
  poller_on = 1;
  wait_commands();
  push_cmd(c);
  wait_commands();
  host.write(RegIrqStatus, 32'h4);
  run_cycles(2);
  host.read(RegIrqStatus, irq_status);
  require(!irq_status[2], "IRQ_STATUS bit 2 not cleared by writing 1");
  require(!irq, "irq high after the drop flag was cleared");
  run_cycles(100);
  pass();
endtask

// RESET UNDER TRAFFIC
task automatic test_reset_traffic();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  logic [31:0]      value;
  longint unsigned  rise;
  longint unsigned  read_done;
  bit               taken;
  esn_key_t         k;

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
  sink.ready_percent = 90;
  start_traffic(KeysMixed);
  run_cycles(300);
  push_when_room(make_cmd(OpInsert, 200, 16'd99, action_of(200), gen.openflow_spec()));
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

  // The key is queued now, so it is offered from the edge on which the block
  // leaves reset. The read starts on that edge.
  host.max_delay = 0;
  keys.abort = 0;
  k = gen.random_key();
  k.pkt_len = 14'd64;
  keys.send(k, next_tag, taken);
  next_tag++;
  @(posedge clk);
  host.read(RegId, value);
  read_done = cycle;
  while (keys.pending() > 0) begin
    if (cycle - rise > InitLimit + 10) break;
    @(posedge clk);
  end
  require(value == 32'h4553_4E41, $sformatf("ID reads 0x%08h after reset", value));
  $display("reset_traffic: read done %0d cycles and key taken %0d cycles after rst_n rose",
           read_done - rise, keys.accept_cycle[0] - rise);
  require(keys.pending() == 0 && keys_accepted == 1, "first key after reset not taken");
  require(keys.accept_cycle[0] - rise <= InitLimit,
          $sformatf("key_ready rose %0d cycles after rst_n, limit %0d",
                    keys.accept_cycle[0] - rise, InitLimit));
  host.read(RegDefaultAction, value);
  require(value == 0, "DEFAULT_ACTION not cleared by reset");
  host.read(RegStsInfo, value);
  require(!value[31], "status queue not empty after reset");

  // every rule is gone, and the block works again
  poller_on = 1;
  start_traffic(KeysMixed);
  run_cycles(300);
  insert_rule(indices[0], 16'd1, action_of(indices[0]), specs[0]);
  wait_commands();
  run_cycles(300);
  pass();
endtask

// THROUGHPUT
task automatic test_throughput();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  bit               ready_log[$];
  int unsigned      ready_count;
  int unsigned      worst;
  int unsigned      window;
  bit               sampling;
  int unsigned      cycles;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);
  for (int i = 0; i < 16; i++) begin
    indices.push_back(i);
    specs.push_back(gen.openflow_spec());
    prios.push_back(16'(1000 + i));
  end
  load_rules(indices, specs, prios);
  wait_commands();

  // no commands
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  start_traffic(KeysMixed);
  run_cycles(100);
  cycles = plusarg_or("cycles", 2000);
  ready_count = 0;
  repeat (cycles) begin
    @(posedge clk);
    ready_count += key_ready;
  end
  $display("throughput: key_ready in %0d of %0d cycles with no command", ready_count, cycles);
  require(ready_count == cycles, "key_ready low with no command running");

  // commands back to back, kept queued, sampled from the first push until
  // the last status is read
  sampling = 0;
  fork
    begin
      for (int i = 0; i < plusarg_or("commands", 12); i++) begin
        int unsigned rule;
        rule = 64 + i / 2;
        if (i % 2 == 0) push_when_room(make_cmd(OpInsert, rule, 16'(900 - i), action_of(rule), gen.openflow_spec()));
        else push_when_room(make_cmd(OpDelete, rule, 0, 0, any_spec()));
        sampling = 1;
      end
    end
    begin
      while (!sampling) @(posedge clk);
      while (cmd_pending.size() > 0) begin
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
  $display("throughput: key_ready in %0d of %0d cycles with commands back to back, worst %0d of 8",
           ready_count, ready_log.size(), worst);
  require(worst >= 7, $sformatf("only %0d of 8 cycles took keys while commands ran", worst));
  pass();
endtask

// UPDATE TIME
typedef struct {
  longint unsigned worst;
  longint unsigned total;
  int unsigned     count;
} duration_t;

task automatic timed_cmd(input esn_cmd_t c, inout duration_t stats);
  /* verilator no_inline_task */
  esn_status_e code;
  run_cmd(c, code);
  if (code != StOk) return;
  stats.count++;
  stats.total += last_duration;
  if (last_duration > stats.worst) stats.worst = last_duration;
endtask

function automatic void print_durations(input string what, input duration_t stats);
  /* verilator no_inline_task */
  if (stats.count == 0) $display("insert_time: %s none completed", what);
  else $display("insert_time: %s %0d, worst %0d, mean %0d cycles push to status", what,
                stats.count, stats.worst, stats.total / stats.count);
endfunction

// Inserts and modifies with a free column in place are timed apart from
// updates that needed moves of any kind: entries of the prefix engines that
// changed place, or neighbour columns shifted. The limit applies to every
// update with a free column in place, prefix moves included.
task automatic test_insert_time();
  /* verilator no_inline_task */
  duration_t   in_place;
  duration_t   prefix_moved;
  duration_t   shifted;
  duration_t   moves;
  duration_t   any_moves;
  int unsigned rules_loaded;
  int unsigned last;
  esn_status_e code;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  gen.new_palette(NumGroups);
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  hit_percent = 50;
  start_traffic(KeysMixed);
  run_cycles(100);
  in_place = '{0, 0, 0};
  prefix_moved = '{0, 0, 0};
  shifted = '{0, 0, 0};
  moves = '{0, 0, 0};

  // Descending priority puts every insert after the rules already placed,
  // and a modify of the lowest rule at its own priority lands next to it.
  rules_loaded = plusarg_or("rules", 16);
  for (int i = 0; i < rules_loaded; i++)
    cuckoo_timed_cmd(make_cmd(OpInsert, i, 16'(2000 - 10 * i), action_of(i), gen.openflow_spec()),
                     in_place, prefix_moved, code);
  last = rules_loaded - 1;
  for (int i = 0; i < 4; i++)
    cuckoo_timed_cmd(make_cmd(OpModify, last, 16'(2000 - 10 * last), $urandom, gen.openflow_spec()),
                     in_place, prefix_moved, code);

  // crowded prefixes further down the order, so that inserts need moves
  cuckoo_timed_inserts(rules_loaded, 16'(2000 - 10 * rules_loaded), in_place, prefix_moved);

  // modifies and moves inside the order may shift neighbours
  for (int i = 0; i < last; i += 4)
    timed_cmd(make_cmd(OpModify, i, 16'(2000 - 10 * i), $urandom, model.rules[i].spec), shifted);
  for (int i = 1; i < last; i += 3)
    timed_cmd(make_cmd(OpMove, i, 16'($urandom_range(2100, 1800)), 0, any_spec()), moves);

  any_moves.count = prefix_moved.count + shifted.count;
  any_moves.total = prefix_moved.total + shifted.total;
  any_moves.worst = (prefix_moved.worst > shifted.worst) ? prefix_moved.worst : shifted.worst;
  print_durations("inserts and modifies with a free column in place, nothing moved:", in_place);
  print_durations("inserts and modifies with a free column in place and prefix moves:", prefix_moved);
  print_durations("modifies inside the order:", shifted);
  print_durations("inserts and modifies that needed moves of any kind:", any_moves);
  print_durations("moves:", moves);
  require(in_place.count > 0, "no insert or modify completed");
  require(prefix_moved.count > 0, "no insert or modify moved a prefix entry");
  require(in_place.worst <= UpdateLimit,
          $sformatf("update took %0d cycles, limit %0d", in_place.worst, UpdateLimit));
  require(prefix_moved.worst <= UpdateLimit,
          $sformatf("update with prefix moves took %0d cycles, limit %0d", prefix_moved.worst,
                    UpdateLimit));
  pass();
endtask

// PARITY ERROR UNDER TRAFFIC
// A bit flipped in a free column of small stride 0 row 0 is healed once it
// is logged. A bit flipped in a column holding a rule stays: every later
// key that reads the row is flagged, and the entry comes back after a pop.
task automatic test_parity_flip();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  int unsigned      indices[$];
  int unsigned      held[$];
  int unsigned      free[$];
  logic [31:0]      value;
  logic [31:0]      wanted;
  longint unsigned  logged_at;
  int unsigned      row;
  int unsigned      column;
  int unsigned      errors_before;
  esn_key_t         k;

  start_openflow(8, indices);
  host.write(RegIrqStatus, 32'hF);
  host.write(RegIrqEnable, 32'h2);
  committed_columns(held);
  require(held.size() == indices.size(), $sformatf("%0d committed columns for %0d rules",
                                                   held.size(), indices.size()));
  /* verilator unroll_disable */
  for (int c = 0; c < NumCols; c++) if (!column_held(held, c)) free.push_back(c);

  // a quarter of the keys read small stride 0 row 0, {policy 0, IPv4, in_port 0 to 4095}
  row = 0;
  for (int i = 0; i < 2000; i++) begin
    k = live_or_random_key();
    if (chance(25)) k = with_small0(k, row);
    key_list.push_back(k);
  end
  prot_start();
  sink.ready_percent = 90;
  errors_allowed = 1;
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  // free column, healed
  free_heal_phase(3, row, free[pick(free.size())], "parity_flip free column");

  // committed column, kept flagged
  column = held[pick(held.size())];
  wanted = err_word(3, row, column / PartBits);
  errors_before = error_results;
  error_slice = -1;
  model.table_error_allowed = 1;
  clear_logged_irq();
  fault.inject_flip(3, row, column);
  // Keys are held to the flag only from the flip on. The host access above
  // takes a number of cycles that depends on other host traffic.
  error_first_key = keys_accepted;
  error_slice = row;
  wait_logged(2000, "committed column flipped", logged_at);
  require(irq, "irq low after a parity error with bit 1 enabled");
  host.read(RegIrqStatus, value);
  require(value[1], "IRQ_STATUS bit 1 not set");
  host.read(RegErrInfo, value);
  require(value == wanted, $sformatf("ERR_INFO 0x%08h, expected 0x%08h (table 3 row %0d part %0d)",
                                     value, wanted, row, column / PartBits));
  run_cycles(2000);
  require(error_results > errors_before, "no res_error after the flip");

  // popped, the entry is logged again at its next report
  clear_logged_irq();
  host.write(RegErrPop, 32'h1);
  wait_logged(2000, "committed column popped", logged_at);
  host.read(RegErrInfo, value);
  require(value == wanted, $sformatf("ERR_INFO 0x%08h after the pop, expected 0x%08h", value,
                                     wanted));
  expect_no_overflow("parity_flip");
  drain();
  $display("parity_flip: column %0d, %0d flagged results", column, error_results);
  pass();
`else
  $display("parity_flip: not run, the fault injection task is not in this build (ESN_FAULT_INJECT)");
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

`include "esn_tests_prot.svh"
`include "esn_tests_mac.svh"
`include "esn_tests_cov.svh"
`include "esn_tests_cuckoo.svh"
`include "esn_tests_repair.svh"
`include "esn_tests_full.svh"
`include "esn_tests_pfx.svh"
`include "esn_tests_log.svh"
