// PREFIX ENGINE TESTS

// FREE STASH ENTRY
// A bit flips in a stash entry that no label uses. Every key then reads a
// bad entry, and the cover scan of an insert with a source prefix fails.
// Once every rule is deleted no label is in use, so no command is left that
// could rewrite the entry. The interface document (Ways back to good parity)
// leaves no bad entry that only a reset clears, so the block must zero it,
// and keys must come back without res_error.
task automatic test_stash_free_flip();
`ifdef ESN_FAULT_INJECT
  localparam int unsigned Rules = 4;
  localparam int unsigned Window = 2000;
  int unsigned      indices[$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  esn_status_e      code;
  int unsigned      entry;
  int unsigned      errors_before;
  int unsigned      keys_before;

  prot_setup();
  /* verilator unroll_disable */
  for (int i = 0; i < Rules; i++) begin
    specs.push_back(ipv4_spec({8'($urandom_range(223, 1)), 24'($urandom)}, 24, 0, 0));
    prios.push_back(random_prio());
  end
  random_indices(Rules, indices);
  load_rules(indices, specs, prios);
  wait_commands();
  entry = StashDepth - 1;
  require(fault.stash_zero(0, entry), $sformatf("source stash entry %0d in use before the flip", entry));

  sink.ready_percent = 80;
  hit_percent = 70;
  start_traffic(KeysMixed);
  run_cycles(300);
  require(error_results == 0, "res_error before the flip");
  model.table_error_allowed = 1;
  fault.inject_stash(0, entry, $urandom_range(31, 8));
  run_cycles(500);

  run_cmd(make_cmd(OpInsert, unused_index(), random_prio(), 32'hA0A0_0005,
                   ipv4_spec({8'($urandom_range(223, 1)), 24'($urandom)}, 24, 0, 0)), code);
  $display("stash_free_flip: insert with a source prefix after the flip: status %0d", code);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    run_cmd(make_cmd(OpDelete, indices[i], 0, 0, '0), code);
    require(code == StOk, $sformatf("delete of rule %0d returned %0d", indices[i], code));
  end
  run_cycles(Window);
  drain();

  errors_before = error_results;
  keys_before = keys_accepted;
  start_traffic(KeysMixed);
  run_cycles(Window);
  drain();
  $display("stash_free_flip: %0d of %0d keys with res_error in the last %0d cycles, stash entry %0d %s",
           error_results - errors_before, keys_accepted - keys_before, Window, entry,
           fault.stash_zero(0, entry) ? "zero" : "not zero");
  require(error_results == errors_before,
          $sformatf("%0d keys got res_error with no rule in place, from a stash entry that no label uses",
                    error_results - errors_before));
  pass();
`else
  $display("stash_free_flip: not run, the fault injection task is not in this build (ESN_FAULT_INJECT)");
  $display("TEST SKIPPED");
  $finish;
`endif
endtask
