// Decode of the prefix engine's probe response and stash for the manager.
module esn_pfxmgr_probe
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  esn_pfx_rsp_t                   pfx_pfxmgr_rsp,
    input  logic           [    AddrW-1:0] pfxmgr_probe_prefix,
    input  logic           [   LabelW-1:0] pfxmgr_probe_label,
    input  logic           [   GroupW-1:0] pfxmgr_probe_group,
    input  logic           [StashDepth-1:0] pfxmgr_probe_stash_used,
    input  logic                           pfxmgr_probe_hold,        // keep this response
    output logic [1:0][SlotsPerBucket-1:0] probe_pfxmgr_free,
    output logic           [  BucketW-1:0] probe_pfxmgr_bucket,      // held table-1 bucket
    output logic                           probe_pfxmgr_room,
    output logic                           probe_pfxmgr_table,
    output logic           [    SlotW-1:0] probe_pfxmgr_slot,
    output logic                           probe_pfxmgr_found,       // rebuild location
    output logic                           probe_pfxmgr_in_stash,
    output logic                           probe_pfxmgr_at_table,
    output logic           [    SlotW-1:0] probe_pfxmgr_at_slot,
    output logic           [   StashW-1:0] probe_pfxmgr_at_entry,
    output logic           [   StashW-1:0] probe_pfxmgr_stash_free,
    output logic                           probe_pfxmgr_heal,        // a free entry reads bad
    output logic           [   StashW-1:0] probe_pfxmgr_heal_entry
);

  localparam int unsigned GroupIndexW = $clog2(NumGroups);

  // FREE SLOTS
  // A slot is free only with label 0 and good parity. The flags come from the
  // engine's per-entry labels and parity, which are formed before the group
  // select, so no parity tree sits behind the select of the group's rows.
  always_comb begin
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        int unsigned entry;
        entry = (int'(pfxmgr_probe_group[GroupIndexW-1:0]) * 2 + table_sel) * SlotsPerBucket
            + slot;
        probe_pfxmgr_free[table_sel][slot] = (pfx_pfxmgr_rsp.entry_label[entry] == '0)
            && !pfx_pfxmgr_rsp.entry_error[entry];
      end
    end
  end

  // PLACEMENT
  // From the flags held since the probe response. Placement prefers the
  // bucket with more free slots, table 0 on a tie, and its lowest free slot.
  logic [1:0][SlotsPerBucket-1:0] held_free_q;
  logic [BucketW-1:0] held_bucket_q;
  logic [1:0][SlotW:0] probe_free_count;
  logic probe_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_free_q <= '0;
      held_bucket_q <= '0;
    end else if (pfxmgr_probe_hold) begin
      held_free_q <= probe_pfxmgr_free;
      held_bucket_q <= pfx_pfxmgr_rsp.bucket[1];
    end
  end

  always_comb begin
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      probe_free_count[table_sel] = '0;
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        probe_free_count[table_sel] += (SlotW + 1)'(held_free_q[table_sel][slot]);
      end
    end
    probe_table = (probe_free_count[1] > probe_free_count[0]);
    probe_pfxmgr_slot = '0;
    for (int slot = SlotsPerBucket - 1; slot >= 0; slot--) begin
      if (held_free_q[probe_table][slot]) begin
        probe_pfxmgr_slot = SlotW'(slot);
      end
    end
  end

  assign probe_pfxmgr_room = |held_free_q;
  assign probe_pfxmgr_table = probe_table;
  assign probe_pfxmgr_bucket = held_bucket_q;

  // REBUILD LOCATION
  // The first entry of the probed buckets, then of the used stash entries,
  // that holds the label with this prefix, whatever its parity.
  always_comb begin
    probe_pfxmgr_found = 1'b0;
    probe_pfxmgr_in_stash = 1'b0;
    probe_pfxmgr_at_table = 1'b0;
    probe_pfxmgr_at_slot = '0;
    probe_pfxmgr_at_entry = '0;
    for (int entry = StashDepth - 1; entry >= 0; entry--) begin
      if (pfxmgr_probe_stash_used[entry]
          && (pfx_pfxmgr_rsp.stash[entry].group == pfxmgr_probe_group)
          && (pfx_pfxmgr_rsp.stash[entry].label == pfxmgr_probe_label)
          && (pfx_pfxmgr_rsp.stash[entry].prefix == pfxmgr_probe_prefix)) begin
        probe_pfxmgr_found = 1'b1;
        probe_pfxmgr_in_stash = 1'b1;
        probe_pfxmgr_at_entry = StashW'(entry);
      end
    end
    for (int index = 2 * SlotsPerBucket - 1; index >= 0; index--) begin
      esn_pfx_slot_t slot_entry;
      slot_entry = pfx_pfxmgr_rsp.row[index/SlotsPerBucket][index%SlotsPerBucket];
      if ((slot_entry.label == pfxmgr_probe_label) && (slot_entry.prefix == pfxmgr_probe_prefix))
      begin
        probe_pfxmgr_found = 1'b1;
        probe_pfxmgr_in_stash = 1'b0;
        probe_pfxmgr_at_table = 1'(index / SlotsPerBucket);
        probe_pfxmgr_at_slot = SlotW'(index % SlotsPerBucket);
      end
    end
  end

  // STASH OCCUPANCY
  // The used flags say exactly which entries a label points at, so a free
  // entry is taken whatever it reads, which also heals a bad bit in it.
  always_comb begin
    probe_pfxmgr_stash_free = '0;
    for (int entry = StashDepth - 1; entry >= 0; entry--) begin
      if (!pfxmgr_probe_stash_used[entry]) begin
        probe_pfxmgr_stash_free = StashW'(entry);
      end
    end
  end

  // FREE STASH HEAL
  // A stash entry that no label uses and that reads bad is zeroed with the
  // first update slot of the next command, ahead of the command's own work,
  // because the update engine grants a manager slots only while it runs one
  // of its commands. The flags are registered off the engine's stash flops.
  logic [StashDepth-1:0] heal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_q <= '0;
    end else begin
      for (int entry = 0; entry < StashDepth; entry++) begin
        heal_q[entry] <= !pfxmgr_probe_stash_used[entry] && (^pfx_pfxmgr_rsp.stash[entry]);
      end
    end
  end

  always_comb begin
    probe_pfxmgr_heal_entry = '0;
    for (int entry = StashDepth - 1; entry >= 0; entry--) begin
      if (heal_q[entry]) begin
        probe_pfxmgr_heal_entry = StashW'(entry);
      end
    end
  end

  assign probe_pfxmgr_heal = |heal_q;

  // The scan fields and the summary error are the manager's own.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^pfx_pfxmgr_rsp;

endmodule
