// Esens-ACL classifier top level.
module esn_acl
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  // KEY STREAM
  input  logic                  key_valid,
  output logic                  key_ready,
`ifdef ESN_BUILD_DUAL
  input  logic [NumLanes-1:0]   key_lane_valid,
`endif
  input  logic [NumLanes-1:0][TagW-1:0] key_tag,
  input  esn_key_t [NumLanes-1:0] key,
  // RESULT STREAM
  output logic                  res_valid,
  input  logic                  res_ready,
`ifdef ESN_BUILD_DUAL
  output logic [NumLanes-1:0]   res_lane_valid,
`endif
  output logic [NumLanes-1:0][TagW-1:0] res_tag,
  output logic [NumLanes-1:0]   res_hit,
  output logic [NumLanes-1:0][RuleW-1:0] res_rule,
  output logic [NumLanes-1:0][ActionW-1:0] res_action,
  output logic [NumLanes-1:0]   res_error,
  // AXI4-LITE SLAVE
  input  logic                  s_axi_awvalid,
  output logic                  s_axi_awready,
  input  logic [AxiAddrW-1:0]   s_axi_awaddr,
  input  logic [2:0]            s_axi_awprot,
  input  logic                  s_axi_wvalid,
  output logic                  s_axi_wready,
  input  logic [AxiDataW-1:0]   s_axi_wdata,
  input  logic [AxiDataW/8-1:0] s_axi_wstrb,
  output logic                  s_axi_bvalid,
  input  logic                  s_axi_bready,
  output logic [1:0]            s_axi_bresp,
  input  logic                  s_axi_arvalid,
  output logic                  s_axi_arready,
  input  logic [AxiAddrW-1:0]   s_axi_araddr,
  input  logic [2:0]            s_axi_arprot,
  output logic                  s_axi_rvalid,
  input  logic                  s_axi_rready,
  output logic [AxiDataW-1:0]   s_axi_rdata,
  output logic [1:0]            s_axi_rresp,
  // INTERRUPT
  output logic                  irq
);

  // RESET
  logic rst_sync_n;

  esn_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // LANES
  // The single-lane build has no lane valid ports, and its one lane is valid
  // in every beat.
  logic [NumLanes-1:0]           key_lanes;
  // verilator lint_off UNUSEDSIGNAL
  logic [NumLanes-1:0]           res_lanes;  // no port in the single-lane build
  // verilator lint_on UNUSEDSIGNAL

`ifdef ESN_BUILD_DUAL
  assign key_lanes = key_lane_valid;
  assign res_lane_valid = res_lanes;
`else
  assign key_lanes = 1'b1;
