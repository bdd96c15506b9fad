// PREFIX ENGINE TESTS

// The label of the bucket slot of the source engine that holds an IPv4
// prefix, or -1.
`ifdef ESN_FAULT_INJECT
task automatic pfx_source_label(input logic [31:0] address, output int label);
  /* verilator no_inline_task */
  logic [AddrW-1:0] stored;
  stored = {96'b0, address};
  label = -1;
  fault.snap_buckets();
  /* verilator unroll_disable */
  for (int t = 0; t < esn_pfx_pkg::NumTables; t++) begin
    /* verilator unroll_disable */
    for (int b = 0; b < NumBuckets; b++) begin
      /* verilator unroll_disable */
      for (int s = 0; s < SlotsPerBucket; s++) begin
        if (slot_of(fault.bucket_image[0][t][b], s).label != 0 &&
            slot_of(fault.bucket_image[0][t][b], s).prefix == stored)
          label = slot_of(fault.bucket_image[0][t][b], s).label;
      end
    end
  end
endtask
`endif

// FREE STASH ENTRY
// A bit flips in a stash entry that no label uses. Every key then reads a
// bad entry, and the cover scan of an insert with a source prefix fails.
// Once every rule is deleted no label is in use, so no command is left that
// could rewrite the entry. The interface document (Ways back to good parity)
// leaves no bad entry that only a reset clears, so the block must zero it,
// and keys must come back without res_error.
task automatic test_stash_free_flip();
  /* verilator no_inline_task */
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

