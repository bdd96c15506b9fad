// Key intake, slot scheduler, advance enable and output buffer.
module esn_intake
  import esn_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // KEY STREAM
    input  logic                                         key_valid,
    output logic                                         key_ready,
    // Lane 0 is valid in every beat, so its bit is only checked by an
    // assertion.
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [   NumLanes-1:0]              key_lanes,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [   NumLanes-1:0][   TagW-1:0] key_tag,
    input  esn_key_t      [   NumLanes-1:0]              key,
    // RESULT STREAM
    output logic                                         res_valid,
    input  logic                                         res_ready,
    output logic          [   NumLanes-1:0]              res_lanes,
    output logic          [   NumLanes-1:0][   TagW-1:0] res_tag,
    output logic          [   NumLanes-1:0]              res_hit,
    output logic          [   NumLanes-1:0][  RuleW-1:0] res_rule,
    output logic          [   NumLanes-1:0][ActionW-1:0] res_action,
    output logic          [   NumLanes-1:0]              res_error,
    // PIPELINE
    output logic                                         intake_adv,
    output esn_slot_t     [  NumStages-1:0]              intake_slot,
    output esn_key_t      [   NumLanes-1:0]              intake_key_s0,
    output logic                                         intake_init_done,
    // UPDATE SLOTS
    input  esn_slot_req_t                                update_intake_req,
    output logic                                         intake_update_grant,
    // SCRUB
    input  logic          [StrideAddrW-1:0]              scrub_intake_row,
    // RESULT ASSEMBLY
    // The column of the lookup is for the counters only.
    // verilator lint_off UNUSEDSIGNAL
    input  esn_lookup_t   [   NumLanes-1:0]              resolve_lookup_s12,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [   NumLanes-1:0][ActionW-1:0] action_intake_action_s12,
    input  logic          [   NumLanes-1:0]              action_intake_error_s12,
    input  logic          [    ActionW-1:0]              host_default_action
);

  // SIZES
  localparam int unsigned QuietW = 3;
  localparam logic [QuietW-1:0] QuietFull = 3'd7;  // advances without an update
  localparam logic [QuietW-1:0] QuietPlan = 3'd6;
  localparam int unsigned InitRowW = $clog2(InitSteps);
  localparam logic [InitRowW-1:0] InitLastRow = InitRowW'(InitSteps - 1);

  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic               hit;
    logic [RuleW-1:0]   rule;
    logic [ActionW-1:0] action;
    logic               error;
  } esn_result_t;

  typedef struct packed {
    logic [NumLanes-1:0] lanes;
    esn_result_t [NumLanes-1:0] lane;
  } esn_beat_t;

  // STATE
  logic adv_q;
  logic key_ready_q;
  logic key_full_q;  // key register holds a beat
  esn_key_t [NumLanes-1:0] key_hold_q;
  logic [NumLanes-1:0][TagW-1:0] key_tag_q;
  logic init_active_q;
  logic [InitRowW-1:0] init_row_q;
  logic init_done_q;
  logic parity_q;  // parity of the next slot issued
  logic [QuietW-1:0] quiet_q;
  logic plan_q;  // keys are held off for an update slot
  esn_slot_t [NumStages-1:0] slot_q;
  esn_key_t [NumLanes-1:0] key_s0_q;
  logic head_valid_q;
  esn_beat_t head_q;
  logic spare_valid_q;
  esn_beat_t spare_q;

  // KEY HANDSHAKE
  logic key_take;
  logic key_issue;
  logic key_full_next;

  assign key_take = key_valid && key_ready_q;
  assign key_issue = adv_q && key_full_q;
  assign key_full_next = key_take || (key_full_q && !key_issue);

  // LANES OF THE BEAT
  // Lane 0 is in every beat, so only the lanes above it are held. A lane
  // register loads only with a key in its lane.
  logic [NumLanes-1:0] key_lane_present;
  logic [NumLanes-1:0] key_lane_take;
  logic [NumLanes-1:0] key_lanes_held;  // lanes of the beat in the key register

  always_comb begin
    key_lane_present    = key_lanes;
    key_lane_present[0] = 1'b1;
  end

  assign key_lane_take = key_lane_present & {NumLanes{key_take}};

  if (NumLanes > 1) begin : g_lane_mask
    logic [NumLanes-1:1] key_upper_lanes_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        key_upper_lanes_q <= '0;
      end else if (key_take) begin
        key_upper_lanes_q <= key_lanes[NumLanes-1:1];
      end
    end

    assign key_lanes_held = {key_upper_lanes_q, 1'b1};
  end else begin : g_one_lane
    assign key_lanes_held = 1'b1;
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_key_lane
    always_ff @(posedge clk) begin
      if (key_lane_take[lane]) begin
        key_hold_q[lane] <= key[lane];
        key_tag_q[lane]  <= key_tag[lane];
      end
    end
  end

  // UPDATE SLOT CHOICE
  // An update only takes a slot that no waiting key needs, so keys keep a
  // fixed latency. While keys stream, a plan holds key_ready low for one cycle
  // to free the slot two advances ahead, and that slot must be the seventh or
  // later since the last update.
  logic parity_match;
  logic quiet_enough;
  logic update_issue;

  assign parity_match = !update_intake_req.parity_en || (update_intake_req.parity == parity_q);
  assign quiet_enough = plan_q ? (quiet_q == QuietFull) : (quiet_q != '0);
  assign update_issue = adv_q && init_done_q && !init_active_q && update_intake_req.valid
      && !key_full_q && parity_match && quiet_enough;

  // SLOT ISSUE
  esn_slot_t slot_issue;

  always_comb begin
    slot_issue        = '0;
    slot_issue.kind   = SlotIdle;
    slot_issue.uop    = UopNone;
    slot_issue.parity = parity_q;
    slot_issue.arg    = SlotArgW'(scrub_intake_row);
    if (init_active_q) begin
      slot_issue.kind = SlotInit;
      slot_issue.arg  = SlotArgW'(init_row_q);
    end else if (update_issue) begin
      slot_issue.kind   = SlotUpdate;
      slot_issue.uop    = update_intake_req.uop;
      slot_issue.engine = update_intake_req.engine;
      slot_issue.arg    = update_intake_req.arg;
    end else if (key_full_q) begin
      slot_issue.kind  = SlotKey;
      slot_issue.arg   = '0;
      slot_issue.lanes = key_lanes_held;
      slot_issue.tag   = key_tag_q;
    end
  end

  // NEXT SCHEDULER STATE
  logic parity_next;
  logic [QuietW-1:0] quiet_next;
  logic plan_new;
  logic plan_next;
  logic update_sure_next;
  logic init_done_next;
  logic adv_next;
  logic key_ready_next;

  always_comb begin
    parity_next = parity_q ^ adv_q;
    quiet_next  = quiet_q;
    if (update_issue) begin
      quiet_next = '0;
    end else if (adv_q && (quiet_q != QuietFull)) begin
      quiet_next = quiet_q + 1'b1;
    end
  end

  // A new plan is made when the key register will hold a key. That key leaves
  // on the next advance and the update takes the one after, so its parity is
  // the opposite of parity_next.
  assign plan_new = init_done_q && !plan_q && !update_issue && update_intake_req.valid
      && key_full_next && (quiet_next >= QuietPlan)
      && (!update_intake_req.parity_en || (update_intake_req.parity != parity_next));
  assign plan_next = plan_new || (plan_q && !update_issue && update_intake_req.valid);

  // The planned update is sure to go on the next cycle when the key register
  // is empty then and the pipeline advances, so a key may be taken again.
  assign update_sure_next = !key_full_next && adv_next && update_intake_req.valid
      && !update_issue && (quiet_next == QuietFull)
      && (!update_intake_req.parity_en || (update_intake_req.parity == parity_next));

  assign init_done_next = init_done_q
      || (adv_q && (slot_q[NumStages-1].kind == SlotInit)
          && (slot_q[NumStages-1].arg == SlotArgW'(InitLastRow)));

  assign key_ready_next = init_done_next && (!key_full_next || adv_next)
      && !(plan_next && !update_sure_next);

  // SCHEDULER REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_ready_q   <= 1'b0;
      key_full_q    <= 1'b0;
      init_active_q <= 1'b1;
      init_row_q    <= '0;
      init_done_q   <= 1'b0;
      parity_q      <= 1'b0;
      quiet_q       <= '0;
      plan_q        <= 1'b0;
    end else begin
      key_ready_q <= key_ready_next;
      key_full_q  <= key_full_next;
      init_done_q <= init_done_next;
      parity_q    <= parity_next;
      quiet_q     <= quiet_next;
      plan_q      <= plan_next;
      if (adv_q && init_active_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == InitLastRow) begin
          init_active_q <= 1'b0;
        end
      end
    end
  end

  // DELAY LINE
  // Stages come out of reset holding init slots of row 0, not idle slots, so
  // no unit scrubs a row that the init sequence has not cleared yet.
  esn_slot_t slot_reset;

  always_comb begin
    slot_reset      = '0;
    slot_reset.kind = SlotInit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {NumStages{slot_reset}};
    end else if (adv_q) begin
      slot_q <= {slot_q[NumStages-2:0], slot_issue};
    end
  end

  logic [NumLanes-1:0] key_lane_issue;

  assign key_lane_issue = key_lanes_held & {NumLanes{key_issue}};

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_key_s0
    always_ff @(posedge clk) begin
      if (key_lane_issue[lane]) begin
        key_s0_q[lane] <= key_hold_q[lane];
      end
    end
  end

  // RESULT ASSEMBLY
  // Lane 0 is in every key slot. The fields of an empty lane are zeroed here,
  // so the port shows 0 for them.
  esn_beat_t result_s12;
  logic result_push;

  always_comb begin
    result_s12       = '0;
    result_s12.lanes = slot_q[NumStages-1].lanes;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if ((lane == 0) || slot_q[NumStages-1].lanes[lane]) begin
        result_s12.lane[lane].tag    = slot_q[NumStages-1].tag[lane];
        result_s12.lane[lane].action = host_default_action;
        if (resolve_lookup_s12[lane].error || action_intake_error_s12[lane]) begin
          result_s12.lane[lane].error = 1'b1;
        end else if (resolve_lookup_s12[lane].hit) begin
          result_s12.lane[lane].hit    = 1'b1;
          result_s12.lane[lane].rule   = resolve_lookup_s12[lane].rule;
          result_s12.lane[lane].action = action_intake_action_s12[lane];
        end
      end
    end
  end

  assign result_push = adv_q && (slot_q[NumStages-1].kind == SlotKey);

  // OUTPUT BUFFER
  // Two beats: the head that drives the result port and a spare for the one
  // beat that can still arrive after the advance enable has fallen.
  logic result_pop;
  logic head_valid_next;
  logic spare_valid_next;
  logic head_load;
  logic spare_load;
  logic head_from_spare;

  assign result_pop = head_valid_q && res_ready;

  always_comb begin
    head_valid_next  = head_valid_q;
    spare_valid_next = spare_valid_q;
    head_load        = 1'b0;
    head_from_spare  = 1'b0;
    spare_load       = 1'b0;
    if (result_pop) begin
      if (spare_valid_q) begin
        head_load        = 1'b1;
        head_from_spare  = 1'b1;
        spare_valid_next = result_push;
        spare_load       = result_push;
      end else begin
        head_valid_next = result_push;
        head_load       = result_push;
      end
    end else if (result_push) begin
      if (head_valid_q) begin
        spare_valid_next = 1'b1;
        spare_load       = 1'b1;
      end else begin
        head_valid_next = 1'b1;
        head_load       = 1'b1;
      end
    end
  end

  // The enable for the next cycle is low when both entries will be full, so
  // the one push that a stopped cycle could still bring never finds them full.
  assign adv_next = !(head_valid_next && spare_valid_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_q         <= 1'b0;
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      adv_q         <= adv_next;
      head_valid_q  <= head_valid_next;
      spare_valid_q <= spare_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= head_from_spare ? spare_q : result_s12;
    end
    if (spare_load) begin
      spare_q <= result_s12;
    end
  end

  // OUTPUTS
  assign key_ready           = key_ready_q;
  assign res_valid           = head_valid_q;
  assign res_lanes           = head_q.lanes;
  assign intake_adv          = adv_q;
  assign intake_slot         = slot_q;
  assign intake_key_s0       = key_s0_q;
  assign intake_init_done    = init_done_q;
  assign intake_update_grant = update_issue;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_res_lane
    assign res_tag[lane]    = head_q.lane[lane].tag;
    assign res_hit[lane]    = head_q.lane[lane].hit;
    assign res_rule[lane]   = head_q.lane[lane].rule;
    assign res_action[lane] = head_q.lane[lane].action;
    assign res_error[lane]  = head_q.lane[lane].error;
  end

endmodule
