// Label, group and bucket management for one prefix engine.
module esn_pfxmgr
  import esn_pkg::*;
  import esn_pfx_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          intake_adv,
    input  esn_slot_t     [NumStages-1:0] intake_slot,
    output esn_pfx_req_t                  pfxmgr_pfx_req,
    input  esn_pfx_rsp_t                  pfx_pfxmgr_rsp,
    input  esn_pm_cmd_t                   update_pfxmgr_cmd,
    output esn_pm_sts_t                   pfxmgr_update_sts,
    output esn_slot_req_t                 pfxmgr_update_req,
    input  logic                          update_pfxmgr_grant,
    output logic          [NumLabels-1:0] pfxmgr_bvmem_cover,
    output esn_err_rpt_t                  pfxmgr_scrub_err
);

  localparam logic EngineBit = Engine[0];
  localparam esn_table_e LabelTable = (Engine == 0) ? TblSipLabelTab : TblDipLabelTab;

  // LABEL TABLE ENTRY
  typedef struct packed {
    logic [RefCountW-1:0] count;
    logic                 in_stash;
    logic [GroupW-1:0]    group;
    logic                 table_sel;
    logic [BucketW-1:0]   bucket;
    logic [SlotW-1:0]     slot;
    logic [StashW-1:0]    entry;
    logic                 parity;     // even over the entry
  } esn_pfx_label_t;

  localparam int unsigned GroupIndexW = $clog2(NumGroups);
  localparam int unsigned LabelEntryW = $bits(esn_pfx_label_t);

  typedef enum logic [4:0] {
    MgIdle,
    MgStart,
    MgProbeReq,
    MgProbeWait,
    MgDecide,
    MgRowReadReq,
    MgRowWriteReq,
    MgRowWait,
    MgEntryReq,
    MgEntryWait,
    MgDrain,
    MgBucketReq,
    MgBucketWait,
    MgLabelRead,
    MgLabelCheck,
    MgLabelWrite,
    MgScanReq,
    MgScanWait,
    MgScanWalk,
    MgDone
  } esn_pfxmgr_state_e;

  esn_pfxmgr_state_e state_q;

  // COMMAND REGISTER
  esn_pm_op_e op_q;
  logic ipv6_q;
  logic [PfxLenW-1:0] length_q;
  logic [AddrW-1:0] prefix_q;
  logic [LabelW-1:0] cmd_label_q;
  logic [LabelW-1:0] label_q;  // label being placed, found or released

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= PmIdle;
      ipv6_q <= 1'b0;
      length_q <= '0;
      prefix_q <= '0;
      cmd_label_q <= '0;
    end else if ((state_q == MgIdle) && update_pfxmgr_cmd.start) begin
      op_q <= update_pfxmgr_cmd.op;
      ipv6_q <= update_pfxmgr_cmd.ipv6;
      length_q <= update_pfxmgr_cmd.length;
      prefix_q <= update_pfxmgr_cmd.prefix & pfx_mask(
          update_pfxmgr_cmd.ipv6, update_pfxmgr_cmd.length
      );
      cmd_label_q <= update_pfxmgr_cmd.label;
    end
  end

  // GROUP LOOKUP
  esn_pfx_group_t [NumGroups-1:0] group_cfg_q;
  logic [NumGroups-1:0][GroupCountW-1:0] group_count_q;
  logic [GroupW-1:0] group_found, group_free;
  logic group_found_any, group_free_any;

  always_comb begin
    group_found = '0;
    group_found_any = 1'b0;
    group_free = '0;
    group_free_any = 1'b0;
    for (int group = NumGroups - 1; group >= 0; group--) begin
      if (group_cfg_q[group].valid && (group_cfg_q[group].ipv6 == ipv6_q)
          && (group_cfg_q[group].length == length_q)) begin
        group_found = GroupW'(group);
        group_found_any = 1'b1;
      end
      if (!group_cfg_q[group].valid) begin
        group_free = GroupW'(group);
        group_free_any = 1'b1;
      end
    end
  end

  // LABEL FREE LIST
  logic [NumLabels-1:0] label_free;
  logic [LabelW-1:0] label_first;
  logic label_any;
  logic label_take, label_give;

  esn_pfxmgr_free u_free (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pfxmgr_free_take      (label_take),
      .pfxmgr_free_give      (label_give),
      .pfxmgr_free_give_label(label_q),
      .free_pfxmgr_first     (label_first),
      .free_pfxmgr_any       (label_any),
      .free_pfxmgr_vector    (label_free)
  );

  // PROBE DECODE
  // Placement prefers the bucket with more free slots, table 0 on a tie, and
  // its lowest free slot. The ancestor is the longest hitting group that is
  // shorter than the prefix.
  esn_pfx_row_t probe_row;
  logic [1:0][SlotsPerBucket-1:0] probe_free;
  logic [1:0][SlotW:0] probe_free_count;
  logic probe_table;
  logic [SlotW-1:0] probe_slot;
  logic [NumGroups-1:0] ancestor_hit, ancestor_win;
  logic [LabelW-1:0] ancestor_label;

  always_comb begin
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      probe_free_count[table_sel] = '0;
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        probe_free[table_sel][slot] = (pfx_pfxmgr_rsp.row[table_sel][slot].label == '0);
        probe_free_count[table_sel] += (SlotW + 1)'(probe_free[table_sel][slot]);
      end
    end
    probe_table = (probe_free_count[1] > probe_free_count[0]);
    probe_row   = pfx_pfxmgr_rsp.row[probe_table];
    probe_slot  = '0;
    for (int slot = SlotsPerBucket - 1; slot >= 0; slot--) begin
      if (probe_free[probe_table][slot]) begin
        probe_slot = SlotW'(slot);
      end
    end
  end

  always_comb begin
    ancestor_label = '0;
    for (int group = 0; group < NumGroups; group++) begin
      ancestor_hit[group] = pfx_pfxmgr_rsp.group_hit[group] && group_cfg_q[group].valid
          && (group_cfg_q[group].ipv6 == ipv6_q) && (group_cfg_q[group].length < length_q);
    end
    for (int group = 0; group < NumGroups; group++) begin
      ancestor_win[group] = ancestor_hit[group];
      for (int other = 0; other < NumGroups; other++) begin
        if ((other != group) && ancestor_hit[other]
            && (group_cfg_q[other].length > group_cfg_q[group].length)) begin
          ancestor_win[group] = 1'b0;
        end
      end
      ancestor_label |= ancestor_win[group] ? pfx_pfxmgr_rsp.group_label[group] : '0;
    end
  end

  // STASH OCCUPANCY
  logic [StashDepth-1:0] stash_used_q;
  logic [StashW-1:0] stash_free;

  always_comb begin
    stash_free = '0;
    for (int entry = StashDepth - 1; entry >= 0; entry--) begin
      if (!stash_used_q[entry]) begin
        stash_free = StashW'(entry);
      end
    end
  end

  // LABEL TABLE
  logic label_ram_ce, label_ram_we;
  logic [LabelW-1:0] label_ram_addr;
  esn_pfx_label_t label_ram_wdata_q, label_ram_rdata;
  logic [LabelEntryW-1:0] label_ram_rdata_bits;

  assign label_ram_ce = (state_q == MgLabelRead) || (state_q == MgLabelWrite);
  assign label_ram_we = (state_q == MgLabelWrite);
  assign label_ram_addr = label_q;
  assign label_ram_rdata = esn_pfx_label_t'(label_ram_rdata_bits);

  esn_ram_sp #(
      .Depth(NumLabels),
      .Width(LabelEntryW)
  ) u_label_ram (
      .clk  (clk),
      .ce   (label_ram_ce),
      .we   (label_ram_we),
      .addr (label_ram_addr),
      .wdata(label_ram_wdata_q),
      .rdata(label_ram_rdata_bits)
  );

  function automatic esn_pfx_label_t label_with_parity(input esn_pfx_label_t entry);
    esn_pfx_label_t result;
    result = entry;
    result.parity = ^entry[LabelEntryW-1:1];
    return result;
  endfunction

  // Unused slots are written as zeros, which heals a bad bit in one of them.
  function automatic esn_pfx_row_t row_cleaned(input esn_pfx_row_t row);
    esn_pfx_row_t result;
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      result[slot] = (row[slot].label == '0) ? '0 : row[slot];
    end
    return result;
  endfunction

  // COVER SCAN
  logic [BucketW-1:0] scan_bucket_q;
  logic scan_error_q;
  logic pfxmgr_cover_clear, pfxmgr_cover_fill, pfxmgr_cover_load, cover_pfxmgr_done;

  // WORKING REGISTERS
  logic [GroupW-1:0] group_sel_q;
  logic table_q;
  logic [BucketW-1:0] bucket_q;
  logic [SlotW-1:0] slot_q;
  logic room_q, hit_q, stash_sel_q, fresh_q;
  logic [StashW-1:0] entry_q;
  logic [LabelW-1:0] ancestor_q;
  esn_pfx_row_t row_q;
  esn_pfx_stash_t stash_data_q;
  esn_status_e status_q;
  logic [LabelW-1:0] sts_label_q;
  esn_err_rpt_t scrub_err_q;

  logic row_write_s5, write_s4;
  logic rsp_probe, rsp_write, rsp_read, rsp_scan;

  assign row_write_s5 = intake_adv && (intake_slot[StageStrideRead].kind == SlotUpdate)
      && (intake_slot[StageStrideRead].uop == UopRowWrite)
      && (intake_slot[StageStrideRead].engine == EngineBit);
  assign write_s4 = intake_adv && (intake_slot[StageLongest].kind == SlotUpdate)
      && (intake_slot[StageLongest].uop == UopPfxWrite)
      && (intake_slot[StageLongest].engine == EngineBit);
  assign rsp_probe = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxProbe);
  assign rsp_write = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxWrite);
  assign rsp_read = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxRead);
  assign rsp_scan = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxScan);

  assign pfxmgr_cover_clear = (state_q == MgStart) && (op_q == PmCover) && (length_q != '0);
  assign pfxmgr_cover_fill = (state_q == MgStart) && (op_q == PmCover) && (length_q == '0);
  assign pfxmgr_cover_load = (state_q == MgScanWait) && rsp_scan;

  esn_pfxmgr_cover u_cover (
      .clk                (clk),
      .rst_n              (rst_n),
      .pfxmgr_cover_clear (pfxmgr_cover_clear),
      .pfxmgr_cover_fill  (pfxmgr_cover_fill),
      .pfxmgr_cover_load  (pfxmgr_cover_load),
      .pfx_pfxmgr_rsp     (pfx_pfxmgr_rsp),
      .cover_pfxmgr_done  (cover_pfxmgr_done),
      .cover_pfxmgr_vector(pfxmgr_bvmem_cover)
  );

  assign label_take = (state_q == MgDecide) && !hit_q && (op_q == PmAcquire) && label_any
      && (room_q || !(&stash_used_q));
  assign label_give = (state_q == MgDrain) && write_s4 && (op_q == PmRelease);

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MgIdle;
      group_cfg_q <= '0;
      group_count_q <= '0;
      stash_used_q <= '0;
      status_q <= StOk;
      sts_label_q <= '0;
      fresh_q <= 1'b0;
      scrub_err_q <= '0;
      label_q <= '0;
      group_sel_q <= '0;
      table_q <= 1'b0;
      bucket_q <= '0;
      slot_q <= '0;
      room_q <= 1'b0;
      hit_q <= 1'b0;
      stash_sel_q <= 1'b0;
      entry_q <= '0;
      ancestor_q <= '0;
      row_q <= '0;
      stash_data_q <= '0;
      label_ram_wdata_q <= '0;
      scan_bucket_q <= '0;
      scan_error_q <= 1'b0;
    end else begin
      if (intake_adv) begin
        scrub_err_q.valid <= 1'b0;
      end

      unique case (state_q)
        MgIdle: begin
          if (update_pfxmgr_cmd.start) begin
            state_q <= MgStart;
          end
        end

        MgStart: begin
          status_q <= StOk;
          sts_label_q <= '0;
          fresh_q <= 1'b0;
          state_q <= MgDone;
          unique case (op_q)
            PmCheck, PmAcquire: begin
              if (length_q == '0) begin
                state_q <= MgDone;
              end else if (group_found_any) begin
                group_sel_q <= group_found;
                state_q <= MgProbeReq;
              end else if (!group_free_any) begin
                status_q <= StGroupsFull;
              end else if (!label_any) begin
                status_q <= StLabelsFull;
              end else if (op_q == PmCheck) begin
                fresh_q <= 1'b1;
              end else begin
                group_cfg_q[group_free[GroupIndexW-1:0]] <= '{
                    valid: 1'b1,
                    ipv6: ipv6_q,
                    length: length_q
                };
                group_sel_q <= group_free;
                state_q <= MgProbeReq;
              end
            end
            PmCover: begin
              if (length_q != '0) begin
                scan_bucket_q <= '0;
                scan_error_q <= 1'b0;
                state_q <= MgScanReq;
              end
            end
            PmRelease: begin
              label_q <= cmd_label_q;
              if ((cmd_label_q != '0) && !label_free[cmd_label_q]) begin
                state_q <= MgLabelRead;
              end
            end
            default: begin
              state_q <= MgDone;
            end
          endcase
        end

        MgProbeReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgProbeWait;
          end
        end

        MgProbeWait: begin
          if (rsp_probe) begin
            hit_q <= pfx_pfxmgr_rsp.group_hit[group_sel_q[GroupIndexW-1:0]];
            label_q <= pfx_pfxmgr_rsp.group_label[group_sel_q[GroupIndexW-1:0]];
            ancestor_q <= ancestor_label;
            table_q <= probe_table;
            bucket_q <= pfx_pfxmgr_rsp.bucket[probe_table];
            slot_q <= probe_slot;
            row_q <= probe_row;
            room_q <= |probe_free;
            state_q <= MgDecide;
          end
        end

        MgDecide: begin
          state_q <= MgDone;
          if (hit_q) begin
            sts_label_q <= label_q;
            if (op_q == PmAcquire) begin
              state_q <= MgLabelRead;
            end
          end else if (!label_any) begin
            status_q <= StLabelsFull;
          end else if (!room_q && (&stash_used_q)) begin
            status_q <= StStashFull;
          end else begin
            fresh_q <= 1'b1;
            if (op_q == PmAcquire) begin
              label_q <= label_first;
              state_q <= MgRowReadReq;
            end
          end
        end

        MgRowReadReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgRowWriteReq;
          end
        end

        MgRowWriteReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgRowWait;
          end
        end

        // ENTRY PLACEMENT
        // The entry is written only after the row copy has left stage 5, so
        // no key can find the new label before its row is in place.
        MgRowWait: begin
          if (row_write_s5) begin
            stash_sel_q <= !room_q;
            entry_q <= stash_free;
            row_q <= row_cleaned(row_q);
            row_q[slot_q] <= '{
                prefix: prefix_q,
                label: label_q,
                parity: slot_parity(prefix_q, label_q)
            };
            stash_data_q <= '{
                group: group_sel_q,
                prefix: prefix_q,
                label: label_q,
                parity: stash_parity(group_sel_q, prefix_q, label_q)
            };
            state_q <= MgEntryReq;
          end
        end

        MgEntryReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgEntryWait;
          end
        end

        MgEntryWait: begin
          if (rsp_write) begin
            state_q <= MgDrain;
          end
        end

        // The group table changes only once the write has left stage 4, so a
        // key that read the old entry still finds the group it was compared in.
        MgDrain: begin
          if (write_s4) begin
            state_q <= MgLabelWrite;
            if (op_q == PmAcquire) begin
              group_count_q[group_sel_q[GroupIndexW-1:0]] <= group_count_q[group_sel_q[GroupIndexW-1:0]] + 1'b1;
              if (stash_sel_q) begin
                stash_used_q[entry_q] <= 1'b1;
              end
              label_ram_wdata_q <= label_with_parity(
                  '{
                      count: RefCountW'(1),
                      in_stash: stash_sel_q,
                      group: group_sel_q,
                      table_sel: table_q,
                      bucket: bucket_q,
                      slot: slot_q,
                      entry: entry_q,
                      parity: 1'b0
                  }
              );
            end else begin
              group_count_q[group_sel_q[GroupIndexW-1:0]] <= group_count_q[group_sel_q[GroupIndexW-1:0]] - 1'b1;
              if (group_count_q[group_sel_q[GroupIndexW-1:0]] == GroupCountW'(1)) begin
                group_cfg_q[group_sel_q[GroupIndexW-1:0]].valid <= 1'b0;
              end
              if (stash_sel_q) begin
                stash_used_q[entry_q] <= 1'b0;
              end
              label_ram_wdata_q <= '0;
            end
          end
        end

        // LABEL TABLE
        MgLabelRead: begin
          state_q <= MgLabelCheck;
        end

        MgLabelCheck: begin
          sts_label_q <= label_q;
          state_q <= MgDone;
          if (^label_ram_rdata) begin
            status_q <= StTableError;
            scrub_err_q <= '{
                valid: 1'b1,
                table_id: LabelTable,
                part: '0,
                row: ErrRowW'(label_q)
            };
          end else if (op_q == PmAcquire) begin
            label_ram_wdata_q <= label_with_parity(
                '{
                    count: label_ram_rdata.count + 1'b1,
                    in_stash: label_ram_rdata.in_stash,
                    group: label_ram_rdata.group,
                    table_sel: label_ram_rdata.table_sel,
                    bucket: label_ram_rdata.bucket,
                    slot: label_ram_rdata.slot,
                    entry: label_ram_rdata.entry,
                    parity: 1'b0
                }
            );
            state_q <= MgLabelWrite;
          end else if (label_ram_rdata.count > RefCountW'(1)) begin
            label_ram_wdata_q <= label_with_parity(
                '{
                    count: label_ram_rdata.count - 1'b1,
                    in_stash: label_ram_rdata.in_stash,
                    group: label_ram_rdata.group,
                    table_sel: label_ram_rdata.table_sel,
                    bucket: label_ram_rdata.bucket,
                    slot: label_ram_rdata.slot,
                    entry: label_ram_rdata.entry,
                    parity: 1'b0
                }
            );
            state_q <= MgLabelWrite;
          end else if (label_ram_rdata.count == RefCountW'(1)) begin
            group_sel_q <= label_ram_rdata.group;
            table_q <= label_ram_rdata.table_sel;
            bucket_q <= label_ram_rdata.bucket;
            slot_q <= label_ram_rdata.slot;
            stash_sel_q <= label_ram_rdata.in_stash;
            entry_q <= label_ram_rdata.entry;
            stash_data_q <= '0;
            state_q <= label_ram_rdata.in_stash ? MgEntryReq : MgBucketReq;
          end
        end

        MgLabelWrite: begin
          sts_label_q <= label_q;
          state_q <= MgDone;
        end

        // RELEASE READ-MODIFY-WRITE
        MgBucketReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgBucketWait;
          end
        end

        MgBucketWait: begin
          if (rsp_read) begin
            row_q <= row_cleaned(pfx_pfxmgr_rsp.row[table_q]);
            row_q[slot_q] <= '0;
            state_q <= MgEntryReq;
          end
        end

        // COVER SCAN
        MgScanReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgScanWait;
          end
        end

        MgScanWait: begin
          if (rsp_scan) begin
            scan_error_q <= scan_error_q || pfx_pfxmgr_rsp.error;
            state_q <= MgScanWalk;
          end
        end

        MgScanWalk: begin
          if (cover_pfxmgr_done) begin
            if (scan_bucket_q == BucketW'(NumBuckets - 1)) begin
              status_q <= scan_error_q ? StTableError : StOk;
              state_q  <= MgDone;
            end else begin
              scan_bucket_q <= scan_bucket_q + 1'b1;
              state_q <= MgScanReq;
            end
          end
        end

        MgDone: begin
          state_q <= MgIdle;
        end

        default: begin
          state_q <= MgIdle;
        end
      endcase
    end
  end

  // SLOT REQUESTS
  always_comb begin
    pfxmgr_update_req = '0;
    pfxmgr_update_req.engine = EngineBit;
    unique case (state_q)
      MgProbeReq: begin
        pfxmgr_update_req.valid = 1'b1;
        pfxmgr_update_req.uop   = UopPfxProbe;
      end
      MgRowReadReq: begin
        pfxmgr_update_req.valid = 1'b1;
        pfxmgr_update_req.uop   = UopRowRead;
        pfxmgr_update_req.arg   = SlotArgW'(ancestor_q);
      end
      MgRowWriteReq: begin
        pfxmgr_update_req.valid = 1'b1;
        pfxmgr_update_req.uop   = UopRowWrite;
        pfxmgr_update_req.arg   = SlotArgW'(label_q);
      end
      MgEntryReq: begin
        pfxmgr_update_req.valid = 1'b1;
        pfxmgr_update_req.uop   = UopPfxWrite;
        pfxmgr_update_req.arg   = SlotArgW'(bucket_q);
      end
      MgBucketReq: begin
        pfxmgr_update_req.valid = 1'b1;
        pfxmgr_update_req.uop   = UopPfxRead;
        pfxmgr_update_req.arg   = SlotArgW'(bucket_q);
      end
      MgScanReq: begin
        pfxmgr_update_req.valid = 1'b1;
        pfxmgr_update_req.uop   = UopPfxScan;
        pfxmgr_update_req.arg   = SlotArgW'(scan_bucket_q);
      end
      default: begin
      end
    endcase
  end

  // ENGINE OPERANDS
  always_comb begin
    pfxmgr_pfx_req = '0;
    pfxmgr_pfx_req.group_cfg = group_cfg_q;
    pfxmgr_pfx_req.ipv6 = ipv6_q;
    pfxmgr_pfx_req.length = length_q;
    pfxmgr_pfx_req.prefix = prefix_q;
    pfxmgr_pfx_req.group = group_sel_q;
    pfxmgr_pfx_req.table_sel = table_q;
    pfxmgr_pfx_req.stash = stash_sel_q;
    pfxmgr_pfx_req.entry = entry_q;
    pfxmgr_pfx_req.row = row_q;
    pfxmgr_pfx_req.stash_data = stash_data_q;
  end

  // STATUS
  always_comb begin
    pfxmgr_update_sts = '0;
    pfxmgr_update_sts.busy = (state_q != MgIdle) && (state_q != MgDone);
    pfxmgr_update_sts.done = (state_q == MgDone);
    pfxmgr_update_sts.status = status_q;
    pfxmgr_update_sts.label = sts_label_q;
    pfxmgr_update_sts.fresh = fresh_q;
  end


  // The scan takes the engine's summary error bit, not the per-entry ones.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^{pfx_pfxmgr_rsp.entry_error, pfx_pfxmgr_rsp.stash_error};

  // The report waits for an advance so a stalled pipeline does not lose it.
  always_comb begin
    pfxmgr_scrub_err = scrub_err_q;
    pfxmgr_scrub_err.valid = scrub_err_q.valid && intake_adv;
  end

endmodule
