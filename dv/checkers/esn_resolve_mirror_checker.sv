// Simulation copy of the formal properties of esn_resolve, for each lookup lane.
module esn_resolve_mirror_checker
  import esn_pkg::*;
#(
    localparam int unsigned EntryW = PrioW + RuleW + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                intake_adv,
    input esn_slot_t   [NumStages-1:0]         intake_slot,
    input logic        [  NumCols-1:0]         bvmem_resolve_match_s6,
    input logic        [  NumCols-1:0]         range_resolve_match_s6,
    input logic                                lane_on_s6,
    input logic        [  NumCols-1:0]         resolve_valid,
    input logic        [  NumCols-1:0][EntryW-1:0] meta_q,
    input esn_lookup_t                         resolve_lookup_s11,
    input esn_lookup_t                         resolve_lookup_s12
);

  localparam int unsigned StageW = 4;

  typedef struct packed {
    logic             hit;
    logic [PrioW-1:0] prio;
    logic [RuleW-1:0] rule;
    logic [ColW-1:0]  column;
  } cand_t;

  // CANDIDATE ORDER
  function automatic logic outranks(input cand_t a, input cand_t b);
    if (!a.hit) return 1'b0;
    if (!b.hit) return 1'b1;
    if (a.prio != b.prio) return a.prio > b.prio;
    return a.rule < b.rule;
  endfunction

  function automatic cand_t column_cand(input int unsigned column);
    cand_t cand;
    cand.hit = 1'b1;
    {cand.prio, cand.rule} = meta_q[column][EntryW-1:1];
    cand.column = ColW'(column);
    return cand;
  endfunction

  // TRACKED KEY
  // The key to follow is drawn at random here and left free in the proof.
  // A lane other than lane 0 follows only keys that it holds.
  logic                         track_pick;
  logic                         take_key;
  logic                         tracking_q;
  logic         [   StageW-1:0] stage_q;
  logic         [  NumCols-1:0] hits_q;
  cand_t        [NumBlocks-1:0] first_q;
  cand_t        [NumBlocks-1:0] block_best_q;

  always_ff @(posedge clk) track_pick <= 1'($urandom);

  assign take_key = intake_adv && (intake_slot[StageStrideCheck].kind == SlotKey) && lane_on_s6
      && track_pick && !tracking_q;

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
        cand_t best;
        first = '0;
        best = '0;
        for (int index = 0; index < BlockCols; index++) begin
          if (hits_q[block*BlockCols+index]) begin
            if (!first.hit) first = column_cand(block * BlockCols + index);
            if (outranks(column_cand(block * BlockCols + index), best)) begin
              best = column_cand(block * BlockCols + index);
            end
          end
        end
        first_q[block] <= first;
        block_best_q[block] <= best;
      end
    end
  end

  function automatic cand_t best_of(input cand_t [NumBlocks-1:0] cands);
    cand_t best;
    best = '0;
    for (int block = 0; block < NumBlocks; block++) begin
      if (outranks(cands[block], best)) best = cands[block];
    end
    return best;
  endfunction

  cand_t tree;
  cand_t best;
  logic  ranked;

  assign tree = best_of(first_q);
  assign best = best_of(block_best_q);
  assign ranked = (first_q == block_best_q);

  // RESULT
  logic result_s11;
  logic result_s12;

  assign result_s11 = tracking_q && (stage_q == StageW'(StageActionRead));
  assign result_s12 = tracking_q && (stage_q == StageW'(StageResult));

  // Reset is still unknown in the first cycles of a four-state run, so the
  // checks are off until it is a clean high.
  a_hit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    result_s11 |-> resolve_lookup_s11.hit == tree.hit);

  a_first_hit_tree :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    result_s11 && tree.hit |-> resolve_lookup_s11.rule == tree.rule
        && resolve_lookup_s11.column == tree.column);

  a_best_hit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    result_s11 && ranked |-> resolve_lookup_s11.hit == best.hit
        && (!best.hit || (resolve_lookup_s11.rule == best.rule
        && resolve_lookup_s11.column == best.column)));

  a_result_s12 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    result_s12 |-> resolve_lookup_s12.hit == tree.hit
        && (!tree.hit || (resolve_lookup_s12.rule == tree.rule
        && resolve_lookup_s12.column == tree.column)));

  // REACHABILITY
  c_hit_beyond_block_0 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    result_s11 && ranked && best.hit && best.column >= ColW'(BlockCols));

  c_two_blocks_hit :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    result_s11 && first_q[0].hit && first_q[NumBlocks-1].hit);

endmodule

bind esn_resolve_lane esn_resolve_mirror_checker u_resolve_mirror_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .intake_adv            (intake_adv),
    .intake_slot           (intake_slot),
    .bvmem_resolve_match_s6(bvmem_resolve_match_s6),
    .range_resolve_match_s6(range_resolve_match_s6),
    .lane_on_s6            (lane_on_s6),
    .resolve_valid         (resolve_valid),
    .meta_q                (resolve_meta),
    .resolve_lookup_s11    (resolve_lookup_s11),
    .resolve_lookup_s12    (resolve_lookup_s12)
);
