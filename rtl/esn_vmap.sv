// EtherType and protocol value maps.
module esn_vmap
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  esn_key_t                      intake_key_s0,
  output logic [EthCodeW-1:0]           vmap_bvmem_eth_code_s2,
  output logic [ProtoCodeW-1:0]         vmap_bvmem_proto_code_s2,
  output logic                          vmap_resolve_error_s2,
  output esn_err_rpt_t                  vmap_scrub_err,
  input  esn_vmap_eth_ctl_t             update_vmap_eth_ctl,
  output esn_vmap_eth_sts_t             vmap_update_eth_sts,
  input  esn_vmap_proto_ctl_t           update_vmap_proto_ctl,
  output esn_vmap_proto_sts_t           vmap_update_proto_sts
);

  // PLACEHOLDER until the unit lands
  assign vmap_bvmem_eth_code_s2 = '0;
  assign vmap_bvmem_proto_code_s2 = '0;
  assign vmap_resolve_error_s2 = '0;
  assign vmap_scrub_err = '0;
  assign vmap_update_eth_sts = '0;
  assign vmap_update_proto_sts = '0;

endmodule
