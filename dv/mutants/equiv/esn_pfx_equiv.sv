// Equivalence harness for mutant m050 of esn_pfx: both engines on the same inputs.
module esn_pfx_equiv
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      intake_adv,
    input  esn_slot_t     [NumStages-1:0]             intake_slot,
    input  esn_key_t      [ NumLanes-1:0]             intake_key_s0,
    input  esn_target_t                               update_repair_target,
    input  esn_pfx_req_t                              pfxmgr_pfx_req,
    output logic out_gold,
    output logic out_gate
);
  logic [NumLanes-1:0][LabelW-1:0] label_gold, label_gate;
  logic [NumLanes-1:0] error_gold, error_gate;
  esn_err_rpt_t err_gold, err_gate;
  esn_heal_sts_t heal_gold, heal_gate;
  esn_pfx_rsp_t rsp_gold, rsp_gate;
  esn_pfx_gold u_gold (.clk(clk), .rst_n(rst_n), .intake_adv(intake_adv), .intake_slot(intake_slot),
      .intake_key_s0(intake_key_s0), .pfx_bvmem_label_s5(label_gold), .pfx_resolve_error_s4(error_gold),
      .pfx_scrub_err(err_gold), .update_repair_target(update_repair_target), .pfx_update_heal_sts(heal_gold),
      .pfxmgr_pfx_req(pfxmgr_pfx_req), .pfx_pfxmgr_rsp(rsp_gold));
  esn_pfx_gate u_gate (.clk(clk), .rst_n(rst_n), .intake_adv(intake_adv), .intake_slot(intake_slot),
      .intake_key_s0(intake_key_s0), .pfx_bvmem_label_s5(label_gate), .pfx_resolve_error_s4(error_gate),
      .pfx_scrub_err(err_gate), .update_repair_target(update_repair_target), .pfx_update_heal_sts(heal_gate),
      .pfxmgr_pfx_req(pfxmgr_pfx_req), .pfx_pfxmgr_rsp(rsp_gate));
  assign out_gold = ^{label_gold, error_gold, err_gold, heal_gold, rsp_gold};
  assign out_gate = ^{label_gate, error_gate, err_gate, heal_gate, rsp_gate};
  // The mutant changes one continuous assignment and leaves the rest of the
  // module as it is, so the two engines are equal when that assignment
  // drives the same value for every input.
  always_comb assert (u_gold.heal_table == u_gate.heal_table);
endmodule
