// Bit-vector stride memories.
module esn_bvmem
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  esn_key_t                      intake_key_s0,
  input  logic [EthCodeW-1:0]           vmap_bvmem_eth_code_s2,
  input  logic [ProtoCodeW-1:0]         vmap_bvmem_proto_code_s2,
  input  logic [LabelW-1:0]             pfx_bvmem_sip_label_s5,
  input  logic [LabelW-1:0]             pfx_bvmem_dip_label_s5,
  input  esn_pass_t                     update_pass,
  input  logic [NumLabels-1:0]          pfxmgr_bvmem_sip_cover,
  input  logic [NumLabels-1:0]          pfxmgr_bvmem_dip_cover,
  input  logic [NumCols-1:0]            resolve_valid,
  output logic [NumCols-1:0]            bvmem_resolve_match_s6,
  output logic                          bvmem_resolve_error_s6,
  output esn_err_rpt_t                  bvmem_scrub_err
);

  // PLACEHOLDER until the unit lands
  assign bvmem_resolve_match_s6 = '0;
  assign bvmem_resolve_error_s6 = '0;
  assign bvmem_scrub_err = '0;

endmodule
