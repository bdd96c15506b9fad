// Decode of the prefix engine's probe response and stash for the manager.
module esn_pfxmgr_probe
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  esn_pfx_rsp_t                   pfx_pfxmgr_rsp,
    input  esn_pfx_group_t [NumGroups-1:0] pfxmgr_probe_group_cfg,
    input  logic                           pfxmgr_probe_ipv6,
    input  logic           [  PfxLenW-1:0] pfxmgr_probe_length,
    input  logic           [    AddrW-1:0] pfxmgr_probe_prefix,
    input  logic           [   LabelW-1:0] pfxmgr_probe_label,
    input  logic           [   GroupW-1:0] pfxmgr_probe_group,
    input  logic                           pfxmgr_probe_table,
    input  logic           [  BucketW-1:0] pfxmgr_probe_bucket,
    input  logic           [StashDepth-1:0] pfxmgr_probe_stash_used,
    input  logic           [   StashW-1:0] pfxmgr_probe_stash_walk,
    output esn_pfx_row_t                   probe_pfxmgr_row,         // placement
    output logic                           probe_pfxmgr_room,
    output logic                           probe_pfxmgr_table,
    output logic           [    SlotW-1:0] probe_pfxmgr_slot,
    output logic           [   LabelW-1:0] probe_pfxmgr_ancestor,
    output logic                           probe_pfxmgr_found,       // rebuild location
    output logic                           probe_pfxmgr_in_stash,
    output logic                           probe_pfxmgr_at_table,
    output logic           [    SlotW-1:0] probe_pfxmgr_at_slot,
    output logic           [   StashW-1:0] probe_pfxmgr_at_entry,
    output logic           [   StashW-1:0] probe_pfxmgr_stash_free,
    output esn_pfx_stash_t                 probe_pfxmgr_walk_entry,  // re-placement
    output logic                           probe_pfxmgr_walk_match
);

  // PLACEMENT
  // A slot is free only with label 0 and good parity. Placement prefers the
  // bucket with more free slots, table 0 on a tie, and its lowest free slot.
  logic [1:0][SlotsPerBucket-1:0] probe_free;
  logic [1:0][SlotW:0] probe_free_count;
  logic probe_table;

  always_comb begin
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      probe_free_count[table_sel] = '0;
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        probe_free[table_sel][slot] = (pfx_pfxmgr_rsp.row[table_sel][slot].label == '0)
            && !(^pfx_pfxmgr_rsp.row[table_sel][slot]);
        probe_free_count[table_sel] += (SlotW + 1)'(probe_free[table_sel][slot]);
      end
    end
    probe_table = (probe_free_count[1] > probe_free_count[0]);
    probe_pfxmgr_slot = '0;
    for (int slot = SlotsPerBucket - 1; slot >= 0; slot--) begin
      if (probe_free[probe_table][slot]) begin
        probe_pfxmgr_slot = SlotW'(slot);
      end
    end
  end

  assign probe_pfxmgr_row   = pfx_pfxmgr_rsp.row[probe_table];
  assign probe_pfxmgr_room  = |probe_free;
  assign probe_pfxmgr_table = probe_table;

  // ANCESTOR
  // The longest hitting group that is shorter than the prefix.
  logic [NumGroups-1:0] ancestor_hit, ancestor_win;

  always_comb begin
    probe_pfxmgr_ancestor = '0;
    for (int group = 0; group < NumGroups; group++) begin
      ancestor_hit[group] = pfx_pfxmgr_rsp.group_hit[group]
          && pfxmgr_probe_group_cfg[group].valid
          && (pfxmgr_probe_group_cfg[group].ipv6 == pfxmgr_probe_ipv6)
          && (pfxmgr_probe_group_cfg[group].length < pfxmgr_probe_length);
    end
    for (int group = 0; group < NumGroups; group++) begin
      ancestor_win[group] = ancestor_hit[group];
      for (int other = 0; other < NumGroups; other++) begin
        if ((other != group) && ancestor_hit[other]
            && (pfxmgr_probe_group_cfg[other].length > pfxmgr_probe_group_cfg[group].length)) begin
          ancestor_win[group] = 1'b0;
        end
      end
      probe_pfxmgr_ancestor |= ancestor_win[group] ? pfx_pfxmgr_rsp.group_label[group] : '0;
    end
  end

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

  // STASH RE-PLACEMENT
  // A used stash entry of the group with good parity whose bucket in the
  // freed slot's table is the freed slot's bucket can move back.
  esn_pfx_stash_t walk_entry;

  assign walk_entry = pfx_pfxmgr_rsp.stash[pfxmgr_probe_stash_walk];
  assign probe_pfxmgr_walk_entry = walk_entry;
  assign probe_pfxmgr_walk_match = pfxmgr_probe_stash_used[pfxmgr_probe_stash_walk]
      && (walk_entry.group == pfxmgr_probe_group) && (walk_entry.label != '0) && !(^walk_entry)
      && (pfx_hash(walk_entry.prefix, pfxmgr_probe_table) == pfxmgr_probe_bucket);

  // The scan fields and the summary error are the manager's own.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^pfx_pfxmgr_rsp;

endmodule
