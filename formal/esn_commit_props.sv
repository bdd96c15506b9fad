// Formal harness for the column passes and commits of the update engine and the valid mask.
module esn_commit_props
  import esn_pkg::*;
  import esn_update_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 intake_adv,
    input esn_slot_t                            slot_other,  // slot issued without a grant
    input logic                                 grant_pick,
    input logic                                 intake_init_done,
    input esn_cmd_t                             host_update_cmd,
    input logic                                 host_update_cmd_valid,
    input logic                                 host_update_sts_ready,
    input esn_pm_sts_t         [NumEngines-1:0] pfxmgr_update_sts,
    input esn_slot_req_t       [NumEngines-1:0] pfxmgr_update_req,
    input esn_vmap_eth_sts_t                    vmap_update_eth_sts,
    input esn_vmap_proto_sts_t                  vmap_update_proto_sts,
    input esn_col_info_t       [ BlockCols-1:0] resolve_update_block_info,
    input logic                [ BlockCols-1:0] resolve_update_block_bad,
    input esn_act_rsp_t                         action_update_act_rsp,
    input esn_count_rsp_t                       action_update_count_rsp,
    input esn_err_rpt_t                         scrub_update_logged,
    input esn_err_rpt_t                         scrub_update_heal_req,
    input esn_err_rpt_t                         scrub_update_popped,
    input esn_heal_sts_t                        bvmem_update_heal_sts,
    input esn_heal_sts_t                        range_update_heal_sts,
    input esn_heal_sts_t [NumEngines-1:0]       pfx_update_heal_sts,
    input esn_heal_sts_t                        action_update_heal_sts,
    input logic                                 bvmem_update_repair_ok,
    input logic                                 range_update_repair_ok,
    input logic                [   NumCols-1:0] bvmem_resolve_match_s6,
    input logic                                 bvmem_resolve_error_s6,
    input logic                [   NumCols-1:0] range_resolve_match_s6,
    input logic                                 range_resolve_error_s6,
    input logic                                 vmap_resolve_error_s2,
    input logic                [NumEngines-1:0] pfx_resolve_error_s4,
    input logic                [      ColW-1:0] host_resolve_column,
    input logic                [      ColW-1:0] track_column  // free choice of the column to follow
);

  localparam int unsigned StepW = $clog2(PassSteps);
  localparam int unsigned ColIndexW = $clog2(NumCols);

  esn_slot_t           [ NumStages-1:0] intake_slot;
  logic                [ NumStages-1:0] slot_issued;
  logic                                 slot_parity;
  esn_slot_t                            slot_issue;
  logic                                 intake_update_grant;
  logic                                 update_host_cmd_ready;
  esn_sts_t                             update_host_sts;
  logic                                 update_host_sts_valid;
  logic                                 update_host_busy;
  esn_slot_req_t                        update_intake_req;
  esn_pm_cmd_t         [NumEngines-1:0] update_pfxmgr_cmd;
  logic                [NumEngines-1:0] update_pfxmgr_grant;
  esn_vmap_eth_ctl_t                    update_vmap_eth_ctl;
  esn_vmap_proto_ctl_t                  update_vmap_proto_ctl;
  esn_pass_t                            update_pass;
  esn_commit_t                          update_resolve_commit;
  esn_meta_t                            update_resolve_meta;
  esn_act_wr_t                          update_action_wr;
  logic                [    BlockW-1:0] update_resolve_block;
  esn_meta_rpt_t                        update_resolve_meta_rpt;
  esn_err_rpt_t                         update_scrub_err;
  esn_target_t                          update_repair_target;
  esn_err_rpt_t                         update_scrub_healed;
  logic                [   NumCols-1:0] update_written;
  logic                                 update_repair_clear;
  logic                [   NumCols-1:0] resolve_valid;
  esn_err_rpt_t                         resolve_scrub_err;
  esn_col_info_t       [ BlockCols-1:0] resolve_block_info;  // left open, placement reads free data
  logic                [ BlockCols-1:0] resolve_block_bad;
  esn_col_info_t                        resolve_host_column_info;
  esn_lookup_t                          resolve_lookup_s11;
  esn_lookup_t                          resolve_lookup_s12;

  // INTAKE
  // A held request is granted on any advance of a matching parity. Every
  // other slot is a key or an idle slot.
  assign intake_update_grant = grant_pick && intake_adv && update_intake_req.valid
      && (!update_intake_req.parity_en || update_intake_req.parity == slot_parity);

  always_comb begin
    slot_issue = slot_other;
    if (intake_update_grant) begin
      slot_issue = '0;
      slot_issue.kind = SlotUpdate;
      slot_issue.uop = update_intake_req.uop;
      slot_issue.engine = update_intake_req.engine;
      slot_issue.arg = update_intake_req.arg;
    end else if (slot_other.kind != SlotKey) begin
      slot_issue.kind = SlotIdle;
    end
  end

  esn_slot_line u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .intake_adv (intake_adv),
      .slot_issue (slot_issue),
      .intake_slot(intake_slot),
      .slot_issued(slot_issued),
      .slot_parity(slot_parity)
  );

  // UNITS
  esn_update u_update (.*);

  esn_resolve u_resolve (
      .*,
      .resolve_update_block_info(resolve_block_info),
      .resolve_update_block_bad (resolve_block_bad)
  );

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The prefix managers ask only for label-row and prefix-engine slots.
  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      assume (pfxmgr_update_req[engine].uop >= UopRowRead
          && pfxmgr_update_req[engine].uop <= UopPfxScan);
    end
  end

  logic [ColW-1:0] track_column_q;

  always_ff @(posedge clk) track_column_q <= track_column;

  always_comb begin
    if (started_q) assume (track_column == track_column_q);
  end

  // PASS PROGRESS OF THE TRACKED COLUMN
  // The pass is finished once its steps have left stage 5 in order, the last
  // one included, with no step of another pass in between.
  logic pass_s5;
  logic commit_s6;
  logic [StepW-1:0] pass_step;
  logic open_q;
  logic finished_q;
  logic [StepW-1:0] next_step_q;

  assign pass_s5 = intake_adv && intake_slot[StageStrideRead].kind == SlotUpdate
      && intake_slot[StageStrideRead].uop == UopPass;
  assign commit_s6 = intake_adv && intake_slot[StageStrideCheck].kind == SlotUpdate
      && intake_slot[StageStrideCheck].uop == UopValid;
  assign pass_step = intake_slot[StageStrideRead].arg[StepW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      finished_q <= 1'b0;
      next_step_q <= '0;
    end else if (pass_s5) begin
      if (update_pass.column != track_column) begin
        open_q <= 1'b0;
        if (open_q) finished_q <= 1'b0;
      end else if (pass_step == '0) begin
        open_q <= 1'b1;
        finished_q <= 1'b0;
        next_step_q <= StepW'(1);
      end else if (open_q && pass_step == next_step_q) begin
        next_step_q <= next_step_q + 1'b1;
        if (pass_step == StepW'(PassSteps - 1)) begin
          open_q <= 1'b0;
          finished_q <= 1'b1;
        end
      end else begin
        open_q <= 1'b0;
        finished_q <= 1'b0;
      end
    end
  end

  // PASS TARGETS
  // Placement keeps pass targets out of the valid mask. It reads free block
  // metadata here, so this is assumed, and checked in simulation.
  logic pass_target_valid;

  assign pass_target_valid = update_pass.column < ColW'(NumCols)
      && resolve_valid[update_pass.column[ColIndexW-1:0]];

  always_comb begin
    if (rst_n && pass_s5) assume (!pass_target_valid);
  end

  // RUNNING COMMAND
  logic [OpcodeW-1:0] opcode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opcode_q <= '0;
    end else if (host_update_cmd_valid && update_host_cmd_ready) begin
      opcode_q <= host_update_cmd.opcode;
    end
  end

  // MASK HISTORY OF THE TRACKED COLUMN
  logic track_in_mask;
  logic track_valid;
  logic commit_sets_track;
  logic commit_clears_track;
  logic sets_track_q;
  logic clears_track_q;

  assign track_in_mask = track_column < ColW'(NumCols);
  assign track_valid = track_in_mask && resolve_valid[track_column[ColIndexW-1:0]];
  assign commit_sets_track = commit_s6 && update_resolve_commit.set_en
      && update_resolve_commit.set_column == track_column;
  assign commit_clears_track = commit_s6 && update_resolve_commit.clear_en
      && update_resolve_commit.clear_column == track_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_track_q <= 1'b0;
      clears_track_q <= 1'b0;
    end else begin
      sets_track_q <= commit_sets_track;
      clears_track_q <= commit_clears_track && !commit_sets_track;
    end
  end

  // PROPERTIES
  // The valid mask holds a column only once the last pass of that column has
  // finished. A commit sets a column only after that pass, the commit of a
  // modify or a move clears the old column in the same slot, and both bits
  // change on the clock edge that takes the slot out of stage 6.
  a_valid_after_pass : assert property (@(posedge clk)
      !rst_n || !track_valid || (finished_q && !open_q));
  a_commit_after_pass : assert property (@(posedge clk)
      !rst_n || !commit_sets_track || (finished_q && !open_q));
  a_move_both_bits : assert property (@(posedge clk)
      !rst_n || !(commit_s6 && (opcode_q == OpModify || opcode_q == OpMove))
      || (update_resolve_commit.set_en && update_resolve_commit.clear_en));
  a_commit_flip : assert property (@(posedge clk)
      !rst_n || !track_in_mask
      || ((!sets_track_q || track_valid) && (!clears_track_q || !track_valid)));

  // INDUCTION INVARIANTS
  // The sequencer, the slot line and the tracker agree on where the current
  // pass stands. None of these is part of the claim.
  seq_state_e state;
  logic [OpcodeW-1:0] opcode;
  logic in_pass_tail;  // from the first pass step to the commit request
  logic in_place_flow;
  logic flow_ok;

  assign state = u_update.state_q;
  assign opcode = u_update.cmd_q.opcode;
  assign in_pass_tail = state == SeqPass || state == SeqActRead || state == SeqActWait
      || state == SeqActWrite || state == SeqMeta || state == SeqCountClear;
  assign in_place_flow = in_pass_tail || state == SeqPlace || state == SeqEvictPlace
      || state == SeqShiftStart || state == SeqShiftCheck || state == SeqShiftRead
      || state == SeqShiftWrite || state == SeqShiftDone;

  // opcodes each state can run
  always_comb begin
    flow_ok = 1'b1;
    if (in_place_flow) begin
      flow_ok = opcode == OpInsert || opcode == OpModify || opcode == OpMove;
    end
    unique case (state)
      SeqMap, SeqPmCheck: begin
        flow_ok = opcode == OpInsert || opcode == OpModify || opcode == OpRepairRule
            || opcode == OpRebuildRule;
      end
      SeqPmLabelCheck, SeqTake, SeqPmAcquire: begin
        flow_ok = opcode == OpInsert || opcode == OpModify;
      end
      SeqPmReleaseCheck: begin
        flow_ok = opcode == OpModify || opcode == OpDelete;
      end
      SeqPmCover: begin
        flow_ok = opcode == OpInsert || opcode == OpModify || opcode == OpRepairRule;
      end
      SeqCountClear: begin
        flow_ok = opcode == OpInsert;
      end
      SeqCommit, SeqDrain: begin
        flow_ok = opcode == OpInsert || opcode == OpModify || opcode == OpMove
            || opcode == OpDelete;
      end
      SeqRepMeta, SeqRepLabels: begin
        flow_ok = opcode == OpRepairRule;
      end
      SeqRbScan: begin
        flow_ok = opcode == OpRebuildRule;
      end
      default: begin
      end
    endcase
  end

  // slot request of the current state
  logic request_ok;

  assign request_ok = !u_update.req_q.valid || (u_update.u_slot.slot_state
      && u_update.req_q.uop == u_update.u_slot.slot_next.uop
      && (state != SeqPass || u_update.req_q.arg == SlotArgW'(u_update.step_q)));

  // placement search pipeline, empty outside a search and nothing behind its last block
  logic search_idle;
  logic search_order_ok;

  assign search_idle = !u_update.u_place.issue_q && !u_update.u_place.valid_r_q
      && !u_update.u_place.valid_a_q && !u_update.u_place.valid_p_q
      && !u_update.u_place.valid_b_q && !u_update.u_place.valid_c_q
      && !u_update.u_place.finish_q && !u_update.place_done;

  always_comb begin
    logic [7:0] token;
    logic [7:0] last;
    token = {u_update.place_done, u_update.u_place.finish_q, u_update.u_place.valid_c_q,
             u_update.u_place.valid_b_q, u_update.u_place.valid_p_q,
             u_update.u_place.valid_a_q, u_update.u_place.valid_r_q, u_update.u_place.issue_q};
    last = {u_update.place_done, u_update.u_place.finish_q, u_update.u_place.cost_c_q.last,
            u_update.u_place.near_b_q.last, u_update.u_place.last_p_q,
            u_update.u_place.last_a_q, u_update.u_place.last_r_q, 1'b0};
    search_order_ok = 1'b1;
    for (int stage = 1; stage < 8; stage++) begin
      if (last[stage]) begin
        search_order_ok &= token[stage] && ((token & ((8'd1 << stage) - 8'd1)) == '0);
      end
    end
  end

  logic in_search;
  logic walk_ok;

  assign in_search = state == SeqPlace || state == SeqEvictPlace;
  assign walk_ok = (!u_update.u_place.evict_step_q || u_update.u_place.evict_walk_q)
      && (!u_update.shift_q || (in_place_flow || state == SeqCommit || state == SeqDrain
      || (state == SeqStatus && u_update.entered_q)) && opcode != OpDelete)
      && (!(state == SeqShiftStart || state == SeqShiftCheck || state == SeqShiftRead
      || state == SeqShiftWrite) || u_update.shift_q)
      && (state != SeqShiftDone || !u_update.shift_q)
      && (state != SeqPlace || !u_update.u_seq.place_started_q || !u_update.u_place.other_q)
      && (state != SeqEvictPlace || !u_update.u_seq.place_started_q || u_update.u_place.other_q)
      && (state != SeqPlace || u_update.shift_q == (u_update.place_done && u_update.place_shift))
      && (state != SeqPlace || !u_update.place_done || !u_update.place_shift
      || (u_update.place_status == StOk && !u_update.place_evict_ready))
      && (state != SeqEvictPlace
      || u_update.shift_q == (u_update.place_done && u_update.place_status == StOk));

  // pass and commit slots in the line, oldest first
  logic [NumStages-1:0] line_pass;
  logic [NumStages-1:0] line_commit;
  logic any_pass;
  logic [StepW-1:0] newest_step;
  logic line_order_ok;
  logic pending;  // a step still to leave stage 5
  logic [StepW-1:0] oldest_pending;

  always_comb begin
    logic seen_commit;
    any_pass = 1'b0;
    newest_step = '0;
    line_order_ok = 1'b1;
    seen_commit = 1'b0;
    pending = 1'b0;
    oldest_pending = '0;
    for (int stage = NumStages - 1; stage >= 0; stage--) begin
      line_pass[stage] = intake_slot[stage].kind == SlotUpdate
          && intake_slot[stage].uop == UopPass;
      line_commit[stage] = intake_slot[stage].kind == SlotUpdate
          && intake_slot[stage].uop == UopValid;
      if (line_pass[stage]) begin
        line_order_ok &= !seen_commit && intake_slot[stage].arg < SlotArgW'(PassSteps);
        if (any_pass) line_order_ok &= intake_slot[stage].arg[StepW-1:0] == newest_step + 1'b1;
        any_pass = 1'b1;
        newest_step = intake_slot[stage].arg[StepW-1:0];
        if (stage <= StageStrideRead && !pending) begin
          pending = 1'b1;
          oldest_pending = intake_slot[stage].arg[StepW-1:0];
        end
      end
      if (line_commit[stage]) begin
        line_order_ok &= !seen_commit && state == SeqDrain;
        seen_commit = 1'b1;
      end
    end
  end

  logic pass_entry;  // first cycle of a pass, operands not yet posted
  logic line_ok;

  assign pass_entry = state == SeqPass && u_update.entered_q;
  assign line_ok = (!any_pass || in_pass_tail || state == SeqCommit || state == SeqDrain)
      && (!any_pass || opcode != OpDelete)
      && (state != SeqPass || u_update.step_q < StepW'(PassSteps))
      && (state != SeqPass || (u_update.step_q == '0 ? !any_pass
      : (!any_pass || newest_step == u_update.step_q - 1'b1)))
      && (state == SeqPass || !any_pass || newest_step == StepW'(PassSteps - 1))
      && (!pass_entry || (u_update.step_q == '0 && !u_update.req_q.valid));

  // operands posted for the pass and the commit
  logic passed;  // every step of the command's pass has been granted
  logic tracked;
  logic operand_ok;

  assign passed = (in_pass_tail && state != SeqPass) || ((state == SeqCommit
      || state == SeqDrain) && opcode != OpDelete);
  assign tracked = (in_pass_tail || passed) && !pass_entry && update_pass.column == track_column;
  assign operand_ok = (!(in_pass_tail || passed) || pass_entry
      || update_pass.column == u_update.move_target)
      && (!(state == SeqDrain || (state == SeqCommit && !u_update.entered_q))
      || (update_resolve_commit.set_en == (u_update.shift_q || opcode != OpDelete)
      && update_resolve_commit.clear_en == (u_update.shift_q || opcode != OpInsert)
      && (!update_resolve_commit.set_en
      || update_resolve_commit.set_column == u_update.move_target)));

  // tracker against the line
  logic tracker_ok;

  assign tracker_ok = (!open_q || (tracked && !finished_q && next_step_q != '0
      && (pending ? next_step_q == oldest_pending
      : (state == SeqPass && next_step_q == u_update.step_q))))
      && (!tracked || !pending || oldest_pending == '0 || open_q)
      && (!tracked || pending || state != SeqPass || u_update.step_q == '0 || open_q)
      && (!tracked || pending || !passed || (finished_q && !open_q));

  // The prefix manager request is registered on its way to the intake.
  logic pm_request_ok;

  assign pm_request_ok = !u_update.u_pm.pm_req_q.valid
      || (u_update.u_pm.pm_req_q.uop >= UopRowRead && u_update.u_pm.pm_req_q.uop <= UopPfxScan);

  i_cmd_ready : assert property (@(posedge clk)
      !rst_n || !u_update.u_seq.cmd_ready_q || state == SeqIdle);
  i_opcode : assert property (@(posedge clk) !rst_n || opcode_q == opcode);
  i_flow : assert property (@(posedge clk) !rst_n || flow_ok);
  i_request : assert property (@(posedge clk) !rst_n || request_ok);
  i_search_idle : assert property (@(posedge clk)
      !rst_n || ((in_search && u_update.u_seq.place_started_q) || search_idle)
      && (in_search || !u_update.u_seq.place_started_q));
  i_search_order : assert property (@(posedge clk) !rst_n || search_order_ok);
  i_walk : assert property (@(posedge clk) !rst_n || walk_ok);
  i_line_slots : assert property (@(posedge clk) !rst_n || (line_order_ok && line_ok));
  i_operands : assert property (@(posedge clk) !rst_n || operand_ok);
  i_tracker : assert property (@(posedge clk) !rst_n || tracker_ok);
  i_pm_request : assert property (@(posedge clk) !rst_n || pm_request_ok);

endmodule
