// Valid mask, per-block first hit and priority tree.
module esn_resolve
  import esn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           intake_adv,
    input  esn_slot_t     [ NumStages-1:0] intake_slot,
    input  logic          [   NumCols-1:0] bvmem_resolve_match_s6,
    input  logic                           bvmem_resolve_error_s6,
    input  logic          [   NumCols-1:0] range_resolve_match_s6,
    input  logic                           range_resolve_error_s6,
    input  logic                           vmap_resolve_error_s2,
    input  logic          [NumEngines-1:0] pfx_resolve_error_s4,
    input  esn_commit_t                    update_resolve_commit,
    input  esn_meta_t                      update_resolve_meta,
    output logic          [   NumCols-1:0] resolve_valid,
    input  logic          [    BlockW-1:0] update_resolve_block,
    output esn_col_info_t [ BlockCols-1:0] resolve_update_block_info,
    input  logic          [      ColW-1:0] host_resolve_column,
    output esn_col_info_t                  resolve_host_column_info,
    output esn_lookup_t                    resolve_lookup_s11,
    output esn_lookup_t                    resolve_lookup_s12
);

  localparam int unsigned ColIndexW = $clog2(NumCols);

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

  // All six pairs are compared at once. Input i wins when it beats every
  // later input and no earlier input beats it, so ties go to the lower input.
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
  logic commit_s6;
  logic meta_s8;

  assign commit_s6 = intake_adv && (intake_slot[StageStrideCheck].kind == SlotUpdate)
      && (intake_slot[StageStrideCheck].uop == UopValid);
  assign meta_s8 = intake_adv && (intake_slot[StageMetaSelect].kind == SlotUpdate)
      && (intake_slot[StageMetaSelect].uop == UopMeta);

  // COMMITTED-VALID MASK
  // A commit that sets and clears the same column leaves it set.
  logic [NumCols-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int column = 0; column < NumCols; column++) begin
        if (commit_s6 && update_resolve_commit.set_en
            && (update_resolve_commit.set_column == ColW'(column))) begin
          valid_q[column] <= 1'b1;
        end else if (commit_s6 && update_resolve_commit.clear_en
            && (update_resolve_commit.clear_column == ColW'(column))) begin
          valid_q[column] <= 1'b0;
        end
      end
    end
  end

  // COLUMN METADATA
  // Metadata is data and is not reset. It is only read through a hit or
  // masked by the valid bit, and a column gets it before its commit.
  logic [NumCols-1:0][PrioW-1:0] meta_prio_q;
  logic [NumCols-1:0][RuleW-1:0] meta_rule_q;

  always_ff @(posedge clk) begin
    for (int column = 0; column < NumCols; column++) begin
      if (meta_s8 && (update_resolve_meta.column == ColW'(column))) begin
        meta_prio_q[column] <= update_resolve_meta.prio;
        meta_rule_q[column] <= update_resolve_meta.rule;
      end
    end
  end

  // ERROR BITS
  // error_q[k] belongs to the slot in stage k.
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
  logic [NumCols-1:0] hit_s7_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      hit_s7_q <= bvmem_resolve_match_s6 & range_resolve_match_s6 & valid_q;
    end
  end

  // STAGE 7 FIRST HIT PER BLOCK
  esn_first_t [NumBlocks-1:0] first_s8_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      for (int block = 0; block < NumBlocks; block++) begin
        first_s8_q[block] <= first_hit(hit_s7_q[block*BlockCols+:BlockCols]);
      end
    end
  end

  // STAGE 8 METADATA SELECT
  esn_cand_t [NumBlocks-1:0] cand_s8;
  esn_cand_t [NumBlocks-1:0] cand_s9_q;

  always_comb begin
    for (int block = 0; block < NumBlocks; block++) begin
      logic [ColIndexW-1:0] column;
      column = ColIndexW'(block * BlockCols) + ColIndexW'(first_s8_q[block].index);
      cand_s8[block] = '0;
      if (first_s8_q[block].hit) begin
        cand_s8[block].hit    = 1'b1;
        cand_s8[block].prio   = meta_prio_q[column];
        cand_s8[block].rule   = meta_rule_q[column];
        cand_s8[block].column[ColIndexW-1:0] = column;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      cand_s9_q <= cand_s8;
    end
  end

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

  // READ PORTS
  always_comb begin
    for (int column = 0; column < BlockCols; column++) begin
      logic [ColIndexW-1:0] index;
      index = {update_resolve_block, BlockColW'(column)};
      resolve_update_block_info[column] = '0;
      if (valid_q[index]) begin
        resolve_update_block_info[column].valid = 1'b1;
        resolve_update_block_info[column].prio  = meta_prio_q[index];
        resolve_update_block_info[column].rule  = meta_rule_q[index];
      end
    end
  end

  logic host_in_range;
  logic [ColIndexW-1:0] host_index;

  assign host_index = host_resolve_column[ColIndexW-1:0];

  if (NumCols < (1 << ColW)) begin : g_host_range
    assign host_in_range = host_resolve_column < ColW'(NumCols);
  end else begin : g_host_all
    assign host_in_range = 1'b1;
  end

  always_comb begin
    resolve_host_column_info = '0;
    if (host_in_range && valid_q[host_index]) begin
      resolve_host_column_info.valid = 1'b1;
      resolve_host_column_info.prio  = meta_prio_q[host_index];
      resolve_host_column_info.rule  = meta_rule_q[host_index];
    end
  end

  // OUTPUTS
  assign resolve_valid      = valid_q;
  assign resolve_lookup_s11 = lookup_s11_q;
  assign resolve_lookup_s12 = lookup_s12_q;

endmodule
