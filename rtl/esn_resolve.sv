// Valid mask, per-block first hit and priority tree.
module esn_resolve
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  logic [NumCols-1:0]            bvmem_resolve_match_s6,
  input  logic                          bvmem_resolve_error_s6,
  input  logic [NumCols-1:0]            range_resolve_match_s6,
  input  logic                          range_resolve_error_s6,
  input  logic                          vmap_resolve_error_s2,
  input  logic [NumEngines-1:0]         pfx_resolve_error_s4,
  input  esn_commit_t                   update_resolve_commit,
  input  esn_meta_t                     update_resolve_meta,
  output logic [NumCols-1:0]            resolve_valid,
  input  logic [BlockW-1:0]             update_resolve_block,
  output esn_col_info_t [BlockCols-1:0] resolve_update_block_info,
  input  logic [ColW-1:0]               host_resolve_column,
  output esn_col_info_t                 resolve_host_column_info,
  output esn_lookup_t                   resolve_lookup_s11,
  output esn_lookup_t                   resolve_lookup_s12
);

  // PLACEHOLDER until the unit lands
  assign resolve_valid = '0;
  assign resolve_update_block_info = '0;
  assign resolve_host_column_info = '0;
  assign resolve_lookup_s11 = '0;
  assign resolve_lookup_s12 = '0;

endmodule
