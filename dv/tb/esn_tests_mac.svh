// MAC RULES ON A TABLE FULL OF OTHER RULES
// Rules without MAC match fill the blocks without MAC strides first and then
// the MAC blocks. After a few deletes in the other blocks every DMAC rule
// has to evict one of them from a MAC block before it can be placed.
function automatic esn_spec_t port_spec(int unsigned port);
  /* verilator no_inline_task */
  esn_spec_t s;
  s = any_spec();
  s.in_port_value = 16'(port);
  s.in_port_mask = 16'hFFFF;
  return s;
endfunction

function automatic esn_spec_t dmac_port_spec(int unsigned serial);
  /* verilator no_inline_task */
  esn_spec_t s;
  s = port_spec(16'h1000 + serial);
  s.dmac_value = 48'h0200_5E00_0000 | 48'(serial);
  s.dmac_mask = '1;
  return s;
endfunction

// Rule i of the fill has this priority, so the fill runs without shifts.
function automatic logic [PrioW-1:0] fill_prio(int unsigned rule);
  /* verilator no_inline_task */
  return 16'(5000 - 4 * rule);
endfunction

// The whole map is read after each step and must agree with the model's map.
task automatic mac_step(input esn_cmd_t c, input esn_status_e want, inout duration_t stats);
  /* verilator no_inline_task */
  esn_status_e code;
  run_cmd(c, code);
  if (code != want) fail($sformatf("status %0d, wanted %0d for %s", code, want, cmd_text(c)));
  read_columns();
  if (code == StOk) begin
    stats.count++;
    stats.total += last_duration;
    if (last_duration > stats.worst) stats.worst = last_duration;
  end
endtask

task automatic test_mac_evict();
  /* verilator no_inline_task */
  int unsigned first_mac;  // first rule of the fill that lands in a MAC block
  int unsigned freed[$];
  esn_cmd_t    c;
  duration_t   plain;
  duration_t   shifted;
  duration_t   direct;

  start_up();
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  require(NumMacCols < NumCols, "the build has no block without MAC strides");
  first_mac = NumCols - NumMacCols;
  plain = '{0, 0, 0};
  shifted = '{0, 0, 0};
  direct = '{0, 0, 0};

  // FILL
  /* verilator unroll_disable */
  for (int i = 0; i < NumRules; i++) insert_rule(i, fill_prio(i), action_of(i), port_spec(i));
  wait_commands();
  require(code_count[StOk] == NumRules,
          $sformatf("%0d of %0d fill inserts OK", code_count[StOk], NumRules));

  // Keys for every rule and every DMAC rule to come, so the scoreboard sees
  // each evicted and shifted rule while it is copied.
  /* verilator unroll_disable */
  for (int i = 0; i < NumRules; i++) key_list.push_back(gen.key_for_spec(port_spec(i)));
  for (int j = 0; j < 8; j++) key_list.push_back(gen.key_for_spec(dmac_port_spec(j)));
  for (int j = 0; j < 16; j++) key_list.push_back(gen.random_key());
  key_list.shuffle();
  keys.gap_percent = 10;
  sink.ready_percent = 70;
  start_traffic(KeysList);
  run_cycles(200);

  // FREE COLUMNS OUTSIDE THE MAC BLOCKS
  // The first freed column ends its block, so the rule evicted into it needs
  // no shift; the other two leave one and two columns to shift.
  freed = '{BlockCols - 1, 2 * BlockCols - 2, 3 * BlockCols - 3};
  /* verilator unroll_disable */
  foreach (freed[i]) push_when_room(make_cmd(OpDelete, freed[i], 0, 0, any_spec()));
  wait_commands();

  // EVICTIONS
  // Each DMAC rule ranks just above a rule of the MAC block, which is the
  // one evicted, and then takes that rule's column.
  /* verilator unroll_disable */
  foreach (freed[i]) begin
    c = make_cmd(OpInsert, freed[i], fill_prio(first_mac + 10 * i) + 2, action_of(freed[i]),
                 dmac_port_spec(i));
    if (i == 0) mac_step(c, StOk, plain);
    else mac_step(c, StOk, shifted);
  end

  // Every column is used, so a MAC rule is refused even though the MAC
  // block still holds rules without MAC match.
  c = make_cmd(OpModify, first_mac + 40, fill_prio(first_mac + 40), action_of(first_mac + 40) ^ 1,
               dmac_port_spec(3));
  mac_step(c, StMacFull, direct);

  // A modify to a DMAC spec evicts the old version of the same rule.
  push_when_room(make_cmd(OpDelete, 3 * BlockCols - 1, 0, 0, any_spec()));
  wait_commands();
  mac_step(c, StOk, shifted);

  // A deleted DMAC rule leaves a MAC column that the next one takes directly.
  push_when_room(make_cmd(OpDelete, freed[0], 0, 0, any_spec()));
  wait_commands();
  c = make_cmd(OpInsert, freed[0], fill_prio(first_mac + 1) + 2, action_of(freed[0]) ^ 1,
               dmac_port_spec(4));
  mac_step(c, StOk, direct);

  wait_commands();
  run_cycles(300);
  $display("mac_evict: inserts with an eviction and no shift %0d, worst %0d cycles push to status",
           plain.count, plain.worst);
  $display("mac_evict: inserts and modifies with an eviction and shifts %0d, worst %0d cycles",
           shifted.count, shifted.worst);
  $display("mac_evict: inserts into a free MAC column %0d, worst %0d cycles", direct.count,
           direct.worst);
  require(code_count[StMacFull] == 1,
          $sformatf("%0d MAC_FULL statuses, expected 1", code_count[StMacFull]));
  pass();
endtask
