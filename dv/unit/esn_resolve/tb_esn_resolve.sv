// Unit testbench of resolve against a behavioural best-rule search.
module tb_esn_resolve;
  import esn_pkg::*;

  // SETTINGS
  localparam int unsigned NumSlots = 20000;
  localparam int unsigned MaxIds = 1 << SlotArgW;
  localparam int unsigned PrioBand = 1000;  // columns of a block get falling bands
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  logic intake_adv;
  esn_slot_t [NumStages-1:0] intake_slot;
  logic [NumCols-1:0] bvmem_resolve_match_s6;
  logic bvmem_resolve_error_s6;
  logic [NumCols-1:0] range_resolve_match_s6;
  logic range_resolve_error_s6;
  logic vmap_resolve_error_s2;
  logic [NumEngines-1:0] pfx_resolve_error_s4;
  esn_commit_t update_resolve_commit;
  esn_meta_t update_resolve_meta;
  logic [NumCols-1:0] resolve_valid;
  logic [BlockW-1:0] update_resolve_block;
  esn_col_info_t [BlockCols-1:0] resolve_update_block_info;
  logic [ColW-1:0] host_resolve_column;
  esn_col_info_t resolve_host_column_info;
  esn_lookup_t resolve_lookup_s11;
  esn_lookup_t resolve_lookup_s12;

  esn_resolve u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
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
      .update_resolve_block     (update_resolve_block),
      .resolve_update_block_info(resolve_update_block_info),
      .host_resolve_column      (host_resolve_column),
      .resolve_host_column_info (resolve_host_column_info),
      .resolve_lookup_s11       (resolve_lookup_s11),
      .resolve_lookup_s12       (resolve_lookup_s12)
  );

  // SLOT OPERANDS
  // Every slot carries an id in arg; the tables below hold what each id sees.
  typedef struct packed {
    logic [NumCols-1:0] bvmem;
    logic [NumCols-1:0] range;
    logic               vmap_error;
    logic [1:0]         pfx_error;
    logic               bvmem_error;
    logic               range_error;
  } key_stim_t;

  key_stim_t key_stim[MaxIds];
  esn_commit_t commit_op[MaxIds];
  esn_meta_t meta_op[MaxIds];
  esn_lookup_t expected[MaxIds];
  logic [NumCols-1:0] hits_at_s6[MaxIds];

  // REFERENCE STATE
  logic [NumCols-1:0] model_valid;
  logic [PrioW-1:0] model_prio[NumCols];
  logic [RuleW-1:0] model_rule[NumCols];

  // Rules are a fixed permutation of columns. Priorities stay in a band that
  // falls with the column inside a block, so valid columns are always sorted.
  function automatic logic [RuleW-1:0] rule_of(input int unsigned column);
    return RuleW'((column * 397 + 123) % (1 << RuleW));
  endfunction

  function automatic logic [PrioW-1:0] prio_for(input int unsigned column);
    return PrioW'((BlockCols - 1 - column % BlockCols) * PrioBand + $urandom_range(0, 2));
  endfunction

  function automatic logic [NumCols-1:0] random_vector(input int unsigned percent);
    logic [NumCols-1:0] vector;
    for (int column = 0; column < NumCols; column++) begin
      vector[column] = $urandom_range(0, 99) < percent;
    end
    return vector;
  endfunction

  // behavioural search over every column
  int unsigned ties_seen;  // equal priorities decided by the rule index

  function automatic esn_lookup_t best_rule(input logic [NumCols-1:0] hits);
    esn_lookup_t best;
    best = '0;
    for (int column = 0; column < NumCols; column++) begin
      if (hits[column]) begin
        if (best.hit && model_prio[column] == model_prio[best.column]) ties_seen++;
        if (!best.hit || model_prio[column] > model_prio[best.column]
            || (model_prio[column] == model_prio[best.column]
                && model_rule[column] < best.rule)) begin
          best.hit = 1'b1;
          best.rule = model_rule[column];
          best.column = ColW'(column);
        end
      end
    end
    return best;
  endfunction

  // INPUT DRIVE
  function automatic logic is_key(input esn_slot_t slot);
    return slot.kind == SlotKey;
  endfunction

  always_comb begin
    bvmem_resolve_match_s6 = key_stim[intake_slot[6].arg].bvmem;
    range_resolve_match_s6 = key_stim[intake_slot[6].arg].range;
    bvmem_resolve_error_s6 = key_stim[intake_slot[6].arg].bvmem_error;
    range_resolve_error_s6 = key_stim[intake_slot[6].arg].range_error;
    vmap_resolve_error_s2  = key_stim[intake_slot[2].arg].vmap_error;
    pfx_resolve_error_s4   = key_stim[intake_slot[4].arg].pfx_error;
    update_resolve_commit  = commit_op[intake_slot[6].arg];
    update_resolve_meta    = meta_op[intake_slot[8].arg];
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");
  end

  // SLOT SOURCE
  // Slots are taken from a list filled by the test sequence below.
  esn_slot_t slot_list[$];
  int unsigned adv_percent;
  int unsigned lookups_checked;
  int unsigned hits_checked;
  int unsigned errors_checked;
  int unsigned info_checks;

  always @(negedge clk) begin
    intake_adv <= rst_n && ($urandom_range(0, 99) < adv_percent);
    update_resolve_block <= BlockW'($urandom_range(0, NumBlocks - 1));
    host_resolve_column <= ColW'($urandom_range(0, NumCols + 15));
  end

  always @(posedge clk) begin
    if (rst_n && intake_adv) begin
      esn_slot_t next_slot;
      esn_slot_t slot6;
      esn_slot_t slot8;
      slot6 = intake_slot[6];
      slot8 = intake_slot[8];

      // reference at stage 6: match, valid mask, then the commit
      if (is_key(slot6)) begin
        hits_at_s6[slot6.arg] = key_stim[slot6.arg].bvmem & key_stim[slot6.arg].range & model_valid;
      end
      if (slot6.kind == SlotUpdate && slot6.uop == UopValid) begin
        if (commit_op[slot6.arg].clear_en) model_valid[commit_op[slot6.arg].clear_column] = 1'b0;
        if (commit_op[slot6.arg].set_en) model_valid[commit_op[slot6.arg].set_column] = 1'b1;
      end

      // reference at stage 8: metadata as it is now, then the write
      if (is_key(slot8)) begin
        key_stim_t stim;
        stim = key_stim[slot8.arg];
        expected[slot8.arg] = best_rule(hits_at_s6[slot8.arg]);
        expected[slot8.arg].error = stim.vmap_error || (|stim.pfx_error) || stim.bvmem_error
            || stim.range_error;
      end
      if (slot8.kind == SlotUpdate && slot8.uop == UopMeta) begin
        model_prio[meta_op[slot8.arg].column] = meta_op[slot8.arg].prio;
        model_rule[meta_op[slot8.arg].column] = meta_op[slot8.arg].rule;
      end

      next_slot = '0;
      next_slot.kind = SlotIdle;
      if (slot_list.size() != 0) next_slot = slot_list.pop_front();
      intake_slot <= {intake_slot[NumStages-2:0], next_slot};
    end
  end

  // CHECKS
  always @(negedge clk) begin
    if (rst_n) begin
      if (resolve_valid !== model_valid) $fatal(1, "valid mask differs from the model");
      if (is_key(intake_slot[11])) begin
        if (resolve_lookup_s11 !== expected[intake_slot[11].arg]) begin
          $fatal(1, "key %0d stage 11: got hit %0b rule %0d column %0d error %0b, expected %p",
                 intake_slot[11].arg, resolve_lookup_s11.hit, resolve_lookup_s11.rule,
                 resolve_lookup_s11.column, resolve_lookup_s11.error,
                 expected[intake_slot[11].arg]);
        end
      end
      if (is_key(intake_slot[12])) begin
        if (resolve_lookup_s12 !== expected[intake_slot[12].arg]) begin
          $fatal(1, "key %0d stage 12 result differs", intake_slot[12].arg);
        end
        if (intake_adv) begin
          lookups_checked++;
          if (resolve_lookup_s12.hit) hits_checked++;
          if (resolve_lookup_s12.error) errors_checked++;
        end
      end
      for (int column = 0; column < BlockCols; column++) begin
        int unsigned index;
        index = int'(update_resolve_block) * BlockCols + column;
        if (resolve_update_block_info[column].valid !== model_valid[index]
            || (model_valid[index] && (resolve_update_block_info[column].prio !== model_prio[index]
                || resolve_update_block_info[column].rule !== model_rule[index]))) begin
          $fatal(1, "block info of column %0d differs", index);
        end
      end
      if (host_resolve_column < NumCols) begin
        if (resolve_host_column_info.valid !== model_valid[host_resolve_column]
            || (model_valid[host_resolve_column]
                && (resolve_host_column_info.prio !== model_prio[host_resolve_column]
                    || resolve_host_column_info.rule !== model_rule[host_resolve_column]))) begin
          $fatal(1, "host info of column %0d differs", host_resolve_column);
        end
      end else if (resolve_host_column_info.valid !== 1'b0) begin
        $fatal(1, "host info valid for column %0d outside the table", host_resolve_column);
      end
      info_checks++;
    end
  end

  // SEQUENCE
  int unsigned next_id;

  task automatic add_meta(input int unsigned column);
    esn_slot_t slot;
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = UopMeta;
    slot.arg = SlotArgW'(next_id);
    meta_op[next_id].column = ColW'(column);
    meta_op[next_id].prio = prio_for(column);
    meta_op[next_id].rule = rule_of(column);
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  task automatic add_commit(input int unsigned set_percent, input int unsigned clear_percent);
    esn_slot_t slot;
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = UopValid;
    slot.arg = SlotArgW'(next_id);
    commit_op[next_id].set_en = $urandom_range(0, 99) < set_percent;
    commit_op[next_id].set_column = ColW'($urandom_range(0, NumCols - 1));
    commit_op[next_id].clear_en = $urandom_range(0, 99) < clear_percent;
    commit_op[next_id].clear_column = ColW'($urandom_range(0, NumCols - 1));
    if ($urandom_range(0, 9) == 0) commit_op[next_id].clear_column = commit_op[next_id].set_column;
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  task automatic add_key(input int unsigned match_percent, input int unsigned error_percent);
    esn_slot_t slot;
    slot = '0;
    slot.kind = SlotKey;
    slot.tag = TagW'(next_id);
    slot.arg = SlotArgW'(next_id);
    key_stim[next_id].bvmem = random_vector(match_percent);
    key_stim[next_id].range = random_vector(match_percent);
    if ($urandom_range(0, 3) == 0) key_stim[next_id].bvmem = '1;
    key_stim[next_id].vmap_error = $urandom_range(0, 99) < error_percent;
    key_stim[next_id].pfx_error = {
      $urandom_range(0, 99) < error_percent, $urandom_range(0, 99) < error_percent
    };
    key_stim[next_id].bvmem_error = $urandom_range(0, 99) < error_percent;
    key_stim[next_id].range_error = $urandom_range(0, 99) < error_percent;
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    lookups_checked = 0;
    hits_checked = 0;
    errors_checked = 0;
    info_checks = 0;
    ties_seen = 0;
    model_valid = '0;
    next_id = 1;

    // id 0 is the idle slot: no match, no error, no operation
    key_stim[0] = '0;
    commit_op[0] = '0;
    meta_op[0] = '0;
    for (int id = 1; id < MaxIds; id++) begin
      commit_op[id] = esn_commit_t'({$urandom(), $urandom()});
      meta_op[id]   = esn_meta_t'({$urandom(), $urandom()});
      key_stim[id]  = '0;
    end
    intake_slot = '0;
    adv_percent = 100;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // metadata of every column, then a mix of commits, rewrites and keys
    for (int column = 0; column < NumCols; column++) add_meta(column);
    for (int slot = 0; slot < NumSlots; slot++) begin
      case ($urandom_range(
          0, 9
      ))
        0: add_commit(90, 30);
        1: add_meta($urandom_range(0, NumCols - 1));
        2: add_key(1, 0);
        3: add_key(5, 2);
        default: add_key($urandom_range(0, 2), 1);
      endcase
      if (slot == NumSlots / 2) adv_percent = 60;
    end
    while (slot_list.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    $display("lookups %0d, hits %0d, errors %0d, ties %0d, info checks %0d, valid columns %0d",
             lookups_checked, hits_checked, errors_checked, ties_seen, info_checks,
             $countones(model_valid));
    if (lookups_checked < NumSlots / 2 || hits_checked < NumSlots / 8 || errors_checked == 0
        || ties_seen == 0) begin
      $fatal(1, "too few checks");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
