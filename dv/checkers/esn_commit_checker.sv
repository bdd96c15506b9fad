// Column passes against the committed-valid mask, across the update engine and esn_resolve.
module esn_commit_checker
  import esn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_sync_n,
    input logic                           intake_adv,
    input esn_slot_t      [NumStages-1:0] intake_slot,
    input esn_pass_t                      update_pass,
    input esn_commit_t                    update_resolve_commit,
    input logic           [  NumCols-1:0] resolve_valid,
    input esn_cmd_t                       host_update_cmd,
    input logic                           host_update_cmd_valid,
    input logic                           update_host_cmd_ready
);

  localparam int unsigned StepW = $clog2(PassSteps);
  localparam int unsigned ColIndexW = $clog2(NumCols);

  // SLOTS
  logic pass_s5;
  logic commit_s6;
  logic [ColIndexW-1:0] pass_column;
  logic [StepW-1:0] pass_step;

  assign pass_s5 = intake_adv && intake_slot[StageStrideRead].kind == SlotUpdate
      && intake_slot[StageStrideRead].uop == UopPass;
  assign commit_s6 = intake_adv && intake_slot[StageStrideCheck].kind == SlotUpdate
      && intake_slot[StageStrideCheck].uop == UopValid;
  assign pass_column = update_pass.column[ColIndexW-1:0];
  assign pass_step = intake_slot[StageStrideRead].arg[StepW-1:0];

  // PASS PROGRESS
  // A column's pass is finished once its steps have left stage 5 in order,
  // the last one included, with no step of another pass in between.
  logic open_q;  // a pass is under way
  logic [ColIndexW-1:0] open_column_q;
  logic [StepW-1:0] next_step_q;
  logic [NumCols-1:0] finished_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      open_q <= 1'b0;
      open_column_q <= '0;
      next_step_q <= '0;
      finished_q <= '0;
    end else if (pass_s5) begin
      if (pass_step == '0) begin
        open_q <= (PassSteps > 1);
        open_column_q <= pass_column;
        next_step_q <= StepW'(1);
        finished_q[pass_column] <= (PassSteps == 1);
        if (open_q) finished_q[open_column_q] <= 1'b0;
      end else if (open_q && pass_column == open_column_q && pass_step == next_step_q) begin
        next_step_q <= next_step_q + 1'b1;
        if (pass_step == StepW'(PassSteps - 1)) begin
          open_q <= 1'b0;
          finished_q[pass_column] <= 1'b1;
        end
      end else begin
        open_q <= 1'b0;
        finished_q[pass_column] <= 1'b0;
        if (open_q) finished_q[open_column_q] <= 1'b0;
      end
    end
  end

  // RUNNING COMMAND
  logic [OpcodeW-1:0] opcode_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      opcode_q <= '0;
    end else if (host_update_cmd_valid && update_host_cmd_ready) begin
      opcode_q <= host_update_cmd.opcode;
    end
  end

  // MASK HISTORY
  logic commit_q;
  esn_commit_t commit_operand_q;
  logic [NumCols-1:0] valid_q;
  logic [NumCols-1:0] commit_next;

  always_ff @(posedge clk) begin
    commit_q <= commit_s6;
    commit_operand_q <= update_resolve_commit;
    valid_q <= resolve_valid;
  end

  always_comb begin
    commit_next = valid_q;
    if (commit_operand_q.clear_en) commit_next[commit_operand_q.clear_column[ColIndexW-1:0]] = 1'b0;
    if (commit_operand_q.set_en) commit_next[commit_operand_q.set_column[ColIndexW-1:0]] = 1'b1;
  end

  // PROPERTY TERMS
  // The 1,024-bit mask terms are kept as nets, which change only when the
  // mask, a pass or a commit does, so the properties sample single bits.
  logic target_valid;
  logic valid_unfinished;
  logic valid_held;
  logic flip_right;
  logic clear_valid;

  assign target_valid = resolve_valid[pass_column];
  assign valid_unfinished = ((resolve_valid & ~finished_q) != '0)
      || (open_q && resolve_valid[open_column_q]);
  assign valid_held = (resolve_valid == valid_q);
  assign flip_right = (resolve_valid == commit_next);
  assign clear_valid = resolve_valid[update_resolve_commit.clear_column[ColIndexW-1:0]];

  // PROPERTIES
  // Reset is still unknown in the first cycles of a four-state run, so the
  // checks are off until it is a clean high. The pass target is free is the
  // one fact that the formal proof of the commit assumes.
  a_pass_target_free :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
    pass_s5 |-> !target_valid);

  a_valid_after_pass :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1) !valid_unfinished);

  a_commit_after_pass :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
    commit_s6 && update_resolve_commit.set_en |->
        finished_q[update_resolve_commit.set_column[ColIndexW-1:0]]
        && !(open_q && open_column_q == update_resolve_commit.set_column[ColIndexW-1:0]));

  // valid_q holds the mask of the edge before, as $past would
  a_mask_on_commit :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
    !commit_s6 |=> valid_held);

  a_commit_flip :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
    commit_q |-> flip_right);

  a_move_both_bits :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
    commit_s6 && (opcode_q == OpModify || opcode_q == OpMove) |->
        update_resolve_commit.set_en && update_resolve_commit.clear_en && clear_valid);

  // REACHABILITY
  c_flip :
  cover property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
    commit_s6 && update_resolve_commit.set_en && update_resolve_commit.clear_en
        && update_resolve_commit.set_column != update_resolve_commit.clear_column);

endmodule

bind esn_acl esn_commit_checker u_commit_checker (.*);
