// Assertions on the intake handshakes, slot spacing and output buffer.
module esn_intake_checker
  import esn_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       key_valid,
    input logic                                       key_ready,
    input logic          [ NumLanes-1:0]              key_lanes,
    input logic                                       res_valid,
    input logic                                       res_ready,
    input logic          [ NumLanes-1:0]              res_lanes,
    input logic          [ NumLanes-1:0][   TagW-1:0] res_tag,
    input logic          [ NumLanes-1:0]              res_hit,
    input logic          [ NumLanes-1:0][  RuleW-1:0] res_rule,
    input logic          [ NumLanes-1:0][ActionW-1:0] res_action,
    input logic          [ NumLanes-1:0]              res_error,
    input logic                                       intake_adv,
    input esn_slot_t     [NumStages-1:0]              intake_slot,
    input logic                                       intake_init_done,
    input esn_slot_req_t                              update_intake_req,
    input logic                                       intake_update_grant,
    input logic                                       key_full_q,
    input logic                                       key_issue,
    input logic          [ NumLanes-1:0]              key_lanes_held,
    input esn_key_t      [ NumLanes-1:0]              key_hold_q,
    input esn_key_t      [ NumLanes-1:0]              key_s0_q,
    input logic                                       result_push,
    input logic                                       result_pop,
    input logic                                       head_valid_q,
    input logic                                       spare_valid_q
);

  // SLOT HISTORY
  logic last_advance_update_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_advance_update_q <= 1'b0;
    end else if (intake_adv) begin
      last_advance_update_q <= intake_update_grant;
    end
  end

  // KEY STREAM
  // A beat with lane 1 alone breaks the key protocol.
  a_key_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid && key_ready |-> key_lanes[0]);

  // RESULT STREAM
  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready |=> res_valid && $stable(
      {res_lanes, res_tag, res_hit, res_rule, res_action, res_error}
  ));

  a_result_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_lanes[0]);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_empty_lane
    a_empty_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_lanes[lane] |-> res_tag[lane] == '0 && !res_hit[lane]
          && res_rule[lane] == '0 && res_action[lane] == '0 && !res_error[lane]);
  end

  // UPDATE GRANTS
  a_grant_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n) intake_update_grant |-> intake_adv);

  a_grant_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) intake_update_grant |-> intake_init_done);

  a_grant_not_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_update_grant |-> !last_advance_update_q);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_update_grant |-> update_intake_req.valid);

  a_grant_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_update_grant && update_intake_req.parity_en |=> intake_slot[0].parity == $past(
      update_intake_req.parity
  ));

  // KEY REGISTER
  a_key_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) key_ready |-> intake_init_done);

  a_key_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && key_ready |-> !key_full_q || key_issue);

  // The key registers of an empty lane keep their value.
  for (genvar lane = 1; lane < NumLanes; lane++) begin : g_lane_hold
    a_empty_lane_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      key_valid && key_ready && !key_lanes[lane] |=> $stable(
        key_hold_q[lane]
    ));

    a_empty_lane_s0_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      key_issue && !key_lanes_held[lane] |=> $stable(
        key_s0_q[lane]
    ));
  end

  // OUTPUT BUFFER
  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_push && head_valid_q && spare_valid_q |-> result_pop);

  a_buffer_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> head_valid_q);

endmodule

bind esn_intake esn_intake_checker u_esn_intake_checker (.*);
