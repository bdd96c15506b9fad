// Formal harness for esn_resolve: the best first hit of the blocks, and the valid mask.
module esn_resolve_props
  import esn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           intake_adv,
    input esn_slot_t                      slot_issue,
    input logic          [   NumCols-1:0] bvmem_resolve_match_s6,
    input logic                           bvmem_resolve_error_s6,
    input logic          [   NumCols-1:0] range_resolve_match_s6,
    input logic                           range_resolve_error_s6,
    input logic                           vmap_resolve_error_s2,
    input logic          [NumEngines-1:0] pfx_resolve_error_s4,
    input esn_commit_t                    update_resolve_commit,
    input esn_meta_t                      update_resolve_meta,
    input esn_meta_rpt_t                  update_resolve_meta_rpt,
    input logic          [    BlockW-1:0] update_resolve_block,
    input logic          [      ColW-1:0] host_resolve_column,
    input logic                           track_pick  // free choice of the key to follow
);

  localparam int unsigned StageW = 4;

  typedef struct packed {
    logic             hit;
    logic [PrioW-1:0] prio;
    logic [RuleW-1:0] rule;
    logic [ColW-1:0]  column;
  } cand_t;

  esn_slot_t     [NumStages-1:0] intake_slot;
  logic          [NumStages-1:0] slot_issued;
  logic          [  NumCols-1:0] resolve_valid;
  esn_err_rpt_t                  resolve_scrub_err;
  esn_col_info_t [BlockCols-1:0] resolve_update_block_info;
  logic          [BlockCols-1:0] resolve_update_block_bad;
  esn_col_info_t                 resolve_host_column_info;
  esn_lookup_t                   resolve_lookup_s11;
  esn_lookup_t                   resolve_lookup_s12;

  esn_slot_line u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .intake_adv (intake_adv),
      .slot_issue (slot_issue),
      .intake_slot(intake_slot),
      .slot_issued(slot_issued),
      .slot_parity()
  );

  esn_resolve u_resolve (.*);

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // CANDIDATE ORDER
  // A hit beats a miss, then the higher priority, then the lower rule index.
  // Equal candidates keep the earlier one, so ties go to the lower column.
  function automatic logic outranks(input cand_t a, input cand_t b);
    if (!a.hit) return 1'b0;
    if (!b.hit) return 1'b1;
    if (a.prio != b.prio) return a.prio > b.prio;
    return a.rule < b.rule;
  endfunction

  function automatic cand_t column_cand(input int unsigned column);
    cand_t cand;
    cand.hit = 1'b1;
    cand.prio = u_resolve.meta_q[column].prio;
    cand.rule = u_resolve.meta_q[column].rule;
    cand.column = ColW'(column);
    return cand;
  endfunction

  // TRACKED KEY
  // The key is picked in stage 6 with its hits. Its candidates are taken in
  // stage 8, where the metadata is read.
  logic                         take_key;
  logic                         tracking_q;
  logic         [   StageW-1:0] stage_q;
  logic         [  NumCols-1:0] hits_q;
  cand_t        [NumBlocks-1:0] first_q;  // lowest hit column of each block

  assign take_key = intake_adv && (intake_slot[StageStrideCheck].kind == SlotKey) && track_pick
      && !tracking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      stage_q <= '0;
    end else if (take_key) begin
      tracking_q <= 1'b1;
      stage_q <= StageW'(StageFirstHit);
    end else if (tracking_q && intake_adv) begin
      tracking_q <= (stage_q != StageW'(StageResult));
      stage_q <= stage_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_key) begin
      hits_q <= bvmem_resolve_match_s6 & range_resolve_match_s6 & resolve_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tracking_q && intake_adv && (stage_q == StageW'(StageMetaSelect))) begin
      for (int block = 0; block < NumBlocks; block++) begin
        cand_t first;
        first = '0;
        for (int index = 0; index < BlockCols; index++) begin
          if (hits_q[block*BlockCols+index] && !first.hit) begin
            first = column_cand(block * BlockCols + index);
          end
        end
        first_q[block] <= first;
      end
    end
  end

  // best of the blocks, the lower block on a tie
  function automatic cand_t best_of(input cand_t [NumBlocks-1:0] cands);
    cand_t best;
    best = '0;
    for (int block = 0; block < NumBlocks; block++) begin
      if (outranks(cands[block], best)) best = cands[block];
    end
    return best;
  endfunction

  cand_t tree;  // best of the first hits

  assign tree = best_of(first_q);

  // RESULT
  logic result_s11;
  logic result_s12;

  assign result_s11 = rst_n && tracking_q && (stage_q == StageW'(StageActionRead));
  assign result_s12 = rst_n && tracking_q && (stage_q == StageW'(StageResult));

  // The result is the best of the per-block first hits, whatever the
  // metadata. That it is the best hit of all where each block keeps its
  // columns in rank order is checked by the simulation copy only.
  a_hit : assert property (@(posedge clk) !result_s11 || resolve_lookup_s11.hit == tree.hit);
  a_first_hit_tree : assert property (@(posedge clk)
      !result_s11 || !tree.hit
      || (resolve_lookup_s11.rule == tree.rule && resolve_lookup_s11.column == tree.column));
  a_result_s12 : assert property (@(posedge clk)
      !result_s12 || (resolve_lookup_s12.hit == tree.hit && (!tree.hit
      || (resolve_lookup_s12.rule == tree.rule && resolve_lookup_s12.column == tree.column))));

  // INDUCTION INVARIANTS
  // Each stage register of the tracked key holds what the harness expects.
  logic first_s8_ok;
  logic cand_s9_ok;
  logic first_clean;  // a block without a hit has an empty candidate

  always_comb begin
    first_s8_ok = 1'b1;
    cand_s9_ok = 1'b1;
    first_clean = 1'b1;
    for (int block = 0; block < NumBlocks; block++) begin
      logic hit;
      logic [BlockColW-1:0] index;
      hit = 1'b0;
      index = '0;
      for (int column = BlockCols - 1; column >= 0; column--) begin
        if (hits_q[block*BlockCols+column]) begin
          hit = 1'b1;
          index = BlockColW'(column);
        end
      end
      first_s8_ok &= (u_resolve.g_lane[0].u_lane.first_s8_q[block].hit == hit)
          && (!hit || u_resolve.g_lane[0].u_lane.first_s8_q[block].index == index)
          && (u_resolve.g_lane[0].u_lane.check_s8_q[block] == hit);
      first_clean &= first_q[block].hit || (first_q[block] == '0);
      cand_s9_ok &= (u_resolve.g_lane[0].u_lane.cand_s9_q[block] == first_q[block])
          && (u_resolve.g_lane[0].u_lane.check_s9_q[block] == first_q[block].hit);
    end
  end

  i_stage_range : assert property (@(posedge clk)
      !rst_n || !tracking_q
      || (stage_q >= StageW'(StageFirstHit) && stage_q <= StageW'(StageResult)));
  i_kind : assert property (@(posedge clk)
      !rst_n || !tracking_q || intake_slot[stage_q].kind == SlotKey);
  i_hits_s7 : assert property (@(posedge clk)
      !rst_n || !tracking_q || stage_q != StageW'(StageFirstHit) || u_resolve.g_lane[0].u_lane.hit_s7_q == hits_q);
  i_first_s8 : assert property (@(posedge clk)
      !rst_n || !tracking_q || stage_q != StageW'(StageMetaSelect) || first_s8_ok);
  i_first_clean : assert property (@(posedge clk)
      !rst_n || !tracking_q || stage_q <= StageW'(StageMetaSelect) || first_clean);
  i_cand_s9 : assert property (@(posedge clk)
      !rst_n || !tracking_q || stage_q != StageW'(StageTreeLow) || cand_s9_ok);
  i_cand_s10 : assert property (@(posedge clk)
      !rst_n || !tracking_q || stage_q != StageW'(StageTreeHigh) || u_resolve.g_lane[0].u_lane.cand_s10_q[0] == tree);

  // REPORT PICK
  // Each grant is one requesting block, the first after the block granted
  // last, and every request is granted. The harness keeps the last grant,
  // and the design's mask of the blocks above it is an invariant.
  logic [NumBlocks-1:0] pick_request;
  logic [NumBlocks-1:0] pick_grant;
  logic                 pick_granted_q;
  logic [   BlockW-1:0] pick_last_q;
  int unsigned          pick_index;
  logic                 pick_skipped;
  logic [NumBlocks-1:0] pick_above;

  assign pick_request = u_resolve.report_request_s9;
  assign pick_grant = u_resolve.report_grant_s9;

  always_comb begin
    pick_index = 0;
    for (int block = 0; block < NumBlocks; block++) begin
      if (pick_grant[block]) pick_index = block;
    end
    pick_skipped = 1'b0;
    pick_above = '0;
    for (int block = 0; block < NumBlocks; block++) begin
      logic ahead;
      if (!pick_granted_q) begin
        ahead = block < pick_index;
      end else if (int'(pick_last_q) < pick_index) begin
        ahead = (block > int'(pick_last_q)) && (block < pick_index);
      end else begin
        ahead = (block > int'(pick_last_q)) || (block < pick_index);
      end
      pick_skipped |= pick_request[block] && ahead;
      pick_above[block] = pick_granted_q && (block > int'(pick_last_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_granted_q <= 1'b0;
      pick_last_q <= '0;
    end else if (|pick_grant) begin
      pick_granted_q <= 1'b1;
      pick_last_q <= BlockW'(pick_index);
    end
  end

  a_pick_one : assert property (@(posedge clk) !rst_n || (pick_grant & (pick_grant - 1'b1)) == '0);
  a_pick_requested : assert property (@(posedge clk) !rst_n || (pick_grant & ~pick_request) == '0);
  a_pick_on_request : assert property (@(posedge clk) !rst_n || !(|pick_request) || (|pick_grant));
  a_pick_order : assert property (@(posedge clk) !rst_n || !(|pick_grant) || !pick_skipped);
  i_pick_mask : assert property (@(posedge clk)
      !rst_n || u_resolve.u_report_pick.after_q == pick_above);

  // COMMITTED-VALID MASK
  // The mask changes only on the advance that moves a commit slot out of
  // stage 6, and then the set and the clear land in that same cycle.
  logic                 commit_s6;
  logic                 live_q;  // out of reset in the cycle before
  logic                 commit_q;
  esn_commit_t          commit_operand_q;
  logic [  NumCols-1:0] valid_q;
  logic [  NumCols-1:0] valid_next;

  assign commit_s6 = intake_adv && intake_slot[StageStrideCheck].kind == SlotUpdate
      && intake_slot[StageStrideCheck].uop == UopValid;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    commit_q <= commit_s6;
    commit_operand_q <= update_resolve_commit;
    valid_q <= resolve_valid;
  end

  always_comb begin
    valid_next = valid_q;
    if (commit_q) begin
      for (int column = 0; column < NumCols; column++) begin
        if (commit_operand_q.clear_en && commit_operand_q.clear_column == ColW'(column)) begin
          valid_next[column] = 1'b0;
        end
        if (commit_operand_q.set_en && commit_operand_q.set_column == ColW'(column)) begin
          valid_next[column] = 1'b1;
        end
      end
    end
  end

  a_mask_on_commit : assert property (@(posedge clk)
      !rst_n || !live_q || resolve_valid == valid_next);

endmodule
