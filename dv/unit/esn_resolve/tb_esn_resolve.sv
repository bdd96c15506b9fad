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
  logic [NumLanes-1:0][NumCols-1:0] bvmem_resolve_match_s6;
  logic [NumLanes-1:0] bvmem_resolve_error_s6;
  logic [NumLanes-1:0][NumCols-1:0] range_resolve_match_s6;
  logic [NumLanes-1:0] range_resolve_error_s6;
  logic [NumLanes-1:0] vmap_resolve_error_s2;
  logic [NumEngines-1:0][NumLanes-1:0] pfx_resolve_error_s4;
  esn_commit_t update_resolve_commit;
  esn_meta_t update_resolve_meta;
  logic [NumCols-1:0] resolve_valid;
  esn_err_rpt_t resolve_scrub_err;
  logic [BlockW-1:0] update_resolve_block;
  esn_col_info_t [BlockCols-1:0] resolve_update_block_info;
  logic [BlockCols-1:0] resolve_update_block_bad;
  esn_meta_rpt_t update_resolve_meta_rpt;
  logic [ColW-1:0] host_resolve_column;
  esn_col_info_t resolve_host_column_info;
  esn_lookup_t [NumLanes-1:0] resolve_lookup_s11;
  esn_lookup_t [NumLanes-1:0] resolve_lookup_s12;

  assign update_resolve_meta_rpt = '0;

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
      .resolve_scrub_err        (resolve_scrub_err),
      .update_resolve_block     (update_resolve_block),
      .resolve_update_block_info(resolve_update_block_info),
      .resolve_update_block_bad (resolve_update_block_bad),
      .update_resolve_meta_rpt  (update_resolve_meta_rpt),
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

  key_stim_t key_stim[NumLanes][MaxIds];
  esn_commit_t commit_op[MaxIds];
  esn_meta_t meta_op[MaxIds];
  esn_lookup_t expected[NumLanes][MaxIds];
  esn_lookup_t result_s12[NumLanes][MaxIds];  // as seen at the port
  logic [NumCols-1:0] hits_at_s6[NumLanes][MaxIds];

  // REFERENCE STATE
  // The model keeps the metadata as stored, flipped bits included, and marks
  // each entry whose parity no longer matches.
  logic [NumCols-1:0] model_valid;
  logic [PrioW-1:0] model_prio[NumCols];
  logic [RuleW-1:0] model_rule[NumCols];
  logic [NumCols-1:0] model_bad;
  logic [PrioW-1:0] true_prio[NumCols];  // as last written, for the best-rule search
  logic [RuleW-1:0] true_rule[NumCols];
  logic meta_flagged[NumLanes][MaxIds];  // the key selected a bad entry; its rule is then undefined
  logic model_open;  // a metadata write has not been followed by a commit yet
  logic model_heal_valid;
  int unsigned model_heal_column;

  // what the slot in stage 9 found bad when it left stage 8, per block of
  // each lane, the blocks of lane 1 after those of lane 0
  localparam int unsigned NumSources = NumLanes * NumBlocks;

  typedef struct {
    logic        bad;
    logic        lane_bad[NumLanes];
    logic        block_bad[NumSources];
    int unsigned column[NumSources];
  } check_t;

  check_t model_check_s9;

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
        if (best.hit && true_prio[column] == true_prio[best.column]) ties_seen++;
        if (!best.hit || true_prio[column] > true_prio[best.column]
            || (true_prio[column] == true_prio[best.column]
                && true_rule[column] < best.rule)) begin
          best.hit = 1'b1;
          best.rule = true_rule[column];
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

  // lane 0 holds a key in every key slot
  function automatic logic lane_holds(input esn_slot_t slot, input int unsigned lane);
    return is_key(slot) && ((lane == 0) || slot.lanes[lane]);
  endfunction

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      bvmem_resolve_match_s6[lane] = key_stim[lane][intake_slot[6].arg].bvmem;
      range_resolve_match_s6[lane] = key_stim[lane][intake_slot[6].arg].range;
      bvmem_resolve_error_s6[lane] = key_stim[lane][intake_slot[6].arg].bvmem_error;
      range_resolve_error_s6[lane] = key_stim[lane][intake_slot[6].arg].range_error;
      vmap_resolve_error_s2[lane]  = key_stim[lane][intake_slot[2].arg].vmap_error;
      for (int engine = 0; engine < NumEngines; engine++) begin
        pfx_resolve_error_s4[engine][lane] = key_stim[lane][intake_slot[4].arg].pfx_error[engine];
      end
    end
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
  int unsigned scrub_row;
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

  // stage 8 check of one slot, against the model before this edge's writes
  // Only lane 0 serves the scrub read of an idle slot, and an empty lane
  // checks nothing.
  function automatic check_t stage8_check(input esn_slot_t slot);
    check_t found;
    found.bad = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      found.lane_bad[lane] = 1'b0;
      for (int block = 0; block < NumBlocks; block++) begin
        int column;
        int unsigned source;
        source = lane * NumBlocks + block;
        column = -1;
        if (slot.kind == SlotIdle && lane == 0) begin
          column = block * BlockCols + int'(slot.arg[BlockColW-1:0]);
        end else if (lane_holds(slot, lane)) begin
          for (int index = BlockCols - 1; index >= 0; index--) begin
            if (hits_at_s6[lane][slot.arg][block*BlockCols+index]) begin
              column = block * BlockCols + index;
            end
          end
        end
        found.block_bad[source] = column >= 0 && model_bad[column];
        found.column[source] = (column >= 0) ? column : 0;
        found.lane_bad[lane] |= found.block_bad[source];
        found.bad |= found.block_bad[source];
      end
    end
    return found;
  endfunction

  // A report names the first bad block after the block reported last,
  // wrapping to block 0 of lane 0. After reset the order starts at block 0.
  int model_last_block;

  function automatic int unsigned report_pick(input check_t found);
    for (int step = 1; step <= NumSources; step++) begin
      int source;
      source = (model_last_block + step) % NumSources;
      if (found.block_bad[source]) begin
        model_last_block = source;
        return found.column[source];
      end
    end
    $fatal(1, "report pick without a bad block");
    return 0;
  endfunction

  int unsigned meta_reports;
  int unsigned meta_key_errors;
  int unsigned heals;
  int unsigned report_count[NumCols];
  logic report_expected_q;
  int unsigned report_column_q;
  int unsigned picked_column;  // column of this advance's report
  int unsigned report_log[$];  // reported columns, as seen at the port

  // The block read answer is registered at the edge of a flip, so it may
  // hold the entry from before the flip. These columns are not checked.
  logic [NumCols-1:0] flipped_at_edge;

  always @(posedge clk) begin
    flipped_at_edge = '0;
    if (rst_n) begin
      esn_slot_t slot9;
      logic report_expected;
      slot9 = intake_slot[9];
      report_expected = intake_adv && (is_key(slot9) || slot9.kind == SlotIdle)
          && model_check_s9.bad;
      // the report is registered and is checked a cycle after its advance
      if (resolve_scrub_err.valid !== report_expected_q) begin
        $fatal(1, "metadata report valid %0b, expected %0b (column %0d)",
               resolve_scrub_err.valid, report_expected_q, report_column_q);
      end
      if (report_expected_q && (resolve_scrub_err.table_id !== 6'd33
          || resolve_scrub_err.part !== '0 || resolve_scrub_err.copy !== '0
          || resolve_scrub_err.row !== ErrRowW'(report_column_q))) begin
        $fatal(1, "metadata report table %0d part %0d row %0d, expected column %0d",
               resolve_scrub_err.table_id, resolve_scrub_err.part, resolve_scrub_err.row,
               report_column_q);
      end
      if (report_expected_q) report_log.push_back(int'(resolve_scrub_err.row));
      picked_column = 0;
      if (report_expected) begin
        picked_column = report_pick(model_check_s9);
        meta_reports++;
        report_count[picked_column]++;
      end
      report_expected_q = report_expected;
      report_column_q = picked_column;
    end else begin
      report_expected_q = 1'b0;
    end
    if (rst_n && intake_adv) begin
      esn_slot_t next_slot;
      esn_slot_t slot6;
      esn_slot_t slot8;
      esn_slot_t slot9;
      logic heal_apply;
      int unsigned heal_column;
      logic meta_write;
      int unsigned meta_column;
      slot6 = intake_slot[6];
      slot8 = intake_slot[8];
      slot9 = intake_slot[9];
      meta_write = slot8.kind == SlotUpdate && slot8.uop == UopMeta;
      meta_column = meta_op[slot8.arg].column;

      // heal of the last report, decided on the state before this edge
      heal_apply = model_heal_valid && !model_valid[model_heal_column] && !model_open
          && !(meta_write && meta_column == model_heal_column);
      heal_column = model_heal_column;
      model_heal_valid = (is_key(slot9) || slot9.kind == SlotIdle) && model_check_s9.bad;
      model_heal_column = picked_column;

      // stage 8 parity check, then the key's flag
      model_check_s9 = stage8_check(slot8);

      // reference at stage 6: match, valid mask, then the commit, which
      // every lane sees on the same advance
      if (is_key(slot6)) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          hits_at_s6[lane][slot6.arg] = '0;
          if (lane_holds(slot6, lane)) begin
            hits_at_s6[lane][slot6.arg] = key_stim[lane][slot6.arg].bvmem
                & key_stim[lane][slot6.arg].range & model_valid;
          end
        end
      end
      if (slot6.kind == SlotUpdate && slot6.uop == UopValid) begin
        if (commit_op[slot6.arg].clear_en) model_valid[commit_op[slot6.arg].clear_column] = 1'b0;
        if (commit_op[slot6.arg].set_en) model_valid[commit_op[slot6.arg].set_column] = 1'b1;
      end

      // reference at stage 8: metadata as it is now, then the write
      if (is_key(slot8)) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          key_stim_t stim;
          stim = key_stim[lane][slot8.arg];
          expected[lane][slot8.arg] = best_rule(hits_at_s6[lane][slot8.arg]);
          expected[lane][slot8.arg].error = stim.vmap_error || (|stim.pfx_error)
              || stim.bvmem_error || stim.range_error || model_check_s9.lane_bad[lane];
          meta_flagged[lane][slot8.arg] = model_check_s9.lane_bad[lane];
          if (model_check_s9.lane_bad[lane]) meta_key_errors++;
        end
      end
      if (meta_write) begin
        model_prio[meta_column] = meta_op[slot8.arg].prio;
        model_rule[meta_column] = meta_op[slot8.arg].rule;
        true_prio[meta_column] = meta_op[slot8.arg].prio;
        true_rule[meta_column] = meta_op[slot8.arg].rule;
        model_bad[meta_column] = 1'b0;
      end
      if (slot8.kind == SlotInit) begin
        for (int block = 0; block < NumBlocks; block++) begin
          int unsigned column;
          column = block * BlockCols + int'(slot8.arg[BlockColW-1:0]);
          model_prio[column] = '0;
          model_rule[column] = '0;
          true_prio[column] = '0;
          true_rule[column] = '0;
          model_bad[column] = 1'b0;
        end
      end
      if (heal_apply) begin
        model_prio[heal_column] = '0;
        model_rule[heal_column] = '0;
        true_prio[heal_column] = '0;
        true_rule[heal_column] = '0;
        model_bad[heal_column] = 1'b0;
        heals++;
      end
      if (slot8.kind == SlotUpdate && slot8.uop == UopValid) begin
        model_open = 1'b0;
      end else if (meta_write) begin
        model_open = 1'b1;
      end

      next_slot = '0;
      next_slot.kind = SlotIdle;
      next_slot.arg = SlotArgW'(scrub_row);
      if (slot_list.size() != 0) begin
        next_slot = slot_list.pop_front();
      end else begin
        scrub_row = (scrub_row + 1) % (1 << StrideAddrW);
      end
      intake_slot <= {intake_slot[NumStages-2:0], next_slot};
    end
  end

  // FAULT INJECTION
  // One stored bit of a column's entry is flipped just after a rising edge,
  // in the design and in the model alike, so both have settled by the checks
  // at the falling edge.
  function automatic void flip_bit(input int unsigned column, input int unsigned bit_index);
    if (bit_index < PrioW) begin
      u_dut.meta_q[column].prio[bit_index] = ~u_dut.meta_q[column].prio[bit_index];
      model_prio[column][bit_index] = ~model_prio[column][bit_index];
    end else if (bit_index < PrioW + RuleW) begin
      u_dut.meta_q[column].rule[bit_index-PrioW] = ~u_dut.meta_q[column].rule[bit_index-PrioW];
      model_rule[column][bit_index-PrioW] = ~model_rule[column][bit_index-PrioW];
    end else begin
      u_dut.meta_q[column].parity = ~u_dut.meta_q[column].parity;
    end
    model_bad[column] = ~model_bad[column];
    flipped_at_edge[column] = 1'b1;
  endfunction

  int unsigned flip_period;  // cycles between random flips, 0 for none
  int unsigned flips;

  always @(posedge clk) begin
    #1;
    if (rst_n && flip_period != 0 && $urandom_range(1, flip_period) == 1) begin
      int unsigned column;
      column = $urandom_range(0, NumCols - 1);
      // flips go mostly to valid columns, where keys can select them, and
      // never to a bad entry, whose second flip parity could not see
      for (int tries = 0; tries < 8 && (!model_valid[column] || model_bad[column]); tries++) begin
        column = $urandom_range(0, NumCols - 1);
      end
      if (!model_bad[column]) begin
        flips++;
        flip_bit(column, $urandom_range(0, PrioW + RuleW));
      end
    end
  end

  // HOST INFO EXPECTATION
  // The column is registered and the answer is read from the mask and
  // metadata as they stand, so the check a cycle later takes the column
  // asked now and the model as it stands then.
  int unsigned host_column_asked;

  always @(negedge clk) begin
    #1;
    host_column_asked = rst_n ? host_resolve_column : NumCols;
  end

  function automatic esn_col_info_t host_info_expected(input int unsigned column);
    esn_col_info_t info;
    info = '0;
    if (column < NumCols && model_valid[column]) begin
      info.valid = 1'b1;
      info.prio  = model_prio[column];
      info.rule  = model_rule[column];
    end
    return info;
  endfunction

  // CHECKS
  always @(negedge clk) begin
    if (rst_n) begin
      if (resolve_valid !== model_valid) $fatal(1, "valid mask differs from the model");
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (is_key(intake_slot[11])) begin
          if (meta_flagged[lane][intake_slot[11].arg] ? resolve_lookup_s11[lane].error !== 1'b1
              : resolve_lookup_s11[lane] !== expected[lane][intake_slot[11].arg]) begin
            $fatal(1, "key %0d lane %0d stage 11: got hit %0b rule %0d column %0d error %0b, expected %p",
                   intake_slot[11].arg, lane, resolve_lookup_s11[lane].hit,
                   resolve_lookup_s11[lane].rule, resolve_lookup_s11[lane].column,
                   resolve_lookup_s11[lane].error, expected[lane][intake_slot[11].arg]);
          end
        end
        if (is_key(intake_slot[12])) begin
          if (meta_flagged[lane][intake_slot[12].arg] ? resolve_lookup_s12[lane].error !== 1'b1
              : resolve_lookup_s12[lane] !== expected[lane][intake_slot[12].arg]) begin
            $fatal(1, "key %0d lane %0d stage 12 result differs", intake_slot[12].arg, lane);
          end
          result_s12[lane][intake_slot[12].arg] = resolve_lookup_s12[lane];
          if (intake_adv) begin
            lookups_checked++;
            if (resolve_lookup_s12[lane].hit) hits_checked++;
            if (resolve_lookup_s12[lane].error) errors_checked++;
          end
        end
      end
      for (int column = 0; column < BlockCols; column++) begin
        int unsigned index;
        index = int'(update_resolve_block) * BlockCols + column;
        if (flipped_at_edge[index]) continue;
        if (resolve_update_block_info[column].valid !== model_valid[index]
            || (model_valid[index] && (resolve_update_block_info[column].prio !== model_prio[index]
                || resolve_update_block_info[column].rule !== model_rule[index]))) begin
          $fatal(1, "block info of column %0d differs: got %p, model valid %0b prio %0d rule %0d",
                 index, resolve_update_block_info[column], model_valid[index], model_prio[index],
                 model_rule[index]);
        end
        if (resolve_update_block_bad[column] !== (model_valid[index] && model_bad[index])) begin
          $fatal(1, "block bad bit of column %0d is %b, model valid %0b bad %0b", index,
                 resolve_update_block_bad[column], model_valid[index], model_bad[index]);
        end
      end
      if (resolve_host_column_info !== host_info_expected(host_column_asked)) begin
        $fatal(1, "host info of column %0d is %p, expected %p", host_column_asked,
               resolve_host_column_info, host_info_expected(host_column_asked));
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

  // As in the update engine, a column gets its metadata before the commit
  // that sets it, so a column zeroed by a heal is never committed as it is.
  task automatic add_commit(input int unsigned set_percent, input int unsigned clear_percent);
    esn_slot_t slot;
    int unsigned set_column;
    logic set_en;
    set_en = $urandom_range(0, 99) < set_percent;
    set_column = $urandom_range(0, NumCols - 1);
    if (set_en) add_meta(set_column);
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = UopValid;
    slot.arg = SlotArgW'(next_id);
    commit_op[next_id].set_en = set_en;
    commit_op[next_id].set_column = ColW'(set_column);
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
    for (int lane = 0; lane < NumLanes; lane++) begin
      key_stim[lane][next_id].bvmem = random_vector(match_percent);
      key_stim[lane][next_id].range = random_vector(match_percent);
      if ($urandom_range(0, 3) == 0) key_stim[lane][next_id].bvmem = '1;
      key_stim[lane][next_id].vmap_error = $urandom_range(0, 99) < error_percent;
      key_stim[lane][next_id].pfx_error = {
        $urandom_range(0, 99) < error_percent, $urandom_range(0, 99) < error_percent
      };
      key_stim[lane][next_id].bvmem_error = $urandom_range(0, 99) < error_percent;
      key_stim[lane][next_id].range_error = $urandom_range(0, 99) < error_percent;
    end
    slot.lanes = NumLanes'(1);
`ifdef ESN_BUILD_DUAL
    // Lane 1 holds a key in about half of the beats. An empty lane keeps its
    // random match vectors, which the design must ignore, but no unit flags
    // an error in it.
    slot.lanes = {1'($urandom_range(0, 1)), 1'b1};
    if (!slot.lanes[1]) begin
      key_stim[1][next_id].vmap_error = 1'b0;
      key_stim[1][next_id].pfx_error = '0;
      key_stim[1][next_id].bvmem_error = 1'b0;
      key_stim[1][next_id].range_error = 1'b0;
    end
`endif
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  // a key that matches exactly one column
  task automatic add_key_on(input int unsigned column);
    esn_slot_t slot;
    slot = '0;
    slot.kind = SlotKey;
    slot.tag = TagW'(next_id);
    slot.arg = SlotArgW'(next_id);
    for (int lane = 0; lane < NumLanes; lane++) key_stim[lane][next_id] = '0;
    key_stim[0][next_id].bvmem[column] = 1'b1;
    key_stim[0][next_id].range[column] = 1'b1;
    slot.lanes = NumLanes'(1);
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  // a key that matches exactly two columns
  task automatic add_key_on_both(input int unsigned first, input int unsigned second);
    add_key_on(first);
    key_stim[0][(next_id + MaxIds - 1) % MaxIds].bvmem[second] = 1'b1;
    key_stim[0][(next_id + MaxIds - 1) % MaxIds].range[second] = 1'b1;
  endtask

  // metadata of a column, then a commit that sets only that column
  task automatic add_set(input int unsigned column);
    esn_slot_t slot;
    add_meta(column);
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = UopValid;
    slot.arg = SlotArgW'(next_id);
    commit_op[next_id] = '0;
    commit_op[next_id].set_en = 1'b1;
    commit_op[next_id].set_column = ColW'(column);
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  task automatic add_slot(input esn_slot_kind_e kind, input int unsigned arg);
    esn_slot_t slot;
    slot = '0;
    slot.kind = kind;
    slot.arg = SlotArgW'(arg);
    slot_list.push_back(slot);
  endtask

  // a commit that changes no column, which ends an open metadata write
  task automatic add_empty_commit();
    esn_slot_t slot;
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = UopValid;
    slot.arg = SlotArgW'(next_id);
    commit_op[next_id] = '0;
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  task automatic drain();
    while (slot_list.size() != 0) @(posedge clk);
    repeat (4 * NumStages) @(posedge clk);
  endtask

  function automatic int unsigned pick_column(input logic valid);
    int unsigned column;
    for (int tries = 0; tries < 10000; tries++) begin
      column = $urandom_range(0, NumCols - 1);
      if (model_valid[column] == valid && !model_bad[column]) return column;
    end
    $fatal(1, "no %s column to pick", valid ? "valid" : "free");
    return 0;
  endfunction

  // DIRECTED PARITY CASES
  // A flipped bit in a valid column flags exactly the keys that select it,
  // is reported by keys and scrub, and clears on a metadata write.
  task automatic valid_column_case(input int unsigned bit_index);
    int unsigned column;
    int unsigned reports_before;
    int unsigned errors_before;
    column = pick_column(1'b1);
    reports_before = report_count[column];
    errors_before = meta_key_errors;
    @(posedge clk);
    #1;
    flip_bit(column, bit_index);
    for (int index = 0; index < 40; index++) begin
      add_key_on(column);
      add_key_on(pick_column(1'b1));
      add_key(3, 0);
    end
    repeat (2 * BlockCols) add_slot(SlotIdle, $urandom_range(0, BlockCols - 1));
    drain();
    if (meta_key_errors < errors_before + 40) $fatal(1, "keys on column %0d not flagged", column);
    if (report_count[column] <= reports_before) $fatal(1, "column %0d not reported", column);
    if (!model_bad[column] || !model_valid[column]) $fatal(1, "column %0d state changed", column);

    // rewrite heals it: no later report
    add_meta(column);
    drain();
    reports_before = report_count[column];
    for (int index = 0; index < 20; index++) add_key_on(column);
    repeat (2 * BlockCols) add_slot(SlotIdle, column % BlockCols);
    drain();
    if (report_count[column] != reports_before) $fatal(1, "column %0d reported after rewrite", column);
  endtask

  // A flipped bit in a free column is reported by the scrub and zeroed, but
  // not while a metadata write waits for its commit.
  task automatic free_column_case(input int unsigned bit_index);
    int unsigned column;
    int unsigned reports_before;
    int unsigned heals_before;
    column = pick_column(1'b0);
    add_empty_commit();
    add_meta(column);
    drain();
    heals_before = heals;
    @(posedge clk);
    #1;
    flip_bit(column, bit_index);
    reports_before = report_count[column];
    repeat (4) add_slot(SlotIdle, column % BlockCols);
    drain();
    if (report_count[column] <= reports_before) $fatal(1, "free column %0d not reported", column);
    if (!model_bad[column] || heals != heals_before) $fatal(1, "column %0d healed while open", column);
    add_empty_commit();
    repeat (4) add_slot(SlotIdle, column % BlockCols);
    drain();
    if (model_bad[column] || heals == heals_before) $fatal(1, "free column %0d not healed", column);
    if (u_dut.meta_q[column] !== '0) $fatal(1, "healed column %0d holds %h", column, u_dut.meta_q[column]);
    reports_before = report_count[column];
    repeat (4) add_slot(SlotIdle, column % BlockCols);
    drain();
    if (report_count[column] != reports_before) $fatal(1, "column %0d reported after heal", column);
  endtask

  // TWO BAD BLOCKS
  // Two valid columns at one index of two blocks go bad and stay bad. Keys
  // that select both and scrub reads of the index must report them in turn,
  // so neither keeps the other out of the log.
  task automatic two_block_case();
    int unsigned index;
    int unsigned first;
    int unsigned second;
    int unsigned log_start;
    int unsigned first_reports;
    int unsigned second_reports;
    do begin
      index = $urandom_range(0, BlockCols - 1);
      first = $urandom_range(0, NumBlocks - 2) * BlockCols + index;
      second = $urandom_range(first / BlockCols + 1, NumBlocks - 1) * BlockCols + index;
    end while (model_bad[first] || model_bad[second]);
    add_set(first);
    add_set(second);
    drain();
    @(posedge clk);
    #1;
    flip_bit(first, $urandom_range(0, PrioW + RuleW));
    flip_bit(second, $urandom_range(0, PrioW + RuleW));
    log_start = report_log.size();
    for (int key = 0; key < 32; key++) begin
      add_key_on_both(first, second);
      if ((key % 4) == 0) add_slot(SlotIdle, index);
    end
    drain();
    first_reports = 0;
    second_reports = 0;
    for (int entry = log_start; entry < report_log.size(); entry++) begin
      if (report_log[entry] == first) first_reports++;
      else if (report_log[entry] == second) second_reports++;
      else $fatal(1, "column %0d reported beside columns %0d and %0d", report_log[entry], first,
                  second);
      if (entry > log_start && report_log[entry] == report_log[entry-1]) begin
        $fatal(1, "column %0d reported twice in a row beside column %0d", report_log[entry],
               report_log[entry] == first ? second : first);
      end
    end
    $display("two bad blocks: column %0d reported %0d times, column %0d %0d times", first,
             first_reports, second, second_reports);
    if (first_reports < 16 || second_reports < 16) $fatal(1, "two bad blocks not both reported");
    add_meta(first);
    add_meta(second);
    add_empty_commit();
    drain();
  endtask

`ifdef ESN_BUILD_DUAL
  // LANE CASES
  // A beat whose lane 0 matches column first only and whose lane 1 matches
  // column second only, or is empty for a negative column. The beat's id is
  // returned for the checks after the drain.
  task automatic add_beat(input int first, input int second, output int unsigned id);
    esn_slot_t slot;
    id = next_id;
    slot = '0;
    slot.kind = SlotKey;
    slot.tag = TagW'(next_id);
    slot.arg = SlotArgW'(next_id);
    slot.lanes = {second >= 0, 1'b1};
    for (int lane = 0; lane < NumLanes; lane++) key_stim[lane][next_id] = '0;
    if (first >= 0) begin
      key_stim[0][next_id].bvmem[first] = 1'b1;
      key_stim[0][next_id].range[first] = 1'b1;
    end
    if (second >= 0) begin
      key_stim[1][next_id].bvmem[second] = 1'b1;
      key_stim[1][next_id].range[second] = 1'b1;
    end
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
  endtask

  task automatic expect_lane(input string what, input int unsigned id, input int unsigned lane,
                             input logic hit, input int unsigned column, input logic error);
    esn_lookup_t got;
    got = result_s12[lane][id];
    if (got.hit !== hit || got.error !== error || (hit && got.column !== ColW'(column))) begin
      $fatal(1, "%s: lane %0d got hit %0b column %0d error %0b, expected hit %0b column %0d error %0b",
             what, lane, got.hit, got.column, got.error, hit, column, error);
    end
  endtask

  // A commit that clears a column and one that sets it again reach both
  // lanes of the beats behind them on the same advance, and neither lane of
  // the beats ahead of them.
  task automatic commit_lane_case();
    esn_slot_t slot;
    int unsigned column;
    int unsigned before_clear;
    int unsigned after_clear;
    int unsigned after_set;
    column = pick_column(1'b1);
    add_beat(column, column, before_clear);
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = UopValid;
    slot.arg = SlotArgW'(next_id);
    commit_op[next_id] = '0;
    commit_op[next_id].clear_en = 1'b1;
    commit_op[next_id].clear_column = ColW'(column);
    slot_list.push_back(slot);
    next_id = (next_id + 1) % MaxIds;
    add_beat(column, column, after_clear);
    add_set(column);
    add_beat(column, column, after_set);
    drain();
    for (int lane = 0; lane < NumLanes; lane++) begin
      expect_lane("beat ahead of the clear", before_clear, lane, 1'b1, column, 1'b0);
      expect_lane("beat behind the clear", after_clear, lane, 1'b0, 0, 1'b0);
      expect_lane("beat behind the set", after_set, lane, 1'b1, column, 1'b0);
    end
  endtask

  // A flipped metadata bit flags only the lane that selects the entry, and
  // the report names the column as copy 0. Beats with both lanes on the
  // entry report it once per slot.
  task automatic meta_lane_case();
    int unsigned column;
    int unsigned other;
    int unsigned reports_before;
    int unsigned in_first;
    int unsigned in_second;
    int unsigned alone;
    int unsigned in_both;
    int unsigned slots_before;
    column = pick_column(1'b1);
    do other = pick_column(1'b1); while (other == column);
    @(posedge clk);
    #1;
    flip_bit(column, $urandom_range(0, PrioW + RuleW));
    reports_before = report_count[column];
    slots_before = meta_reports;
    for (int beat = 0; beat < 8; beat++) begin
      add_beat(column, other, in_first);
      add_beat(other, column, in_second);
      add_beat(column, -1, alone);
      add_beat(column, column, in_both);
    end
    drain();
    expect_lane("entry in lane 0", in_first, 0, 1'b1, column, 1'b1);
    expect_lane("entry in lane 0", in_first, 1, 1'b1, other, 1'b0);
    expect_lane("entry in lane 1", in_second, 0, 1'b1, other, 1'b0);
    expect_lane("entry in lane 1", in_second, 1, 1'b1, column, 1'b1);
    expect_lane("lane 1 empty", alone, 0, 1'b1, column, 1'b1);
    expect_lane("lane 1 empty", alone, 1, 1'b0, 0, 1'b0);
    expect_lane("entry in both lanes", in_both, 0, 1'b1, column, 1'b1);
    expect_lane("entry in both lanes", in_both, 1, 1'b1, column, 1'b1);
    if (report_count[column] - reports_before < 32
        || meta_reports - slots_before != report_count[column] - reports_before) begin
      $fatal(1, "column %0d reported %0d times in 32 beats, %0d reports in all", column,
             report_count[column] - reports_before, meta_reports - slots_before);
    end
    add_meta(column);
    add_empty_commit();
    drain();
  endtask
`endif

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
    meta_reports = 0;
    meta_key_errors = 0;
    heals = 0;
    flips = 0;
    flip_period = 0;
    scrub_row = 0;
    model_valid = '0;
    model_bad = '0;
    model_open = 1'b0;
    model_heal_valid = 1'b0;
    model_heal_column = 0;
    model_check_s9.bad = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) model_check_s9.lane_bad[lane] = 1'b0;
    for (int source = 0; source < NumSources; source++) begin
      model_check_s9.block_bad[source] = 1'b0;
      model_check_s9.column[source] = 0;
    end
    model_last_block = -1;
    for (int column = 0; column < NumCols; column++) begin
      model_prio[column] = '0;
      model_rule[column] = '0;
      true_prio[column] = '0;
      true_rule[column] = '0;
      report_count[column] = 0;
    end
    next_id = 1;

    // id 0 is the idle slot: no match, no error, no operation
    commit_op[0] = '0;
    meta_op[0] = '0;
    for (int id = 1; id < MaxIds; id++) begin
      commit_op[id] = esn_commit_t'({$urandom(), $urandom()});
      meta_op[id]   = esn_meta_t'({$urandom(), $urandom()});
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int id = 0; id < MaxIds; id++) begin
        key_stim[lane][id] = '0;
        meta_flagged[lane][id] = 1'b0;
      end
    end
    // the pipeline leaves reset holding init slots, as the intake's does
    for (int stage = 0; stage < NumStages; stage++) begin
      intake_slot[stage] = '0;
      intake_slot[stage].kind = SlotInit;
    end
    adv_percent = 100;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // init slots, metadata of every column, then a mix of commits,
    // rewrites, keys and scrub slots
    for (int row = 0; row < InitSteps; row++) add_slot(SlotInit, row);
    for (int column = 0; column < NumCols; column++) add_meta(column);
    drain();
    flip_period = 400;
    for (int slot = 0; slot < NumSlots; slot++) begin
      case ($urandom_range(
          0, 11
      ))
        0: add_commit(90, 30);
        1: add_meta($urandom_range(0, NumCols - 1));
        2: add_key(1, 0);
        3: add_key(5, 2);
        4, 5: add_slot(SlotIdle, $urandom_range(0, (1 << StrideAddrW) - 1));
        default: add_key($urandom_range(0, 2), 1);
      endcase
      if (slot == NumSlots / 2) adv_percent = 60;
    end
    drain();
    flip_period = 0;
    $display("random phase: flips %0d, metadata reports %0d, flagged keys %0d, heals %0d",
             flips, meta_reports, meta_key_errors, heals);
    if (meta_reports == 0 || meta_key_errors == 0 || heals == 0) begin
      $fatal(1, "random flips were neither reported, flagged nor healed");
    end

    // directed cases: a priority bit, a rule bit and the parity bit
    adv_percent = 80;
    for (int column = 0; column < NumCols; column++) begin
      if (model_bad[column]) add_meta(column);
    end
    add_empty_commit();
    drain();
    valid_column_case($urandom_range(0, PrioW - 1));
    valid_column_case(PrioW + $urandom_range(0, RuleW - 1));
    valid_column_case(PrioW + RuleW);
    free_column_case($urandom_range(0, PrioW - 1));
    free_column_case(PrioW + RuleW);
    two_block_case();
    two_block_case();
`ifdef ESN_BUILD_DUAL
    commit_lane_case();
    commit_lane_case();
    meta_lane_case();
    meta_lane_case();
`endif

    $display("lookups %0d, hits %0d, errors %0d, ties %0d, info checks %0d, valid columns %0d",
             lookups_checked, hits_checked, errors_checked, ties_seen, info_checks,
             $countones(model_valid));
    $display("metadata reports %0d, flagged keys %0d, heals %0d", meta_reports, meta_key_errors,
             heals);
    if (lookups_checked < NumSlots / 2 || hits_checked < NumSlots / 8 || errors_checked == 0
        || ties_seen == 0) begin
      $fatal(1, "too few checks");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
