// Valid mask and column metadata, read by one lookup lane per key lane.
module esn_resolve
  import esn_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         intake_adv,
    input  esn_slot_t     [ NumStages-1:0]               intake_slot,
    input  logic          [  NumLanes-1:0][ NumCols-1:0] bvmem_resolve_match_s6,
    input  logic          [  NumLanes-1:0]               bvmem_resolve_error_s6,
    input  logic          [  NumLanes-1:0][ NumCols-1:0] range_resolve_match_s6,
    input  logic          [  NumLanes-1:0]               range_resolve_error_s6,
    input  logic          [  NumLanes-1:0]               vmap_resolve_error_s2,
    input  logic          [NumEngines-1:0][NumLanes-1:0] pfx_resolve_error_s4,
    input  esn_commit_t                                  update_resolve_commit,
    input  esn_meta_t                                    update_resolve_meta,
    output logic          [   NumCols-1:0]               resolve_valid,
    output esn_err_rpt_t                                 resolve_scrub_err,
    input  logic          [    BlockW-1:0]               update_resolve_block,
    output esn_col_info_t [ BlockCols-1:0]               resolve_update_block_info,
    output logic          [ BlockCols-1:0]               resolve_update_block_bad,
    input  esn_meta_rpt_t                                update_resolve_meta_rpt,
    input  logic          [      ColW-1:0]               host_resolve_column,
    output esn_col_info_t                                resolve_host_column_info,
    output esn_lookup_t   [  NumLanes-1:0]               resolve_lookup_s11,
    output esn_lookup_t   [  NumLanes-1:0]               resolve_lookup_s12
);

  localparam int unsigned ColIndexW = $clog2(NumCols);

  typedef struct packed {
    logic [PrioW-1:0] prio;
    logic [RuleW-1:0] rule;
    logic             parity;  // even, over priority and rule
  } esn_meta_entry_t;

  // SLOT DECODE
  logic commit_s6;
  logic meta_s8;
  logic commit_s8;
  logic init_s8;
  logic key_s9;
  logic idle_s9;

  logic commit_slot_s6;
  logic meta_slot_s8;
  logic init_slot_s8;

  assign commit_slot_s6 = (intake_slot[StageStrideCheck].kind == SlotUpdate)
      && (intake_slot[StageStrideCheck].uop == UopValid);
  assign meta_slot_s8 = (intake_slot[StageMetaSelect].kind == SlotUpdate)
      && (intake_slot[StageMetaSelect].uop == UopMeta);
  assign init_slot_s8 = (intake_slot[StageMetaSelect].kind == SlotInit);
  assign commit_s6 = intake_adv && commit_slot_s6;
  assign meta_s8 = intake_adv && meta_slot_s8;
  assign commit_s8 = intake_adv && (intake_slot[StageMetaSelect].kind == SlotUpdate)
      && (intake_slot[StageMetaSelect].uop == UopValid);
  assign init_s8 = intake_adv && init_slot_s8;
  assign key_s9 = (intake_slot[StageTreeLow].kind == SlotKey);
  assign idle_s9 = (intake_slot[StageTreeLow].kind == SlotIdle);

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
  // Metadata is data and is not reset. Init slots zero index arg of every
  // block, so every entry has good parity before the first key.
  esn_meta_entry_t [  NumCols-1:0] meta_q;
  esn_meta_entry_t                 meta_write;
  logic                            heal_now;
  logic            [ColIndexW-1:0] heal_column_q;
  logic            [NumBlocks-1:0] heal_block_q;  // heal_column_q, one-hot
  logic            [BlockCols-1:0] heal_index_q;
  logic                            heal_enable;
  logic            [BlockColW-1:0] init_index;

  assign init_index = intake_slot[StageMetaSelect].arg[BlockColW-1:0];

  always_comb begin
    meta_write.prio   = update_resolve_meta.prio;
    meta_write.rule   = update_resolve_meta.rule;
    meta_write.parity = ^{update_resolve_meta.prio, update_resolve_meta.rule};
  end

  // A heal zeroes an entry on its own valid bit and the one-hot column
  // registers, not on heal_now, to keep the valid mask mux and the column
  // decode off the entry write enables. The metadata write term of heal_now
  // is not needed here because the write wins on its column.
  always_ff @(posedge clk) begin
    for (int block = 0; block < NumBlocks; block++) begin
      for (int index = 0; index < BlockCols; index++) begin
        if (meta_s8 && (update_resolve_meta.column == ColW'(block * BlockCols + index))) begin
          meta_q[block*BlockCols+index] <= meta_write;
        end else if ((init_s8 && (init_index == BlockColW'(index))) || (heal_enable
            && heal_block_q[block] && heal_index_q[index] && !valid_q[block*BlockCols+index])) begin
          meta_q[block*BlockCols+index] <= '0;
        end
      end
    end
  end

  // LANES
  // Every lane reads the one mask and the one metadata copy through its own
  // select.
  logic [NumLanes-1:0][NumBlocks-1:0]                lane_bad_s9;
  logic [NumLanes-1:0][NumBlocks-1:0][ColIndexW-1:0] lane_column_s9;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [NumEngines-1:0] pfx_error_s4;

    for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
      assign pfx_error_s4[engine] = pfx_resolve_error_s4[engine][lane];
    end

    esn_resolve_lane #(
        .Lane(lane)
    ) u_lane (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .intake_adv            (intake_adv),
        .intake_slot           (intake_slot),
        .bvmem_resolve_match_s6(bvmem_resolve_match_s6[lane]),
        .bvmem_resolve_error_s6(bvmem_resolve_error_s6[lane]),
        .range_resolve_match_s6(range_resolve_match_s6[lane]),
        .range_resolve_error_s6(range_resolve_error_s6[lane]),
        .vmap_resolve_error_s2 (vmap_resolve_error_s2[lane]),
        .pfx_resolve_error_s4  (pfx_error_s4),
        .resolve_valid         (valid_q),
        .resolve_meta          (meta_q),
        .lane_bad_s9           (lane_bad_s9[lane]),
        .lane_column_s9        (lane_column_s9[lane]),
        .resolve_lookup_s11    (resolve_lookup_s11[lane]),
        .resolve_lookup_s12    (resolve_lookup_s12[lane])
    );
  end

  // REPORT PICK
  // A slot picks its block once, in its first cycle in stage 9, so the
  // pointer moves once per report and the late advance stays off the pick. A
  // slot held in stage 9 reports the column picked then, because its check
  // registers do not change until it leaves. The blocks of lane 1 follow
  // those of lane 0 in one round robin, and a report names copy 0 because
  // the metadata has one copy.
  localparam int unsigned NumSources = NumLanes * NumBlocks;

  logic                  fresh_s9_q;
  logic [NumSources-1:0] meta_bad_s9;
  logic [NumSources-1:0] report_request_s9;
  logic [NumSources-1:0] report_grant_s9;
  logic [ ColIndexW-1:0] grant_column_s9;
  logic [ ColIndexW-1:0] held_column_q;
  logic                  meta_report_s9;
  logic [ ColIndexW-1:0] meta_bad_column_s9;

  assign meta_bad_s9 = lane_bad_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_s9_q <= 1'b0;
    end else begin
      fresh_s9_q <= intake_adv;
    end
  end

  assign report_request_s9 = meta_bad_s9 & {NumSources{fresh_s9_q && (key_s9 || idle_s9)}};

  esn_report_pick #(
      .NumSources(NumSources)
  ) u_report_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .report_request(report_request_s9),
      .report_grant  (report_grant_s9)
  );

  always_comb begin
    grant_column_s9 = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int block = 0; block < NumBlocks; block++) begin
        grant_column_s9 |= lane_column_s9[lane][block]
            & {ColIndexW{report_grant_s9[lane*NumBlocks+block]}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_column_q <= '0;
    end else if (fresh_s9_q) begin
      held_column_q <= grant_column_s9;
    end
  end

  assign meta_bad_column_s9 = fresh_s9_q ? grant_column_s9 : held_column_q;

  assign meta_report_s9 = (key_s9 || idle_s9) && (|meta_bad_s9);

  // PLACEMENT REPORTS
  // A report from placement waits one entry deep for an advance on which
  // no key or scrub read reports. A newer one replaces it, because the next
  // placement scan or scrub pass finds the same entry again.
  esn_meta_rpt_t place_hold_q;
  logic          key_report;
  logic          place_send;

  assign key_report = intake_adv && meta_report_s9;
  assign place_send = intake_adv && !meta_report_s9 && place_hold_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_hold_q <= '0;
    end else if (update_resolve_meta_rpt.valid) begin
      place_hold_q <= update_resolve_meta_rpt;
    end else if (place_send) begin
      place_hold_q.valid <= 1'b0;
    end
  end

  // The report is registered, so it reaches the scrubber one cycle after
  // its advance and no path runs from the advance straight to the port.
  esn_err_rpt_t scrub_report_s9;
  esn_err_rpt_t scrub_report_s10_q;

  always_comb begin
    scrub_report_s9 = '0;
    if (key_report) begin
      scrub_report_s9.valid = 1'b1;
      scrub_report_s9.table_id = TblMeta;
      scrub_report_s9.row = ErrRowW'(meta_bad_column_s9);
    end else if (place_send) begin
      scrub_report_s9.valid = 1'b1;
      scrub_report_s9.table_id = TblMeta;
      scrub_report_s9.row = ErrRowW'(place_hold_q.column);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_report_s10_q <= '0;
    end else begin
      scrub_report_s10_q <= scrub_report_s9;
    end
  end

  // FREE ENTRY HEAL
  // The entry of the last report is zeroed on the next advance when its
  // column is not valid. Keys read metadata two advances after the valid
  // mask, and a column leaves the mask only on an advance, so no key that
  // still selects the column reads it after the heal. The heal waits from a
  // metadata write until a commit has passed stage 8, because the written
  // column is not valid yet and zeroing it would seal a wrong rule.
  logic heal_valid_q;
  logic heal_ready;
  logic meta_open_q;

  assign heal_ready = heal_valid_q && !valid_q[heal_column_q] && !meta_open_q
      && !(meta_slot_s8 && (update_resolve_meta.column == ColW'(heal_column_q)));
  assign heal_now = intake_adv && heal_ready;
  assign heal_enable = intake_adv && heal_valid_q && !meta_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_valid_q  <= 1'b0;
      heal_column_q <= '0;
      heal_block_q  <= NumBlocks'(1);
      heal_index_q  <= BlockCols'(1);
      meta_open_q   <= 1'b0;
    end else if (intake_adv) begin
      heal_valid_q  <= meta_report_s9;
      heal_column_q <= meta_bad_column_s9;
      for (int block = 0; block < NumBlocks; block++) begin
        heal_block_q[block] <= ((meta_bad_column_s9 >> BlockColW) == ColIndexW'(block));
      end
      for (int index = 0; index < BlockCols; index++) begin
        heal_index_q[index] <= (meta_bad_column_s9[BlockColW-1:0] == BlockColW'(index));
      end
      if (commit_s8) begin
        meta_open_q <= 1'b0;
      end else if (meta_s8) begin
        meta_open_q <= 1'b1;
      end
    end
  end

  // BLOCK READ PORT
  // Placement sends the block it reads in the next cycle, and the answer is
  // registered from the mask and metadata as they will stand after this
  // edge. The stored entries of the block are registered as they are, with
  // one flag per column for a metadata write or a zeroing on this edge, and
  // the written priority and rule are registered once beside them. The
  // flags pick the answer after the register, so the late advance and the
  // column decode reach only the flags. A written entry has good parity, so a
  // written column never reads bad.
  esn_meta_entry_t [BlockCols-1:0] block_entry;
  logic            [BlockCols-1:0] block_valid;
  logic            [BlockCols-1:0] block_zero;
  logic            [BlockCols-1:0] block_load;
  esn_meta_entry_t [BlockCols-1:0] block_entry_q;
  logic            [BlockCols-1:0] block_valid_q;
  logic            [BlockCols-1:0] block_zero_q;
  logic            [BlockCols-1:0] block_load_q;
  logic            [    PrioW-1:0] block_prio_q;  // written priority and rule
  logic            [    RuleW-1:0] block_rule_q;
  esn_col_info_t   [BlockCols-1:0] block_info;
  logic            [BlockCols-1:0] block_bad;

  always_comb begin
    for (int column = 0; column < BlockCols; column++) begin
      logic [ColIndexW-1:0] index;
      logic                 set_hit;
      logic                 clear_hit;
      logic                 load_hit;
      logic                 zero_hit;
      index = {update_resolve_block, BlockColW'(column)};
      set_hit = commit_slot_s6 && update_resolve_commit.set_en
          && (update_resolve_commit.set_column == ColW'(index));
      clear_hit = commit_slot_s6 && update_resolve_commit.clear_en
          && (update_resolve_commit.clear_column == ColW'(index));
      load_hit = meta_slot_s8 && (update_resolve_meta.column == ColW'(index));
      zero_hit = !load_hit && ((init_s8 && (init_index == BlockColW'(column)))
          || (heal_now && (heal_column_q == index)));

      block_entry[column] = meta_q[index];
      block_valid[column] = intake_adv ? (set_hit || (valid_q[index] && !clear_hit))
          : valid_q[index];
      block_zero[column] = zero_hit;
      block_load[column] = intake_adv && load_hit;
    end
  end

  always_ff @(posedge clk) begin
    block_entry_q <= block_entry;
    block_prio_q  <= update_resolve_meta.prio;
    block_rule_q  <= update_resolve_meta.rule;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= '0;
      block_zero_q  <= '0;
      block_load_q  <= '0;
    end else begin
      block_valid_q <= block_valid;
      block_zero_q  <= block_zero;
      block_load_q  <= block_load;
    end
  end

  always_comb begin
    for (int column = 0; column < BlockCols; column++) begin
      logic live;
      live = block_valid_q[column] && !block_zero_q[column];
      block_info[column].valid = block_valid_q[column];
      if (block_load_q[column]) begin
        block_info[column].prio = block_prio_q & {PrioW{block_valid_q[column]}};
        block_info[column].rule = block_rule_q & {RuleW{block_valid_q[column]}};
      end else begin
        block_info[column].prio = block_entry_q[column].prio & {PrioW{live}};
        block_info[column].rule = block_entry_q[column].rule & {RuleW{live}};
      end
      block_bad[column] = live && !block_load_q[column] && (^block_entry_q[column]);
    end
  end

  // HOST COLUMN READ
  // The host sends the column that COLUMN_SELECT holds from the next cycle.
  // The column is registered here as one-hot block and column selects, and
  // the answer is an AND-OR of them, so the host's write strobe reaches only
  // these selects in its cycle and a read still answers for the column
  // selected when it is accepted.
  logic          [NumBlocks-1:0] host_block;
  logic          [BlockCols-1:0] host_column;
  logic          [NumBlocks-1:0] host_block_q;
  logic          [BlockCols-1:0] host_column_q;
  esn_col_info_t                 host_info;

  always_comb begin
    host_block  = '0;
    host_column = '0;
    for (int block = 0; block < NumBlocks; block++) begin
      host_block[block] = ((host_resolve_column >> BlockColW) == ColW'(block));
    end
    for (int column = 0; column < BlockCols; column++) begin
      host_column[column] = (host_resolve_column[BlockColW-1:0] == BlockColW'(column));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_block_q  <= '0;
      host_column_q <= '0;
    end else begin
      host_block_q  <= host_block;
      host_column_q <= host_column;
    end
  end

  always_comb begin
    host_info = '0;
    for (int block = 0; block < NumBlocks; block++) begin
      for (int column = 0; column < BlockCols; column++) begin
        logic take;
        take = host_block_q[block] && host_column_q[column] && valid_q[block*BlockCols+column];
        host_info.valid = host_info.valid | take;
        host_info.prio = host_info.prio | (meta_q[block*BlockCols+column].prio & {PrioW{take}});
        host_info.rule = host_info.rule | (meta_q[block*BlockCols+column].rule & {RuleW{take}});
      end
    end
  end

  // OUTPUTS
  assign resolve_valid             = valid_q;
  assign resolve_scrub_err         = scrub_report_s10_q;
  assign resolve_update_block_info = block_info;
  assign resolve_update_block_bad  = block_bad;
  assign resolve_host_column_info  = host_info;

endmodule
