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
  // Log-depth prefix ORs keep the gap search to a few gate levels.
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

  // ISSUE
  logic              issue_q;
  logic [OrderW-1:0] order_q;
  logic              mac_q;
  logic              other_q;  // evicted rule, blocks without MAC strides only
  logic [ PrioW-1:0] prio_q;
  logic [ RuleW-1:0] rule_q;

  // The block of the next moved column stays selected after the search, so
  // the sequencer can read the metadata of the columns it moves.
  always_comb begin
    if (!issue_q) begin
      update_resolve_block = BlockW'(shift_source >> BlockColW);
    end else if (mac_q || (order_q >= OrderW'(OtherBlocks))) begin
      update_resolve_block = mac_q ? BlockW'(order_q) : BlockW'(order_q - OrderW'(OtherBlocks));
    end else begin
      update_resolve_block = BlockW'(order_q + OrderW'(NumMacBlocks));
    end
  end

  // An evicted rule is ranked by the metadata of its own column.
  // verilator lint_off UNUSEDSIGNAL
  esn_col_info_t source_info;  // a moved column is valid by construction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      order_q <= '0;
      mac_q   <= 1'b0;
      other_q <= 1'b0;
      prio_q  <= '0;
      rule_q  <= '0;
    end else if (place_start) begin
      issue_q <= 1'b1;
      order_q <= '0;
      mac_q   <= place_mac && !place_evict;
      other_q <= place_evict;
      prio_q  <= place_evict ? source_info.prio : place_prio;
      rule_q  <= place_evict ? source_info.rule : place_rule;
    end else if (issue_q) begin
      order_q <= order_q + 1'b1;
      if (order_q == last_order(mac_q, other_q)) begin
        issue_q <= 1'b0;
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
      if (update_resolve_block == BlockW'(block)) begin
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
      valid_a_q <= issue_q;
      last_a_q  <= issue_q && (order_q == last_order(mac_q, other_q));
      if (issue_q) begin
        above_a_q <= above;
        below_a_q <= below;
        free_a_q <= free;
        evictable_a_q <= evictable;
        block_a_q <= update_resolve_block;
      end
    end
  end

  // GAP AND FIRST FREE COLUMN
  function automatic logic [BlockColW-1:0] encode(input logic [BlockCols-1:0] onehot);
    logic [BlockColW-1:0] index;
    index = '0;
    for (int col = 0; col < BlockCols; col++) begin
      index = index | (onehot[col] ? BlockColW'(col) : '0);
    end
    return index;
  endfunction

  function automatic logic [BlockCols-1:0] lowest(input logic [BlockCols-1:0] bits);
    return bits & ~(or_from_below(bits) << 1);
  endfunction

  function automatic logic [BlockCols-1:0] highest(input logic [BlockCols-1:0] bits);
    return bits & ~(or_from_above(bits) >> 1);
  endfunction

  logic [BlockCols-1:0] upto_last_above;  // columns up to the last one that outranks
  logic [BlockCols-1:0] fit;
  logic [BlockCols-1:0] free_up;
  logic [BlockCols-1:0] free_down;

  assign upto_last_above = or_from_above(above_a_q);
  assign fit = free_a_q & ~upto_last_above & ~or_from_below(below_a_q);
  assign free_up = free_a_q & ~upto_last_above;
  assign free_down = free_a_q & upto_last_above;

  // SHIFT PLAN
  // With no free column in the gap, the run between the gap and the nearest
  // free column moves one column toward it. Toward higher columns the column
  // after the last outranking one is freed, otherwise that column itself.
  logic [BlockColW-1:0] shift_free;
  logic [BlockColW-1:0] shift_target;

  always_comb begin
    if (|free_up) begin
      shift_free   = encode(lowest(free_up));
      shift_target = encode(lowest(~upto_last_above));
    end else begin
      shift_free   = encode(highest(free_down));
      shift_target = encode(highest(upto_last_above));
    end
  end

  // EVICTION CANDIDATE
  // The rule without MAC match nearest to the gap is taken, so the MAC rule
  // needs the fewest shifts once that column is free.
  logic [BlockCols-1:0] evict_up;
  logic [BlockCols-1:0] evict_down;
  logic [BlockColW-1:0] evict_pick;

  assign evict_up   = evictable_a_q & ~upto_last_above;
  assign evict_down = evictable_a_q & upto_last_above;
  assign evict_pick = (|evict_up) ? encode(lowest(evict_up)) : encode(highest(evict_down));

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
      valid_b_q <= valid_a_q;
      last_b_q  <= last_a_q;
      if (valid_a_q) begin
        fit_b_q <= |fit;
        free_b_q <= |free_a_q;
        column_b_q <= (ColW'(block_a_q) << BlockColW) | ColW'(encode(lowest(fit)));
        shift_free_b_q <= (ColW'(block_a_q) << BlockColW) | ColW'(shift_free);
        shift_target_b_q <= (ColW'(block_a_q) << BlockColW) | ColW'(shift_target);
        evict_b_q <= |evictable_a_q;
        evict_column_b_q <= (ColW'(block_a_q) << BlockColW) | ColW'(evict_pick);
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
  logic            evict_walk_q;
  logic            evict_step_q;
  logic [ColW-1:0] neighbour;
  logic            walk_start;
  logic            walk_fit;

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
    end else begin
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
      if (shift_latch) begin
        shift_prio <= source_info.prio;
        shift_rule <= source_info.rule;
      end
    end
  end

endmodule
