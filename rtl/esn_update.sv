// Command execution, placement, column passes and commits.
module esn_update
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          intake_adv,
  input  esn_slot_t [NumStages-1:0]     intake_slot,
  input  logic                          intake_init_done,
  // COMMANDS AND STATUS
  input  esn_cmd_t                      host_update_cmd,
  input  logic                          host_update_cmd_valid,
  output logic                          update_host_cmd_ready,
  output esn_sts_t                      update_host_sts,
  output logic                          update_host_sts_valid,
  input  logic                          host_update_sts_ready,
  output logic                          update_host_busy,
  // SLOTS
  output esn_slot_req_t                 update_intake_req,
  input  logic                          intake_update_grant,
  // PREFIX MANAGERS
  output esn_pm_cmd_t [NumEngines-1:0]  update_pfxmgr_cmd,
  input  esn_pm_sts_t [NumEngines-1:0]  pfxmgr_update_sts,
  input  esn_slot_req_t [NumEngines-1:0] pfxmgr_update_req,
  output logic [NumEngines-1:0]         update_pfxmgr_grant,
  // VALUE MAPS
  output esn_vmap_eth_ctl_t             update_vmap_eth_ctl,
  input  esn_vmap_eth_sts_t             vmap_update_eth_sts,
  output esn_vmap_proto_ctl_t           update_vmap_proto_ctl,
  input  esn_vmap_proto_sts_t           vmap_update_proto_sts,
  // POSTED OPERANDS
  output esn_pass_t                     update_pass,
  output esn_commit_t                   update_resolve_commit,
  output esn_meta_t                     update_resolve_meta,
  output esn_act_wr_t                   update_action_wr,
  // PLACEMENT
  input  logic [NumCols-1:0]            resolve_valid,
  output logic [BlockW-1:0]             update_resolve_block,
  input  esn_col_info_t [BlockCols-1:0] resolve_update_block_info,
  // RESPONSES
  input  esn_act_rsp_t                  action_update_act_rsp,
  input  esn_count_rsp_t                action_update_count_rsp,
  output esn_err_rpt_t                  update_scrub_err
);

  // PLACEHOLDER until the unit lands
  assign update_host_cmd_ready = '0;
  assign update_host_sts = '0;
  assign update_host_sts_valid = '0;
  assign update_host_busy = '0;
  assign update_intake_req = '0;
  assign update_pfxmgr_cmd = '0;
  assign update_pfxmgr_grant = '0;
  assign update_vmap_eth_ctl = '0;
  assign update_vmap_proto_ctl = '0;
  assign update_pass = '0;
  assign update_resolve_commit = '0;
  assign update_resolve_meta = '0;
  assign update_action_wr = '0;
  assign update_resolve_block = '0;
  assign update_scrub_err = '0;

endmodule
