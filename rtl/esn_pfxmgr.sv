// Label, group and bucket management for one prefix engine.
module esn_pfxmgr
  import esn_pkg::*; import esn_pfx_pkg::*;
#(
  parameter int unsigned Engine = 0
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  output esn_pfx_req_t                  pfxmgr_pfx_req,
  input  esn_pfx_rsp_t                  pfx_pfxmgr_rsp,
  input  esn_pm_cmd_t                   update_pfxmgr_cmd,
  output esn_pm_sts_t                   pfxmgr_update_sts,
  output esn_slot_req_t                 pfxmgr_update_req,
  input  logic                          update_pfxmgr_grant,
  output logic [NumLabels-1:0]          pfxmgr_bvmem_cover,
  output esn_err_rpt_t                  pfxmgr_scrub_err
);

  // PLACEHOLDER until the unit lands
  assign pfxmgr_pfx_req = '0;
  assign pfxmgr_update_sts = '0;
  assign pfxmgr_update_req = '0;
  assign pfxmgr_bvmem_cover = '0;
  assign pfxmgr_scrub_err = '0;

endmodule
