// Prefix engine for one address field.
module esn_pfx
  import esn_pkg::*; import esn_pfx_pkg::*;
#(
  parameter int unsigned Engine = 0
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  esn_key_t                      intake_key_s0,
  output logic [LabelW-1:0]             pfx_bvmem_label_s5,
  output logic                          pfx_resolve_error_s4,
  output esn_err_rpt_t                  pfx_scrub_err,
  input  esn_pfx_req_t                  pfxmgr_pfx_req,
  output esn_pfx_rsp_t                  pfx_pfxmgr_rsp
);

  // PLACEHOLDER until the unit lands
  assign pfx_bvmem_label_s5 = '0;
  assign pfx_resolve_error_s4 = '0;
  assign pfx_scrub_err = '0;
  assign pfx_pfxmgr_rsp = '0;

endmodule