`endif

  // PIPELINE
  logic                          intake_adv;
  esn_slot_t [NumStages-1:0]     intake_slot;
  esn_key_t [NumLanes-1:0]       intake_key_s0;
  logic                          intake_init_done;
  esn_slot_req_t                 update_intake_req;
  logic                          intake_update_grant;

  // LOOKUP PATH
  logic [NumLanes-1:0][EthCodeW-1:0] vmap_bvmem_eth_code_s2;
  logic [NumLanes-1:0][ProtoCodeW-1:0] vmap_bvmem_proto_code_s2;
  logic [NumLanes-1:0]           vmap_resolve_error_s2;
  logic [NumEngines-1:0][NumLanes-1:0][LabelW-1:0] pfx_bvmem_label_s5;
  logic [NumEngines-1:0][NumLanes-1:0] pfx_resolve_error_s4;
  logic [NumLanes-1:0][NumCols-1:0] bvmem_resolve_match_s6;
  logic [NumLanes-1:0]           bvmem_resolve_error_s6;
  logic [NumLanes-1:0][NumCols-1:0] range_resolve_match_s6;
  logic [NumLanes-1:0]           range_resolve_error_s6;
  esn_lookup_t [NumLanes-1:0]    resolve_lookup_s11;
  esn_lookup_t [NumLanes-1:0]    resolve_lookup_s12;
  logic [NumLanes-1:0][ActionW-1:0] action_intake_action_s12;
  logic [NumLanes-1:0]           action_intake_error_s12;

  // UPDATE SIDE
  esn_cmd_t                      host_update_cmd;
  logic                          host_update_cmd_valid;
  logic                          update_host_cmd_ready;
  esn_sts_t                      update_host_sts;
  logic                          update_host_sts_valid;
  logic                          host_update_sts_ready;
  logic                          update_host_busy;
  logic [ActionW-1:0]            host_default_action;
  esn_pm_cmd_t [NumEngines-1:0]  update_pfxmgr_cmd;
  esn_pm_sts_t [NumEngines-1:0]  pfxmgr_update_sts;
  esn_slot_req_t [NumEngines-1:0] pfxmgr_update_req;
  logic [NumEngines-1:0]         update_pfxmgr_grant;
  esn_pfx_req_t [NumEngines-1:0] pfxmgr_pfx_req;
  esn_pfx_rsp_t [NumEngines-1:0] pfx_pfxmgr_rsp;
  logic [NumEngines-1:0][NumLabels-1:0] pfxmgr_bvmem_cover;
  esn_vmap_eth_ctl_t             update_vmap_eth_ctl;
  esn_vmap_eth_sts_t             vmap_update_eth_sts;
  esn_vmap_proto_ctl_t           update_vmap_proto_ctl;
  esn_vmap_proto_sts_t           vmap_update_proto_sts;
  esn_pass_t                     update_pass;
  esn_commit_t                   update_resolve_commit;
  esn_meta_t                     update_resolve_meta;
  esn_act_wr_t                   update_action_wr;
  logic [NumCols-1:0]            resolve_valid;
  logic [BlockW-1:0]             update_resolve_block;
  esn_col_info_t [BlockCols-1:0] resolve_update_block_info;
  logic [BlockCols-1:0]          resolve_update_block_bad;
  esn_meta_rpt_t                 update_resolve_meta_rpt;
  logic [ColW-1:0]               host_resolve_column;
  esn_col_info_t                 resolve_host_column_info;
  esn_act_rsp_t                  action_update_act_rsp;
  esn_count_rsp_t                action_update_count_rsp;

  // PROTECTION
  esn_err_rpt_t [NumErrSources-1:0] units_scrub_err;
  logic [NumEngines-1:0]         pfxmgr_scrub_drop;
  logic [StrideAddrW-1:0]        scrub_intake_row;
  esn_err_rpt_t                  scrub_host_log_head;
  logic                          host_scrub_log_pop;
  logic [LogOverflowW-1:0]       scrub_host_overflow;
  logic                          host_scrub_overflow_clear;
  logic                          scrub_host_logged;
  esn_err_rpt_t                  scrub_update_logged;
  esn_target_t                   update_repair_target;
  logic [NumCols-1:0]            update_written;
  logic                          update_repair_clear;
  logic                          bvmem_update_repair_ok;
  logic                          range_update_repair_ok;

  // COPY HEAL
  esn_err_rpt_t                  scrub_update_heal_req;
  esn_err_rpt_t                  scrub_update_popped;
  esn_err_rpt_t                  update_scrub_healed;
  logic                          scrub_host_log_healed;
  esn_heal_sts_t                 bvmem_update_heal_sts;
  esn_heal_sts_t                 range_update_heal_sts;
  esn_heal_sts_t [NumEngines-1:0] pfx_update_heal_sts;
  esn_heal_sts_t                 action_update_heal_sts;

  // INTAKE
  esn_intake u_intake (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .key_valid               (key_valid),
    .key_ready               (key_ready),
    .key_lanes               (key_lanes),
    .key_tag                 (key_tag),
    .key                     (key),
    .res_valid               (res_valid),
    .res_ready               (res_ready),
    .res_lanes               (res_lanes),
    .res_tag                 (res_tag),
    .res_hit                 (res_hit),
    .res_rule                (res_rule),
    .res_action              (res_action),
    .res_error               (res_error),
    .intake_adv              (intake_adv),
    .intake_slot             (intake_slot),
    .intake_key_s0           (intake_key_s0),
    .intake_init_done        (intake_init_done),
    .update_intake_req       (update_intake_req),
    .intake_update_grant     (intake_update_grant),
    .scrub_intake_row        (scrub_intake_row),
    .resolve_lookup_s12      (resolve_lookup_s12),
    .action_intake_action_s12(action_intake_action_s12),
    .action_intake_error_s12 (action_intake_error_s12),
    .host_default_action     (host_default_action)
  );

  // VALUE MAPS
  esn_vmap u_vmap (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .intake_adv              (intake_adv),
    .intake_slot             (intake_slot),
    .intake_key_s0           (intake_key_s0),
    .vmap_bvmem_eth_code_s2  (vmap_bvmem_eth_code_s2),
    .vmap_bvmem_proto_code_s2(vmap_bvmem_proto_code_s2),
    .vmap_resolve_error_s2   (vmap_resolve_error_s2),
    .vmap_scrub_err          (units_scrub_err[ErrSrcVmap]),
    .update_vmap_eth_ctl     (update_vmap_eth_ctl),
    .vmap_update_eth_sts     (vmap_update_eth_sts),
    .update_vmap_proto_ctl   (update_vmap_proto_ctl),
    .vmap_update_proto_sts   (vmap_update_proto_sts)
  );

  // PREFIX ENGINES
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    esn_pfx #(
      .Engine(engine)
    ) u_pfx (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .intake_adv          (intake_adv),
      .intake_slot         (intake_slot),
      .intake_key_s0       (intake_key_s0),
      .pfx_bvmem_label_s5  (pfx_bvmem_label_s5[engine]),
      .pfx_resolve_error_s4(pfx_resolve_error_s4[engine]),
      .pfx_scrub_err       (units_scrub_err[ErrSrcSipPfx+engine]),
      .update_repair_target(update_repair_target),
      .pfx_update_heal_sts (pfx_update_heal_sts[engine]),
      .pfxmgr_pfx_req      (pfxmgr_pfx_req[engine]),
      .pfx_pfxmgr_rsp      (pfx_pfxmgr_rsp[engine])
    );

    esn_pfxmgr #(
      .Engine(engine)
    ) u_pfxmgr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .intake_adv         (intake_adv),
      .intake_slot        (intake_slot),
      .pfxmgr_pfx_req     (pfxmgr_pfx_req[engine]),
      .pfx_pfxmgr_rsp     (pfx_pfxmgr_rsp[engine]),
      .update_pfxmgr_cmd  (update_pfxmgr_cmd[engine]),
      .pfxmgr_update_sts  (pfxmgr_update_sts[engine]),
      .pfxmgr_update_req  (pfxmgr_update_req[engine]),
      .update_pfxmgr_grant(update_pfxmgr_grant[engine]),
      .pfxmgr_bvmem_cover (pfxmgr_bvmem_cover[engine]),
      .pfxmgr_scrub_err   (units_scrub_err[ErrSrcSipPfxmgr+engine]),
      .pfxmgr_scrub_drop  (pfxmgr_scrub_drop[engine])
    );
  end

  // BIT-VECTOR MEMORIES
  esn_bvmem u_bvmem (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .intake_adv              (intake_adv),
    .intake_slot             (intake_slot),
    .intake_key_s0           (intake_key_s0),
    .vmap_bvmem_eth_code_s2  (vmap_bvmem_eth_code_s2),
    .vmap_bvmem_proto_code_s2(vmap_bvmem_proto_code_s2),
    .pfx_bvmem_sip_label_s5  (pfx_bvmem_label_s5[0]),
    .pfx_bvmem_dip_label_s5  (pfx_bvmem_label_s5[1]),
    .update_pass             (update_pass),
    .pfxmgr_bvmem_sip_cover  (pfxmgr_bvmem_cover[0]),
    .pfxmgr_bvmem_dip_cover  (pfxmgr_bvmem_cover[1]),
    .resolve_valid           (resolve_valid),
    .update_written          (update_written),
    .update_repair_target    (update_repair_target),
    .update_repair_clear     (update_repair_clear),
    .bvmem_update_repair_ok  (bvmem_update_repair_ok),
    .bvmem_update_heal_sts   (bvmem_update_heal_sts),
    .bvmem_resolve_match_s6  (bvmem_resolve_match_s6),
    .bvmem_resolve_error_s6  (bvmem_resolve_error_s6),
    .bvmem_scrub_err         (units_scrub_err[ErrSrcBvmem])
  );

  // PORT RANGES
  esn_range u_range (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .intake_adv            (intake_adv),
    .intake_slot           (intake_slot),
    .intake_key_s0         (intake_key_s0),
    .update_pass           (update_pass),
    .resolve_valid         (resolve_valid),
    .update_written        (update_written),
    .update_repair_target  (update_repair_target),
    .update_repair_clear   (update_repair_clear),
    .range_update_repair_ok(range_update_repair_ok),
    .range_update_heal_sts (range_update_heal_sts),
    .range_resolve_match_s6(range_resolve_match_s6),
    .range_resolve_error_s6(range_resolve_error_s6),
    .range_scrub_err       (units_scrub_err[ErrSrcRange])
  );

  // RESOLVE
  esn_resolve u_resolve (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .intake_adv               (intake_adv),
    .intake_slot              (intake_slot),
    .bvmem_resolve_match_s6   (bvmem_resolve_match_s6),
    .bvmem_resolve_error_s6   (bvmem_resolve_error_s6),
    .range_resolve_match_s6   (range_resolve_match_s6),
    .range_resolve_error_s6   (range_resolve_error_s6),
    .vmap_resolve_error_s2    (vmap_resolve_error_s2),
    .pfx_resolve_error_s4     (pfx_resolve_error_s4),
    .update_resolve_commit    (update_resolve_commit),
    .update_resolve_meta      (update_resolve_meta),
    .resolve_valid            (resolve_valid),
    .resolve_scrub_err        (units_scrub_err[ErrSrcResolve]),
    .update_resolve_block     (update_resolve_block),
    .resolve_update_block_info(resolve_update_block_info),
    .resolve_update_block_bad (resolve_update_block_bad),
    .update_resolve_meta_rpt  (update_resolve_meta_rpt),
    .host_resolve_column      (host_resolve_column),
    .resolve_host_column_info (resolve_host_column_info),
    .resolve_lookup_s11       (resolve_lookup_s11),
    .resolve_lookup_s12       (resolve_lookup_s12)
  );

  // ACTIONS AND COUNTERS
  esn_action u_action (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .intake_adv              (intake_adv),
    .intake_slot             (intake_slot),
    .intake_key_s0           (intake_key_s0),
    .resolve_lookup_s11      (resolve_lookup_s11),
    .resolve_lookup_s12      (resolve_lookup_s12),
    .action_intake_action_s12(action_intake_action_s12),
    .action_intake_error_s12 (action_intake_error_s12),
    .action_scrub_err        (units_scrub_err[ErrSrcAction]),
    .resolve_action_valid    (resolve_valid),
    .update_action_wr        (update_action_wr),
    .update_repair_target    (update_repair_target),
    .action_update_heal_sts  (action_update_heal_sts),
    .action_update_act_rsp   (action_update_act_rsp),
    .action_update_count_rsp (action_update_count_rsp)
  );

  // UPDATE ENGINE
  esn_update u_update (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .intake_adv               (intake_adv),
    .intake_slot              (intake_slot),
    .intake_init_done         (intake_init_done),
    .host_update_cmd          (host_update_cmd),
    .host_update_cmd_valid    (host_update_cmd_valid),
    .update_host_cmd_ready    (update_host_cmd_ready),
    .update_host_sts          (update_host_sts),
    .update_host_sts_valid    (update_host_sts_valid),
    .host_update_sts_ready    (host_update_sts_ready),
    .update_host_busy         (update_host_busy),
    .update_intake_req        (update_intake_req),
    .intake_update_grant      (intake_update_grant),
    .update_pfxmgr_cmd        (update_pfxmgr_cmd),
    .pfxmgr_update_sts        (pfxmgr_update_sts),
    .pfxmgr_update_req        (pfxmgr_update_req),
    .update_pfxmgr_grant      (update_pfxmgr_grant),
    .update_vmap_eth_ctl      (update_vmap_eth_ctl),
    .vmap_update_eth_sts      (vmap_update_eth_sts),
    .update_vmap_proto_ctl    (update_vmap_proto_ctl),
    .vmap_update_proto_sts    (vmap_update_proto_sts),
    .update_pass              (update_pass),
    .update_resolve_commit    (update_resolve_commit),
    .update_resolve_meta      (update_resolve_meta),
    .update_action_wr         (update_action_wr),
    .resolve_valid            (resolve_valid),
    .update_resolve_block     (update_resolve_block),
    .resolve_update_block_info(resolve_update_block_info),
    .resolve_update_block_bad (resolve_update_block_bad),
    .update_resolve_meta_rpt  (update_resolve_meta_rpt),
    .action_update_act_rsp    (action_update_act_rsp),
    .action_update_count_rsp  (action_update_count_rsp),
    .update_scrub_err         (units_scrub_err[ErrSrcUpdate]),
    .scrub_update_logged      (scrub_update_logged),
    .scrub_update_heal_req    (scrub_update_heal_req),
    .scrub_update_popped      (scrub_update_popped),
    .update_scrub_healed      (update_scrub_healed),
    .bvmem_update_heal_sts    (bvmem_update_heal_sts),
    .range_update_heal_sts    (range_update_heal_sts),
    .pfx_update_heal_sts      (pfx_update_heal_sts),
    .action_update_heal_sts   (action_update_heal_sts),
    .update_repair_target     (update_repair_target),
    .update_written           (update_written),
    .update_repair_clear      (update_repair_clear),
    .bvmem_update_repair_ok   (bvmem_update_repair_ok),
    .range_update_repair_ok   (range_update_repair_ok)
  );

  // SCRUB AND ERROR LOG
  esn_scrub u_scrub (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .intake_adv               (intake_adv),
    .intake_slot              (intake_slot),
    .units_scrub_err          (units_scrub_err),
    .pfxmgr_scrub_drop        (pfxmgr_scrub_drop),
    .scrub_intake_row         (scrub_intake_row),
    .scrub_host_log_head      (scrub_host_log_head),
    .host_scrub_log_pop       (host_scrub_log_pop),
    .scrub_host_overflow      (scrub_host_overflow),
    .host_scrub_overflow_clear(host_scrub_overflow_clear),
    .scrub_host_logged        (scrub_host_logged),
    .scrub_host_log_healed    (scrub_host_log_healed),
    .scrub_update_logged      (scrub_update_logged),
    .scrub_update_heal_req    (scrub_update_heal_req),
    .scrub_update_popped      (scrub_update_popped),
    .update_scrub_healed      (update_scrub_healed)
  );

  // HOST
  esn_host u_host (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .s_axi_awvalid            (s_axi_awvalid),
    .s_axi_awready            (s_axi_awready),
    .s_axi_awaddr             (s_axi_awaddr),
    .s_axi_awprot             (s_axi_awprot),
    .s_axi_wvalid             (s_axi_wvalid),
    .s_axi_wready             (s_axi_wready),
    .s_axi_wdata              (s_axi_wdata),
    .s_axi_wstrb              (s_axi_wstrb),
    .s_axi_bvalid             (s_axi_bvalid),
    .s_axi_bready             (s_axi_bready),
    .s_axi_bresp              (s_axi_bresp),
    .s_axi_arvalid            (s_axi_arvalid),
    .s_axi_arready            (s_axi_arready),
    .s_axi_araddr             (s_axi_araddr),
    .s_axi_arprot             (s_axi_arprot),
    .s_axi_rvalid             (s_axi_rvalid),
    .s_axi_rready             (s_axi_rready),
    .s_axi_rdata              (s_axi_rdata),
    .s_axi_rresp              (s_axi_rresp),
    .irq                      (irq),
    .intake_init_done         (intake_init_done),
    .host_default_action      (host_default_action),
    .host_update_cmd          (host_update_cmd),
    .host_update_cmd_valid    (host_update_cmd_valid),
    .update_host_cmd_ready    (update_host_cmd_ready),
    .update_host_sts          (update_host_sts),
    .update_host_sts_valid    (update_host_sts_valid),
    .host_update_sts_ready    (host_update_sts_ready),
    .update_host_busy         (update_host_busy),
    .scrub_host_log_head      (scrub_host_log_head),
    .host_scrub_log_pop       (host_scrub_log_pop),
    .scrub_host_overflow      (scrub_host_overflow),
    .host_scrub_overflow_clear(host_scrub_overflow_clear),
    .scrub_host_logged        (scrub_host_logged),
    .scrub_host_log_healed    (scrub_host_log_healed),
    .host_resolve_column      (host_resolve_column),
    .resolve_host_column_info (resolve_host_column_info)
  );

endmodule
