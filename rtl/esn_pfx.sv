// Prefix engine for one address field.
module esn_pfx
  import esn_pkg::*;
  import esn_pfx_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      intake_adv,
    input  esn_slot_t     [NumStages-1:0]             intake_slot,
    input  esn_key_t      [ NumLanes-1:0]             intake_key_s0,
    output logic          [ NumLanes-1:0][LabelW-1:0] pfx_bvmem_label_s5,
    output logic          [ NumLanes-1:0]             pfx_resolve_error_s4,
    output esn_err_rpt_t                              pfx_scrub_err,
    input  esn_target_t                               update_repair_target,
    output esn_heal_sts_t                             pfx_update_heal_sts,
    input  esn_pfx_req_t                              pfxmgr_pfx_req,
    output esn_pfx_rsp_t                              pfx_pfxmgr_rsp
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
  logic idle_s3, probe_s3, read_s3, scan_s3;
  logic heal_read_s2, heal_write_s2, heal_read_s3;
  logic [NumLanes-1:0] lane_key_s2, lane_key_s3;  // key slot with this lane's key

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

  // Lane 0 holds a key in every key slot, so only the other lanes look at
  // the lane flags.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_key_s2[lane] = key_s2 && ((lane == 0) || intake_slot[StageBucketRead].lanes[lane]);
    end
  end

  // The stage 3 kinds are decoded a stage early and registered, so the slot
  // port does not start the wide slot compare. The intake shifts its slots on
  // the same advance, and comes out of reset with init slots in every stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_s3      <= 1'b0;
      probe_s3     <= 1'b0;
      read_s3      <= 1'b0;
      scan_s3      <= 1'b0;
      heal_read_s3 <= 1'b0;
      lane_key_s3  <= '0;
    end else if (intake_adv) begin
      idle_s3      <= idle_s2;
      probe_s3     <= probe_s2;
      read_s3      <= read_s2;
      scan_s3      <= scan_s2;
      heal_read_s3 <= heal_read_s2;
      lane_key_s3  <= lane_key_s2;
    end
  end

  // HEAL TARGET
  // The dual-lane build heals a bucket slot from the other copy. The posted
  // target names the row as a bucket report does, {group, table, bucket}.
  logic heal_target, heal_s2;
  logic [GroupW:0] heal_table;
  logic [BucketW-1:0] heal_bucket;
  logic [SlotW-1:0] heal_slot;

  assign heal_target = (NumCopies > 1) && (update_repair_target.table_id == 6'(BucketTable));
  assign heal_table = update_repair_target.row[BucketW+:GroupW+1];
  assign heal_bucket = update_repair_target.row[BucketW-1:0];
  assign heal_slot = update_repair_target.part[SlotW-1:0];
  assign heal_read_s2 = heal_target && (intake_slot[StageBucketRead].kind == SlotUpdate)
      && (intake_slot[StageBucketRead].uop == UopHeal) && !intake_slot[StageBucketRead].arg[0];
  assign heal_write_s2 = heal_target && (intake_slot[StageBucketRead].kind == SlotUpdate)
      && (intake_slot[StageBucketRead].uop == UopHeal) && intake_slot[StageBucketRead].arg[0];
  assign heal_s2 = heal_read_s2 || heal_write_s2;

  // A report's part and row never name more than a slot and a table.
  logic unused_target_bits;

  assign unused_target_bits = ^{
    update_repair_target.part[ErrPartW-1:SlotW], update_repair_target.row[ErrRowW-1:BucketW+GroupW+1]
  };

  // GROUP TABLE COPY
  // The engine works from a copy of the manager's group table, one cycle
  // behind, with the masks decoded on the way in, so the hashes and compares
  // start from local flops. The manager changes its table only in the first
  // cycle of an acquire and after the last write of a release, so its own op
  // slots reach stage 1 after the copy has followed. Keys may see a change a
  // cycle later than the manager, which is harmless because a group opens
  // and closes empty.
  // Every lane has its own copy of the masks to halve their fan-out. The
  // copies must be kept apart in synthesis.
  esn_pfx_group_t [NumGroups-1:0] group_cfg_q;
  logic [NumLanes-1:0][NumGroups-1:0][AddrW-1:0] group_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_cfg_q <= '0;
    end else begin
      group_cfg_q <= pfxmgr_pfx_req.group_cfg;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int group = 0; group < NumGroups; group++) begin
        group_mask_q[lane][group] <=
            pfx_mask(pfxmgr_pfx_req.group_cfg[group].ipv6, pfxmgr_pfx_req.group_cfg[group].length);
      end
    end
  end

  // STAGE 1 ADDRESS
  // An op slot carries its prefix in every lane, so every copy reads the
  // same bucket for it.
  logic [NumLanes-1:0][AddrW-1:0] key_addr_s0, addr_s1, addr_s2, addr_s3;
  logic [NumLanes-1:0] ipv6_s1, ipv6_s2, ipv6_s3;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      key_addr_s0[lane] = (Engine == 0) ? intake_key_s0[lane].sip : intake_key_s0[lane].dip;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        addr_s1[lane] <= lookup_s0 ? pfxmgr_pfx_req.prefix : key_addr_s0[lane];
        ipv6_s1[lane] <= lookup_s0 ? pfxmgr_pfx_req.ipv6 : intake_key_s0[lane].key_type;
      end
    end
  end

  // STAGE 1 MASK AND HASH
  logic [NumLanes-1:0][NumTables-1:0][BucketW-1:0] bucket_hash_s1, bucket_s2;
  logic [PfxLenW-1:0] length_s2, length_s3;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int table_index = 0; table_index < NumTables; table_index++) begin
        bucket_hash_s1[lane][table_index] =
            pfx_hash(addr_s1[lane] & group_mask_q[lane][table_index/2], table_index[0]);
      end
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
  // the slot argument, and init clears bucket arg of every table. Copy k is
  // read by lane k's key, and by every other slot that reads.
  logic [NumCopies-1:0][NumTables-1:0][BucketW-1:0] ram_addr_s2, bucket_s3;
  logic [NumCopies-1:0][NumTables-1:0] ram_ce_s2, ram_we_s2;
  logic [NumCopies-1:0][BucketRowW-1:0] ram_wdata_s2;
  logic [NumCopies-1:0] read_all_s2;
  esn_pfx_row_t [NumCopies-1:0][NumTables-1:0] row_s3;
  esn_pfx_row_t [NumCopies-1:0] heal_wdata_s2;
  logic hashed_s2;

  assign hashed_s2 = key_s2 || probe_s2;

  always_comb begin
    for (int copy = 0; copy < NumCopies; copy++) begin
      read_all_s2[copy] = lane_key_s2[copy] || idle_s2 || probe_s2 || read_s2 || scan_s2;
      ram_wdata_s2[copy] = write_s2 ? pfxmgr_pfx_req.row : heal_write_s2 ? heal_wdata_s2[copy] : '0;
      for (int table_index = 0; table_index < NumTables; table_index++) begin
        logic heal_here;
        heal_here = heal_s2 && (heal_table == (GroupW + 1)'(table_index));
        ram_addr_s2[copy][table_index] = hashed_s2 ? bucket_s2[copy][table_index]
                                       : heal_s2 ? heal_bucket
                                       : intake_slot[StageBucketRead].arg[BucketW-1:0];
        ram_we_s2[copy][table_index] = init_s2 || (write_s2 && !pfxmgr_pfx_req.stash
            && (pfxmgr_pfx_req.group == GroupW'(table_index / 2))
            && (pfxmgr_pfx_req.table_sel == table_index[0])) || (heal_here && heal_write_s2);
        ram_ce_s2[copy][table_index] = intake_adv && (read_all_s2[copy] || heal_here
            || ram_we_s2[copy][table_index]);
      end
    end
  end

  // The single-lane build keeps the bucket RAMs directly under the table.
  for (genvar table_index = 0; table_index < NumTables; table_index++) begin : g_table
`ifdef ESN_BUILD_DUAL
    for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
      logic [BucketRowW-1:0] ram_rdata;

      esn_ram_sp #(
          .Depth(NumBuckets),
          .Width(BucketRowW)
      ) u_bucket_ram (
          .clk  (clk),
          .ce   (ram_ce_s2[copy][table_index]),
          .we   (ram_we_s2[copy][table_index]),
          .addr (ram_addr_s2[copy][table_index]),
          .wdata(ram_wdata_s2[copy]),
          .rdata(ram_rdata)
      );

      assign row_s3[copy][table_index] = esn_pfx_row_t'(ram_rdata);
    end
`else
    logic [BucketRowW-1:0] ram_rdata;

    esn_ram_sp #(
        .Depth(NumBuckets),
        .Width(BucketRowW)
    ) u_bucket_ram (
        .clk  (clk),
        .ce   (ram_ce_s2[0][table_index]),
        .we   (ram_we_s2[0][table_index]),
        .addr (ram_addr_s2[0][table_index]),
        .wdata(ram_wdata_s2[0]),
        .rdata(ram_rdata)
    );

    assign row_s3[0][table_index] = esn_pfx_row_t'(ram_rdata);
`endif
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

  // STASH GROUP SETTINGS
  // Every entry keeps the settings of its group in flops, so the stash
  // compares of stage 2 do not begin with a group select. A written entry
  // takes its settings with the write. A change of the group table copy
  // reaches them a cycle later, which op slots never see and keys see as a
  // group change a cycle late, harmless because a group opens and closes empty.
  esn_pfx_group_t [StashDepth-1:0] stash_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_cfg_q <= '0;
    end else begin
      for (int entry = 0; entry < StashDepth; entry++) begin
        if (intake_adv && write_s2 && pfxmgr_pfx_req.stash &&
            (pfxmgr_pfx_req.entry == StashW'(entry))) begin
          stash_cfg_q[entry] <= group_cfg_q[pfxmgr_pfx_req.stash_data.group[GroupIndexW-1:0]];
        end else begin
          stash_cfg_q[entry] <= group_cfg_q[stash_q[entry].group[GroupIndexW-1:0]];
        end
      end
    end
  end

  // STAGE 2 STASH COMPARE
  // The stash has one copy with a compare per lane. A scan runs in lane 0.
  logic [AddrW-1:0] scan_mask_s2, scan_mask_s3;
  logic [NumLanes-1:0][StashDepth-1:0] stash_hit_s2, stash_hit_s3;
  logic [StashDepth-1:0] stash_cover_s2, stash_error_s2;
  logic [StashDepth-1:0] stash_cover_s3, stash_error_s3;
  logic [StashDepth-1:0][LabelW-1:0] stash_label_s3;
  logic [StashDepth-1:0][GroupW-1:0] stash_group_s3;

  assign scan_mask_s2 = pfx_mask(ipv6_s2[0], length_s2);

  always_comb begin
    for (int entry = 0; entry < StashDepth; entry++) begin
      esn_pfx_group_t entry_cfg;
      entry_cfg = stash_cfg_q[entry];
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic [AddrW-1:0] entry_mask;
        // A reduced build has fewer groups than the group field can name, so
        // the field is cut to the index width. Only a bad entry can hold more.
        entry_mask = group_mask_q[lane][stash_q[entry].group[GroupIndexW-1:0]];
        stash_hit_s2[lane][entry] = (stash_q[entry].label != '0) && entry_cfg.valid
            && (entry_cfg.ipv6 == ipv6_s2[lane])
            && (stash_q[entry].prefix == (addr_s2[lane] & entry_mask));
      end
      stash_cover_s2[entry] = (entry_cfg.ipv6 == ipv6_s2[0]) && (entry_cfg.length >= length_s2)
          && (((stash_q[entry].prefix ^ addr_s2[0]) & scan_mask_s2) == '0);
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
      bucket_s3 <= ram_addr_s2;
      addr_s3 <= addr_s2;
      ipv6_s3 <= ipv6_s2;
      length_s3 <= length_s2;
      scan_mask_s3 <= scan_mask_s2;
    end
  end

  // STAGE 3 SLOT COMPARE AND PARITY
  // Lookups compare the whole stored prefix with the address masked to the
  // group, and a scan compares only the posted prefix length. Both share one
  // comparator per slot. Lane k compares copy k.
  logic [GroupIndexW-1:0] group_s3;  // group of a probe or read
  logic [NumLanes-1:0][NumEntries-1:0] entry_hit_s3, entry_cover_s3, entry_error_s3;
  logic [NumLanes-1:0][NumGroups-1:0] group_hit_s3, stash_group_hit_s3;
  logic [NumLanes-1:0][NumGroups-1:0][LabelW-1:0] group_label_s3, stash_group_label_s3;
  logic [NumLanes-1:0] error_s3;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      group_s3 <= pfxmgr_pfx_req.group[GroupIndexW-1:0];
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int table_index = 0; table_index < NumTables; table_index++) begin
        esn_pfx_group_t table_cfg;
        logic [AddrW-1:0] operand, compare_mask;
        logic family_ok;
        table_cfg = group_cfg_q[table_index/2];
        operand = scan_s3 ? addr_s3[lane] : (addr_s3[lane] & group_mask_q[lane][table_index/2]);
        compare_mask = scan_s3 ? scan_mask_s3 : '1;
        family_ok = (table_cfg.ipv6 == ipv6_s3[lane]);
        for (int slot = 0; slot < SlotsPerBucket; slot++) begin
          esn_pfx_slot_t entry;
          logic match;
          entry = row_s3[lane][table_index][slot];
          match = (((entry.prefix ^ operand) & compare_mask) == '0);
          entry_hit_s3[lane][table_index*SlotsPerBucket+slot] = match && family_ok
              && table_cfg.valid && (entry.label != '0);
          entry_cover_s3[lane][table_index*SlotsPerBucket+slot] = match && family_ok
              && (table_cfg.length >= length_s3);
          entry_error_s3[lane][table_index*SlotsPerBucket+slot] = ^entry;
        end
      end
    end
  end

  // PER-GROUP HITS
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int group = 0; group < NumGroups; group++) begin
        group_hit_s3[lane][group] = 1'b0;
        group_label_s3[lane][group] = '0;
        stash_group_hit_s3[lane][group] = 1'b0;
        stash_group_label_s3[lane][group] = '0;
        for (int slot = 0; slot < 2 * SlotsPerBucket; slot++) begin
          if (entry_hit_s3[lane][group*2*SlotsPerBucket+slot]) begin
            group_hit_s3[lane][group] = 1'b1;
          end
          group_label_s3[lane][group] |= entry_hit_s3[lane][group*2*SlotsPerBucket+slot]
              ? row_s3[lane][group*2+slot/SlotsPerBucket][slot%SlotsPerBucket].label : '0;
        end
        for (int entry = 0; entry < StashDepth; entry++) begin
          if (stash_hit_s3[lane][entry] && (stash_group_s3[entry] == GroupW'(group))) begin
            stash_group_hit_s3[lane][group] = 1'b1;
            stash_group_label_s3[lane][group] |= stash_label_s3[entry];
          end
        end
        group_hit_s3[lane][group] |= stash_group_hit_s3[lane][group];
        group_label_s3[lane][group] |= stash_group_label_s3[lane][group];
      end
      error_s3[lane] = (|entry_error_s3[lane]) || (|stash_error_s3);
    end
  end

  // ERROR REPORT
  // Every copy that a key or idle slot read gives a report of its own. The
  // lowest table number wins, so buckets go before the stash, and within the
  // buckets the lowest {group, table, slot} is reported. A bucket report
  // names the copy it read, and the stash has one copy.
  esn_err_rpt_t [NumCopies-1:0] copy_report_s3;
  esn_err_rpt_t error_report_s3;

  always_comb begin
    for (int copy = 0; copy < NumCopies; copy++) begin
      copy_report_s3[copy] = '0;
      for (int entry = StashDepth - 1; entry >= 0; entry--) begin
        if (stash_error_s3[entry]) begin
          copy_report_s3[copy].table_id = StashTable;
          copy_report_s3[copy].part = '0;
          copy_report_s3[copy].row = ErrRowW'(entry);
        end
      end
      for (int entry = NumEntries - 1; entry >= 0; entry--) begin
        if (entry_error_s3[copy][entry]) begin
          copy_report_s3[copy].table_id = BucketTable;
          copy_report_s3[copy].copy = CopyW'(copy);
          copy_report_s3[copy].part = ErrPartW'(entry % SlotsPerBucket);
          copy_report_s3[copy].row = ErrRowW'({
            GroupW'(entry / (2 * SlotsPerBucket)),
            1'((entry / SlotsPerBucket) % 2),
            bucket_s3[copy][entry/SlotsPerBucket]
          });
        end
      end
      copy_report_s3[copy].valid = intake_adv && (lane_key_s3[copy] || idle_s3) && error_s3[copy];
    end
  end

  // Two reports in one cycle take turns, and the one left out comes back on
  // the next read of its row.
  if (NumCopies > 1) begin : g_report_pick
    logic [NumCopies-1:0] report_request, report_grant;

    always_comb begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        report_request[copy] = copy_report_s3[copy].valid;
      end
    end

    esn_report_pick #(
        .NumSources(NumCopies)
    ) u_report_pick (
        .clk           (clk),
        .rst_n         (rst_n),
        .report_request(report_request),
        .report_grant  (report_grant)
    );

    always_comb begin
      error_report_s3 = '0;
      for (int copy = 0; copy < NumCopies; copy++) begin
        error_report_s3 |= report_grant[copy] ? copy_report_s3[copy] : '0;
      end
    end
  end else begin : g_report_one
    assign error_report_s3 = copy_report_s3[0];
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
  // to keep the winner one-hot. A lane without a key keeps no hit and no
  // error.
  logic [NumLanes-1:0][NumGroups-1:0] group_hit_s4, group_win_s4;
  logic [NumLanes-1:0][NumGroups-1:0][LabelW-1:0] group_label_s4;
  logic [NumLanes-1:0] error_s4;
  logic [NumLanes-1:0][LabelW-1:0] label_s4, label_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hit_s4 <= '0;
      error_s4 <= '0;
    end else if (intake_adv) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        group_hit_s4[lane] <= lane_key_s3[lane] ? group_hit_s3[lane] : '0;
        error_s4[lane] <= lane_key_s3[lane] && error_s3[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      group_label_s4 <= group_label_s3;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      label_s4[lane] = '0;
      for (int group = 0; group < NumGroups; group++) begin
        group_win_s4[lane][group] = group_hit_s4[lane][group];
        for (int other = 0; other < NumGroups; other++) begin
          if ((other != group) && group_hit_s4[lane][other]
              && ((group_cfg_q[other].length > group_cfg_q[group].length)
              || ((group_cfg_q[other].length == group_cfg_q[group].length)
              && (other < group)))) begin
            group_win_s4[lane][group] = 1'b0;
          end
        end
        label_s4[lane] |= group_win_s4[lane][group] ? group_label_s4[lane][group] : '0;
      end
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
    response_s3.error = error_s3[0];
    response_s3.group_hit = group_hit_s3[0];
    response_s3.group_label = group_label_s3[0];
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      response_s3.bucket[table_sel] = bucket_s3[0][{group_s3, 1'(table_sel)}];
      response_s3.row[table_sel] = row_s3[0][{group_s3, 1'(table_sel)}];
    end
    for (int entry = 0; entry < NumEntries; entry++) begin
      response_s3.entry_label[entry] = row_s3[0][entry/SlotsPerBucket][entry%SlotsPerBucket].label;
    end
    response_s3.entry_cover = entry_cover_s3[0];
    response_s3.entry_error = entry_error_s3[0];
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

  if (NumCopies > 1) begin : g_copies
    esn_pfx_rsp_t picked_rsp;

    esn_pfx_copies u_copies (
        .clk                 (clk),
        .rst_n               (rst_n),
        .intake_adv          (intake_adv),
        .response_load_s3    (response_load_s3),
        .response_valid_q    (response_valid_q),
        .response_q          (response_q),
        .group_s3            (group_s3),
        .row_s3              (row_s3),
        .entry_hit_s3        (entry_hit_s3),
        .entry_cover_s3      (entry_cover_s3),
        .entry_error_s3      (entry_error_s3),
        .stash_error_s3      (stash_error_s3),
        .stash_group_hit_s3  (stash_group_hit_s3[0]),
        .stash_group_label_s3(stash_group_label_s3[0]),
        .stash_q             (stash_q),
        .heal_read_s3        (heal_read_s3),
        .heal_write_s2       (heal_write_s2),
        .heal_table          (heal_table),
        .heal_slot           (heal_slot),
        .heal_wdata_s2       (heal_wdata_s2),
        .pfx_update_heal_sts (pfx_update_heal_sts),
        .pfx_pfxmgr_rsp      (picked_rsp)
    );

    assign pfx_pfxmgr_rsp = picked_rsp;
  end else begin : g_one_copy
    // The single-lane build has no heal of its own.
    logic unused_heal_bits;

    assign unused_heal_bits = ^{heal_read_s3, heal_slot};
    assign heal_wdata_s2 = '0;
    assign pfx_update_heal_sts = '0;

    always_comb begin
      pfx_pfxmgr_rsp = response_q;
      pfx_pfxmgr_rsp.valid = response_valid_q;
      pfx_pfxmgr_rsp.probe_hit = response_q.group_hit;
      pfx_pfxmgr_rsp.probe_label = response_q.group_label;
      pfx_pfxmgr_rsp.stash = stash_q;
    end
  end

endmodule
