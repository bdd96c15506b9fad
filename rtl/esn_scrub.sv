// Background scrub and parity error log.
module esn_scrub
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  esn_err_rpt_t [NumErrSources-1:0] units_scrub_err,
  output logic [StrideAddrW-1:0]        scrub_intake_row,
  output esn_err_rpt_t                  scrub_host_log_head,
  input  logic                          host_scrub_log_pop,
  output logic [LogOverflowW-1:0]       scrub_host_overflow,
  input  logic                          host_scrub_overflow_clear,
  output logic                          scrub_host_logged
);

  // PLACEHOLDER until the unit lands
  assign scrub_intake_row = '0;
  assign scrub_host_log_head = '0;
  assign scrub_host_overflow = '0;
  assign scrub_host_logged = '0;

endmodule