// LABEL ENTRY TURNING BAD DURING A MODIFY
// Two rules share a /24 source prefix, so its label has a count of 2. One of
// them is modified to another source prefix. The modify reads the label's
// entry before it changes anything and releases the label after its commit,
// and a location bit of the entry flips during the column pass in between.
// One rule then holds the label, and REBUILD_LABEL, which counts the rules
// that hold it, must restore the entry (interface document, Ways back to
// good parity), after which the last rule can be deleted.
task automatic test_release_window();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  esn_spec_t        specs[$];
  int unsigned      indices[$];
  logic [31:0]      address;
  esn_spec_t        shared;
  esn_cmd_t         c;
  int               label;
  int unsigned      flip_bit;
  esn_status_e      code;

  rep_setup();
  address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
  /* verilator unroll_disable */
  for (int i = 0; i < 2; i++) begin
    shared = ipv4_spec(address, 24, 0, 0);
    shared.sport_lo = 16'(i * 1000);
    specs.push_back(shared);
  end
  /* verilator unroll_disable */
  for (int i = 0; i < 6; i++) specs.push_back(rep_spec(60));
  rep_load(specs, indices);

  pfx_source_label(address, label);
  require(label > 0, "the shared prefix is in no bucket slot");
  model.set_label(0, shared, label);
  /* verilator unroll_disable */
  for (int i = 0; i < 3000; i++) key_list.push_back(rep_key_for(20));
  start_traffic(KeysList);
  run_cycles(300);

  // a bucket bit of the location, during the modify's column pass
  c = make_cmd(OpModify, indices[0], model.rules[indices[0]].prio, model.rules[indices[0]].action,
               ipv4_spec(address ^ 32'h0001_0000, 24, 0, 0));
  push_when_room(c);
  while (dut.u_update.state_q != esn_update_pkg::SeqPass) @(posedge clk);
  flip_bit = 6 + $urandom_range(BucketW - 1, 0);
  $display("%s: label %0d entry bit %0d flipped during the modify of rule %0d", test_name, label,
           flip_bit, indices[0]);
  rep_flip_label_entry(0, label, flip_bit);
  wait_commands();
  if (!fault.off) begin
    model.note_label_entry_flip(0, label);
    rep_wait_head(err_word(SipLabelTable, label, 0), 20000, "label entry flipped in the modify");
  end

  $display("%s: REBUILD_LABEL of label %0d, which rule %0d alone holds", test_name, label,
           indices[1]);
  repair_cmd(rep_cmd(OpRebuildLabel, 0, shared, rep_target(SipLabelTable, 0, label)), code);
  require(code == (fault.off ? StMismatch : StOk),
          $sformatf("REBUILD_LABEL of label %0d returned %0d", label, code));
  rep_plain_cmd(make_cmd(OpDelete, indices[1], 0, 0, any_spec()), StOk,
                "delete of the last rule that holds the label");
  run_cycles(2000);
  pass();
`else
  $display("release_window: not run, the fault injection task is not in this build (ESN_FAULT_INJECT)");
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// BAD ENTRY ON A CUCKOO PATH
// The shared buckets of the source engine are filled so that a new A prefix
// needs one move. As the move starts, after the insert's path search, a
// label bit flips in the entry that is about to move. A slot with bad
// parity is never moved or overwritten (architecture document, Free slots
// and parity), so the entry must stay and keep flagging its keys, and no
// key of its prefix may lose its rule without res_error.
task automatic test_cuckoo_move_flip();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  cuckoo_set_t      set;
  int unsigned      movable[$];
  cuckoo_prefix_t   p;
  cuckoo_prefix_t   moving;
  esn_status_e      code;
  int unsigned      group;
  int unsigned      table_index;
  int unsigned      bucket;
  int unsigned      slot;
  int               found;
  logic [AddrW-1:0] value;

  cuckoo_setup();
  errors_allowed = 1;
  model.table_error_allowed = 1;
  set = cuckoo_new_set(0, 0, 24);
  cuckoo_fill_shared(set, 2, movable);
  p = cuckoo_fresh(set, "A");

  // The prefix manager's checker stops the run at the write that loses the
  // moving prefix, so it is held off here and the keys show the effect.
  $assertoff(0, dut.g_engine[0].u_pfxmgr.u_esn_pfxmgr_checker.a_entry_kept);
  fork
    run_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)), code);
    begin
      @(posedge clk iff dut.g_engine[0].u_pfxmgr.move_start);
      group = int'(dut.g_engine[0].u_pfxmgr.group_sel_q);
      table_index = group * 2 + int'(dut.g_engine[0].u_pfxmgr.u_take.path_parent_table);
      bucket = int'(dut.g_engine[0].u_pfxmgr.u_take.path_parent_bucket);
      slot = int'(dut.g_engine[0].u_pfxmgr.u_take.path_node_slot);
      fault.snap_buckets();
      value = slot_of(fault.bucket_image[0][table_index][bucket], slot).prefix;
      fault.inject_bucket(0, table_index, bucket, slot, 1);
    end
  join
  found = -1;
  /* verilator unroll_disable */
  foreach (cuckoo_live[i]) if (cuckoo_live[i].value == value) found = i;
  require(found >= 0, $sformatf("the moving entry %h is no live prefix", value));
  moving = cuckoo_live[found];
  $display("cuckoo_move_flip: insert of an A prefix gave %0d, kind %s rule %0d moved from table %0d bucket %0d slot %0d with a flipped label bit",
           code, string'(moving.kind), moving.rule, table_index, bucket, slot);

  // keys of the moved prefix, after the insert
  key_list.delete();
  /* verilator unroll_disable */
  repeat (200) key_list.push_back(cuckoo_key(moving));
  start_traffic(KeysList, key_list.size());
  wait_keys_sent();
  drain();
  pass();
`else
  $display("cuckoo_move_flip: not run, the fault injection task is not in this build (ESN_FAULT_INJECT)");
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// LABEL-TABLE ENTRY AND THE SCRUB
// The scrub reads every table entry in turn in cycles with no key and no
// command (interface document, Interrupt and error log), so a flipped bit
// in the label-table entry of a prefix in use must reach the error log
// without a command that reads the entry. No key and no command runs here
// after the flip, for six rounds of the 512 scrub rows.
task automatic test_label_scrub();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  localparam int unsigned Rounds = 6;
  esn_spec_t        specs[$];
  int unsigned      indices[$];
  logic [31:0]      address;
  logic [31:0]      value;
  int               label;
  int unsigned      flip_bit;

  rep_setup();
  address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
  specs.push_back(ipv4_spec(address, 24, 0, 0));
  /* verilator unroll_disable */
  for (int i = 0; i < 3; i++) specs.push_back(rep_spec(60));
  rep_load(specs, indices);

  pfx_source_label(address, label);
  require(label > 0, "the source prefix is in no bucket slot");
  run_cycles(200);
  host.read(RegErrInfo, value);
  require(!value[31], $sformatf("ERR_INFO 0x%08h before the flip", value));

  flip_bit = $urandom_range(RepLabelEntryW - 1, 0);
  $display("%s: label %0d entry bit %0d flipped", test_name, label, flip_bit);
  rep_flip_label_entry(0, label, flip_bit);
  if (!fault.off) model.note_label_entry_flip(0, label);
  run_cycles(Rounds * 512);
  host.read(RegErrInfo, value);
  $display("%s: ERR_INFO 0x%08h after %0d idle cycles", test_name, value, Rounds * 512);
  if (!fault.off)
    require(value == err_word(SipLabelTable, label, 0),
            $sformatf("the flipped label-table entry of label %0d was not logged, ERR_INFO 0x%08h",
                      label, value));
  pass();
`else
  $display("label_scrub: not run, the fault injection task is not in this build (ESN_FAULT_INJECT)");
  $display("TEST SKIPPED");
  $finish;
`endif
endtask
