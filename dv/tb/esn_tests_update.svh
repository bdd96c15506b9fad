// UPDATE ENGINE SEQUENCES
// Directed cases of the update engine's command sequences. The flips reach
// the reduced build's memories only.
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL

// The label that a bucket slot of the engine holds for a stored prefix, or -1.
function automatic int upd_bucket_label(input int unsigned engine, input logic [AddrW-1:0] stored);
  /* verilator no_inline_task */
  int label;
  label = -1;
  for (int t = 0; t < esn_pfx_pkg::NumTables; t++)
    for (int b = 0; b < NumBuckets; b++)
      for (int s = 0; s < SlotsPerBucket; s++)
        if (slot_of(fault.bucket_image[engine][t][b], s).label != 0 &&
            slot_of(fault.bucket_image[engine][t][b], s).prefix == stored)
          label = slot_of(fault.bucket_image[engine][t][b], s).label;
  return label;
endfunction

// Waits until the update engine's sequencer is in a state, or fails.
task automatic upd_wait_state(input esn_update_pkg::seq_state_e state, input int unsigned limit,
                              input string what);
  /* verilator no_inline_task */
  longint unsigned start;
  start = cycle;
  while (dut.u_update.state_q != state) begin
    if (cycle - start > limit) fail($sformatf("%s: state %s not reached", what, state.name()));
    @(posedge clk);
  end
endtask

// LABEL ENTRY TURNING BAD BETWEEN THE RELEASE CHECK AND THE RELEASE
// A modify checks the label-table entries of the old version's labels before
// it changes anything and releases them after its commit. Here the entry of
// the old SIP label gets one flipped location bit while the column pass runs,
// after the check, so the modify completes. The one fault must leave a way
// back: REBUILD_LABEL with the prefix and the count of the rules that still
// hold the label must give the entry good parity (interface document, Ways
// back to good parity), and the prefix must then delete and insert again.
task automatic test_release_label_flip();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  logic [31:0] address;
  esn_spec_t   shared;
  esn_spec_t   changed;
  int          label;
  int unsigned flip_bit;
  esn_status_e code;
  esn_key_t    k;

  rep_setup();
  address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
  for (int i = 0; i < 2; i++) begin
    shared = ipv4_spec(address, 24, 0, 0);
    shared.sport_lo = 16'(i * 1000);
    specs.push_back(shared);
  end
  for (int i = 0; i < 10; i++) specs.push_back(rep_spec(60));
  rep_load(specs, indices);
  keys.gap_percent = 30;
  for (int i = 0; i < 2000; i++) begin
    k = rep_key_for(20);
    if (chance(40)) k = gen.key_for_spec(specs[pick(2)]);
    key_list.push_back(k);
  end

  fault.snap_buckets();
  label = upd_bucket_label(0, {96'b0, address});
  require(label > 0, "the shared prefix is in no bucket slot");
  model.set_label(0, shared, label);
  start_traffic(KeysList);
  run_cycles(300);

  // the first rule leaves the shared prefix, the second keeps it
  changed = specs[0];
  changed.sip_mask = '0;
  changed.sip_value = '0;
  push_when_room(rep_cmd(OpModify, indices[0], changed, '0));
  upd_wait_state(esn_update_pkg::SeqPass, 20000, "modify of the first rule");
  flip_bit = $urandom_range(11, 4);
  $display("%s: label %0d entry bit %0d flipped during the column pass", test_name, label,
           flip_bit);
  rep_flip_label_entry(0, label, flip_bit);
  wait_commands();
  model.note_label_entry_flip(0, label);

  repair_cmd(rep_cmd(OpRebuildLabel, 0, shared, rep_target(SipLabelTable, 0, label)), code);
  require(code == StOk, $sformatf("REBUILD_LABEL of the flipped entry returned %0d", code));
  rep_plain_cmd(make_cmd(OpDelete, indices[1], 0, 0, any_spec()), StOk,
                "delete of the rule that kept the prefix");
  shared.dport_hi = 16'd1023;
  rep_plain_cmd(make_cmd(OpInsert, indices[1], random_prio(), action_of(indices[1]), shared), StOk,
                "insert of the prefix again");
  rep_plain_cmd(make_cmd(OpDelete, indices[1], 0, 0, any_spec()), StOk,
                "delete of the prefix again");
  $display("%s: ends at cycle %0d", test_name, cycle);
  pass();
endtask

// TEST DISPATCH
task automatic run_update_test(input string name, output bit found);
  found = 1;
  case (name)
    "release_label_flip": `ESN_RUN_TEST(test_release_label_flip)
    default: found = 0;
  endcase
endtask

`else
task automatic run_update_test(input string name, output bit found);
  found = 0;
endtask
`endif
`else
task automatic run_update_test(input string name, output bit found);
  found = 0;
endtask
`endif
