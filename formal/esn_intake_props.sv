// Formal harness for esn_intake: grant spacing, key order and progress.
module esn_intake_props
  import esn_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            key_valid,
    input logic          [       TagW-1:0] key_tag,
    input esn_key_t                        key,
    input logic                            res_ready,
    input esn_slot_req_t                   update_intake_req,
    input logic          [StrideAddrW-1:0] scrub_intake_row,
    input esn_lookup_t                     resolve_lookup_s12,
    input logic          [    ActionW-1:0] action_intake_action_s12,
    input logic                            action_intake_error_s12,
    input logic          [    ActionW-1:0] host_default_action,
    input logic                            track_pick  // free choice of the key to follow
);

  localparam int unsigned QuietW = 3;
  localparam logic [QuietW-1:0] QuietGap = 3'd7;  // advances between updates while a key waits
  localparam int unsigned FlightW = 5;
  localparam logic [FlightW-1:0] FlightMax = 5'd16;  // key register, 13 stages, 2 buffer entries
  localparam int unsigned AgeW = 5;
  localparam logic [AgeW-1:0] KeyLatency = 5'd15;  // acceptance to res_valid
  localparam int unsigned RunW = 4;
  localparam logic [RunW-1:0] ReadyRun = 4'd4;  // res_ready cycles before the latency holds
  localparam int unsigned WaitW = 3;
  localparam logic [WaitW-1:0] WaitLimit = 3'd2;  // cycles a key may wait with res_ready high
  localparam int unsigned WindowLen = 8;

  logic key_ready;
  logic res_valid;
  logic [TagW-1:0] res_tag;
  logic res_hit;
  logic [RuleW-1:0] res_rule;
  logic [ActionW-1:0] res_action;
  logic res_error;
  logic intake_adv;
  esn_slot_t [NumStages-1:0] intake_slot;
  esn_key_t intake_key_s0;
  logic intake_init_done;
  logic intake_update_grant;

  esn_intake u_intake (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .key_valid               (key_valid),
      .key_ready               (key_ready),
      .key_lanes               (1'b1),
      .key_tag                 (key_tag),
      .key                     (key),
      .res_valid               (res_valid),
      .res_ready               (res_ready),
      .res_lanes               (),
      .res_tag                 (res_tag),
      .res_hit                 (res_hit),
      .res_rule                (res_rule),
      .res_action              (res_action),
      .res_error               (res_error),
      .intake_adv              (intake_adv),
      .intake_slot             (intake_slot),
      .intake_key_s0           (intake_key_s0),
      .intake_init_done        (intake_init_done),
      .update_intake_req       (update_intake_req),
      .intake_update_grant     (intake_update_grant),
      .scrub_intake_row        (scrub_intake_row),
      .resolve_lookup_s12      (resolve_lookup_s12),
      .action_intake_action_s12(action_intake_action_s12),
      .action_intake_error_s12 (action_intake_error_s12),
      .host_default_action     (host_default_action)
  );

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // INPUT PROTOCOLS
  // A waiting key and an ungranted update request are held unchanged.
  logic key_wait_q;
  logic [TagW-1:0] key_tag_prev_q;
  logic req_wait_q;
  esn_slot_req_t req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wait_q <= 1'b0;
      key_tag_prev_q <= '0;
      req_wait_q <= 1'b0;
      req_q      <= '0;
    end else begin
      key_wait_q <= key_valid && !key_ready;
      key_tag_prev_q <= key_tag;
      req_wait_q <= update_intake_req.valid && !intake_update_grant;
      req_q      <= update_intake_req;
    end
  end

  m_key_held : assume property (@(posedge clk)
      !key_wait_q || (key_valid && key_tag == key_tag_prev_q));
  m_req_held : assume property (@(posedge clk) !req_wait_q || update_intake_req == req_q);

  // GRANT HISTORY
  logic last_grant_q;  // the last advance carried a grant
  logic [QuietW-1:0] quiet_q;  // advances since the last grant, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q <= 1'b0;
      quiet_q      <= QuietGap;
    end else if (intake_adv) begin
      last_grant_q <= intake_update_grant;
      if (intake_update_grant) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietGap) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // KEYS IN FLIGHT
  logic key_take;
  logic res_take;
  logic [FlightW-1:0] flight_q;

  assign key_take = key_valid && key_ready;
  assign res_take = res_valid && res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(key_take) - FlightW'(res_take);
    end
  end

  // RES_READY HISTORY
  logic [RunW-1:0] ready_run_q;  // consecutive cycles with res_ready high, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_run_q <= '0;
    end else if (!res_ready) begin
      ready_run_q <= '0;
    end else if (ready_run_q != '1) begin
      ready_run_q <= ready_run_q + 1'b1;
    end
  end

  // TRACKED KEY
  logic tracking_q;
  logic [TagW-1:0] tracked_tag_q;
  logic [FlightW-1:0] ahead_q;  // results that leave before the tracked one
  logic [AgeW-1:0] age_q;  // cycles since acceptance, saturating
  logic steady_q;  // res_ready high since well before acceptance
  logic track_start;

  assign track_start = key_take && track_pick && (!tracking_q || (res_take && ahead_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      tracked_tag_q <= '0;
      ahead_q       <= '0;
      age_q         <= '0;
      steady_q      <= 1'b0;
    end else if (track_start) begin
      tracking_q    <= 1'b1;
      tracked_tag_q <= key_tag;
      ahead_q       <= flight_q - FlightW'(res_take);
      age_q         <= AgeW'(1);
      steady_q      <= res_ready && (ready_run_q >= ReadyRun);
    end else begin
      if (tracking_q && res_take) begin
        tracking_q <= (ahead_q != '0);
        ahead_q    <= ahead_q - 1'b1;
      end
      if (age_q != '1) age_q <= age_q + 1'b1;
      if (!res_ready) steady_q <= 1'b0;
    end
  end

  // WAITING KEY
  logic [WaitW-1:0] wait_q;  // cycles a key has waited with res_ready high

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (key_valid && !key_ready && res_ready && intake_init_done) begin
      if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // KEY_READY WINDOW
  logic [WindowLen-1:0] ready_window_q;  // key_ready of the last cycles, newest in bit 0
  logic [WindowLen-1:0] steady_window_q;  // res_ready held and init done in those cycles

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_window_q  <= '0;
      steady_window_q <= '0;
    end else begin
      ready_window_q  <= {ready_window_q[WindowLen-2:0], key_ready};
      steady_window_q <= {steady_window_q[WindowLen-2:0],
                          intake_init_done && res_ready && (ready_run_q >= ReadyRun)};
    end
  end

  // GRANT SPACING
  a_grant_on_advance : assert property (@(posedge clk) !rst_n || !intake_update_grant || intake_adv);
  a_grant_apart : assert property (@(posedge clk) !rst_n || !intake_update_grant || !last_grant_q);
  // Waits behind held results are left out, because a stall holds keys off
  // whatever the scheduler does.
  a_grant_quiet : assert property (@(posedge clk)
      !rst_n || !(intake_update_grant && key_wait_q && ready_run_q >= ReadyRun)
      || quiet_q == QuietGap);

  // ONE RESULT PER KEY IN ORDER
  a_flight_bound : assert property (@(posedge clk) !rst_n || flight_q <= FlightMax);
  a_no_extra_result : assert property (@(posedge clk) !rst_n || !res_valid || flight_q != '0);
  a_tracked_inside : assert property (@(posedge clk) !rst_n || !tracking_q || ahead_q < flight_q);
  a_tracked_order : assert property (@(posedge clk)
      !rst_n || !(tracking_q && ahead_q == '0 && res_valid) || res_tag == tracked_tag_q);

  // FIXED LATENCY
  a_latency_not_early : assert property (@(posedge clk)
      !rst_n || !(tracking_q && steady_q && ahead_q == '0 && res_valid) || age_q == KeyLatency);
  a_latency_on_time : assert property (@(posedge clk)
      !rst_n || !(tracking_q && steady_q && age_q == KeyLatency) || (res_valid && ahead_q == '0));

  // PROGRESS
  a_key_taken : assert property (@(posedge clk) !rst_n || wait_q <= WaitLimit);
  a_ready_seven_of_eight : assert property (@(posedge clk)
      !rst_n || steady_window_q != '1 || $countones(ready_window_q) >= WindowLen - 1);

  // INDUCTION INVARIANTS
  // Keys in flight, oldest first: output head, spare, stages 12 to 0, key
  // register. The tracked key sits at position ahead_q of that order.
  logic [FlightW-1:0] held_count;
  logic tracked_found;

  always_comb begin
    held_count = '0;
    tracked_found = 1'b0;
    if (u_intake.head_valid_q) begin
      tracked_found |= (held_count == ahead_q) && (u_intake.head_q.lane[0].tag == tracked_tag_q);
      held_count += 1'b1;
    end
    if (u_intake.spare_valid_q) begin
      tracked_found |= (held_count == ahead_q) && (u_intake.spare_q.lane[0].tag == tracked_tag_q);
      held_count += 1'b1;
    end
    for (int stage = NumStages - 1; stage >= 0; stage--) begin
      if (u_intake.slot_q[stage].kind == SlotKey) begin
        tracked_found |= (held_count == ahead_q) && (u_intake.slot_q[stage].tag == tracked_tag_q);
        held_count += 1'b1;
      end
    end
    if (u_intake.key_full_q) begin
      tracked_found |= (held_count == ahead_q) && (u_intake.key_tag_q == tracked_tag_q);
      held_count += 1'b1;
    end
  end

  // Init slots leave in row order, and the last one raises init_done. The
  // stages leave reset holding init slots of row 0 as well.
  logic init_slots_ok;
  logic init_last_inside;

  always_comb begin
    init_slots_ok = 1'b1;
    init_last_inside = 1'b0;
    for (int stage = 0; stage < NumStages; stage++) begin
      if (u_intake.slot_q[stage].kind == SlotInit) begin
        init_slots_ok &= !u_intake.init_active_q
            || (u_intake.slot_q[stage].arg < SlotArgW'(u_intake.init_row_q))
            || (u_intake.slot_q[stage].arg == '0);
        init_last_inside |= (u_intake.slot_q[stage].arg == SlotArgW'(InitSteps - 1));
      end
    end
  end

  i_init_order : assert property (@(posedge clk)
      !rst_n || !u_intake.init_done_q || !u_intake.init_active_q);
  i_init_slots : assert property (@(posedge clk) !rst_n || init_slots_ok);
  i_init_tail : assert property (@(posedge clk)
      !rst_n || u_intake.init_done_q || u_intake.init_active_q || init_last_inside);
  i_keys_after_init : assert property (@(posedge clk)
      !rst_n || u_intake.init_done_q || held_count == '0);
  i_flight_count : assert property (@(posedge clk) !rst_n || flight_q == held_count);
  i_tracked_found : assert property (@(posedge clk) !rst_n || !tracking_q || tracked_found);
  i_spare_behind_head : assert property (@(posedge clk)
      !rst_n || !u_intake.spare_valid_q || u_intake.head_valid_q);
  i_buffer_room : assert property (@(posedge clk)
      !rst_n || !(u_intake.head_valid_q && u_intake.spare_valid_q) || !intake_adv);
  i_key_room : assert property (@(posedge clk)
      !rst_n || !u_intake.key_ready_q || !u_intake.key_full_q || intake_adv);
  i_quiet_in_init : assert property (@(posedge clk)
      !rst_n || !u_intake.init_active_q || (quiet_q == QuietGap && !last_grant_q
      && u_intake.quiet_q == ((u_intake.init_row_q >= 8'd7) ? QuietGap : u_intake.init_row_q[2:0])));
  i_quiet_matches : assert property (@(posedge clk)
      !rst_n || u_intake.init_active_q || u_intake.quiet_q == quiet_q);
  i_last_grant : assert property (@(posedge clk) !rst_n || last_grant_q == (quiet_q == '0));
  i_plan_quiet : assert property (@(posedge clk)
      !rst_n || !u_intake.plan_q || u_intake.quiet_q >= 3'd6);
  i_plan_before_key : assert property (@(posedge clk)
      !rst_n || !(u_intake.plan_q && u_intake.key_full_q && update_intake_req.parity_en)
      || u_intake.parity_q != update_intake_req.parity);
  i_plan_after_key : assert property (@(posedge clk)
      !rst_n || !(u_intake.plan_q && !u_intake.key_full_q) || (u_intake.quiet_q == QuietGap
      && (!update_intake_req.parity_en || u_intake.parity_q == update_intake_req.parity)));
  i_ready_needs_init : assert property (@(posedge clk)
      !rst_n || !u_intake.key_ready_q || u_intake.init_done_q);
  i_wait_means_plan : assert property (@(posedge clk)
      !rst_n || !(u_intake.init_done_q && !u_intake.key_full_q && !u_intake.key_ready_q)
      || u_intake.plan_q);

endmodule
