// Key intake, slot scheduler, advance enable and output buffer.
module esn_intake
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  // KEY STREAM
  input  logic                          key_valid,
  output logic                          key_ready,
  input  logic [TagW-1:0]               key_tag,
  input  esn_key_t                      key,
  // RESULT STREAM
  output logic                          res_valid,
  input  logic                          res_ready,
  output logic [TagW-1:0]               res_tag,
  output logic                          res_hit,
  output logic [RuleW-1:0]              res_rule,
  output logic [ActionW-1:0]            res_action,
  output logic                          res_error,
  // PIPELINE
  output logic                          intake_adv,
  output esn_slot_t [NumStages-1:0]     intake_slot,
  output esn_key_t                      intake_key_s0,
  output logic                          intake_init_done,
  // UPDATE SLOTS
  input  esn_slot_req_t                 update_intake_req,
  output logic                          intake_update_grant,
  // SCRUB
  input  logic [StrideAddrW-1:0]        scrub_intake_row,
  // RESULT ASSEMBLY
  input  esn_lookup_t                   resolve_lookup_s12,
  input  logic [ActionW-1:0]            action_intake_action_s12,
  input  logic                          action_intake_error_s12,
  input  logic [ActionW-1:0]            host_default_action
);

  // PLACEHOLDER until the unit lands
  assign key_ready = '0;
  assign res_valid = '0;
  assign res_tag = '0;
  assign res_hit = '0;
  assign res_rule = '0;
  assign res_action = '0;
  assign res_error = '0;
  assign intake_adv = '0;
  assign intake_slot = '0;
  assign intake_key_s0 = '0;
  assign intake_init_done = '0;
  assign intake_update_grant = '0;

endmodule
