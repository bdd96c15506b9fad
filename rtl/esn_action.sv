// Column-indexed action store and per-rule counters.
module esn_action
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  esn_key_t                      intake_key_s0,
  input  esn_lookup_t                   resolve_lookup_s11,
  input  esn_lookup_t                   resolve_lookup_s12,
  output logic [ActionW-1:0]            action_intake_action_s12,
  output logic                          action_intake_error_s12,
  output esn_err_rpt_t                  action_scrub_err,
  input  esn_act_wr_t                   update_action_wr,
  output esn_act_rsp_t                  action_update_act_rsp,
  output esn_count_rsp_t                action_update_count_rsp
);

  // PLACEHOLDER until the unit lands
  assign action_intake_action_s12 = '0;
  assign action_intake_error_s12 = '0;
  assign action_scrub_err = '0;
  assign action_update_act_rsp = '0;
  assign action_update_count_rsp = '0;

endmodule
