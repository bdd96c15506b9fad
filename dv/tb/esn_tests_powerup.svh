// POWER-UP STATE

// Stage 3 of both prefix engines starts with a stash hit of label 0 in every
// lane, which no slot reads before the first advance. The block must leave
// reset with no assertion failing, stay quiet while idle and then look up.
task automatic test_powerup_stale_stash();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      indices[$];
  int unsigned      ready_after;
  bit               released;
  bit               loaded;

  // LOAD STAGE 3 IN RESET
  for (int engine = 0; engine < NumEngines; engine++) fault.load_stash_stage3(engine);
  require(!rst_n, "rst_n rose before stage 3 was loaded");

  // The intake does not advance in reset, so the loaded state must still
  // stand when the engines leave reset.
  released = 0;
  loaded = 0;
  fork
    begin
      wait (dut.g_engine[0].u_pfx.rst_n === 1'b1);
      loaded = fault.stash_stage3_loaded(0) && fault.stash_stage3_loaded(1);
      released = 1;
    end
  join_none

  // LEAVE RESET
  apply_reset(4, ready_after);
  require(ready_after <= InitLimit,
          $sformatf("key_ready rose %0d cycles after reset, limit %0d", ready_after, InitLimit));
  require(released, "the prefix engines did not leave reset");
  require(loaded, "stage 3 of a prefix engine lost its loaded stash hits before reset ended");

  // IDLE
  repeat (200) begin
    @(posedge clk);
    if (res_valid || irq || bvalid || rvalid)
      fail("an output rose with nothing on the inputs after reset");
  end
  host.max_delay = 2;
  poller_on = 1;

  // LOOKUP SANITY
  set_default_action(32'hDEF0_0000 | seed[15:0]);
  specs.push_back(ipv4_spec(32'hC0A8_0100, 24, 32'h0A00_0000, 8));
  specs.push_back(ipv6_spec({32'h2001_0DB8, 96'h0}, 48, '0, 0));
  prios.push_back(16'd200);
  prios.push_back(16'd100);
  indices.push_back(5);
  indices.push_back(9);
  load_rules(indices, specs, prios);
  wait_commands();
  require(code_count[StOk] == 2, $sformatf("%0d of 2 inserts OK", code_count[StOk]));
  key_list.push_back(gen.key_for_spec(specs[0]));
  key_list.push_back(gen.key_for_spec(specs[1]));
  key_list.push_back(ipv4_key(32'hC0A8_0200, 32'h0B00_0001));
  lane_percent = 100;
  start_traffic(KeysList, 4 * key_list.size());
  wait_keys_sent();
  drain();
  /* verilator unroll_disable */
  foreach (indices[i])
    require(rule_hits[indices[i]] > 0, $sformatf("rule %0d never hit", indices[i]));
  require(model_misses > 0, "no miss seen");
  pass();
`else
  fail("the fault injector is not in this build (ESN_FAULT_INJECT)");
`endif
endtask

// TEST DISPATCH
task automatic run_powerup_test(input string name, output bit found);
  found = 1;
  case (name)
    "powerup_stale_stash": `ESN_RUN_TEST(test_powerup_stale_stash)
    default: found = 0;
  endcase
endtask
