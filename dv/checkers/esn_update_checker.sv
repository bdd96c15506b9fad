// Command, status and slot-order properties of the update engine.
module esn_update_checker
  import esn_pkg::*;
  import esn_update_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input esn_cmd_t      host_update_cmd,
    input logic          host_update_cmd_valid,
    input logic          update_host_cmd_ready,
    input esn_sts_t      update_host_sts,
    input logic          update_host_sts_valid,
    input logic          host_update_sts_ready,
    input esn_slot_req_t update_intake_req,
    input logic          intake_update_grant,
    input logic [NumEngines-1:0] update_pfxmgr_grant,
    input esn_vmap_eth_ctl_t update_vmap_eth_ctl,
    input esn_vmap_proto_ctl_t update_vmap_proto_ctl,
    input logic          intake_adv,
    input esn_slot_t [NumStages-1:0] intake_slot,
    input esn_target_t   update_repair_target,
    input esn_pass_t     update_pass,
    input seq_state_e    state_q,
    input logic [ColW-1:0] move_source,
    input logic [BlockCols-1:0] resolve_update_block_bad
);

  // COMMAND TRACKING
  logic            pop;
  logic            push;
  logic            granted_pass;
  logic            granted_valid;
  logic            open_q;  // a popped command has no status yet
  logic [SeqW-1:0] seq_q;
  logic            pass_open_q;  // column pass started and not finished

  assign pop = host_update_cmd_valid && update_host_cmd_ready;
  assign push = update_host_sts_valid && host_update_sts_ready;
  assign granted_pass = intake_update_grant && update_intake_req.valid &&
      (update_intake_req.uop == UopPass);
  assign granted_valid = intake_update_grant && update_intake_req.valid &&
      (update_intake_req.uop == UopValid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      seq_q <= '0;
      pass_open_q <= 1'b0;
    end else begin
      if (pop) begin
        open_q <= 1'b1;
        seq_q  <= host_update_cmd.seq;
      end else if (push) begin
        open_q <= 1'b0;
      end
      if (granted_pass) begin
        pass_open_q <= (update_intake_req.arg != SlotArgW'(PassSteps - 1));
      end
    end
  end

  // STATUS PER COMMAND
  a_pop_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !open_q);

  a_status_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) update_host_sts_valid |-> open_q);

  a_status_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_host_sts_valid |-> (update_host_sts.seq == seq_q));

  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_host_sts_valid && !host_update_sts_ready) |=>
      (update_host_sts_valid && $stable(
      update_host_sts
  )));

  // REPAIR AND HEAL SLOTS
  // The posted target and pass operand hold while a repair or heal slot is on
  // its way to the tables, and a rebuild write follows a read whose compare
  // has settled (the read slot has reached stage 8).
  logic repair_in_flight;
  logic compare_ready_q;
  logic granted_repair_write;
  logic granted_repair_read;

  always_comb begin
    repair_in_flight = 1'b0;
    for (int stage = 0; stage <= StageStrideCheck; stage++) begin
      if ((intake_slot[stage].kind == SlotUpdate) &&
          (intake_slot[stage].uop inside {UopRepAcc, UopRepWrite, UopHeal})) begin
        repair_in_flight = 1'b1;
      end
    end
  end

  assign granted_repair_write = intake_update_grant && update_intake_req.valid &&
      (update_intake_req.uop == UopRepWrite) && update_intake_req.arg[0];
  assign granted_repair_read = intake_update_grant && update_intake_req.valid &&
      (update_intake_req.uop == UopRepWrite) && !update_intake_req.arg[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_ready_q <= 1'b0;
    end else if (granted_repair_write || granted_repair_read) begin
      compare_ready_q <= 1'b0;
    end else if ((intake_slot[StageMetaSelect].kind == SlotUpdate) &&
                 (intake_slot[StageMetaSelect].uop == UopRepWrite) &&
                 !intake_slot[StageMetaSelect].arg[0]) begin
      compare_ready_q <= 1'b1;
    end
  end

  a_repair_target_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_in_flight |=> $stable(update_repair_target) && $stable(update_pass))
  else $fatal(1, "repair target or pass operand changed under a repair or heal slot");

  // In the dual-lane build the action store heals its entry at stage 11 from
  // the posted target, so the target holds until a heal slot has left it.
  if (NumLanes > 1) begin : g_copy_heal
    logic heal_in_flight;

    always_comb begin
      heal_in_flight = 1'b0;
      for (int stage = 0; stage <= StageActionRead; stage++) begin
        if ((intake_slot[stage].kind == SlotUpdate) && (intake_slot[stage].uop == UopHeal)) begin
          heal_in_flight = 1'b1;
        end
      end
    end

    a_heal_target_held :
    assert property (@(posedge clk) disable iff (!rst_n) heal_in_flight |=> $stable(
        update_repair_target
    ))
    else $fatal(1, "repair target changed under a heal slot");
  end

  a_repair_write_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n) granted_repair_write |-> compare_ready_q)
  else $fatal(1, "rebuild write granted before its compare settled");

  // VALUE MAP TAKES
  // A take is written into the map in the cycle after its pulse, so nothing
  // else may reach the maps in that cycle.
  logic map_take;
  logic map_pulse;

  assign map_take = update_vmap_eth_ctl.take || update_vmap_proto_ctl.take;
  assign map_pulse = map_take || update_vmap_eth_ctl.drop || update_vmap_proto_ctl.drop;

  a_map_quiet_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) map_take |=> !map_pulse)
  else $fatal(1, "value-map take or drop in the cycle after a take");

  // POSTED PASS OPERAND
  // The strides register their own copy of the copy operands, so the pass
  // operand must hold from before a pass slot is granted until it has left
  // stage 6.
  logic pass_in_flight;

  always_comb begin
    pass_in_flight = update_intake_req.valid && (update_intake_req.uop == UopPass);
    for (int stage = 0; stage <= StageStrideCheck; stage++) begin
      if ((intake_slot[stage].kind == SlotUpdate) && (intake_slot[stage].uop == UopPass)) begin
        pass_in_flight = 1'b1;
      end
    end
  end

  a_pass_operand_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_in_flight |=> $stable(update_pass))
  else $fatal(1, "pass operand changed under a pass slot");

  // PLACEMENT
  // The moved column's metadata is read in the cycle after SeqShiftStart,
  // when the read port has caught up with the walk. A column whose entry
  // reads bad then is never copied: the command posts TABLE_ERROR next.
  logic shift_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_read_q <= 1'b0;
    end else begin
      shift_read_q <= (state_q == SeqShiftStart);
    end
  end

  a_shift_source_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shift_read_q && resolve_update_block_bad[move_source[BlockColW-1:0]]) |->
      ##2 (update_host_sts_valid && (update_host_sts.code == StTableError)))
  else $fatal(1, "a shift goes on to copy column %0d, whose metadata read bad", move_source);

  // Only a TABLE_ERROR found after the first move (a moved column's metadata,
  // the placement after an eviction, or the cover vector) follows passes.
  a_refused_no_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_host_sts_valid && !(update_host_sts.code inside {StOk, StTableError})) |->
      ((update_host_sts.passes == '0) && !update_host_sts.evicted))
  else $fatal(1, "a refused command posted %0d column passes", update_host_sts.passes);

  // An eviction flag stands for a finished move of the evicted rule, which
  // ran a column pass.
  a_evicted_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_host_sts_valid && update_host_sts.evicted) |-> (update_host_sts.passes != '0))
  else $fatal(1, "eviction flag posted without a column pass");

  // SLOT ORDER
  a_commit_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) granted_valid |-> !pass_open_q);

  a_pass_steps_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (granted_pass && pass_open_q) |->
      (update_intake_req.arg != '0));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_intake_req.valid && !intake_update_grant) |=>
      (update_intake_req.valid && $stable(
      update_intake_req
  )));

  // PREFIX MANAGER SLOTS
  // A manager's request is passed on from a register and its grant returned
  // from one, a cycle after the intake's grant. The granted request is not
  // offered again while the manager still holds it.
  logic granted_pfx;

  assign granted_pfx = intake_update_grant && update_intake_req.valid &&
      (update_intake_req.uop inside {UopPfxRead, UopPfxWrite, UopPfxProbe, UopPfxScan,
                                     UopRowRead, UopRowWrite});

  a_pfx_grant_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_pfx |=> ($countones(update_pfxmgr_grant) == 1))
  else $fatal(1, "a prefix manager slot was granted without its grant a cycle later");

  a_pfx_grant_only_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|update_pfxmgr_grant) |-> $past(granted_pfx))
  else $fatal(1, "a prefix manager grant without a granted slot");

  a_pfx_request_not_offered_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_pfx |=> !update_intake_req.valid [* 2])
  else $fatal(1, "a granted prefix manager request was offered again");

endmodule

bind esn_update esn_update_checker u_update_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_update_cmd      (host_update_cmd),
    .host_update_cmd_valid(host_update_cmd_valid),
    .update_host_cmd_ready(update_host_cmd_ready),
    .update_host_sts      (update_host_sts),
    .update_host_sts_valid(update_host_sts_valid),
    .host_update_sts_ready(host_update_sts_ready),
    .update_intake_req    (update_intake_req),
    .intake_update_grant  (intake_update_grant),
    .update_pfxmgr_grant  (update_pfxmgr_grant),
    .update_vmap_eth_ctl  (update_vmap_eth_ctl),
    .update_vmap_proto_ctl(update_vmap_proto_ctl),
    .intake_adv           (intake_adv),
    .intake_slot          (intake_slot),
    .update_repair_target (update_repair_target),
    .update_pass          (update_pass),
    .state_q              (state_q),
    .move_source          (move_source),
    .resolve_update_block_bad(resolve_update_block_bad)
);
