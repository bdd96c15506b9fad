// One lane of resolve: match AND, first hit per block, metadata read and priority tree.
module esn_resolve_lane
  import esn_pkg::*;
#(
    parameter  int unsigned Lane       = 0,
    localparam int unsigned ColIndexW  = $clog2(NumCols),
    localparam int unsigned MetaEntryW = PrioW + RuleW + 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         intake_adv,
    input  esn_slot_t   [ NumStages-1:0]                 intake_slot,
    input  logic        [   NumCols-1:0]                 bvmem_resolve_match_s6,
    input  logic                                         bvmem_resolve_error_s6,
    input  logic        [   NumCols-1:0]                 range_resolve_match_s6,
    input  logic                                         range_resolve_error_s6,
    input  logic                                         vmap_resolve_error_s2,
    input  logic        [NumEngines-1:0]                 pfx_resolve_error_s4,
    input  logic        [   NumCols-1:0]                 resolve_valid,
    input  logic        [   NumCols-1:0][MetaEntryW-1:0] resolve_meta,
    output logic        [ NumBlocks-1:0]                 lane_bad_s9,
    output logic        [ NumBlocks-1:0][ ColIndexW-1:0] lane_column_s9,
    output esn_lookup_t                                  resolve_lookup_s11,
    output esn_lookup_t                                  resolve_lookup_s12
);

  // TREE SHAPE
  // Two levels of 4-input nodes cover up to 16 blocks. Missing inputs of a
  // node are tied to a candidate without a hit.
  localparam int unsigned NodeInputs = 4;
  localparam int unsigned NumNodesLow = (NumBlocks + NodeInputs - 1) / NodeInputs;
  localparam int unsigned NumNodesHigh = (NumNodesLow + NodeInputs - 1) / NodeInputs;

  typedef struct packed {
    logic             hit;
    logic [PrioW-1:0] prio;
    logic [RuleW-1:0] rule;
    logic [ColW-1:0]  column;
  } esn_cand_t;

  typedef struct packed {
    logic                 hit;
    logic [BlockColW-1:0] index;
  } esn_first_t;

  typedef struct packed {
    logic [PrioW-1:0] prio;
    logic [RuleW-1:0] rule;
    logic             parity;  // even, over priority and rule
  } esn_meta_entry_t;

  esn_meta_entry_t [NumCols-1:0] meta_entry;

  assign meta_entry = resolve_meta;

  // CANDIDATE ORDER
  // a is better than b: a hit, then higher priority, then lower rule index.
  // The column only rides along.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic better(input esn_cand_t a, input esn_cand_t b);
    if (!a.hit) return 1'b0;
    if (!b.hit) return 1'b1;
    if (a.prio != b.prio) return a.prio > b.prio;
    return a.rule < b.rule;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // All six pairs are compared at once. An input wins when it is better than
  // every earlier input and no later input is better than it, so ties go to
  // the lower input.
  function automatic esn_cand_t node_best(input esn_cand_t [NodeInputs-1:0] cand);
    logic [NodeInputs-1:0][NodeInputs-1:0] beats;
    logic [NodeInputs-1:0] win;
    esn_cand_t best;
    beats = '0;
    for (int low = 0; low < NodeInputs; low++) begin
      for (int high = low + 1; high < NodeInputs; high++) begin
        beats[high][low] = better(cand[high], cand[low]);
        beats[low][high] = !beats[high][low];
      end
    end
    best = '0;
    for (int input_index = 0; input_index < NodeInputs; input_index++) begin
      win[input_index] = 1'b1;
      for (int other = 0; other < NodeInputs; other++) begin
        if (other != input_index) win[input_index] &= beats[input_index][other];
      end
      best |= cand[input_index] & {$bits(esn_cand_t) {win[input_index]}};
    end
    return best;
  endfunction

  function automatic esn_first_t first_hit(input logic [BlockCols-1:0] hits);
    esn_first_t first;
    first = '0;
    for (int column = BlockCols - 1; column >= 0; column--) begin
      if (hits[column]) begin
        first.hit   = 1'b1;
        first.index = BlockColW'(column);
      end
    end
    return first;
  endfunction

  // SLOT DECODE
  // Lane 0 holds a key in every key slot and also serves the scrub read of
  // idle slots. Another lane works only when its lane bit is set, so an
  // empty lane finds no hit, checks no entry and reports nothing.
  logic lane_on_s6;
  logic key_s7;
  logic idle_s7;
  logic key_s9;

  if (Lane == 0) begin : g_first
    assign lane_on_s6 = 1'b1;
    assign idle_s7 = (intake_slot[StageFirstHit].kind == SlotIdle);
  end else begin : g_other
    assign lane_on_s6 = intake_slot[StageStrideCheck].lanes[Lane];
    assign idle_s7 = 1'b0;
  end

  assign key_s7 = (intake_slot[StageFirstHit].kind == SlotKey);
  assign key_s9 = (intake_slot[StageTreeLow].kind == SlotKey);

  // ERROR BITS
  // error_q[k] belongs to the slot in stage k.
  logic meta_error_s9;
  logic [StageTreeHigh:StageBucketCheck] error_q;
  logic [StageTreeHigh:StageBucketCheck] error_next;

  always_comb begin
    error_next = error_q;
    for (int stage = StageBucketCheck; stage <= StageTreeHigh; stage++) begin
      if (stage == StageBucketCheck) begin
        error_next[stage] = vmap_resolve_error_s2;
      end else if (stage == StageLongest + 1) begin
        error_next[stage] = error_q[stage-1] || (|pfx_resolve_error_s4);
      end else if (stage == StageStrideCheck + 1) begin
        error_next[stage] = error_q[stage-1] || bvmem_resolve_error_s6 || range_resolve_error_s6;
      end else if (stage == StageTreeLow + 1) begin
        error_next[stage] = error_q[stage-1] || meta_error_s9;
      end else begin
        error_next[stage] = error_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (intake_adv) begin
      error_q <= error_next;
    end
  end

  // STAGE 6 MATCH
  // The valid mask is shared by every lane, so a commit takes effect in all
  // lanes on the same advance.
  logic [NumCols-1:0] hit_s7_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      hit_s7_q <= bvmem_resolve_match_s6 & range_resolve_match_s6 & resolve_valid
          & {NumCols{lane_on_s6}};
    end
  end

  // STAGE 7 FIRST HIT PER BLOCK
  // An idle slot reads index arg of every block for the scrub instead of a
  // first hit, so the metadata check costs no extra read port.
  esn_first_t [NumBlocks-1:0] first_s8_q;
  logic       [NumBlocks-1:0] check_s8_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      for (int block = 0; block < NumBlocks; block++) begin
        if (idle_s7) begin
          first_s8_q[block].hit   <= 1'b0;
          first_s8_q[block].index <= intake_slot[StageFirstHit].arg[BlockColW-1:0];
        end else begin
          first_s8_q[block] <= first_hit(hit_s7_q[block*BlockCols+:BlockCols]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s8_q <= '0;
    end else if (intake_adv) begin
      for (int block = 0; block < NumBlocks; block++) begin
        check_s8_q[block] <= idle_s7 || (key_s7 && (|hit_s7_q[block*BlockCols+:BlockCols]));
      end
    end
  end

  // STAGE 8 METADATA SELECT
  // The parity bit is selected with the entry and checked in stage 9, beside
  // the first tree level, to keep the parity tree off the select path.
  esn_cand_t [NumBlocks-1:0] cand_s8;
  logic      [NumBlocks-1:0] parity_s8;
  esn_cand_t [NumBlocks-1:0] cand_s9_q;
  logic      [NumBlocks-1:0] parity_s9_q;
  logic      [NumBlocks-1:0] check_s9_q;

  always_comb begin
    for (int block = 0; block < NumBlocks; block++) begin
      logic [ColIndexW-1:0] column;
      column = ColIndexW'(block * BlockCols) + ColIndexW'(first_s8_q[block].index);
      cand_s8[block] = '0;
      parity_s8[block] = 1'b0;
      cand_s8[block].hit = first_s8_q[block].hit;
      if (first_s8_q[block].hit || check_s8_q[block]) begin
        cand_s8[block].prio = meta_entry[column].prio;
        cand_s8[block].rule = meta_entry[column].rule;
        cand_s8[block].column[ColIndexW-1:0] = column;
        parity_s8[block] = meta_entry[column].parity;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      cand_s9_q   <= cand_s8;
      parity_s9_q <= parity_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s9_q <= '0;
    end else if (intake_adv) begin
      check_s9_q <= check_s8_q;
    end
  end

  // STAGE 9 METADATA CHECK
  logic [NumBlocks-1:0] meta_bad_s9;

  always_comb begin
    for (int block = 0; block < NumBlocks; block++) begin
      meta_bad_s9[block] = check_s9_q[block]
          && (^{cand_s9_q[block].prio, cand_s9_q[block].rule, parity_s9_q[block]});
      lane_column_s9[block] = cand_s9_q[block].column[ColIndexW-1:0];
    end
  end

  assign meta_error_s9 = key_s9 && (|meta_bad_s9);
  assign lane_bad_s9   = meta_bad_s9;

  // STAGES 9 AND 10 PRIORITY TREE
  esn_cand_t [ NumNodesLow-1:0] cand_s10_q;
  esn_cand_t [NumNodesHigh-1:0] cand_s11;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      for (int node = 0; node < NumNodesLow; node++) begin
        esn_cand_t [NodeInputs-1:0] node_in;
        node_in = '0;
        for (int leaf = 0; leaf < NodeInputs; leaf++) begin
          if (node * NodeInputs + leaf < NumBlocks) begin
            node_in[leaf] = cand_s9_q[node*NodeInputs+leaf];
          end
        end
        cand_s10_q[node] <= node_best(node_in);
      end
    end
  end

  always_comb begin
    for (int node = 0; node < NumNodesHigh; node++) begin
      esn_cand_t [NodeInputs-1:0] node_in;
      node_in = '0;
      for (int leaf = 0; leaf < NodeInputs; leaf++) begin
        if (node * NodeInputs + leaf < NumNodesLow) begin
          node_in[leaf] = cand_s10_q[node*NodeInputs+leaf];
        end
      end
      cand_s11[node] = node_best(node_in);
    end
  end

  // LOOKUP RESULT
  esn_lookup_t lookup_s11_q;
  esn_lookup_t lookup_s12_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      lookup_s11_q.hit    <= cand_s11[0].hit;
      lookup_s11_q.rule   <= cand_s11[0].rule;
      lookup_s11_q.column <= cand_s11[0].column;
      lookup_s11_q.error  <= error_q[StageTreeHigh];
      lookup_s12_q        <= lookup_s11_q;
    end
  end

  assign resolve_lookup_s11 = lookup_s11_q;
  assign resolve_lookup_s12 = lookup_s12_q;

endmodule
