// Formal harness for the update engine's column passes and commits.
module esn_commit_props
  import esn_pkg::*;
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
    input logic                [   NumCols-1:0] resolve_valid,
    input esn_col_info_t       [ BlockCols-1:0] resolve_update_block_info,
    input logic                [ BlockCols-1:0] resolve_update_block_bad,
    input esn_act_rsp_t                         action_update_act_rsp,
    input esn_count_rsp_t                       action_update_count_rsp,
    input esn_err_rpt_t                         scrub_update_logged,
    input logic                                 bvmem_update_repair_ok,
    input logic                                 range_update_repair_ok,
    input logic                [      ColW-1:0] track_column  // free choice of the column to follow
);

  localparam int unsigned StepW = $clog2(PassSteps);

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
  logic                [   NumCols-1:0] update_written;
  logic                                 update_repair_clear;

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

  esn_update u_update (.*);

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

  // RUNNING COMMAND
  logic [OpcodeW-1:0] opcode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opcode_q <= '0;
    end else if (host_update_cmd_valid && update_host_cmd_ready) begin
      opcode_q <= host_update_cmd.opcode;
    end
  end

  // PROPERTIES
  // A commit sets a column only once the last pass of that column has
  // finished, and the commit of a modify or a move clears the old column in
  // the same slot.
  a_commit_after_pass : assert property (@(posedge clk)
      !rst_n || !(commit_s6 && update_resolve_commit.set_en
      && update_resolve_commit.set_column == track_column) || (finished_q && !open_q));
  a_move_both_bits : assert property (@(posedge clk)
      !rst_n || !(commit_s6 && (opcode_q == OpModify || opcode_q == OpMove))
      || (update_resolve_commit.set_en && update_resolve_commit.clear_en));

endmodule
