// Assertions on the prefix engine's hits, reports and responses.
// Checkers look at a few fields of wide structs.
// verilator lint_off UNUSEDSIGNAL
module esn_pfx_checker
  import esn_pkg::*;
  import esn_pfx_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      intake_adv,
    input esn_slot_t      [NumStages-1:0]                            intake_slot,
    input logic           [ NumLanes-1:0][NumGroups-1:0]             group_hit_s3,
    input logic           [ NumLanes-1:0][NumGroups-1:0][LabelW-1:0] group_label_s3,
    input logic           [ NumLanes-1:0][NumGroups-1:0]             group_hit_s4,
    input logic           [ NumLanes-1:0][NumGroups-1:0][LabelW-1:0] group_label_s4,
    input logic           [ NumLanes-1:0]                            pfx_resolve_error_s4,
    input logic           [ NumLanes-1:0]                            lane_key_s3,
    input logic                                                      idle_s3,
    input logic                                                      probe_s3,
    input logic                                                      read_s3,
    input logic                                                      scan_s3,
    input esn_err_rpt_t                                              pfx_scrub_err,
    input logic                                                      write_s2,
    input logic                                                      heal_read_s2,
    input logic                                                      heal_write_s2,
    input esn_heal_sts_t                                             pfx_update_heal_sts,
    input esn_pfx_req_t                                              pfxmgr_pfx_req,
    input esn_pfx_group_t [NumGroups-1:0]                            group_cfg_q,
    input esn_pfx_stash_t [StashDepth-1:0]                           stash_q,
    input esn_pfx_group_t [StashDepth-1:0]                           stash_cfg_q,
    input esn_pfx_rsp_t                                              pfx_pfxmgr_rsp
);

  function automatic logic slot_is(input esn_slot_t slot, input esn_uop_e uop);
    return (slot.kind == SlotUpdate) && (slot.uop == uop) && (slot.engine == Engine[0]);
  endfunction

  logic stage3_op, stage2_write;

  assign stage3_op = slot_is(
      intake_slot[StageBucketCheck], UopPfxRead
  ) || slot_is(
      intake_slot[StageBucketCheck], UopPfxProbe
  ) || slot_is(
      intake_slot[StageBucketCheck], UopPfxScan
  );
  assign stage2_write = slot_is(intake_slot[StageBucketRead], UopPfxWrite);

  // GROUP TABLE COPY
  // Ops hash, compare and cover with the engine's copy of the group table in
  // stages 1 to 3, so the manager's table must have held for a cycle by then.
  logic op_reads_groups;

  always_comb begin
    op_reads_groups = 1'b0;
    for (int stage = StageHash; stage <= StageBucketCheck; stage++) begin
      if (slot_is(
              intake_slot[stage], UopPfxProbe
          ) || slot_is(
              intake_slot[stage], UopPfxScan
          ) || slot_is(
              intake_slot[stage], UopPfxRead
          )) begin
        op_reads_groups = 1'b1;
      end
    end
  end

  a_group_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_reads_groups |-> (group_cfg_q == pfxmgr_pfx_req.group_cfg))
  else $fatal(1, "op slot in stages 1 to 3 while the group table copy lags the manager's");

  // STAGE 3 DECODE
  // The engine keeps its own copy of the stage 3 slot kinds. Lane 0 holds a
  // key in every key slot.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_decode
    a_stage3_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_key_s3[lane] == ((intake_slot[StageBucketCheck].kind == SlotKey)
        && ((lane == 0) || intake_slot[StageBucketCheck].lanes[lane])))
    else $fatal(1, "stage 3 key flag of lane %0d differs from the slot in stage 3", lane);
  end

  a_stage3_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (idle_s3 == (intake_slot[StageBucketCheck].kind == SlotIdle))
      && (probe_s3 == slot_is(
      intake_slot[StageBucketCheck], UopPfxProbe
  )) && (read_s3 == slot_is(
      intake_slot[StageBucketCheck], UopPfxRead
  )) && (scan_s3 == slot_is(
      intake_slot[StageBucketCheck], UopPfxScan
  )))
  else $fatal(1, "stage 3 decode differs from the slot in stage 3");

  // HIT LABELS
  // The stage 3 stash registers have no reset and load only on an advance,
  // so they hold power-up values until the first one. The hits of a lane
  // are checked only when a slot reads them: the lane's key, or in lane 0 a
  // probe, read or scan whose response the manager reads.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic hits_read_s3;

    assign hits_read_s3 = lane_key_s3[lane] || ((lane == 0) && (probe_s3 || read_s3 || scan_s3));

    for (genvar group = 0; group < NumGroups; group++) begin : g_group
      a_hit_label_s3 :
      assert property (@(posedge clk) disable iff (!rst_n)
          hits_read_s3 && group_hit_s3[lane][group] |-> (group_label_s3[lane][group] != '0))
      else $fatal(1, "lane %0d group %0d hits with label 0 in stage 3", lane, group);

      a_hit_label_s4 :
      assert property (@(posedge clk) disable iff (!rst_n)
          group_hit_s4[lane][group] |-> (group_label_s4[lane][group] != '0))
      else $fatal(1, "lane %0d group %0d hits with label 0 in stage 4", lane, group);
    end

    // a lane without a key flags nothing
    a_error_on_key :
    assert property (@(posedge clk) disable iff (!rst_n)
        pfx_resolve_error_s4[lane] |-> (intake_slot[StageLongest].kind == SlotKey)
        && ((lane == 0) || intake_slot[StageLongest].lanes[lane]))
    else $fatal(1, "lookup error flag of lane %0d on a slot without its key", lane);
  end

  // RESPONSES
  // The response is registered and follows its advance by one cycle.
  a_rsp_on_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pfx_pfxmgr_rsp.valid |-> $past(
      intake_adv && (stage3_op || stage2_write)
  ))
  else $fatal(1, "prefix response without an update slot of this engine");

  a_rsp_on_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv && (stage3_op || stage2_write) |=> pfx_pfxmgr_rsp.valid)
  else $fatal(1, "update slot of this engine left without a response");

  // the manager reads the probe hits in the cycle after the response
  a_probe_hits_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxProbe) |=>
      (pfx_pfxmgr_rsp.probe_hit == $past(
      pfx_pfxmgr_rsp.group_hit
  )) && (pfx_pfxmgr_rsp.probe_label == $past(
      pfx_pfxmgr_rsp.group_label
  )))
  else $fatal(1, "probe hits in the cycle after the probe response differ from the response");

  // ERROR REPORTS
  a_report_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n) pfx_scrub_err.valid |-> $past(
      intake_adv && (intake_slot[StageBucketCheck].kind inside {SlotKey, SlotIdle})
  ))
  else $fatal(1, "scrub report outside an advancing key or idle slot");

  // the stash has one copy
  a_stash_report_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfx_scrub_err.valid && (pfx_scrub_err.table_id inside {TblSipStash, TblDipStash})
      |-> (pfx_scrub_err.copy == '0))
  else $fatal(1, "stash report names copy %0d", pfx_scrub_err.copy);

  // STASH GROUP SETTINGS
  // An entry's settings equal those of its group in the group table copy,
  // right after a write of the entry and otherwise once the copy and the
  // entry have held for a cycle.
  localparam int unsigned GroupIndexW = $clog2(NumGroups);

  for (genvar entry = 0; entry < StashDepth; entry++) begin : gen_stash_cfg
    logic written;

    assign written = intake_adv && write_s2 && pfxmgr_pfx_req.stash &&
        (pfxmgr_pfx_req.entry == StashW'(entry));

    a_stash_cfg_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        $stable(group_cfg_q) && ($past(written) || $stable(stash_q[entry])) |->
        (stash_cfg_q[entry] == group_cfg_q[stash_q[entry].group[GroupIndexW-1:0]]))
    else $fatal(1, "stash entry %0d holds the settings of another group", entry);
  end

  // HEAL
  // The heal write takes the row kept by the heal read, so no bucket write
  // of the engine may come in between.
  logic heal_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_open_q <= 1'b0;
    end else if (intake_adv && heal_read_s2) begin
      heal_open_q <= 1'b1;
    end else if (intake_adv && heal_write_s2) begin
      heal_open_q <= 1'b0;
    end
  end

  a_heal_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      heal_open_q && intake_adv |-> !(write_s2 && !pfxmgr_pfx_req.stash))
  else $fatal(1, "bucket write between a heal read and its write");

  a_heal_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) intake_adv && heal_write_s2 |-> heal_open_q)
  else $fatal(1, "heal write without a heal read of the engine before it");

  a_heal_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      (intake_adv && heal_write_s2) |=> pfx_update_heal_sts.valid)
  else $fatal(1, "no heal status in the cycle after the heal write left stage 2");

  a_heal_status_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfx_update_heal_sts.valid |-> $past(intake_adv && heal_write_s2))
  else $fatal(1, "heal status without the heal write leaving stage 2");

  a_heal_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (NumCopies == 1) |-> (pfx_update_heal_sts == '0))
  else $fatal(1, "heal status in the single-lane build");

endmodule
// verilator lint_on UNUSEDSIGNAL

bind esn_pfx esn_pfx_checker #(
    .Engine(Engine)
) u_esn_pfx_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .intake_adv          (intake_adv),
    .intake_slot         (intake_slot),
    .group_hit_s3        (group_hit_s3),
    .group_label_s3      (group_label_s3),
    .group_hit_s4        (group_hit_s4),
    .group_label_s4      (group_label_s4),
    .pfx_resolve_error_s4(pfx_resolve_error_s4),
    .lane_key_s3         (lane_key_s3),
    .idle_s3             (idle_s3),
    .probe_s3            (probe_s3),
    .read_s3             (read_s3),
    .scan_s3             (scan_s3),
    .pfx_scrub_err       (pfx_scrub_err),
    .write_s2            (write_s2),
    .heal_read_s2        (heal_read_s2),
    .heal_write_s2       (heal_write_s2),
    .pfx_update_heal_sts (pfx_update_heal_sts),
    .pfxmgr_pfx_req      (pfxmgr_pfx_req),
    .group_cfg_q         (group_cfg_q),
    .stash_q             (stash_q),
    .stash_cfg_q         (stash_cfg_q),
    .pfx_pfxmgr_rsp      (pfx_pfxmgr_rsp)
);
