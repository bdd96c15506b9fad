// Column placement, one block of column metadata per cycle.
module esn_update_place
  import esn_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          place_start,
    input  logic                          place_mac,
    input  logic          [    PrioW-1:0] place_prio,
    input  logic          [    RuleW-1:0] place_rule,
    input  logic                          place_evict,
    output logic          [   BlockW-1:0] update_resolve_block,
    input  esn_col_info_t [BlockCols-1:0] resolve_update_block_info,
    output logic                          place_done,
    output esn_status_e                   place_status,
    output logic          [     ColW-1:0] place_column,
    output logic                          place_shift,
    output logic                          place_evict_ready,
    // MAC COLUMN MARKS
    input  logic                          mark_write,
    input  logic          [     ColW-1:0] mark_column,
    input  logic                          mark_mac,
    // SHIFT WALK
    input  logic                          shift_latch,
    input  logic                          shift_step,
    output logic                          shift_active,
    output logic          [     ColW-1:0] shift_cursor,
    output logic          [     ColW-1:0] shift_source,
    output logic                          shift_last,
    output logic          [    PrioW-1:0] shift_prio,
    output logic          [    RuleW-1:0] shift_rule
);

  localparam int unsigned OrderW = BlockW + 1;
  localparam int unsigned OtherBlocks = NumBlocks - NumMacBlocks;

  // SEARCH LENGTH
  function automatic logic [OrderW-1:0] last_order(input logic mac, input logic other);
    if (mac) begin
      return OrderW'(NumMacBlocks - 1);
    end else if (other) begin
      return OrderW'(OtherBlocks - 1);
    end
    return OrderW'(NumBlocks - 1);
  endfunction

  // PREFIX HELPERS
  function automatic logic [BlockCols-1:0] or_from_below(input logic [BlockCols-1:0] bits);
    logic [BlockCols-1:0] result;
    result = bits;
    for (int shift = 1; shift < BlockCols; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [BlockCols-1:0] or_from_above(input logic [BlockCols-1:0] bits);
    logic [BlockCols-1:0] result;
    result = bits;
    for (int shift = 1; shift < BlockCols; shift = shift * 2) begin
      result = result | (result >> shift);
    end
    return result;
  endfunction

  // PRIORITY ENCODERS
  // Pairwise trees keep the index search to six mux levels.
  function automatic logic [BlockColW-1:0] lowest_index(input logic [BlockCols-1:0] bits);
    logic [BlockCols-1:0]                found;
    logic [BlockCols-1:0][BlockColW-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < BlockColW; level++) begin
      for (int node = 0; node < (BlockCols >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] :
            (index[2*node+1] | (BlockColW'(1) << level));
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return index[0];
  endfunction

  function automatic logic [BlockColW-1:0] highest_index(input logic [BlockCols-1:0] bits);
    logic [BlockCols-1:0]                found;
    logic [BlockCols-1:0][BlockColW-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < BlockColW; level++) begin
      for (int node = 0; node < (BlockCols >> (level + 1)); node++) begin
        index[node] = found[2*node+1] ? (index[2*node+1] | (BlockColW'(1) << level)) :
            index[2*node];
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return index[0];
  endfunction

  // ISSUE
  // The block address is registered by the engine, so the metadata of a
  // block arrives in the cycle after it is issued. An evicted rule's own
  // metadata is taken in the cycle after the start for the same reason.
  logic              issue_q;
  logic [OrderW-1:0] order_q;
  logic              mac_q;
  logic              other_q;  // evicted rule, blocks without MAC strides only
  logic              source_take_q;
  logic [ PrioW-1:0] prio_q;
  logic [ RuleW-1:0] rule_q;
  logic [BlockW-1:0] issue_block;

  always_comb begin
    if (mac_q || (order_q >= OrderW'(OtherBlocks))) begin
      issue_block = mac_q ? BlockW'(order_q) : BlockW'(order_q - OrderW'(OtherBlocks));
    end else begin
      issue_block = BlockW'(order_q + OrderW'(NumMacBlocks));
    end
  end

  // The block of the next moved column stays selected after the search, so
  // the sequencer can read the metadata of the columns it moves.
  assign update_resolve_block = issue_q ? issue_block : BlockW'(shift_source >> BlockColW);

  // verilator lint_off UNUSEDSIGNAL
  esn_col_info_t source_info;  // a moved column is valid by construction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q       <= 1'b0;
      order_q       <= '0;
      mac_q         <= 1'b0;
      other_q       <= 1'b0;
      source_take_q <= 1'b0;
      prio_q        <= '0;
      rule_q        <= '0;
    end else begin
      source_take_q <= place_start && place_evict;
      if (place_start) begin
        issue_q <= 1'b1;
        order_q <= '0;
        mac_q   <= place_mac && !place_evict;
        other_q <= place_evict;
        prio_q  <= place_prio;
        rule_q  <= place_rule;
      end else begin
        if (source_take_q) begin
          prio_q <= source_info.prio;
          rule_q <= source_info.rule;
        end
        if (issue_q) begin
          order_q <= order_q + 1'b1;
          if (order_q == last_order(mac_q, other_q)) begin
            issue_q <= 1'b0;
          end
        end
      end
    end
  end

  logic              valid_r_q;
  logic              last_r_q;
  logic [BlockW-1:0] block_r_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r_q <= 1'b0;
      last_r_q  <= 1'b0;
      block_r_q <= '0;
    end else begin
      valid_r_q <= issue_q;
      last_r_q  <= issue_q && (order_q == last_order(mac_q, other_q));
      if (issue_q) begin
        block_r_q <= issue_block;
      end
    end
  end

  // MAC COLUMN MARKS
  // One bit per MAC-block column tells whether its rule matches a MAC
  // address. A bit is only meaningful while its column is valid.
  logic [NumMacCols-1:0] mac_held_q;
  logic [ BlockCols-1:0] block_mac;
  logic                  source_mac;
  logic                  shift_move;

  always_comb begin
    block_mac  = '0;
    source_mac = 1'b0;
    for (int block = 0; block < NumMacBlocks; block++) begin
      if (block_r_q == BlockW'(block)) begin
        block_mac = mac_held_q[block*BlockCols+:BlockCols];
      end
    end
    for (int col = 0; col < NumMacCols; col++) begin
      source_mac = source_mac | (mac_held_q[col] && (shift_source == ColW'(col)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_held_q <= '0;
    end else begin
      for (int col = 0; col < NumMacCols; col++) begin
        if (mark_write && (mark_column == ColW'(col))) begin
          mac_held_q[col] <= mark_mac;
        end else if (shift_move && (shift_cursor == ColW'(col))) begin
          mac_held_q[col] <= source_mac;
        end
      end
    end
  end

  // RANK COMPARE
  logic [BlockCols-1:0] above;
  logic [BlockCols-1:0] below;
  logic [BlockCols-1:0] free;
  logic [BlockCols-1:0] evictable;

  always_comb begin
    for (int col = 0; col < BlockCols; col++) begin
      above[col] = resolve_update_block_info[col].valid &&
          ((resolve_update_block_info[col].prio > prio_q) ||
           ((resolve_update_block_info[col].prio == prio_q) &&
            (resolve_update_block_info[col].rule < rule_q)));
      below[col] = resolve_update_block_info[col].valid &&
          ((resolve_update_block_info[col].prio < prio_q) ||
           ((resolve_update_block_info[col].prio == prio_q) &&
            (resolve_update_block_info[col].rule > rule_q)));
      free[col] = !resolve_update_block_info[col].valid;
      evictable[col] = mac_q && resolve_update_block_info[col].valid && !block_mac[col];
    end
  end

  logic [BlockCols-1:0] above_a_q;
  logic [BlockCols-1:0] below_a_q;
  logic [BlockCols-1:0] free_a_q;
  logic [BlockCols-1:0] evictable_a_q;
  logic [   BlockW-1:0] block_a_q;
  logic                 valid_a_q;
  logic                 last_a_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_a_q <= '0;
      below_a_q <= '0;
      free_a_q <= '0;
      evictable_a_q <= '0;
      block_a_q <= '0;
      valid_a_q <= 1'b0;
      last_a_q <= 1'b0;
    end else begin
      valid_a_q <= valid_r_q;
      last_a_q  <= valid_r_q && last_r_q;
      if (valid_r_q) begin
        above_a_q <= above;
        below_a_q <= below;
        free_a_q <= free;
        evictable_a_q <= evictable;
        block_a_q <= block_r_q;
      end
    end
  end

  // GAP MASKS
  // The rule fits in a free column above the last column that outranks it
  // and below the first one it outranks.
  logic [BlockCols-1:0] upto_last_above;  // columns up to the last one that outranks

  assign upto_last_above = or_from_above(above_a_q);

  logic [BlockCols-1:0] upto_p_q;
  logic [BlockCols-1:0] fit_p_q;
  logic [BlockCols-1:0] free_up_p_q;
  logic [BlockCols-1:0] free_down_p_q;
  logic [BlockCols-1:0] evict_up_p_q;
  logic [BlockCols-1:0] evict_down_p_q;
  logic                 free_p_q;
  logic                 evict_p_q;
  logic [   BlockW-1:0] block_p_q;
  logic                 valid_p_q;
  logic                 last_p_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upto_p_q       <= '0;
      fit_p_q        <= '0;
      free_up_p_q    <= '0;
      free_down_p_q  <= '0;
      evict_up_p_q   <= '0;
      evict_down_p_q <= '0;
      free_p_q       <= 1'b0;
      evict_p_q      <= 1'b0;
      block_p_q      <= '0;
      valid_p_q      <= 1'b0;
      last_p_q       <= 1'b0;
    end else begin
      valid_p_q <= valid_a_q;
      last_p_q  <= valid_a_q && last_a_q;
      if (valid_a_q) begin
        upto_p_q       <= upto_last_above;
        fit_p_q        <= free_a_q & ~upto_last_above & ~or_from_below(below_a_q);
        free_up_p_q    <= free_a_q & ~upto_last_above;
        free_down_p_q  <= free_a_q & upto_last_above;
        evict_up_p_q   <= evictable_a_q & ~upto_last_above;
        evict_down_p_q <= evictable_a_q & upto_last_above;
        free_p_q       <= |free_a_q;
        evict_p_q      <= |evictable_a_q;
        block_p_q      <= block_a_q;
      end
    end
  end

  // SHIFT PLAN
  // With no free column in the gap, the run between the gap and the nearest
  // free column moves one column toward it. Toward higher columns the column
  // after the last outranking one is freed, otherwise that column itself.
  logic [BlockColW-1:0] shift_free;
  logic [BlockColW-1:0] shift_target;

  always_comb begin
    if (|free_up_p_q) begin
      shift_free   = lowest_index(free_up_p_q);
      shift_target = lowest_index(~upto_p_q);
    end else begin
      shift_free   = highest_index(free_down_p_q);
      shift_target = highest_index(upto_p_q);
    end
  end

  // EVICTION CANDIDATE
  // The rule without MAC match nearest to the gap is taken, so the MAC rule
  // needs the fewest shifts once that column is free.
  logic [BlockColW-1:0] evict_pick;

  assign evict_pick = (|evict_up_p_q) ? lowest_index(evict_up_p_q) : highest_index(evict_down_p_q);

  logic            valid_b_q;
  logic            last_b_q;
  logic            fit_b_q;
  logic            free_b_q;
  logic [ColW-1:0] column_b_q;
  logic [ColW-1:0] shift_free_b_q;
  logic [ColW-1:0] shift_target_b_q;
  logic            evict_b_q;
  logic [ColW-1:0] evict_column_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b_q <= 1'b0;
      last_b_q <= 1'b0;
      fit_b_q <= 1'b0;
      free_b_q <= 1'b0;
      column_b_q <= '0;
      shift_free_b_q <= '0;
      shift_target_b_q <= '0;
      evict_b_q <= 1'b0;
      evict_column_b_q <= '0;
    end else begin
      valid_b_q <= valid_p_q;
      last_b_q  <= valid_p_q && last_p_q;
      if (valid_p_q) begin
        fit_b_q <= |fit_p_q;
        free_b_q <= free_p_q;
        column_b_q <= (ColW'(block_p_q) << BlockColW) | ColW'(lowest_index(fit_p_q));
        shift_free_b_q <= (ColW'(block_p_q) << BlockColW) | ColW'(shift_free);
        shift_target_b_q <= (ColW'(block_p_q) << BlockColW) | ColW'(shift_target);
        evict_b_q <= evict_p_q;
        evict_column_b_q <= (ColW'(block_p_q) << BlockColW) | ColW'(evict_pick);
      end
    end
  end

  // FIRST FITTING BLOCK
  // A gap anywhere beats a shift in an earlier block.
  logic            found_q;
  logic            any_free_q;
  logic [ColW-1:0] place_free;
  logic [ColW-1:0] shift_target_q;
  logic            evict_found_q;
  logic [ColW-1:0] evict_column_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      any_free_q <= 1'b0;
      shift_target_q <= '0;
      place_column <= '0;
      place_done <= 1'b0;
      place_status <= StOk;
      place_shift <= 1'b0;
      place_evict_ready <= 1'b0;
      place_free <= '0;
      evict_found_q <= 1'b0;
      evict_column_q <= '0;
    end else begin
      place_done <= 1'b0;
      if (place_start) begin
        found_q <= 1'b0;
        any_free_q <= 1'b0;
        evict_found_q <= place_evict && evict_found_q;
      end else if (valid_b_q) begin
        if (fit_b_q && !found_q) begin
          found_q <= 1'b1;
          place_column <= column_b_q;
        end
        if (free_b_q && !any_free_q) begin
          any_free_q <= 1'b1;
          shift_target_q <= shift_target_b_q;
          place_free <= shift_free_b_q;
        end
        if (evict_b_q && !evict_found_q) begin
          evict_found_q  <= 1'b1;
          evict_column_q <= evict_column_b_q;
        end
        if (last_b_q) begin
          place_done <= 1'b1;
          place_shift <= 1'b0;
          place_evict_ready <= 1'b0;
          if (found_q || fit_b_q) begin
            place_status <= StOk;
            if (!found_q) begin
              place_column <= column_b_q;
            end
          end else if (any_free_q || free_b_q) begin
            place_status <= StOk;
            place_shift  <= 1'b1;
            place_column <= any_free_q ? shift_target_q : shift_target_b_q;
          end else begin
            place_status <= mac_q ? StMacFull : StRulesFull;
            place_evict_ready <= mac_q && (evict_found_q || evict_b_q);
          end
        end
      end
    end
  end

  // SHIFT WALK
  // Each step moves the column next to the cursor into it, so the cursor
  // walks from the free column to the one the rule will take. A walk for an
  // evicted rule ends with one more step that copies the evicted column into
  // the column the walk freed.
  // The moved column's metadata is taken one cycle after the latch request,
  // once the registered block address has caught up with the new cursor.
  logic            evict_walk_q;
  logic            evict_step_q;
  logic [ColW-1:0] neighbour;
  logic            walk_start;
  logic            walk_fit;
  logic            shift_latch_q;

  assign neighbour = (shift_cursor > place_column) ? shift_cursor - 1'b1 : shift_cursor + 1'b1;
  assign shift_source = (evict_step_q || !shift_active) ? evict_column_q : neighbour;
  assign shift_last = evict_walk_q ? evict_step_q : (neighbour == place_column);
  assign shift_move = shift_step && !evict_step_q;
  assign source_info = resolve_update_block_info[shift_source[BlockColW-1:0]];
  assign walk_start = valid_b_q && last_b_q && !found_q && !fit_b_q && (any_free_q || free_b_q);
  assign walk_fit = valid_b_q && last_b_q && other_q && (found_q || fit_b_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_active <= 1'b0;
      shift_cursor <= '0;
      shift_prio   <= '0;
      shift_rule   <= '0;
      evict_walk_q <= 1'b0;
      evict_step_q <= 1'b0;
      shift_latch_q <= 1'b0;
    end else begin
      shift_latch_q <= shift_latch;
      if (walk_start) begin
        shift_active <= 1'b1;
        shift_cursor <= any_free_q ? place_free : shift_free_b_q;
        evict_walk_q <= other_q;
        evict_step_q <= 1'b0;
      end else if (walk_fit) begin
        shift_active <= 1'b1;
        shift_cursor <= found_q ? place_column : column_b_q;
        evict_walk_q <= 1'b1;
        evict_step_q <= 1'b1;
      end else if (shift_step) begin
        shift_cursor <= shift_source;
        if (evict_step_q) begin
          shift_active <= 1'b0;
          evict_walk_q <= 1'b0;
          evict_step_q <= 1'b0;
        end else if (neighbour == place_column) begin
          shift_active <= evict_walk_q;
          evict_step_q <= evict_walk_q;
        end
      end
      if (shift_latch_q) begin
        shift_prio <= source_info.prio;
        shift_rule <= source_info.rule;
      end
    end
  end

endmodule
