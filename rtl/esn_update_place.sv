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
    input  logic          [BlockCols-1:0] resolve_update_block_bad,
    output esn_meta_rpt_t                 place_report,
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
    input  logic                          shift_cancel,
    output logic                          shift_active,
    output logic          [     ColW-1:0] shift_cursor,
    output logic          [     ColW-1:0] shift_source,
    output logic                          shift_last,
    output logic          [    PrioW-1:0] shift_prio,
    output logic          [    RuleW-1:0] shift_rule,
    output logic                          shift_bad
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

  // WALK STEP
  function automatic logic [ColW-1:0] neighbour_of(input logic [ColW-1:0] cursor,
                                                   input logic [ColW-1:0] column);
    return (cursor > column) ? cursor - 1'b1 : cursor + 1'b1;
  endfunction

  function automatic logic [ColW-1:0] column_of(input logic [BlockW-1:0] block,
                                                input logic [BlockColW-1:0] index);
    return (ColW'(block) << BlockColW) | ColW'(index);
  endfunction

  // ISSUE
  // The block is sent a cycle ahead of its read, because esn_resolve
  // registers the answer. The metadata of a block arrives in the cycle after
  // it is issued, and an evicted rule's own metadata is taken in the cycle
  // after the start for the same reason.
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
  logic          source_bad;
  logic          source_bad_q;  // the evicted rule's own entry read bad

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q       <= 1'b0;
      order_q       <= '0;
      mac_q         <= 1'b0;
      other_q       <= 1'b0;
      source_take_q <= 1'b0;
      source_bad_q  <= 1'b0;
      prio_q        <= '0;
      rule_q        <= '0;
    end else begin
      source_take_q <= place_start && place_evict;
      if (place_start) begin
        source_bad_q <= 1'b0;
      end else if (source_take_q) begin
        source_bad_q <= source_bad;
      end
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
  logic [BlockCols-1:0] bad_a_q;
  logic [   BlockW-1:0] block_a_q;
  logic                 valid_a_q;
  logic                 last_a_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_a_q <= '0;
      below_a_q <= '0;
      free_a_q <= '0;
      evictable_a_q <= '0;
      bad_a_q <= '0;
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
        bad_a_q <= resolve_update_block_bad;
        block_a_q <= block_r_q;
      end
    end
  end

  // GAP MASKS
  // The gap lies above the last column that outranks the rule and below the
  // first one it outranks. Free and evictable columns are split at the gap.
  logic [BlockCols-1:0] upto_last_above;  // columns up to the last one that outranks

  assign upto_last_above = or_from_above(above_a_q);

  logic [BlockCols-1:0] upto_p_q;
  logic [BlockCols-1:0] fit_p_q;
  logic [BlockCols-1:0] free_up_p_q;
  logic [BlockCols-1:0] free_down_p_q;
  logic [BlockCols-1:0] evict_up_p_q;
  logic [BlockCols-1:0] evict_down_p_q;
  logic [BlockCols-1:0] bad_p_q;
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
      bad_p_q        <= '0;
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
        bad_p_q        <= bad_a_q;
        block_p_q      <= block_a_q;
      end
    end
  end

  // NEAREST COLUMNS
  // Column a + 1 is the upper-side target and column a the lower-side one,
  // where a is the last column that outranks the rule.
  typedef struct packed {
    logic                 last;
    logic [BlockW-1:0]    block;
    logic                 fit;
    logic [BlockColW-1:0] fit_index;
    logic                 up;
    logic [BlockColW-1:0] up_index;
    logic                 down;
    logic [BlockColW-1:0] down_index;
    logic [BlockColW-1:0] up_target;
    logic [BlockColW-1:0] down_target;
    logic                 evict_up;
    logic [BlockColW-1:0] evict_up_index;
    logic                 evict_down;
    logic [BlockColW-1:0] evict_down_index;
    logic                 bad;
    logic [BlockColW-1:0] bad_index;
  } nearest_t;

  logic     valid_b_q;
  nearest_t near_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b_q <= 1'b0;
      near_b_q  <= '0;
    end else begin
      valid_b_q <= valid_p_q;
      near_b_q.last <= valid_p_q && last_p_q;
      if (valid_p_q) begin
        near_b_q.block            <= block_p_q;
        near_b_q.fit              <= |fit_p_q;
        near_b_q.fit_index        <= lowest_index(fit_p_q);
        near_b_q.up               <= |free_up_p_q;
        near_b_q.up_index         <= lowest_index(free_up_p_q);
        near_b_q.down             <= |free_down_p_q;
        near_b_q.down_index       <= highest_index(free_down_p_q);
        near_b_q.up_target        <= lowest_index(~upto_p_q);
        near_b_q.down_target      <= highest_index(upto_p_q);
        near_b_q.evict_up         <= |evict_up_p_q;
        near_b_q.evict_up_index   <= lowest_index(evict_up_p_q);
        near_b_q.evict_down       <= |evict_down_p_q;
        near_b_q.evict_down_index <= highest_index(evict_down_p_q);
        near_b_q.bad              <= |bad_p_q;
        near_b_q.bad_index        <= lowest_index(bad_p_q);
      end
    end
  end

  // BLOCK COST
  // Shifts toward the upper side number u - a - 1 and toward the lower side
  // a - d. An evictable column is costed as if it were the only free one.
  logic [BlockColW-1:0] up_cost;
  logic [BlockColW-1:0] down_cost;
  logic                 take_up;
  logic [BlockColW-1:0] evict_up_cost;
  logic [BlockColW-1:0] evict_down_cost;
  logic                 evict_take_up;

  assign up_cost = near_b_q.up_index - near_b_q.up_target;
  assign down_cost = near_b_q.down_target - near_b_q.down_index;
  assign take_up = near_b_q.up && (!near_b_q.down || (up_cost <= down_cost));
  assign evict_up_cost = near_b_q.evict_up_index - near_b_q.up_target;
  assign evict_down_cost = near_b_q.down_target - near_b_q.evict_down_index;
  assign evict_take_up = near_b_q.evict_up &&
      (!near_b_q.evict_down || (evict_up_cost <= evict_down_cost));

  typedef struct packed {
    logic                 last;
    logic                 can;
    logic                 shift;
    logic [BlockColW-1:0] cost;
    logic [ColW-1:0]      target;
    logic [ColW-1:0]      free;
    logic                 evict;
    logic [BlockColW-1:0] evict_cost;
    logic [ColW-1:0]      evict_column;
    logic                 bad;
    logic [ColW-1:0]      bad_column;
  } block_cost_t;

  logic        valid_c_q;
  block_cost_t cost_c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c_q <= 1'b0;
      cost_c_q  <= '0;
    end else begin
      valid_c_q <= valid_b_q;
      cost_c_q.last <= valid_b_q && near_b_q.last;
      if (valid_b_q) begin
        cost_c_q.can <= !near_b_q.bad && (near_b_q.fit || near_b_q.up || near_b_q.down);
        cost_c_q.shift <= !near_b_q.fit;
        cost_c_q.evict <= !near_b_q.bad && (near_b_q.evict_up || near_b_q.evict_down);
        cost_c_q.bad <= near_b_q.bad;
        cost_c_q.bad_column <= column_of(near_b_q.block, near_b_q.bad_index);
        if (near_b_q.fit) begin
          cost_c_q.cost   <= '0;
          cost_c_q.target <= column_of(near_b_q.block, near_b_q.fit_index);
          cost_c_q.free   <= column_of(near_b_q.block, near_b_q.fit_index);
        end else if (take_up) begin
          cost_c_q.cost   <= up_cost;
          cost_c_q.target <= column_of(near_b_q.block, near_b_q.up_target);
          cost_c_q.free   <= column_of(near_b_q.block, near_b_q.up_index);
        end else begin
          cost_c_q.cost   <= down_cost;
          cost_c_q.target <= column_of(near_b_q.block, near_b_q.down_target);
          cost_c_q.free   <= column_of(near_b_q.block, near_b_q.down_index);
        end
        if (evict_take_up) begin
          cost_c_q.evict_cost   <= evict_up_cost;
          cost_c_q.evict_column <= column_of(near_b_q.block, near_b_q.evict_up_index);
        end else begin
          cost_c_q.evict_cost   <= evict_down_cost;
          cost_c_q.evict_column <= column_of(near_b_q.block, near_b_q.evict_down_index);
        end
      end
    end
  end

  // BAD METADATA REPORT
  // A scan reports the lowest bad column of a block. The read of a moved or
  // evicted column's own entry reports that column when it reads bad.
  logic shift_latch_q;
  logic source_check;

  assign source_check = source_take_q || shift_latch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_report <= '0;
    end else begin
      place_report.valid  <= (valid_c_q && cost_c_q.bad) || (source_check && source_bad);
      place_report.column <= source_check ? shift_source : cost_c_q.bad_column;
    end
  end

  // LEAST COST
  // A block replaces the running best only when it is strictly cheaper, so
  // ties stay with the earlier block.
  logic                 found_q;
  logic                 best_shift_q;
  logic [BlockColW-1:0] best_cost_q;
  logic [     ColW-1:0] place_free;
  logic                 evict_found_q;
  logic [BlockColW-1:0] evict_cost_q;
  logic [     ColW-1:0] evict_column_q;
  logic                 passed_over_q;
  logic                 finish_q;
  logic                 best_take;

  assign best_take = !place_start && valid_c_q && cost_c_q.can
      && (!found_q || (cost_c_q.cost < best_cost_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      best_shift_q <= 1'b0;
      best_cost_q <= '0;
      place_column <= '0;
      place_free <= '0;
      evict_found_q <= 1'b0;
      evict_cost_q <= '0;
      evict_column_q <= '0;
      passed_over_q <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      finish_q <= valid_c_q && cost_c_q.last;
      if (place_start) begin
        found_q <= 1'b0;
        passed_over_q <= place_evict && passed_over_q;
        evict_found_q <= place_evict && evict_found_q;
      end else if (valid_c_q) begin
        if (best_take) begin
          found_q <= 1'b1;
          best_shift_q <= cost_c_q.shift;
          best_cost_q <= cost_c_q.cost;
          place_column <= cost_c_q.target;
          place_free <= cost_c_q.free;
        end
        if (cost_c_q.evict && (!evict_found_q || (cost_c_q.evict_cost < evict_cost_q))) begin
          evict_found_q  <= 1'b1;
          evict_cost_q   <= cost_c_q.evict_cost;
          evict_column_q <= cost_c_q.evict_column;
        end
        if (cost_c_q.bad) begin
          passed_over_q <= 1'b1;
        end
      end
    end
  end

  // RESULT
  // An evicted rule that finds no column ends the command with MAC_FULL, or
  // TABLE_ERROR when its search or the MAC rule's passed over a block. An
  // evicted rule whose own metadata read bad is never moved, so its search
  // ends with TABLE_ERROR whatever it found.
  logic place_found;

  assign place_found = found_q && !(other_q && source_bad_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_done <= 1'b0;
      place_status <= StOk;
      place_shift <= 1'b0;
      place_evict_ready <= 1'b0;
    end else begin
      place_done <= finish_q;
      if (finish_q) begin
        place_shift <= place_found && best_shift_q;
        place_evict_ready <= !found_q && mac_q && evict_found_q;
        if (other_q && source_bad_q) begin
          place_status <= StTableError;
        end else if (found_q) begin
          place_status <= StOk;
        end else if (mac_q && evict_found_q) begin
          place_status <= StMacFull;
        end else if (passed_over_q) begin
          place_status <= StTableError;
        end else if (mac_q || other_q) begin
          place_status <= StMacFull;
        end else begin
          place_status <= StRulesFull;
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
  // once the registered block address has caught up with the new cursor,
  // together with its parity. A walk ended by a refusal is dropped.
  // The neighbour is registered from the next cursor and target column, so
  // the block select reaches esn_resolve's decode straight from flops.
  logic            evict_walk_q;
  logic            evict_step_q;
  logic [ColW-1:0] neighbour_q;  // neighbour_of(shift_cursor, place_column)
  logic [ColW-1:0] cursor_next;
  logic [ColW-1:0] column_next;
  logic            walk_start;
  logic            walk_fit;

  assign shift_source = (evict_step_q || !shift_active) ? evict_column_q : neighbour_q;
  assign shift_last = evict_walk_q ? evict_step_q : (neighbour_q == place_column);
  assign shift_move = shift_step && !evict_step_q;
  assign source_info = resolve_update_block_info[shift_source[BlockColW-1:0]];
  assign source_bad = resolve_update_block_bad[shift_source[BlockColW-1:0]];
  assign walk_start = finish_q && place_found && best_shift_q;
  assign walk_fit = finish_q && place_found && !best_shift_q && other_q;

  always_comb begin
    cursor_next = shift_cursor;
    if (!shift_cancel) begin
      if (walk_start) begin
        cursor_next = place_free;
      end else if (walk_fit) begin
        cursor_next = place_column;
      end else if (shift_step) begin
        cursor_next = shift_source;
      end
    end
  end

  assign column_next = best_take ? cost_c_q.target : place_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_cursor <= '0;
      neighbour_q  <= neighbour_of('0, '0);
    end else begin
      shift_cursor <= cursor_next;
      neighbour_q  <= neighbour_of(cursor_next, column_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_active <= 1'b0;
      shift_prio   <= '0;
      shift_rule   <= '0;
      shift_bad    <= 1'b0;
      evict_walk_q <= 1'b0;
      evict_step_q <= 1'b0;
      shift_latch_q <= 1'b0;
    end else begin
      shift_latch_q <= shift_latch;
      if (shift_cancel) begin
        shift_active <= 1'b0;
        evict_walk_q <= 1'b0;
        evict_step_q <= 1'b0;
      end else if (walk_start) begin
        shift_active <= 1'b1;
        evict_walk_q <= other_q;
        evict_step_q <= 1'b0;
      end else if (walk_fit) begin
        shift_active <= 1'b1;
        evict_walk_q <= 1'b1;
        evict_step_q <= 1'b1;
      end else if (shift_step) begin
        if (evict_step_q) begin
          shift_active <= 1'b0;
          evict_walk_q <= 1'b0;
          evict_step_q <= 1'b0;
        end else if (neighbour_q == place_column) begin
          shift_active <= evict_walk_q;
          evict_step_q <= evict_walk_q;
        end
      end
      if (shift_latch_q) begin
        shift_prio <= source_info.prio;
        shift_rule <= source_info.rule;
        shift_bad  <= source_bad;
      end
    end
  end

endmodule
