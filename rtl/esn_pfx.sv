// Prefix engine for one address field.
module esn_pfx
  import esn_pkg::*;
  import esn_pfx_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         intake_adv,
    input  esn_slot_t    [NumStages-1:0] intake_slot,
    input  esn_key_t                     intake_key_s0,
    output logic         [   LabelW-1:0] pfx_bvmem_label_s5,
    output logic                         pfx_resolve_error_s4,
    output esn_err_rpt_t                 pfx_scrub_err,
    input  esn_pfx_req_t                 pfxmgr_pfx_req,
    output esn_pfx_rsp_t                 pfx_pfxmgr_rsp
);

  localparam logic EngineBit = Engine[0];
  localparam esn_table_e BucketTable = (Engine == 0) ? TblSipBucket : TblDipBucket;
  localparam esn_table_e StashTable = (Engine == 0) ? TblSipStash : TblDipStash;
  localparam int unsigned GroupIndexW = $clog2(NumGroups);

  // verilator lint_off UNUSEDSIGNAL
  // Only kind, uop and engine of a slot select an op.
  function automatic logic slot_is_op(input esn_slot_t slot, input esn_uop_e uop);
    return (slot.kind == SlotUpdate) && (slot.uop == uop) && (slot.engine == EngineBit);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The engine uses its own address field and the key type only.
  logic unused_key_bits;

  assign unused_key_bits = ^intake_key_s0;

  // SLOT DECODE
  logic key_s2, idle_s2, init_s2, write_s2, probe_s2, read_s2, scan_s2, lookup_s0;
  logic key_s3, idle_s3, probe_s3, read_s3, scan_s3;

  assign lookup_s0 = slot_is_op(
      intake_slot[StageKey], UopPfxProbe
  ) || slot_is_op(
      intake_slot[StageKey], UopPfxScan
  );

  assign key_s2 = (intake_slot[StageBucketRead].kind == SlotKey);
  assign idle_s2 = (intake_slot[StageBucketRead].kind == SlotIdle);
  assign init_s2 = (intake_slot[StageBucketRead].kind == SlotInit)
      && (intake_slot[StageBucketRead].arg < SlotArgW'(NumBuckets));
  assign write_s2 = slot_is_op(intake_slot[StageBucketRead], UopPfxWrite);
  assign probe_s2 = slot_is_op(intake_slot[StageBucketRead], UopPfxProbe);
  assign read_s2 = slot_is_op(intake_slot[StageBucketRead], UopPfxRead);
  assign scan_s2 = slot_is_op(intake_slot[StageBucketRead], UopPfxScan);

  // The stage 3 kinds are decoded a stage early and registered, so the slot
  // port does not start the wide slot compare. The intake shifts its slots on
  // the same advance, and comes out of reset with init slots in every stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s3   <= 1'b0;
      idle_s3  <= 1'b0;
      probe_s3 <= 1'b0;
      read_s3  <= 1'b0;
      scan_s3  <= 1'b0;
    end else if (intake_adv) begin
      key_s3   <= key_s2;
      idle_s3  <= idle_s2;
      probe_s3 <= probe_s2;
      read_s3  <= read_s2;
      scan_s3  <= scan_s2;
    end
  end

  // GROUP TABLE COPY
  // The engine works from a copy of the manager's group table, one cycle
  // behind, with the masks decoded on the way in, so the hashes and compares
  // start from local flops. The manager changes its table only in the first
  // cycle of an acquire and after the last write of a release, so its own op
  // slots reach stage 1 after the copy has followed. Keys may see a change a
  // cycle later than the manager, which is harmless because a group opens
  // and closes empty.
  esn_pfx_group_t [NumGroups-1:0] group_cfg_q;
  logic [NumGroups-1:0][AddrW-1:0] group_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_cfg_q <= '0;
    end else begin
      group_cfg_q <= pfxmgr_pfx_req.group_cfg;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < NumGroups; group++) begin
      group_mask_q[group] <= pfx_mask(
          pfxmgr_pfx_req.group_cfg[group].ipv6, pfxmgr_pfx_req.group_cfg[group].length
      );
    end
  end

  // STAGE 1 ADDRESS
  logic [AddrW-1:0] key_addr_s0;
  logic [AddrW-1:0] addr_s1, addr_s2, addr_s3;
  logic ipv6_s1, ipv6_s2, ipv6_s3;

  assign key_addr_s0 = (Engine == 0) ? intake_key_s0.sip : intake_key_s0.dip;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      addr_s1 <= lookup_s0 ? pfxmgr_pfx_req.prefix : key_addr_s0;
      ipv6_s1 <= lookup_s0 ? pfxmgr_pfx_req.ipv6 : intake_key_s0.key_type;
    end
  end

  // STAGE 1 MASK AND HASH
  logic [NumTables-1:0][BucketW-1:0] bucket_hash_s1, bucket_s2;
  logic [PfxLenW-1:0] length_s2, length_s3;

  always_comb begin
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      bucket_hash_s1[table_index] = pfx_hash(addr_s1 & group_mask_q[table_index/2], table_index[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      bucket_s2 <= bucket_hash_s1;
      addr_s2   <= addr_s1;
      ipv6_s2   <= ipv6_s1;
      length_s2 <= pfxmgr_pfx_req.length;
    end
  end

  // STAGE 2 BUCKET ACCESS
  // Keys and probes read their hashed bucket. Scrub, scan, read and write use
  // the slot argument, and init clears bucket arg of every table.
  logic [NumTables-1:0][BucketW-1:0] ram_addr_s2, bucket_s3;
  logic [NumTables-1:0] ram_ce_s2, ram_we_s2;
  logic [BucketRowW-1:0] ram_wdata_s2;
  esn_pfx_row_t [NumTables-1:0] row_s3;
  logic hashed_s2, read_all_s2;

  assign hashed_s2 = key_s2 || probe_s2;
  assign read_all_s2 = key_s2 || idle_s2 || probe_s2 || read_s2 || scan_s2;
  assign ram_wdata_s2 = write_s2 ? pfxmgr_pfx_req.row : '0;

  always_comb begin
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      ram_addr_s2[table_index] = hashed_s2 ? bucket_s2[table_index]
                                           : intake_slot[StageBucketRead].arg[BucketW-1:0];
      ram_we_s2[table_index] = init_s2 || (write_s2 && !pfxmgr_pfx_req.stash
          && (pfxmgr_pfx_req.group == GroupW'(table_index / 2))
          && (pfxmgr_pfx_req.table_sel == table_index[0]));
      ram_ce_s2[table_index] = intake_adv && (read_all_s2 || ram_we_s2[table_index]);
    end
  end

  for (genvar table_index = 0; table_index < NumTables; table_index++) begin : g_table
    logic [BucketRowW-1:0] ram_rdata;

    esn_ram_sp #(
        .Depth(NumBuckets),
        .Width(BucketRowW)
    ) u_bucket_ram (
        .clk  (clk),
        .ce   (ram_ce_s2[table_index]),
        .we   (ram_we_s2[table_index]),
        .addr (ram_addr_s2[table_index]),
        .wdata(ram_wdata_s2),
        .rdata(ram_rdata)
    );

    assign row_s3[table_index] = esn_pfx_row_t'(ram_rdata);
  end

  // STASH
  esn_pfx_stash_t [StashDepth-1:0] stash_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_q <= '0;
    end else if (intake_adv && write_s2 && pfxmgr_pfx_req.stash) begin
      stash_q[pfxmgr_pfx_req.entry] <= pfxmgr_pfx_req.stash_data;
    end
  end

  // STAGE 2 STASH COMPARE
  logic [AddrW-1:0] scan_mask_s2, scan_mask_s3;
  logic [StashDepth-1:0] stash_hit_s2, stash_cover_s2, stash_error_s2;
  logic [StashDepth-1:0] stash_hit_s3, stash_cover_s3, stash_error_s3;
  logic [StashDepth-1:0][LabelW-1:0] stash_label_s3;
  logic [StashDepth-1:0][GroupW-1:0] stash_group_s3;

  assign scan_mask_s2 = pfx_mask(ipv6_s2, length_s2);

  always_comb begin
    for (int entry = 0; entry < StashDepth; entry++) begin
      esn_pfx_group_t entry_cfg;
      logic [AddrW-1:0] entry_mask;
      // A reduced build has fewer groups than the group field can name, so
      // the field is cut to the index width. Only a bad entry can hold more.
      entry_cfg = group_cfg_q[stash_q[entry].group[GroupIndexW-1:0]];
      entry_mask = group_mask_q[stash_q[entry].group[GroupIndexW-1:0]];
      stash_hit_s2[entry] = (stash_q[entry].label != '0) && entry_cfg.valid
          && (entry_cfg.ipv6 == ipv6_s2) && (stash_q[entry].prefix == (addr_s2 & entry_mask));
      stash_cover_s2[entry] = (entry_cfg.ipv6 == ipv6_s2) && (entry_cfg.length >= length_s2)
          && (((stash_q[entry].prefix ^ addr_s2) & scan_mask_s2) == '0);
      stash_error_s2[entry] = ^stash_q[entry];
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      stash_hit_s3   <= stash_hit_s2;
      stash_cover_s3 <= stash_cover_s2;
      stash_error_s3 <= stash_error_s2;
      for (int entry = 0; entry < StashDepth; entry++) begin
        stash_label_s3[entry] <= stash_q[entry].label;
        stash_group_s3[entry] <= stash_q[entry].group;
      end
      for (int table_index = 0; table_index < NumTables; table_index++) begin
        bucket_s3[table_index] <= ram_addr_s2[table_index];
      end
      addr_s3 <= addr_s2;
      ipv6_s3 <= ipv6_s2;
      length_s3 <= length_s2;
      scan_mask_s3 <= scan_mask_s2;
    end
  end

  // STAGE 3 SLOT COMPARE AND PARITY
  // Lookups compare the whole stored prefix with the address masked to the
  // group, and a scan compares only the posted prefix length. Both share one
  // comparator per slot.
  logic [GroupIndexW-1:0] group_s3;  // group of a probe or read
  logic [NumEntries-1:0] entry_hit_s3, entry_cover_s3, entry_error_s3;
  logic [NumGroups-1:0] group_hit_s3;
  logic [NumGroups-1:0][LabelW-1:0] group_label_s3;
  logic error_s3;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      group_s3 <= pfxmgr_pfx_req.group[GroupIndexW-1:0];
    end
  end

  always_comb begin
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      esn_pfx_group_t table_cfg;
      logic [AddrW-1:0] operand, compare_mask;
      logic family_ok;
      table_cfg = group_cfg_q[table_index/2];
      operand = scan_s3 ? addr_s3 : (addr_s3 & group_mask_q[table_index/2]);
      compare_mask = scan_s3 ? scan_mask_s3 : '1;
      family_ok = (table_cfg.ipv6 == ipv6_s3);
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        esn_pfx_slot_t entry;
        logic match;
        entry = row_s3[table_index][slot];
        match = (((entry.prefix ^ operand) & compare_mask) == '0);
        entry_hit_s3[table_index*SlotsPerBucket+slot] = match && family_ok && table_cfg.valid
            && (entry.label != '0);
        entry_cover_s3[table_index*SlotsPerBucket+slot] = match && family_ok
            && (table_cfg.length >= length_s3);
        entry_error_s3[table_index*SlotsPerBucket+slot] = ^entry;
      end
    end
  end

  // PER-GROUP HITS
  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_hit_s3[group]   = 1'b0;
      group_label_s3[group] = '0;
      for (int slot = 0; slot < 2 * SlotsPerBucket; slot++) begin
        if (entry_hit_s3[group*2*SlotsPerBucket+slot]) begin
          group_hit_s3[group] = 1'b1;
        end
        group_label_s3[group] |= entry_hit_s3[group*2*SlotsPerBucket+slot]
            ? row_s3[group*2+slot/SlotsPerBucket][slot%SlotsPerBucket].label : '0;
      end
      for (int entry = 0; entry < StashDepth; entry++) begin
        if (stash_hit_s3[entry] && (stash_group_s3[entry] == GroupW'(group))) begin
          group_hit_s3[group] = 1'b1;
          group_label_s3[group] |= stash_label_s3[entry];
        end
      end
    end
  end

  assign error_s3 = (|entry_error_s3) || (|stash_error_s3);

  // ERROR REPORT
  // The lowest table number wins, so buckets go before the stash, and within
  // the buckets the lowest {group, table, slot} is reported.
  esn_err_rpt_t error_report_s3;

  always_comb begin
    error_report_s3 = '0;
    for (int entry = StashDepth - 1; entry >= 0; entry--) begin
      if (stash_error_s3[entry]) begin
        error_report_s3.table_id = StashTable;
        error_report_s3.part = '0;
        error_report_s3.row = ErrRowW'(entry);
      end
    end
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (entry_error_s3[entry]) begin
        error_report_s3.table_id = BucketTable;
        error_report_s3.part = ErrPartW'(entry % SlotsPerBucket);
        error_report_s3.row = ErrRowW'({
          GroupW'(entry / (2 * SlotsPerBucket)),
          1'((entry / SlotsPerBucket) % 2),
          bucket_s3[entry/SlotsPerBucket]
        });
      end
    end
    error_report_s3.valid = intake_adv && (key_s3 || idle_s3) && error_s3;
  end

  // The report is registered, so it reaches the scrubber one cycle after its
  // advance and no path runs from the slot inputs straight to the port.
  esn_err_rpt_t error_report_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_report_s4 <= '0;
    end else begin
      error_report_s4 <= error_report_s3;
    end
  end

  assign pfx_scrub_err = error_report_s4;

  // STAGE 4 LONGEST HIT
  // Groups of one family have distinct lengths. The index only breaks ties
  // to keep the winner one-hot.
  logic [NumGroups-1:0] group_hit_s4, group_win_s4;
  logic [NumGroups-1:0][LabelW-1:0] group_label_s4;
  logic error_s4;
  logic [LabelW-1:0] label_s4, label_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hit_s4 <= '0;
      error_s4 <= 1'b0;
    end else if (intake_adv) begin
      group_hit_s4 <= key_s3 ? group_hit_s3 : '0;
      error_s4 <= key_s3 && error_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      group_label_s4 <= group_label_s3;
    end
  end

  always_comb begin
    label_s4 = '0;
    for (int group = 0; group < NumGroups; group++) begin
      group_win_s4[group] = group_hit_s4[group];
      for (int other = 0; other < NumGroups; other++) begin
        if ((other != group) && group_hit_s4[other]
            && ((group_cfg_q[other].length > group_cfg_q[group].length)
            || ((group_cfg_q[other].length == group_cfg_q[group].length) && (other < group)))) begin
          group_win_s4[group] = 1'b0;
        end
      end
      label_s4 |= group_win_s4[group] ? group_label_s4[group] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      label_s5 <= '0;
    end else if (intake_adv) begin
      label_s5 <= label_s4;
    end
  end

  assign pfx_bvmem_label_s5   = label_s5;
  assign pfx_resolve_error_s4 = error_s4;

  // RESPONSES
  // A write answers on leaving stage 2, every other op on leaving stage 3.
  // Update slots are never adjacent, so the two never meet.
  esn_pfx_rsp_t response_s3;
  logic         response_load_s3;

  assign response_load_s3 = write_s2 || read_s3 || probe_s3 || scan_s3;

  always_comb begin
    response_s3 = '0;
    response_s3.valid = intake_adv && response_load_s3;
    response_s3.uop = write_s2 ? UopPfxWrite : intake_slot[StageBucketCheck].uop;
    response_s3.error = error_s3;
    response_s3.group_hit = group_hit_s3;
    response_s3.group_label = group_label_s3;
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      response_s3.bucket[table_sel] = bucket_s3[{group_s3, 1'(table_sel)}];
      response_s3.row[table_sel] = row_s3[{group_s3, 1'(table_sel)}];
    end
    for (int entry = 0; entry < NumEntries; entry++) begin
      response_s3.entry_label[entry] = row_s3[entry/SlotsPerBucket][entry%SlotsPerBucket].label;
    end
    response_s3.entry_cover = entry_cover_s3;
    response_s3.entry_error = entry_error_s3;
    response_s3.stash_label = stash_label_s3;
    response_s3.stash_cover = stash_cover_s3;
    response_s3.stash_error = stash_error_s3;
  end

  // RESPONSE REGISTER
  // The response reaches the manager one cycle after its advance, so no
  // path runs from the slot inputs or the group table straight to the
  // manager. The manager has one op out at a time, so the data still holds
  // in the cycle after the response, where the probe hits are read.
  esn_pfx_rsp_t response_q;
  logic         response_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= response_s3.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (response_load_s3) begin
      response_q <= response_s3;
    end
  end

  always_comb begin
    pfx_pfxmgr_rsp = response_q;
    pfx_pfxmgr_rsp.valid = response_valid_q;
    pfx_pfxmgr_rsp.probe_hit = response_q.group_hit;
    pfx_pfxmgr_rsp.probe_label = response_q.group_label;
    pfx_pfxmgr_rsp.stash = stash_q;
  end

endmodule
