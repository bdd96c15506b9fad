// Port range tables.
module esn_range
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  esn_key_t                      intake_key_s0,
  input  esn_pass_t                     update_pass,
  input  logic [NumCols-1:0]            resolve_valid,
  output logic [NumCols-1:0]            range_resolve_match_s6,
  output logic                          range_resolve_error_s6,
  output esn_err_rpt_t                  range_scrub_err
);

  // PLACEHOLDER until the unit lands
  assign range_resolve_match_s6 = '0;
  assign range_resolve_error_s6 = '0;
  assign range_scrub_err = '0;

endmodule
