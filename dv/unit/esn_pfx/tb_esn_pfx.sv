// Unit testbench of one prefix engine with its manager.
module tb_esn_pfx;
  import esn_pkg::*;
  import esn_pfx_pkg::*;

  localparam int unsigned Engine = 0;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned KeyBits = 1 + PfxLenW + AddrW;
  localparam int unsigned SearchNodes = 18;  // two home buckets and at most 16 reads
  localparam int unsigned TileW = 46;
  localparam int unsigned NumTiles = BucketRowW / TileW;
  localparam int unsigned SlotBits = $bits(esn_pfx_slot_t);
  localparam int unsigned LabelEntryW = $bits(esn_pfx_label_t);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic intake_adv;
  esn_slot_t [NumStages-1:0] intake_slot;
  esn_key_t [NumLanes-1:0] intake_key_s0;
  logic [NumLanes-1:0][LabelW-1:0] pfx_bvmem_label_s5;
  logic [NumLanes-1:0] pfx_resolve_error_s4;
  esn_target_t update_repair_target;
  esn_heal_sts_t pfx_update_heal_sts;
  esn_err_rpt_t pfx_scrub_err, pfxmgr_scrub_err;
  logic pfxmgr_scrub_drop;
  esn_pfx_req_t pfxmgr_pfx_req;
  esn_pfx_rsp_t pfx_pfxmgr_rsp;
  esn_pm_cmd_t update_pfxmgr_cmd;
  esn_pm_sts_t pfxmgr_update_sts;
  esn_slot_req_t pfxmgr_update_req;
  logic update_pfxmgr_grant;
  logic [NumLabels-1:0] pfxmgr_bvmem_cover;

  esn_pfx #(
      .Engine(Engine)
  ) u_pfx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .intake_adv          (intake_adv),
      .intake_slot         (intake_slot),
      .intake_key_s0       (intake_key_s0),
      .pfx_bvmem_label_s5  (pfx_bvmem_label_s5),
      .pfx_resolve_error_s4(pfx_resolve_error_s4),
      .pfx_scrub_err       (pfx_scrub_err),
      .update_repair_target(update_repair_target),
      .pfx_update_heal_sts (pfx_update_heal_sts),
      .pfxmgr_pfx_req      (pfxmgr_pfx_req),
      .pfx_pfxmgr_rsp      (pfx_pfxmgr_rsp)
  );

  esn_pfxmgr #(
      .Engine(Engine)
  ) u_pfxmgr (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_adv         (intake_adv),
      .intake_slot        (intake_slot),
      .pfxmgr_pfx_req     (pfxmgr_pfx_req),
      .pfx_pfxmgr_rsp     (pfx_pfxmgr_rsp),
      .update_pfxmgr_cmd  (update_pfxmgr_cmd),
      .pfxmgr_update_sts  (pfxmgr_update_sts),
      .pfxmgr_update_req  (pfxmgr_update_req),
      .update_pfxmgr_grant(update_pfxmgr_grant),
      .pfxmgr_bvmem_cover (pfxmgr_bvmem_cover),
      .pfxmgr_scrub_err   (pfxmgr_scrub_err),
      .pfxmgr_scrub_drop  (pfxmgr_scrub_drop)
  );

  // REFERENCE MODEL
  // Labelled prefixes are keyed by {ipv6, length, prefix}. The model holds
  // every bucket row and stash entry bit for bit and places, searches, moves
  // and releases by the specified rules. Its expected bucket and stash
  // writes are compared with the manager's, one by one, as they leave
  // stage 2.
  int model_label[bit [KeyBits-1:0]];  // lookups see this
  int label_count[NumLabels];
  bit [KeyBits-1:0] label_key[NumLabels];
  bit label_used[NumLabels];
  bit loc_stash[NumLabels];
  int loc_group[NumLabels];
  int loc_table[NumLabels];
  int loc_bucket[NumLabels];
  int loc_slot[NumLabels];
  int loc_entry[NumLabels];
  esn_pfx_row_t m_row[NumTables][NumBuckets];  // planned contents
  esn_pfx_row_t v_row[NumTables][NumBuckets];  // contents the RAM holds now
  // Every copy of a row as the RAMs hold it. Writes go to every copy and
  // v_row, a flip of one copy changes only that copy.
  esn_pfx_row_t c_row[NumCopies][NumTables][NumBuckets];
  esn_pfx_stash_t m_stash[StashDepth];
  esn_pfx_stash_t v_stash[StashDepth];
  bit stash_taken[StashDepth];
  bit group_valid[NumGroups];
  bit group_ipv6[NumGroups];
  int group_length[NumGroups];
  bit group_opening[NumGroups];  // an acquire that opens the group runs
  bit group_ipv6_before[NumGroups];
  int group_length_before[NumGroups];
  int group_entries[NumGroups];

  typedef struct {
    bit stash;
    int group;
    int table_sel;
    int bucket;
    esn_pfx_row_t row;
    int entry;
    esn_pfx_stash_t stash_data;
    int visible;  // 0 no change, 1 label appears, 2 label goes
    bit [KeyBits-1:0] key;
    int label;
  } exp_write_t;

  exp_write_t exp_writes[$];
  int exp_reads;
  int reads_seen;

  // last search of the model
  int s_table[$];
  int s_bucket[$];
  int s_parent[$];
  int s_slot[$];
  int s_reads;
  int s_leaf;
  int s_free;
  int s_depth;

  function automatic bit [AddrW-1:0] mask_of(bit ipv6, int length);
    bit [AddrW-1:0] mask = '0;
    int top = ipv6 ? AddrW : Ipv4W;
    for (int bit_index = top - length; bit_index < top; bit_index++) mask[bit_index] = 1'b1;
    return mask;
  endfunction

  function automatic bit [KeyBits-1:0] key_of(bit ipv6, int length, bit [AddrW-1:0] prefix);
    return {ipv6, PfxLenW'(length), prefix & mask_of(ipv6, length)};
  endfunction

  // Each output bit is the parity of the address under the specified row.
  function automatic int model_hash(bit [AddrW-1:0] value, int table_sel);
    int result = 0;
    for (int out = 0; out < BucketW; out++) begin
      bit [AddrW-1:0] row = table_sel ? HashRows1[out] : HashRows0[out];
      result |= int'(^(value & row)) << out;
    end
    return result;
  endfunction

  function automatic bit bad_slot(esn_pfx_slot_t entry);
    return ^{entry.prefix, entry.label, entry.parity};
  endfunction

  function automatic bit free_slot(esn_pfx_slot_t entry);
    return entry.label == 0 && !bad_slot(entry);
  endfunction

  function automatic bit movable_slot(esn_pfx_slot_t entry);
    return entry.label != 0 && !bad_slot(entry);
  endfunction

  function automatic esn_pfx_row_t model_clean(esn_pfx_row_t row);
    for (int slot = 0; slot < SlotsPerBucket; slot++) if (free_slot(row[slot])) row[slot] = '0;
    return row;
  endfunction

  function automatic esn_pfx_slot_t make_slot(bit [AddrW-1:0] prefix, int label);
    esn_pfx_slot_t entry;
    entry.prefix = prefix;
    entry.label = LabelW'(label);
    entry.parity = ^{prefix, LabelW'(label)};
    return entry;
  endfunction

  function automatic esn_pfx_stash_t make_stash(int group, bit [AddrW-1:0] prefix, int label);
    esn_pfx_stash_t entry;
    entry.group = GroupW'(group);
    entry.prefix = prefix;
    entry.label = LabelW'(label);
    entry.parity = ^{GroupW'(group), prefix, LabelW'(label)};
    return entry;
  endfunction

  // stash to slot form, stored parity kept with the group bits taken out
  function automatic esn_pfx_slot_t slot_from_stash(esn_pfx_stash_t entry);
    esn_pfx_slot_t result;
    result.prefix = entry.prefix;
    result.label  = entry.label;
    result.parity = entry.parity;
    for (int bit_index = 0; bit_index < GroupW; bit_index++)
    result.parity ^= entry.group[bit_index];
    return result;
  endfunction

  function automatic int model_lookup(bit ipv6, bit [AddrW-1:0] addr);
    int top = ipv6 ? AddrW : Ipv4W;
    for (int length = top; length >= 1; length--) begin
      bit [KeyBits-1:0] key = key_of(ipv6, length, addr);
      if (model_label.exists(key)) return model_label[key];
    end
    return 0;
  endfunction

  // any bad entry in the rows a key reads in every table, or in the stash
  int bad_entries = 0;

  function automatic void count_bad();
    bad_entries = 0;
    for (int copy = 0; copy < NumCopies; copy++)
    for (int table_index = 0; table_index < NumTables; table_index++)
    for (int bucket = 0; bucket < NumBuckets; bucket++)
    for (int slot = 0; slot < SlotsPerBucket; slot++)
    if (bad_slot(c_row[copy][table_index][bucket][slot])) bad_entries++;
    for (int entry = 0; entry < StashDepth; entry++) if (^v_stash[entry]) bad_entries++;
  endfunction

  // lane k reads copy k
  function automatic bit group_rows_bad(int group, bit ipv6, int length, bit [AddrW-1:0] addr,
                                        int lane);
    bit [AddrW-1:0] masked = addr & mask_of(ipv6, length);
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      int bucket = model_hash(masked, table_sel);
      for (int slot = 0; slot < SlotsPerBucket; slot++)
      if (bad_slot(c_row[lane][group*2+table_sel][bucket][slot])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // 0 or 1, or 2 where a group that an acquire is opening decides it, because
  // keys may read that group under its old or its new length while it runs
  function automatic int model_key_error(bit [AddrW-1:0] addr, int lane = 0);
    bit error_after = 1'b0;
    bit error_before = 1'b0;
    if (bad_entries == 0) return 0;
    for (int entry = 0; entry < StashDepth; entry++) if (^v_stash[entry]) return 1;
    for (int group = 0; group < NumGroups; group++) begin
      bit after = group_rows_bad(group, group_ipv6[group], group_length[group], addr, lane);
      error_after |= after;
      error_before |= group_opening[group] ? group_rows_bad(
          group, group_ipv6_before[group], group_length_before[group], addr, lane
      ) : after;
    end
    return (error_after == error_before) ? int'(error_after) : 2;
  endfunction

  function automatic int model_group(bit ipv6, int length);
    for (int group = 0; group < NumGroups; group++) begin
      if (group_valid[group] && group_ipv6[group] == ipv6 && group_length[group] == length)
        return group;
    end
    return -1;
  endfunction

  function automatic int model_free_group();
    for (int group = 0; group < NumGroups; group++) if (!group_valid[group]) return group;
    return -1;
  endfunction

  function automatic int model_free_label();
    for (int label = 1; label < NumLabels; label++) if (!label_used[label]) return label;
    return 0;
  endfunction

  function automatic int model_free_stash();
    for (int entry = 0; entry < StashDepth; entry++) if (!stash_taken[entry]) return entry;
    return -1;
  endfunction

  function automatic int model_ancestor(bit ipv6, int length, bit [AddrW-1:0] prefix);
    for (int shorter = length - 1; shorter >= 1; shorter--) begin
      bit [KeyBits-1:0] key = key_of(ipv6, shorter, prefix);
      if (model_label.exists(key)) return model_label[key];
    end
    return 0;
  endfunction

  function automatic int free_count(esn_pfx_row_t row);
    int count = 0;
    for (int slot = 0; slot < SlotsPerBucket; slot++) if (free_slot(row[slot])) count++;
    return count;
  endfunction

  // BREADTH-FIRST PATH SEARCH
  function automatic bit in_search(int table_sel, int bucket);
    foreach (s_table[node]) if (s_table[node] == table_sel && s_bucket[node] == bucket) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void search_expand(int group, int node);
    esn_pfx_row_t row = m_row[group*2+s_table[node]][s_bucket[node]];
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      if (movable_slot(row[slot])) begin
        int other = 1 - s_table[node];
        int bucket = model_hash(row[slot].prefix, other);
        if (!in_search(other, bucket) && s_table.size() < SearchNodes) begin
          s_table.push_back(other);
          s_bucket.push_back(bucket);
          s_parent.push_back(node);
          s_slot.push_back(slot);
        end
      end
    end
  endfunction

  function automatic bit model_search(int group, bit [AddrW-1:0] prefix);
    s_table.delete();
    s_bucket.delete();
    s_parent.delete();
    s_slot.delete();
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      s_table.push_back(table_sel);
      s_bucket.push_back(model_hash(prefix, table_sel));
      s_parent.push_back(-1);
      s_slot.push_back(-1);
    end
    search_expand(group, 0);
    search_expand(group, 1);
    s_reads = 0;
    for (int node = 2; node < s_table.size(); node++) begin
      esn_pfx_row_t row = m_row[group*2+s_table[node]][s_bucket[node]];
      s_reads++;
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        if (free_slot(row[slot])) begin
          s_leaf = node;
          s_free = slot;
          s_depth = 0;
          for (int walk = node; walk >= 2; walk = s_parent[walk]) s_depth++;
          return 1'b1;
        end
      end
      search_expand(group, node);
    end
    s_depth = -1;
    return 1'b0;
  endfunction

  // expected outcome of a check or an acquire of a new prefix; sets s_reads
  function automatic esn_status_e model_status(bit ipv6, int length, bit [AddrW-1:0] prefix);
    int group;
    s_reads = 0;
    s_depth = 0;
    if (length == 0 || model_label.exists(key_of(ipv6, length, prefix))) return StOk;
    group = model_group(ipv6, length);
    if (group < 0 && model_free_group() < 0) return StGroupsFull;
    if (model_free_label() == 0) return StLabelsFull;
    if (group >= 0) begin
      bit [AddrW-1:0] masked = prefix & mask_of(ipv6, length);
      if (free_count(m_row[group*2][model_hash(masked, 0)]) == 0
          && free_count(m_row[group*2+1][model_hash(masked, 1)]) == 0) begin
        if (!model_search(group, masked) && model_free_stash() < 0) return StStashFull;
      end
    end
    return StOk;
  endfunction

  // MODEL WRITES
  // Before a bucket write, a slot that reads bad is zeroed unless the stored
  // label or a label one bit from it is in use and located at that slot. The
  // label of the running command is not a candidate.
  int command_label = 0;

  function automatic esn_pfx_row_t model_owned(int group, int table_sel, int bucket,
                                               esn_pfx_row_t row);
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      if (bad_slot(row[slot])) begin
        bit owned = 1'b0;
        for (int flip = 0; flip <= LabelW; flip++) begin
          int candidate = (flip == LabelW) ? int'(row[slot].label)
              : int'(row[slot].label) ^ (1 << flip);
          if (candidate != 0 && candidate != command_label && label_used[candidate]
              && !loc_stash[candidate] && loc_group[candidate] == group
              && loc_table[candidate] == table_sel && loc_bucket[candidate] == bucket
              && loc_slot[candidate] == slot)
            owned = 1'b1;
        end
        if (!owned) begin
          row[slot] = '0;
          unowned_cleared++;
        end
      end
    end
    return row;
  endfunction

  function automatic void expect_row(int group, int table_sel, int bucket, esn_pfx_row_t row,
                                     int visible, bit [KeyBits-1:0] key, int label);
    exp_write_t write;
    row = model_owned(group, table_sel, bucket, row);
    write = '{default: 0};
    write.stash = 1'b0;
    write.group = group;
    write.table_sel = table_sel;
    write.bucket = bucket;
    write.row = row;
    write.visible = visible;
    write.key = key;
    write.label = label;
    exp_writes.push_back(write);
    m_row[group*2+table_sel][bucket] = row;
  endfunction

  function automatic void expect_stash(int entry, esn_pfx_stash_t data, int visible,
                                       bit [KeyBits-1:0] key, int label);
    exp_write_t write;
    write = '{default: 0};
    write.stash = 1'b1;
    write.entry = entry;
    write.stash_data = data;
    write.visible = visible;
    write.key = key;
    write.label = label;
    exp_writes.push_back(write);
    m_stash[entry] = data;
  endfunction

  function automatic void set_location(int label, bit stash, int group, int table_sel, int bucket,
                                       int slot, int entry);
    loc_stash[label] = stash;
    loc_group[label] = group;
    loc_table[label] = stash ? 0 : table_sel;
    loc_bucket[label] = stash ? 0 : bucket;
    loc_slot[label] = stash ? 0 : slot;
    loc_entry[label] = stash ? entry : 0;
  endfunction

  // expected label-table entry of a label in use
  function automatic esn_pfx_label_t model_label_entry(int label);
    esn_pfx_label_t entry;
    entry.count = RefCountW'(label_count[label]);
    entry.in_stash = loc_stash[label];
    entry.group = GroupW'(loc_group[label]);
    entry.table_sel = 1'(loc_table[label]);
    entry.bucket = BucketW'(loc_bucket[label]);
    entry.slot = SlotW'(loc_slot[label]);
    entry.entry = StashW'(loc_entry[label]);
    entry.parity = 1'b0;
    entry.parity = ^entry;
    return entry;
  endfunction

  int depth_seen[int];
  int unowned_cleared = 0;  // bad slots that no label points at, zeroed by a write
  int replaced = 0;  // stash entries moved back by releases
  int stash_full_reads[$];

  // plans the placement of a new prefix, returns its label
  function automatic int model_place(bit ipv6, int length, bit [AddrW-1:0] prefix);
    bit [AddrW-1:0] masked = prefix & mask_of(ipv6, length);
    bit [KeyBits-1:0] key = key_of(ipv6, length, prefix);
    int label = model_free_label();
    int group = model_group(ipv6, length);
    int bucket0, bucket1, count0, count1;
    command_label = label;
    if (group < 0) begin
      group = model_free_group();
      group_opening[group] = 1'b1;
      group_ipv6_before[group] = group_ipv6[group];
      group_length_before[group] = group_length[group];
      group_valid[group] = 1'b1;
      group_ipv6[group] = ipv6;
      group_length[group] = length;
    end
    bucket0 = model_hash(masked, 0);
    bucket1 = model_hash(masked, 1);
    count0 = free_count(m_row[group*2][bucket0]);
    count1 = free_count(m_row[group*2+1][bucket1]);
    exp_reads = 0;
    if (count0 > 0 || count1 > 0) begin
      int table_sel = (count1 > count0) ? 1 : 0;
      int bucket = table_sel ? bucket1 : bucket0;
      esn_pfx_row_t row = m_row[group*2+table_sel][bucket];
      int slot = 0;
      while (!free_slot(row[slot])) slot++;
      row = model_clean(row);
      row[slot] = make_slot(masked, label);
      expect_row(group, table_sel, bucket, row, 1, key, label);
      set_location(label, 1'b0, group, table_sel, bucket, slot, 0);
      depth_seen[0]++;
    end else if (model_search(group, masked)) begin
      int node = s_leaf;
      int slot = s_free;
      exp_reads = s_reads;
      depth_seen[s_depth]++;
      while (node >= 2) begin
        int source = s_parent[node];
        int source_slot = s_slot[node];
        esn_pfx_slot_t moving = m_row[group*2+s_table[source]][s_bucket[source]][source_slot];
        esn_pfx_row_t row = model_clean(m_row[group*2+s_table[node]][s_bucket[node]]);
        exp_reads++;
        row[slot] = moving;
        expect_row(group, s_table[node], s_bucket[node], row, 0, '0, 0);
        set_location(int'(moving.label), 1'b0, group, s_table[node], s_bucket[node], slot, 0);
        node = source;
        slot = source_slot;
      end
      begin
        esn_pfx_row_t row = model_clean(m_row[group*2+s_table[node]][s_bucket[node]]);
        row[slot] = make_slot(masked, label);
        expect_row(group, s_table[node], s_bucket[node], row, 1, key, label);
        set_location(label, 1'b0, group, s_table[node], s_bucket[node], slot, 0);
      end
    end else begin
      int entry = model_free_stash();
      exp_reads = s_reads;
      depth_seen[-1]++;
      stash_taken[entry] = 1'b1;
      expect_stash(entry, make_stash(group, masked, label), 1, key, label);
      set_location(label, 1'b1, group, 0, 0, 0, entry);
    end
    group_entries[group]++;
    label_used[label] = 1'b1;
    label_key[label] = key;
    return label;
  endfunction

  // plans the removal of a label's entry and the re-placement that follows
  function automatic void model_remove(int label);
    int group = loc_group[label];
    bit [KeyBits-1:0] key = label_key[label];
    exp_reads = 0;
    command_label = label;
    if (loc_stash[label]) begin
      stash_taken[loc_entry[label]] = 1'b0;
      expect_stash(loc_entry[label], '0, 2, key, label);
    end else begin
      int table_sel = loc_table[label];
      int bucket = loc_bucket[label];
      int slot = loc_slot[label];
      int moving = -1;
      esn_pfx_row_t row = model_clean(m_row[group*2+table_sel][bucket]);
      exp_reads = 1;
      row[slot] = '0;
      for (int entry = StashDepth - 1; entry >= 0; entry--) begin
        if (stash_taken[entry] && int'(m_stash[entry].group) == group && m_stash[entry].label != 0
            && !(^m_stash[entry]) && model_hash(m_stash[entry].prefix, table_sel) == bucket)
          moving = entry;
      end
      if (moving >= 0) row[slot] = slot_from_stash(m_stash[moving]);
      expect_row(group, table_sel, bucket, row, 2, key, label);
      if (moving >= 0) begin
        set_location(int'(m_stash[moving].label), 1'b0, group, table_sel, bucket, slot, 0);
        stash_taken[moving] = 1'b0;
        expect_stash(moving, '0, 0, '0, 0);
        replaced++;
      end
    end
    label_used[label] = 1'b0;
    group_entries[group]--;
    if (group_entries[group] == 0) group_valid[group] = 1'b0;
  endfunction

  int status_seen[esn_status_e];

  // PIPELINE MODEL
  int unsigned seed = 1;
  int unsigned cycle = 0;
  bit init_done = 1'b0;
  int init_count = 0;
  int key_percent = 70;
  int stall_percent = 20;
  bit keys_on = 1'b1;
  bit free_heal_ok = 1'b0;  // a free stash entry may be zeroed by the block
  bit flipped[bit [31:0]];  // reports allowed for these {table_id, row, part}
  bit [NumCopies-1:0] flipped_copies[bit [31:0]];  // copies whose bucket reports are allowed
  int label_flip = 0;  // label whose label table row is corrupted
  bit label_bad[int];  // further labels whose reports are allowed
  int label_rows[$];  // label table reports in the order they left
  int label_drops = 0;
  bit hold_adv = 1'b0;  // no advance while set
  int hold_after_row = -1;  // set hold_adv as the idle slot of this row leaves stage 0
  bit model_off = 1'b0;  // writes are logged, not checked, once the model cannot follow
  bit any_report = 1'b0;  // scrub reports of any entry are allowed
  int scrub_reports = 0;
  int copy_reports = 0;  // bucket reports of copies other than 0
  int label_reports = 0;
  int keys_checked = 0;
  int keys_flagged = 0;
  int scrub_row = 0;
  logic adv_q;
  logic grant_roll_q;
  bit [AddrW-1:0] tb_addr[NumStages];
  bit tb_ipv6[NumStages];
  int tb_label[NumStages];
  int tb_error[NumStages];  // 2 when the key's error is not decided
  // lane 1 of the dual-lane build
  bit tb_lane[NumStages];
  bit [AddrW-1:0] tb_addr_1[NumStages];
  bit tb_ipv6_1[NumStages];
  int tb_label_1[NumStages];
  int tb_error_1[NumStages];
  int lane_checked = 0;
  int lane_flagged = 0;
  int lane_percent = 75;
  int lane_cross = 0;  // lane 1 keys over a row that is bad in copy 0 only

  // heal slots sent by the bench, 0 read then 1 write
  int heal_pending = -1;
  esn_heal_sts_t heal_seen[$];

  // row copy order of the running command
  int copy_state = 0;  // 0 none, 1 read seen, 2 write seen, 3 entry written
  int copy_ancestor, copy_label;

  assign intake_adv = adv_q;
  assign update_pfxmgr_grant = intake_adv && init_done && pfxmgr_update_req.valid
      && (intake_slot[0].kind != SlotUpdate) && grant_roll_q && (heal_pending < 0);

  function automatic bit slot_is(esn_slot_t slot, esn_uop_e uop);
    return slot.kind == SlotUpdate && slot.uop == uop && slot.engine == 1'(Engine);
  endfunction

  function automatic bit [AddrW-1:0] random_addr();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // key address near a labelled prefix, or anywhere
  function automatic void pick_key(output bit ipv6, output bit [AddrW-1:0] addr);
    addr = random_addr();
    ipv6 = $urandom_range(1, 0);
    if (model_label.size() > 0 && $urandom_range(99, 0) < 80) begin
      bit [KeyBits-1:0] key;
      int pick = $urandom_range(model_label.size() - 1, 0);
      void'(model_label.first(key));
      for (int step = 0; step < pick; step++) void'(model_label.next(key));
      ipv6 = key[KeyBits-1];
      addr = (addr & ~mask_of(ipv6, int'(key[AddrW+:PfxLenW]))) | key[AddrW-1:0];
    end else if ($urandom_range(9, 0) == 0) begin
      addr = ipv6 ? '0 : (random_addr() & ~AddrW'(32'hffff_ffff));
    end
  endfunction

  function automatic bit [31:0] report_key(esn_err_rpt_t report);
    return {8'(report.table_id), 16'(report.row), 8'(report.part)};
  endfunction

  // one expected write against the manager's operands
  task automatic check_write();
    exp_write_t write;
    esn_slot_t slot = intake_slot[StageBucketRead];
    if (free_heal_ok && pfxmgr_pfx_req.stash && !stash_taken[pfxmgr_pfx_req.entry]
        && pfxmgr_pfx_req.stash_data === '0 && ^u_pfx.stash_q[pfxmgr_pfx_req.entry]) begin
      $display("heal write of free stash entry %0d at cycle %0d", pfxmgr_pfx_req.entry, cycle);
      v_stash[pfxmgr_pfx_req.entry] = '0;
      m_stash[pfxmgr_pfx_req.entry] = '0;
      count_bad();
      return;
    end
    if (exp_writes.size() == 0)
      $fatal(1, "unexpected prefix write (stash %0b group %0d table %0d bucket %0d)",
             pfxmgr_pfx_req.stash, pfxmgr_pfx_req.group, pfxmgr_pfx_req.table_sel, slot.arg);
    write = exp_writes.pop_front();
    if (pfxmgr_pfx_req.stash !== write.stash)
      $fatal(1, "prefix write to the %s, expected the %s", pfxmgr_pfx_req.stash ? "stash" : "buckets",
             write.stash ? "stash" : "buckets");
    if (write.stash) begin
      if (pfxmgr_pfx_req.entry !== StashW'(write.entry)
          || pfxmgr_pfx_req.stash_data !== write.stash_data)
        $fatal(1, "stash write entry %0d %h, expected entry %0d %h", pfxmgr_pfx_req.entry,
               pfxmgr_pfx_req.stash_data, write.entry, write.stash_data);
      v_stash[write.entry] = write.stash_data;
    end else begin
      if (pfxmgr_pfx_req.group !== GroupW'(write.group)
          || pfxmgr_pfx_req.table_sel !== 1'(write.table_sel)
          || slot.arg[BucketW-1:0] !== BucketW'(write.bucket))
        $fatal(1, "bucket write to group %0d table %0d bucket %0d, expected %0d %0d %0d",
               pfxmgr_pfx_req.group, pfxmgr_pfx_req.table_sel, slot.arg, write.group,
               write.table_sel, write.bucket);
      for (int slot_index = 0; slot_index < SlotsPerBucket; slot_index++) begin
        if (pfxmgr_pfx_req.row[slot_index] !== write.row[slot_index])
          $fatal(1, "bucket write %0d/%0d/%0d slot %0d: label %0d prefix %h parity %0b, expected label %0d prefix %h parity %0b",
                 write.group, write.table_sel, write.bucket, slot_index,
                 pfxmgr_pfx_req.row[slot_index].label, pfxmgr_pfx_req.row[slot_index].prefix,
                 pfxmgr_pfx_req.row[slot_index].parity, write.row[slot_index].label,
                 write.row[slot_index].prefix, write.row[slot_index].parity);
      end
      v_row[write.group*2+write.table_sel][write.bucket] = write.row;
      for (int copy = 0; copy < NumCopies; copy++)
      c_row[copy][write.group*2+write.table_sel][write.bucket] = write.row;
    end
    if (write.visible == 1) begin
      if (copy_state != 2) $fatal(1, "entry of label %0d written before its row copy (%0d)",
                                  write.label, copy_state);
      copy_state = 3;
      model_label[write.key] = write.label;
    end else if (write.visible == 2) begin
      model_label.delete(write.key);
    end
    count_bad();
  endtask

  // WRITE LOG
  // Bucket writes as they leave stage 2, for tests that run past the model.
  typedef struct {
    bit stash;
    int table_sel;
    int bucket;
    esn_pfx_row_t row;
  } seen_write_t;

  seen_write_t seen_writes[$];

  // a bucket row as the logged writes left it
  function automatic esn_pfx_row_t row_after(int table_index, int bucket);
    esn_pfx_row_t row = v_row[table_index][bucket];
    /* verilator unroll_disable */
    foreach (seen_writes[index]) begin
      if (!seen_writes[index].stash && seen_writes[index].table_sel == table_index
          && seen_writes[index].bucket == bucket)
        row = seen_writes[index].row;
    end
    return row;
  endfunction

  task automatic log_write();
    seen_write_t write;
    write.stash = pfxmgr_pfx_req.stash;
    write.table_sel = int'(pfxmgr_pfx_req.group) * 2 + int'(pfxmgr_pfx_req.table_sel);
    write.bucket = int'(intake_slot[StageBucketRead].arg[BucketW-1:0]);
    write.row = pfxmgr_pfx_req.row;
    seen_writes.push_back(write);
  endtask

  logic report_adv_q;
  esn_slot_t report_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_adv_q = 1'b0;
      adv_q <= 1'b0;
      grant_roll_q <= 1'b0;
      // the intake leaves reset with init slots of row 0 in every stage
      for (int stage = 0; stage < NumStages; stage++) begin
        intake_slot[stage] <= '0;
        intake_slot[stage].kind <= SlotInit;
      end
      intake_key_s0 <= '0;
    end else begin
      cycle <= cycle + 1;
      grant_roll_q <= ($urandom_range(99, 0) < 60);
      if (hold_after_row >= 0 && adv_q && intake_slot[StageKey].kind == SlotIdle
          && intake_slot[StageKey].arg == SlotArgW'(hold_after_row)) begin
        hold_adv = 1'b1;
        hold_after_row = -1;
      end
      adv_q <= !init_done || (!hold_adv && $urandom_range(99, 0) >= stall_percent);

      // checks at stage 4 and 5
      if (intake_slot[StageLongest].kind == SlotKey) begin
        if (tb_error[StageLongest] != 2 && pfx_resolve_error_s4[0] !== 1'(tb_error[StageLongest]))
          $fatal(
              1,
              "key %h error flag %0b, expected %0b",
              tb_addr[StageLongest],
              pfx_resolve_error_s4[0],
              tb_error[StageLongest]
          );
      end else if (pfx_resolve_error_s4[0] !== 1'b0) begin
        $fatal(1, "error flag on a slot that is not a key");
      end
      // A flagged key takes the default action, so its label is not checked.
      if (intake_slot[StageStrideRead].kind == SlotKey && tb_error[StageStrideRead] == 0) begin
        if (pfx_bvmem_label_s5[0] !== LabelW'(tb_label[StageStrideRead]))
          $fatal(
              1,
              "key %h ipv6 %0b label %0d, expected %0d",
              tb_addr[StageStrideRead],
              tb_ipv6[StageStrideRead],
              pfx_bvmem_label_s5[0],
              tb_label[StageStrideRead]
          );
        if (intake_adv) keys_checked++;
      end else if (intake_slot[StageStrideRead].kind == SlotKey && intake_adv
          && tb_error[StageStrideRead] == 1) begin
        keys_flagged++;
      end
`ifdef ESN_BUILD_DUAL
      // lane 1, which reads copy 1 and holds no key in some key slots
      if (intake_slot[StageLongest].kind == SlotKey && tb_lane[StageLongest]) begin
        if (tb_error_1[StageLongest] != 2
            && pfx_resolve_error_s4[1] !== 1'(tb_error_1[StageLongest]))
          $fatal(1, "lane 1 key %h error flag %0b, expected %0b", tb_addr_1[StageLongest],
                 pfx_resolve_error_s4[1], tb_error_1[StageLongest]);
      end else if (pfx_resolve_error_s4[1] !== 1'b0) begin
        $fatal(1, "lane 1 error flag on a slot without a lane 1 key");
      end
      if (intake_slot[StageStrideRead].kind == SlotKey && tb_lane[StageStrideRead]
          && tb_error_1[StageStrideRead] == 0) begin
        if (pfx_bvmem_label_s5[1] !== LabelW'(tb_label_1[StageStrideRead]))
          $fatal(1, "lane 1 key %h ipv6 %0b label %0d, expected %0d", tb_addr_1[StageStrideRead],
                 tb_ipv6_1[StageStrideRead], pfx_bvmem_label_s5[1], tb_label_1[StageStrideRead]);
        if (intake_adv) lane_checked++;
      end else if (intake_slot[StageStrideRead].kind == SlotKey && tb_lane[StageStrideRead]
          && intake_adv && tb_error_1[StageStrideRead] == 1) begin
        lane_flagged++;
      end
`endif
      if (pfx_update_heal_sts.valid) heal_seen.push_back(pfx_update_heal_sts);

      // scrub reports, registered, so they name the slot of the last advance
      if (pfx_scrub_err.valid) begin
        if (!report_adv_q || !(report_slot_q.kind inside {SlotKey, SlotIdle}))
          $fatal(1, "scrub report outside an advancing key or idle slot");
        if (!any_report && !flipped.exists(report_key(pfx_scrub_err)))
          $fatal(1, "scrub report %p names no corrupted entry", pfx_scrub_err);
        if (!any_report && pfx_scrub_err.table_id == TblSipBucket
            && !flipped_copies[report_key(pfx_scrub_err)][pfx_scrub_err.copy])
          $fatal(1, "scrub report %p names a copy that reads good", pfx_scrub_err);
        if (pfx_scrub_err.table_id == TblSipStash && pfx_scrub_err.copy != 0)
          $fatal(1, "stash report %p names copy %0d", pfx_scrub_err, pfx_scrub_err.copy);
        if (pfx_scrub_err.copy != 0) copy_reports++;
        if (pfx_scrub_err.table_id == TblSipBucket
            && report_slot_q.kind == SlotIdle
            && pfx_scrub_err.row[BucketW-1:0] != report_slot_q.arg[BucketW-1:0])
          $fatal(1, "scrub report %p is not the idle slot's bucket", pfx_scrub_err);
        scrub_reports++;
      end
      report_adv_q = intake_adv;
      report_slot_q = intake_slot[StageBucketCheck];
      if (pfxmgr_scrub_err.valid) begin
        if (!intake_adv || pfxmgr_scrub_err.table_id != TblSipLabelTab
            || !((label_flip != 0 && pfxmgr_scrub_err.row == ErrRowW'(label_flip))
            || label_bad.exists(int'(pfxmgr_scrub_err.row))))
          $fatal(1, "unexpected label table report %p", pfxmgr_scrub_err);
        label_reports++;
        label_rows.push_back(int'(pfxmgr_scrub_err.row));
      end
      if (pfxmgr_scrub_drop) label_drops++;

      if (adv_q) begin
        esn_slot_t next_slot;
        bit [AddrW-1:0] key_addr;
        bit key_ipv6;

        // writes take effect as they leave stage 2
        if (slot_is(intake_slot[StageBucketRead], UopPfxWrite)) begin
          if (model_off) log_write();
          else check_write();
        end
        if (slot_is(intake_slot[StageBucketRead], UopPfxRead)) reads_seen++;
        if (!model_off && slot_is(intake_slot[StageStrideRead], UopRowRead)) begin
          if (copy_state != 0 || intake_slot[StageStrideRead].arg != SlotArgW'(copy_ancestor))
            $fatal(
                1,
                "row read of %0d out of order (expected ancestor %0d, state %0d)",
                intake_slot[StageStrideRead].arg,
                copy_ancestor,
                copy_state
            );
          copy_state = 1;
        end
        if (!model_off && slot_is(intake_slot[StageStrideRead], UopRowWrite)) begin
          if (copy_state != 1 || intake_slot[StageStrideRead].arg != SlotArgW'(copy_label))
            $fatal(
                1,
                "row write of %0d out of order (expected label %0d, state %0d)",
                intake_slot[StageStrideRead].arg,
                copy_label,
                copy_state
            );
          copy_state = 2;
        end

        // expected results are fixed as a key leaves stage 2
        for (int stage = NumStages - 1; stage > 0; stage--) begin
          tb_addr[stage]  <= tb_addr[stage-1];
          tb_ipv6[stage]  <= tb_ipv6[stage-1];
          tb_label[stage] <= tb_label[stage-1];
          tb_error[stage] <= tb_error[stage-1];
        end
        if (intake_slot[StageBucketRead].kind == SlotKey) begin
          tb_label[StageBucketCheck] <= model_lookup(
              tb_ipv6[StageBucketRead], tb_addr[StageBucketRead]
          );
          tb_error[StageBucketCheck] <= model_key_error(tb_addr[StageBucketRead]);
        end
`ifdef ESN_BUILD_DUAL
        for (int stage = NumStages - 1; stage > 0; stage--) begin
          tb_lane[stage]    <= tb_lane[stage-1];
          tb_addr_1[stage]  <= tb_addr_1[stage-1];
          tb_ipv6_1[stage]  <= tb_ipv6_1[stage-1];
          tb_label_1[stage] <= tb_label_1[stage-1];
          tb_error_1[stage] <= tb_error_1[stage-1];
        end
        if (intake_slot[StageBucketRead].kind == SlotKey) begin
          tb_label_1[StageBucketCheck] <= model_lookup(
              tb_ipv6_1[StageBucketRead], tb_addr_1[StageBucketRead]
          );
          tb_error_1[StageBucketCheck] <= model_key_error(tb_addr_1[StageBucketRead], 1);
          if (tb_lane[StageBucketRead] && model_key_error(tb_addr_1[StageBucketRead], 0) == 1
              && model_key_error(tb_addr_1[StageBucketRead], 1) == 0)
            lane_cross++;
        end
        tb_lane[0] <= 1'b0;
`endif

        // new slot
        next_slot = '0;
        next_slot.parity = !intake_slot[0].parity;
        pick_key(key_ipv6, key_addr);
        if (!init_done) begin
          next_slot.kind = SlotInit;
          next_slot.arg  = SlotArgW'(init_count);
          init_count++;
        end else if (heal_pending >= 0 && intake_slot[0].kind != SlotUpdate) begin
          next_slot.kind = SlotUpdate;
          next_slot.uop = UopHeal;
          next_slot.arg = SlotArgW'(heal_pending);
          heal_pending = (heal_pending == 0) ? 1 : -1;
        end else if (update_pfxmgr_grant) begin
          next_slot.kind = SlotUpdate;
          next_slot.uop = pfxmgr_update_req.uop;
          next_slot.engine = pfxmgr_update_req.engine;
          next_slot.arg = pfxmgr_update_req.arg;
        end else if (keys_on && $urandom_range(99, 0) < key_percent) begin
          next_slot.kind = SlotKey;
          next_slot.lanes[0] = 1'b1;
          intake_key_s0 <= '0;
          intake_key_s0[0].key_type <= key_ipv6;
          intake_key_s0[0].sip <= key_addr;
          intake_key_s0[0].dip <= ~key_addr;
          tb_addr[0] <= key_addr;
          tb_ipv6[0] <= key_ipv6;
`ifdef ESN_BUILD_DUAL
          // lane 1 takes a key of its own, also where the slot leaves it empty
          pick_key(key_ipv6, key_addr);
          next_slot.lanes[1] = ($urandom_range(99, 0) < lane_percent);
          intake_key_s0[1].key_type <= key_ipv6;
          intake_key_s0[1].sip <= key_addr;
          intake_key_s0[1].dip <= ~key_addr;
          tb_lane[0] <= next_slot.lanes[1];
          tb_addr_1[0] <= key_addr;
          tb_ipv6_1[0] <= key_ipv6;
`endif
        end else begin
          next_slot.kind = SlotIdle;
          next_slot.arg = SlotArgW'(scrub_row);
          scrub_row = (scrub_row + 1) % 512;
        end
        intake_slot[0] <= next_slot;
        for (int stage = NumStages - 1; stage > 0; stage--)
        intake_slot[stage] <= intake_slot[stage-1];
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // BACKDOOR
  // Bucket bits are flipped in the macro models of the copies in bd_copies;
  // the model copies follow. A row of every copy can be read back.
  int bd_table, bd_bucket, bd_bit;
  bit [NumCopies-1:0] bd_copies;
  logic [NumCopies-1:0][BucketRowW-1:0] bd_row;
  event bd_flip, bd_read;

  for (genvar table_index = 0; table_index < NumTables; table_index++) begin : g_bd_table
    for (genvar copy = 0; copy < NumCopies; copy++) begin : g_bd_copy
      for (genvar tile = 0; tile < NumTiles; tile++) begin : g_bd_tile
`ifdef ESN_BUILD_DUAL
        `define TB_BUCKET_TILE u_pfx.g_table[table_index].g_copy[copy].u_bucket_ram.g_row.u_row \
            .g_tile[tile].g_macro.u_tile.g_32x46.u_macro
`else
        `define TB_BUCKET_TILE u_pfx.g_table[table_index].u_bucket_ram.g_row.u_row \
            .g_tile[tile].g_macro.u_tile.g_32x46.u_macro
`endif
        always @(bd_flip) begin
          if (bd_table == table_index && bd_copies[copy] && bd_bit / TileW == tile) begin
            `TB_BUCKET_TILE.mem[bd_bucket][bd_bit%TileW] ^= 1'b1;
          end
        end
        always @(bd_read) begin
          if (bd_table == table_index) begin
            bd_row[copy][tile*TileW+:TileW] = `TB_BUCKET_TILE.mem[bd_bucket];
          end
        end
        `undef TB_BUCKET_TILE
      end
    end
  end

  function automatic bit [31:0] report_key_of(int table_index, int bucket, int row_bit);
    esn_err_rpt_t report;
    report = '0;
    report.table_id = TblSipBucket;
    report.part = ErrPartW'(row_bit / SlotBits);
    report.row = ErrRowW'(table_index * NumBuckets + bucket);
    return report_key(report);
  endfunction

  // flips the bit in every copy
  task automatic flip_bucket_bit(int table_index, int bucket, int row_bit);
    bit [31:0] key = report_key_of(table_index, bucket, row_bit);
    bd_table  = table_index;
    bd_bucket = bucket;
    bd_bit    = row_bit;
    bd_copies = '1;
    ->bd_flip;
    #0;
    v_row[table_index][bucket][row_bit/SlotBits] ^= esn_pfx_slot_t'(1) << (row_bit % SlotBits);
    m_row[table_index][bucket][row_bit/SlotBits] ^= esn_pfx_slot_t'(1) << (row_bit % SlotBits);
    for (int copy = 0; copy < NumCopies; copy++)
    c_row[copy][table_index][bucket][row_bit/SlotBits] ^= esn_pfx_slot_t'(1) << (row_bit % SlotBits);
    flipped[key] = 1'b1;
    flipped_copies[key] = '1;
    count_bad();
  endtask

  // flips the bit in one copy only, which the manager does not see
  task automatic flip_copy_bit(int copy, int table_index, int bucket, int row_bit);
    bit [31:0] key = report_key_of(table_index, bucket, row_bit);
    bd_table  = table_index;
    bd_bucket = bucket;
    bd_bit    = row_bit;
    bd_copies = '0;
    bd_copies[copy] = 1'b1;
    ->bd_flip;
    #0;
    c_row[copy][table_index][bucket][row_bit/SlotBits] ^= esn_pfx_slot_t'(1) << (row_bit % SlotBits);
    flipped[key] = 1'b1;
    if (!flipped_copies.exists(key)) flipped_copies[key] = '0;
    flipped_copies[key][copy] = 1'b1;
    count_bad();
  endtask

  // every copy of a row in the RAMs against the model
  task automatic compare_copies(int table_index, int bucket, input string what);
    bd_table  = table_index;
    bd_bucket = bucket;
    ->bd_read;
    #0;
    for (int copy = 0; copy < NumCopies; copy++) begin
      if (esn_pfx_row_t'(bd_row[copy]) !== c_row[copy][table_index][bucket])
        $fatal(1, "%s: copy %0d of %0d/%0d holds %h, expected %h", what, copy, table_index, bucket,
               bd_row[copy], c_row[copy][table_index][bucket]);
    end
  endtask

  task automatic flip_stash_bit(int entry, int entry_bit);
    esn_err_rpt_t report;
    u_pfx.stash_q[entry][entry_bit] = !u_pfx.stash_q[entry][entry_bit];
    v_stash[entry][entry_bit] = !v_stash[entry][entry_bit];
    m_stash[entry][entry_bit] = !m_stash[entry][entry_bit];
    report = '0;
    report.table_id = TblSipStash;
    report.row = ErrRowW'(entry);
    flipped[report_key(report)] = 1'b1;
    count_bad();
  endtask

  function automatic logic [LabelEntryW-1:0] label_row_read(int label);
    logic [31:0] bits;
    bits[7:0] = u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_512x8.u_macro.mem[label];
    bits[15:8] = u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[1].g_macro.u_tile.g_512x8.u_macro.mem[label];
    bits[23:16] = u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[2].g_macro.u_tile.g_512x8.u_macro.mem[label];
    bits[31:24] = u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[3].g_macro.u_tile.g_512x8.u_macro.mem[label];
    return bits[LabelEntryW-1:0];
  endfunction

  task automatic flip_label_bit(int label, int entry_bit);
    case (entry_bit / 8)
      0: u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_512x8.u_macro.mem[label][entry_bit%8] ^= 1'b1;
      1: u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[1].g_macro.u_tile.g_512x8.u_macro.mem[label][entry_bit%8] ^= 1'b1;
      2: u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[2].g_macro.u_tile.g_512x8.u_macro.mem[label][entry_bit%8] ^= 1'b1;
      default: u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[3].g_macro.u_tile.g_512x8.u_macro.mem[label][entry_bit%8] ^= 1'b1;
    endcase
  endtask

  task automatic flip_label_row(input int label);
    flip_label_bit(label, 0);
  endtask

  // the engine's stash against the model after every command

  task automatic compare_stash();
    for (int entry = 0; entry < StashDepth; entry++) begin
      if (free_heal_ok && !stash_taken[entry] && u_pfx.stash_q[entry] === '0) continue;
      if (u_pfx.stash_q[entry] !== v_stash[entry])
        $fatal(1, "stash entry %0d holds %h, expected %h", entry, u_pfx.stash_q[entry],
               v_stash[entry]);
    end
  endtask

  // COMMANDS
  task automatic pm_run(input esn_pm_op_e op, input bit ipv6, input int length,
                        input bit [AddrW-1:0] prefix, input int label, input int count,
                        output esn_pm_sts_t sts);
    @(negedge clk);
    reads_seen = 0;
    update_pfxmgr_cmd = '0;
    update_pfxmgr_cmd.start = 1'b1;
    update_pfxmgr_cmd.op = op;
    update_pfxmgr_cmd.ipv6 = ipv6;
    update_pfxmgr_cmd.length = PfxLenW'(length);
    update_pfxmgr_cmd.prefix = prefix & mask_of(ipv6, length);
    update_pfxmgr_cmd.label = LabelW'(label);
    update_pfxmgr_cmd.count = RefCountW'(count);
    @(negedge clk);
    update_pfxmgr_cmd.start = 1'b0;
    while (!pfxmgr_update_sts.done) @(negedge clk);
    sts = pfxmgr_update_sts;
    if (exp_writes.size() != 0)
      $fatal(1, "%s finished with %0d expected writes not made", op.name(), exp_writes.size());
    compare_stash();
  endtask

  task automatic check_reads(input string what);
    if (reads_seen != exp_reads)
      $fatal(1, "%s: %0d bucket reads, expected %0d", what, reads_seen, exp_reads);
  endtask

  task automatic check_prefix(input bit ipv6, input int length, input bit [AddrW-1:0] prefix);
    esn_pm_sts_t sts;
    esn_status_e expected = model_status(ipv6, length, prefix);
    bit [KeyBits-1:0] key = key_of(ipv6, length, prefix);
    bit exists = (length > 0) && model_label.exists(key);
    exp_reads = s_reads;
    pm_run(PmCheck, ipv6, length, prefix, 0, 0, sts);
    status_seen[sts.status]++;
    if (sts.status != expected || sts.label != LabelW'(exists ? model_label[key] : 0)
        || sts.fresh != (expected == StOk && length > 0 && !exists))
      $fatal(
          1,
          "check /%0d %h: %p, expected %s label %0d",
          length,
          prefix,
          sts,
          expected.name(),
          exists ? model_label[key] : 0
      );
    check_reads("check");
  endtask

  task automatic acquire(input bit ipv6, input int length, input bit [AddrW-1:0] prefix,
                         output int label);
    esn_pm_sts_t sts;
    esn_status_e expected = model_status(ipv6, length, prefix);
    bit [KeyBits-1:0] key = key_of(ipv6, length, prefix);
    bit exists = (length > 0) && model_label.exists(key);
    int expected_label = 0;
    exp_reads = s_reads;
    if (length > 0 && exists) expected_label = model_label[key];
    if (expected == StStashFull) stash_full_reads.push_back(s_reads);
    if (length > 0 && !exists && expected == StOk) begin
      expected_label = model_place(ipv6, length, prefix);
      copy_ancestor = model_ancestor(ipv6, length, prefix);
      copy_label = expected_label;
      copy_state = 0;
    end
    pm_run(PmAcquire, ipv6, length, prefix, 0, 0, sts);
    group_opening = '{default: 1'b0};
    status_seen[sts.status]++;
    if (sts.status != expected || sts.label != LabelW'(expected_label))
      $fatal(
          1,
          "acquire /%0d %h: %p, expected %s label %0d",
          length,
          prefix,
          sts,
          expected.name(),
          expected_label
      );
    check_reads("acquire");
    if (length > 0 && !exists && expected == StOk) begin
      if (copy_state != 3) $fatal(1, "row copy not completed before the entry (%0d)", copy_state);
      copy_state = 0;
    end
    if (expected == StOk && expected_label != 0) label_count[expected_label]++;
    label = (expected == StOk) ? expected_label : 0;
  endtask

  task automatic release_label(input int label);
    esn_pm_sts_t sts;
    bit last = (label != 0) && (label_count[label] == 1);
    exp_reads = 0;
    if (last) model_remove(label);
    pm_run(PmRelease, 1'b0, 0, '0, label, 0, sts);
    if (sts.status != StOk) $fatal(1, "release %0d: %p", label, sts);
    check_reads("release");
    if (label != 0 && label_count[label] > 0) label_count[label]--;
  endtask

  task automatic check_cover(input bit ipv6, input int length, input bit [AddrW-1:0] prefix,
                             input esn_status_e expected_status);
    esn_pm_sts_t sts;
    bit [NumLabels-1:0] expected = '0;
    bit [AddrW-1:0] mask = mask_of(ipv6, length);
    pm_run(PmCover, ipv6, length, prefix, 0, 0, sts);
    if (length == 0) expected = '1;
    else begin
      foreach (label_used[label]) begin
        if (label_used[label]) begin
          bit [KeyBits-1:0] key = label_key[label];
          if (key[KeyBits-1] == ipv6 && int'(key[AddrW+:PfxLenW]) >= length
              && (key[AddrW-1:0] & mask) == (prefix & mask))
            expected[label] = 1'b1;
        end
      end
    end
    if (sts.status != expected_status) $fatal(1, "cover /%0d %h: %p", length, prefix, sts);
    if (expected_status == StOk && pfxmgr_bvmem_cover !== expected)
      $fatal(
          1, "cover /%0d %h: vector %h, expected %h", length, prefix, pfxmgr_bvmem_cover, expected
      );
  endtask

  task automatic cover_all();
    esn_status_e expected = (bad_entries > 0) ? StTableError : StOk;
    check_cover(1'b0, 0, '0, StOk);
    foreach (label_used[label]) begin
      if (label_used[label] && $urandom_range(3, 0) == 0) begin
        bit [KeyBits-1:0] key = label_key[label];
        int length = int'(key[AddrW+:PfxLenW]);
        check_cover(key[KeyBits-1], length, key[AddrW-1:0], expected);
        if (length > 4) check_cover(key[KeyBits-1], length - 4, key[AddrW-1:0], expected);
      end
    end
  endtask

  task automatic rebuild(input int label, input bit ipv6, input int length,
                         input bit [AddrW-1:0] prefix, input int count,
                         input esn_status_e expected, input string what);
    esn_pm_sts_t sts;
    logic [LabelEntryW-1:0] entry_before = label_row_read(label);
    exp_reads = 0;
    pm_run(PmRebuild, ipv6, length, prefix, label, count, sts);
    status_seen[sts.status]++;
    if (sts.status != expected) $fatal(1, "rebuild %s of label %0d: %p, expected %s", what, label,
                                       sts, expected.name());
    if (expected == StOk) begin
      if (label_row_read(label) !== model_label_entry(label))
        $fatal(1, "rebuild %s of label %0d wrote %h, expected %h", what, label,
               label_row_read(label), model_label_entry(label));
    end else if (label_row_read(label) !== entry_before) begin
      $fatal(1, "refused rebuild %s of label %0d changed the entry", what, label);
    end
    $display("rebuild %s of label %0d: %s", what, label, sts.status.name());
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic flip_table0();
    for (int bucket = 0; bucket < NumBuckets; bucket++) flip_bucket_bit(0, bucket, 0);
  endtask

  task automatic clear_flipped();
    keys_on = 1'b0;
    idle_cycles(40);
    flipped.delete();
    flipped_copies.delete();
    keys_on = 1'b1;
  endtask

  // corrupt, run keys and a cover scan, repair
  task automatic corrupt_window(input bit stash);
    int reports_before = scrub_reports;
    int flagged_before = keys_flagged;
    keys_on = 1'b0;
    idle_cycles(40);
    if (stash) flip_stash_bit(3, 0);
    else flip_table0();
    keys_on = 1'b1;
    idle_cycles(400);
    check_cover(1'b0, 8, 32'h0a00_0000, StTableError);
    keys_on = 1'b0;
    idle_cycles(40);
    if (stash) flip_stash_bit(3, 0);
    else flip_table0();
    clear_flipped();
    if (scrub_reports == reports_before) $fatal(1, "no scrub report for the corruption");
    if (keys_flagged == flagged_before) $fatal(1, "no key flagged during the corruption");
    $display("scrub reports during the %s corruption: %0d", stash ? "stash" : "bucket",
             scrub_reports - reports_before);
  endtask

  // STIMULUS
  // The engine's package hash only picks prefixes that crowd a few buckets;
  // every outcome comes from the model.
  function automatic bit [AddrW-1:0] crowd_prefix(int table0_buckets, int table1_buckets);
    forever begin
      bit [AddrW-1:0] candidate = AddrW'($urandom());
      if (int'(pfx_hash0(candidate)) < table0_buckets
          && int'(pfx_hash1(candidate)) < table1_buckets
          && !model_label.exists(key_of(1'b0, 32, candidate)))
        return candidate;
    end
  endfunction

  function automatic int bucket_entries(int group);
    int count = 0;
    for (int table_sel = 0; table_sel < 2; table_sel++)
    for (int bucket = 0; bucket < NumBuckets; bucket++)
    for (int slot = 0; slot < SlotsPerBucket; slot++)
    if (m_row[group*2+table_sel][bucket][slot].label != 0) count++;
    return count;
  endfunction

  task automatic release_all(ref int labels[$]);
    while (labels.size() > 0) begin
      automatic int pick = $urandom_range(labels.size() - 1, 0);
      automatic int label = labels[pick];
      labels.delete(pick);
      release_label(label);
    end
  endtask

  // FILL
  task automatic test_fill();
    int labels[$];
    int label;
    int attempts = 0;
    int in_buckets;
    int stash_used = 0;
    esn_status_e status = StOk;
    while (status != StStashFull && attempts < 1000) begin
      automatic bit [AddrW-1:0] prefix = AddrW'($urandom());
      if (model_label.exists(key_of(1'b0, 32, prefix))) continue;
      attempts++;
      status = model_status(1'b0, 32, prefix);
      check_prefix(1'b0, 32, prefix);
      acquire(1'b0, 32, prefix, label);
      if (label != 0) labels.push_back(label);
    end
    in_buckets = bucket_entries(model_group(1'b0, 32));
    foreach (stash_taken[entry]) if (stash_taken[entry]) stash_used++;
    $display("fill at the first STASH_FULL: %0d of %0d bucket slots (%0.1f%%), %0d of %0d stash entries, %0d prefixes",
             in_buckets, 2 * NumBuckets * SlotsPerBucket,
             100.0 * in_buckets / (2 * NumBuckets * SlotsPerBucket), stash_used, StashDepth,
             labels.size());
    foreach (depth_seen[depth]) $display("placements with %0d moves: %0d", depth, depth_seen[depth]);
    if (status != StStashFull) $fatal(1, "the group never filled");
    if (in_buckets * 10 <= 9 * 2 * NumBuckets * SlotsPerBucket)
      $fatal(1, "bucket fill %0d at the first STASH_FULL is not above 90%%", in_buckets);
    release_all(labels);
    if (model_label.size() != 0 || model_free_stash() != 0) $fatal(1, "fill not released");
  endtask

  // DIRECTED PATHS
  // Prefixes on 4 x 8 buckets give short paths and a search that runs out of
  // nodes; on 16 x 32 buckets the search reaches its bound of 16 reads.
  task automatic test_paths();
    int labels[$];
    int label;
    int region[2][2] = '{'{4, 8}, '{16, 32}};
    int fills = 0;
    int phase = 0;
    bit bound_seen = 1'b0;
    while (phase < 2) begin
      automatic int full_seen = 0;
      fills++;
      stash_full_reads.delete();
      // STASH_FULL changes nothing, so further new prefixes are tried until
      // one search stops at the bound.
      while (full_seen < 4 || (phase == 1 && !bound_seen && full_seen < 64))
      begin
        automatic bit [AddrW-1:0] prefix = crowd_prefix(region[phase][0], region[phase][1]);
        automatic int held = labels.size();
        automatic int free_label = model_free_label();
        automatic esn_status_e status = model_status(1'b0, 32, prefix);
        check_prefix(1'b0, 32, prefix);
        acquire(1'b0, 32, prefix, label);
        if (label != 0) labels.push_back(label);
        if (status == StStashFull) begin
          full_seen++;
          if (stash_full_reads[$] == 16) bound_seen = 1'b1;
          if (labels.size() != held || model_free_label() != free_label)
            $fatal(1, "STASH_FULL took a label");
        end
      end
      $display("paths on %0d x %0d buckets: STASH_FULL after %p searched buckets",
               region[phase][0], region[phase][1], stash_full_reads);
      foreach (stash_full_reads[index]) begin
        if (phase == 0 && stash_full_reads[index] >= 16)
          $fatal(1, "small region search read %0d buckets", stash_full_reads[index]);
        if (stash_full_reads[index] == 16) bound_seen = 1'b1;
      end
      if (phase == 1 && !bound_seen) $fatal(1, "no search stopped at the bound of 16 reads");
      idle_cycles(100);
      cover_all();
      release_all(labels);
      if (replaced == 0) $fatal(1, "no stash entry moved back to a bucket");
      $display("stash entries moved back on release: %0d", replaced);
      // The small region is filled again until paths of one and of two
      // moves have both been seen.
      if (phase == 1 || (depth_seen.exists(1) && depth_seen.exists(2)) || fills >= 8) phase++;
    end
    foreach (depth_seen[depth]) $display("placements with %0d moves: %0d", depth, depth_seen[depth]);
    if (!depth_seen.exists(1) || !depth_seen.exists(2))
      $fatal(1, "no path of one and of two moves");
  endtask

  // PARITY RULE
  task automatic test_parity();
    int labels[$];
    int label;
    int first, neighbour, bad_entry, stash_label;
    int table_sel, bucket, slot;
    int unowned_table, unowned_bucket;
    bit [AddrW-1:0] first_prefix;

    // the first label is 1, so one flipped label bit reads 0
    first_prefix = crowd_prefix(2, 4);

    // A flipped prefix bit in a free slot of its table-1 bucket belongs to
    // no label, so the next write of that row zeroes it. The bucket has one
    // slot less meanwhile, so the prefix goes to table 0.
    unowned_table = 1;
    unowned_bucket = model_hash(first_prefix, 1);
    flip_bucket_bit(unowned_table, unowned_bucket, 3 * SlotBits + 20);
    acquire(1'b0, 32, first_prefix, first);
    if (first != 1) $fatal(1, "first label is %0d", first);
    table_sel = loc_table[first];
    bucket = loc_bucket[first];
    slot = loc_slot[first];
    flip_bucket_bit(table_sel, bucket, slot * SlotBits + 1);
    if (!bad_slot(m_row[table_sel][bucket][slot]) || m_row[table_sel][bucket][slot].label != 0)
      $fatal(1, "label flip did not give label 0 with bad parity");
    idle_cycles(200);

    // fill around it; the bad slot is neither taken, moved nor cleaned
    while (model_free_stash() >= 0) begin
      acquire(1'b0, 32, crowd_prefix(2, 4), label);
      if (label != 0) labels.push_back(label);
    end
    if (m_row[table_sel][bucket][slot] != v_row[table_sel][bucket][slot]
        || !bad_slot(v_row[table_sel][bucket][slot]))
      $fatal(1, "bad slot changed");
    if (unowned_cleared == 0 || bad_slot(v_row[unowned_table][unowned_bucket][3]))
      $fatal(1, "bad slot that no label owns was not zeroed");

    // release a neighbour in the same bucket; the bad slot is carried
    neighbour = 0;
    foreach (labels[index]) begin
      if (!loc_stash[labels[index]] && loc_table[labels[index]] == table_sel
          && loc_bucket[labels[index]] == bucket)
        neighbour = labels[index];
    end
    if (neighbour == 0) $fatal(1, "no neighbour in the damaged bucket");
    release_label(neighbour);
    foreach (labels[index]) if (labels[index] == neighbour) labels.delete(index);

    // a bad stash entry whose bucket frees up stays where it is
    bad_entry = -1;
    stash_label = 0;
    for (int entry = 0; entry < StashDepth && stash_label == 0; entry++) begin
      if (stash_taken[entry]) begin
        for (int side = 0; side < 2 && stash_label == 0; side++) begin
          automatic int home = model_hash(m_stash[entry].prefix, side);
          // no lower entry may claim the same bucket, so only parity keeps
          // this one from moving back
          automatic bit shadowed = 1'b0;
          for (int lower = 0; lower < entry; lower++)
          if (stash_taken[lower] && model_hash(m_stash[lower].prefix, side) == home) shadowed = 1'b1;
          if (!shadowed) foreach (labels[index]) begin
            automatic int held = labels[index];
            if (!loc_stash[held] && loc_table[held] == side && loc_bucket[held] == home
                && stash_label == 0) begin
              stash_label = held;
              bad_entry = entry;
            end
          end
        end
      end
    end
    if (stash_label == 0) $fatal(1, "no stash entry with a releasable bucket");
    flip_stash_bit(bad_entry, 0);
    begin
      automatic int replaced_before = replaced;
      automatic esn_pfx_stash_t kept = m_stash[bad_entry];
      release_label(stash_label);
      foreach (labels[index]) if (labels[index] == stash_label) labels.delete(index);
      if (!stash_taken[bad_entry] || u_pfx.stash_q[bad_entry] !== kept)
        $fatal(1, "bad stash entry %0d moved", bad_entry);
      $display("parity: bad stash entry %0d kept, %0d other entries moved back", bad_entry,
               replaced - replaced_before);
    end
    idle_cycles(300);
    cover_all();

    // the owner's release zeroes its own bad slot
    release_label(first);
    if (bad_slot(v_row[table_sel][bucket][slot])) $fatal(1, "owner release left the bad slot");
    flip_stash_bit(bad_entry, 0);
    idle_cycles(100);
    clear_flipped();
    if (keys_flagged == 0) $fatal(1, "no key was flagged");
    release_all(labels);
    if (model_label.size() != 0) $fatal(1, "parity test left labels");
  endtask

  // LABEL-TABLE REBUILD
  task automatic test_rebuild();
    int labels[$];
    int label, bucket_label, stash_label;
    bit [AddrW-1:0] bucket_prefix, stash_prefix;

    // one label in a bucket with three references, one in the stash
    while (!stash_taken[0]) begin
      automatic bit [AddrW-1:0] prefix = crowd_prefix(1, 1);
      acquire(1'b0, 32, prefix, label);
      labels.push_back(label);
    end
    bucket_label = labels[0];
    bucket_prefix = label_key[bucket_label][AddrW-1:0];
    stash_label = labels[labels.size()-1];
    stash_prefix = label_key[stash_label][AddrW-1:0];
    if (!loc_stash[stash_label] || loc_stash[bucket_label]) $fatal(1, "rebuild setup");
    repeat (2) begin
      acquire(1'b0, 32, bucket_prefix, label);
      labels.push_back(label);
    end

    // a good entry is not one bit away
    rebuild(bucket_label, 1'b0, 32, bucket_prefix, 3, StMismatch, "of a good entry");

    // one flipped bit anywhere in the entry
    for (int round = 0; round < 4; round++) begin
      // The wrong count differs in count bits 3 and 4, which the flipped bit
      // must not touch or the two errors would cancel to one.
      automatic int entry_bit = (round == 0) ? 0 : (round == 3) ? LabelEntryW - RefCountW
          : $urandom_range(LabelEntryW - RefCountW - 1, 1);
      flip_label_bit(bucket_label, entry_bit);
      // stale count two bits off, then a prefix that holds another label
      rebuild(bucket_label, 1'b0, 32, bucket_prefix, 3 ^ 24, StMismatch, "with a wrong count");
      rebuild(bucket_label, 1'b0, 32, stash_prefix, 3, StMismatch, "with another prefix");
      rebuild(bucket_label, 1'b0, 24, bucket_prefix, 3, StMismatch, "with an unknown length");
      rebuild(bucket_label, 1'b0, 32, bucket_prefix, 3, StOk, $sformatf("of bit %0d", entry_bit));
    end
    flip_label_bit(stash_label, LabelEntryW - 2);
    rebuild(stash_label, 1'b0, 32, stash_prefix, 1, StOk, "of a stash entry");

    // two flipped bits are refused and the entry still fails its release
    flip_label_bit(stash_label, 3);
    flip_label_bit(stash_label, 5);
    rebuild(stash_label, 1'b0, 32, stash_prefix, 1, StMismatch, "of two flipped bits");
    flip_label_bit(stash_label, 3);
    flip_label_bit(stash_label, 5);
    rebuild(model_free_label(), 1'b0, 32, stash_prefix, 1, StMismatch, "of a free label");

    // the rebuilt entries serve their releases
    release_all(labels);
    if (model_label.size() != 0) $fatal(1, "rebuild test left labels");
  endtask

  // The model copy follows a free stash entry that the block has zeroed.
  task automatic sync_free_stash();
    /* verilator unroll_disable */
    for (int entry = 0; entry < StashDepth; entry++) begin
      if (!stash_taken[entry] && u_pfx.stash_q[entry] === '0) begin
        v_stash[entry] = '0;
        m_stash[entry] = '0;
      end
    end
    count_bad();
  endtask

  // FREE STASH ENTRY
  // A flipped bit in a stash entry that no label uses flags every key and
  // fails every cover scan. The host's only commands in that state are
  // acquires that its cover scan refuses and undoes, and releases, so the
  // entry must be cleared by the block itself.
  task automatic test_free_stash();
    localparam int unsigned Rounds = 4;
    int labels[$];
    int label;
    int entry = StashDepth - 1;
    int flagged_before, checked_before;
    esn_pfx_stash_t seen;

    /* verilator unroll_disable */
    repeat (6) begin
      acquire(1'b0, 24, AddrW'($urandom()), label);
      labels.push_back(label);
    end
    if (model_free_stash() != 0) $fatal(1, "free stash setup: an entry is in use");

    // Keys are held off while the block may zero the entry, because the
    // model cannot say in which cycle that happens.
    keys_on = 1'b0;
    idle_cycles(40);
    free_heal_ok = 1'b1;
    flip_stash_bit(entry, 40);
    idle_cycles(300);
    /* verilator unroll_disable */
    for (int round = 0; round < Rounds; round++) begin
      automatic bit [AddrW-1:0] prefix = AddrW'($urandom());
      acquire(1'b0, 24, prefix, label);
      sync_free_stash();
      check_cover(1'b0, 24, prefix, (bad_entries > 0) ? StTableError : StOk);
      release_label(label);
    end
    release_all(labels);
    idle_cycles(2000);
    compare_stash();
    sync_free_stash();

    flagged_before = keys_flagged;
    checked_before = keys_checked;
    keys_on = 1'b1;
    idle_cycles(300);
    seen = u_pfx.stash_q[entry];
    $display("free stash: entry %0d reads %h after %0d acquires with their cover scans and 6 releases, %0d of the next %0d keys flagged",
             entry, seen, Rounds, keys_flagged - flagged_before,
             keys_flagged - flagged_before + keys_checked - checked_before);
    if (^seen)
      $fatal(1, "free stash entry %0d still reads bad with no label in use, so every key stays flagged until a reset",
             entry);
  endtask

  // BAD ENTRY ON A PATH
  // Prefixes are added to a crowded region until the next one needs a path
  // of moves. After the acquire's search and before its first move reads
  // the source bucket, a label bit of the moving entry flips, so that it
  // names another label in use. The entry must then neither move nor be
  // overwritten, and no other label's location may change.
  task automatic test_move_bad();
    int label;
    int group, leaf, source, source_slot, moving_label, other_label;
    int source_table, source_bucket, leaf_table, leaf_bucket;
    bit [AddrW-1:0] prefix;
    esn_pfx_slot_t bad;
    logic [LabelEntryW-1:0] other_before, other_after;
    esn_pm_sts_t sts;
    int faults = 0;

    forever begin
      esn_status_e status;
      prefix = crowd_prefix(4, 8);
      status = model_status(1'b0, 32, prefix);
      if (status == StOk && s_depth >= 1) break;
      acquire(1'b0, 32, prefix, label);
    end
    group = model_group(1'b0, 32);
    leaf = s_leaf;
    source = s_parent[leaf];
    source_slot = s_slot[leaf];
    source_table = group * 2 + s_table[source];
    source_bucket = s_bucket[source];
    leaf_table = group * 2 + s_table[leaf];
    leaf_bucket = s_bucket[leaf];
    moving_label = int'(m_row[source_table][source_bucket][source_slot].label);
    other_label = 0;
    /* verilator unroll_disable */
    for (int flip = 0; flip < LabelW && other_label == 0; flip++) begin
      automatic int candidate = moving_label ^ (1 << flip);
      if (candidate != 0 && label_used[candidate]) other_label = candidate;
    end
    if (other_label == 0) $fatal(1, "no label in use one bit from %0d", moving_label);
    other_before = label_row_read(other_label);
    $display("move_bad: path of %0d moves, label %0d moves from %0d/%0d slot %0d to %0d/%0d, flipped to read %0d",
             s_depth, moving_label, source_table, source_bucket, source_slot, leaf_table,
             leaf_bucket, other_label);

    keys_on = 1'b0;
    idle_cycles(40);
    model_off = 1'b1;
    any_report = 1'b1;
    seen_writes.delete();
    // The checker stops the run at the write that loses the moving label's
    // prefix, so it is held off here and the test lists every effect.
    $assertoff(0, u_pfxmgr.u_esn_pfxmgr_checker.a_entry_kept);
    fork
      pm_run(PmAcquire, 1'b0, 32, prefix, 0, 0, sts);
      begin
        @(posedge clk iff u_pfxmgr.move_start);
        @(negedge clk);
        flip_bucket_bit(source_table, source_bucket,
                        source_slot * SlotBits + 1 + $clog2(moving_label ^ other_label));
        bad = v_row[source_table][source_bucket][source_slot];
        $display("move_bad: flipped at cycle %0d, entry now label %0d prefix %h parity %0b", cycle,
                 bad.label, bad.prefix, bad.parity);
      end
    join
    idle_cycles(100);
    other_after = label_row_read(other_label);

    /* verilator unroll_disable */
    foreach (seen_writes[index]) begin
      automatic seen_write_t write = seen_writes[index];
      if (write.stash) continue;
      /* verilator unroll_disable */
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        automatic bit at_source = (write.table_sel == source_table)
            && (write.bucket == source_bucket) && (slot == source_slot);
        if (!at_source && write.row[slot] === bad) begin
          $display("FAULT: bad entry (label %0d, parity bad) written to %0d/%0d slot %0d",
                   bad.label, write.table_sel, write.bucket, slot);
          faults++;
        end
        if (at_source && write.row[slot] !== bad) begin
          $display("FAULT: bad entry at %0d/%0d slot %0d overwritten by label %0d",
                   source_table, source_bucket, source_slot, write.row[slot].label);
          faults++;
        end
      end
    end
    if (other_after !== other_before) begin
      $display("FAULT: label-table entry of label %0d changed from %h to %h, parity %0s",
               other_label, other_before, other_after, (^other_after) ? "bad" : "good");
      faults++;
    end
    $display("move_bad: acquire status %s, %0d bucket writes", sts.status.name(), seen_writes.size());

    // The moving label's prefix must still sit in some slot of the group,
    // as the bad entry or as a good copy, in the rows as the command left
    // them.
    begin
      automatic bit [KeyBits-1:0] key = label_key[moving_label];
      automatic bit present = 1'b0;
      esn_pm_sts_t found;
      /* verilator unroll_disable */
      for (int index = 0; index < 2 * NumBuckets; index++) begin
        automatic esn_pfx_row_t row = row_after(group * 2 + index / NumBuckets, index % NumBuckets);
        /* verilator unroll_disable */
        for (int slot = 0; slot < SlotsPerBucket; slot++)
          if (row[slot].prefix == key[AddrW-1:0]) present = 1'b1;
      end
      if (!present) begin
        $display("FAULT: prefix %h of label %0d is left in no bucket", key[AddrW-1:0], moving_label);
        faults++;
      end
      pm_run(PmCheck, 1'b0, 32, key[AddrW-1:0], 0, 0, found);
      $display("move_bad: a probe of that prefix now gives label %0d (fresh %0b)", found.label,
               found.fresh);
      // a cover scan reads every bucket and stash entry for parity
      pm_run(PmCover, 1'b0, 32, key[AddrW-1:0], 0, 0, found);
      $display("move_bad: cover scan after the acquire: %s", found.status.name());
    end

    // Every holder of the other label lets it go. Its entry must leave the
    // buckets with it, or keys of its prefix find the label after its reuse.
    begin
      automatic bit [KeyBits-1:0] key = label_key[other_label];
      esn_pm_sts_t found;
      /* verilator unroll_disable */
      for (int holder = 0; holder < label_count[other_label]; holder++)
        pm_run(PmRelease, 1'b0, 0, '0, other_label, 0, found);
      pm_run(PmCheck, 1'b0, 32, key[AddrW-1:0], 0, 0, found);
      if (found.label == LabelW'(other_label)) begin
        $display("FAULT: label %0d released %0d times, its whole count, but its prefix %h still probes as label %0d",
                 other_label, label_count[other_label], key[AddrW-1:0], found.label);
        faults++;
      end
    end
    if (faults != 0)
      $fatal(1, "a bucket entry that turned bad before its move was moved (%0d faults)", faults);
  endtask

  // LABEL ENTRY TURNING BAD BEFORE A RELEASE
  // The update engine reads a label's entry with the release check before a
  // modify or delete changes anything, and releases the label only after the
  // commit. When a location bit of the entry flips in between, the release
  // ends with TABLE_ERROR and the count keeps the released reference. The
  // rule table then holds one reference less than the entry, so the host's
  // REBUILD_LABEL, which takes its count from the rule table, must still
  // restore the entry.
  task automatic test_release_window();
    int label, again;
    bit [AddrW-1:0] prefix;
    esn_pm_sts_t sts;
    logic [LabelEntryW-1:0] stored_before, stored_after;

    prefix = AddrW'($urandom()) & mask_of(1'b0, 24);
    /* verilator unroll_disable */
    for (int round = 0; round < 2; round++) begin
      acquire(1'b0, 24, prefix, again);
      if (round == 0) label = again;
    end
    if (again != label || label_count[label] != 2) $fatal(1, "release window setup");

    pm_run(PmReleaseCheck, 1'b0, 0, '0, label, 0, sts);
    if (sts.status != StOk) $fatal(1, "release check of label %0d: %p", label, sts);
    label_flip = label;
    flip_label_bit(label, 8);
    stored_before = label_row_read(label);
    pm_run(PmRelease, 1'b0, 0, '0, label, 0, sts);
    $display("release_window: release of label %0d after the flip: %s", label, sts.status.name());
    stored_after = label_row_read(label);
    if (stored_after !== stored_before)
      $display("release_window: entry changed from %h to %h", stored_before, stored_after);

    // one rule still holds the prefix
    pm_run(PmRebuild, 1'b0, 24, prefix, label, 1, sts);
    $display("release_window: REBUILD_LABEL of label %0d with count 1: %s", label, sts.status.name());
    if (sts.status != StOk) begin
      pm_run(PmReleaseCheck, 1'b0, 0, '0, label, 0, sts);
      $fatal(1, "label %0d cannot be rebuilt from the rule count, and its release check still gives %s",
             label, sts.status.name());
    end
  endtask

  // BAD ENTRY AT A LATER MOVE
  // The entry of the second move of a path turns bad after the search. The
  // copy left by the first move is zeroed and no label is repointed.
  task automatic test_move_bad2();
    int label, faults = 0;
    int group, leaf, parent, grand, m1, m2, other_label, bit_index;
    int grand_table, grand_bucket, grand_slot, parent_table, parent_bucket, parent_slot;
    int leaf_table, leaf_bucket;
    bit [AddrW-1:0] prefix;
    esn_pfx_slot_t bad;
    esn_pfx_label_t loc;
    logic [LabelEntryW-1:0] other_before;
    logic [NumLabels-1:0] free_before;
    esn_pm_sts_t sts;

    forever begin
      esn_status_e status;
      prefix = crowd_prefix(4, 8);
      status = model_status(1'b0, 32, prefix);
      if (status == StOk && s_depth >= 2) break;
      acquire(1'b0, 32, prefix, label);
    end
    group = model_group(1'b0, 32);
    leaf = s_leaf;
    parent = s_parent[leaf];
    grand = s_parent[parent];
    leaf_table = group * 2 + s_table[leaf];
    leaf_bucket = s_bucket[leaf];
    parent_table = group * 2 + s_table[parent];
    parent_bucket = s_bucket[parent];
    parent_slot = s_slot[leaf];
    grand_table = group * 2 + s_table[grand];
    grand_bucket = s_bucket[grand];
    grand_slot = s_slot[parent];
    m1 = int'(m_row[parent_table][parent_bucket][parent_slot].label);
    m2 = int'(m_row[grand_table][grand_bucket][grand_slot].label);
    other_label = 0;
    bit_index = 0;
    for (int flip = 0; flip < LabelW && other_label == 0; flip++) begin
      automatic int candidate = m2 ^ (1 << flip);
      if (candidate != 0 && label_used[candidate]) begin
        other_label = candidate;
        bit_index = flip;
      end
    end
    $display("move_bad2: depth %0d, m1 %0d %0d/%0d.%0d -> %0d/%0d.%0d, m2 %0d at %0d/%0d.%0d, other %0d",
             s_depth, m1, parent_table, parent_bucket, parent_slot, leaf_table, leaf_bucket, s_free,
             m2, grand_table, grand_bucket, grand_slot, other_label);
    if (other_label != 0) other_before = label_row_read(other_label);

    keys_on = 1'b0;
    idle_cycles(40);
    model_off = 1'b1;
    any_report = 1'b1;
    seen_writes.delete();
    free_before = u_pfxmgr.label_free;
    fork
      pm_run(PmAcquire, 1'b0, 32, prefix, 0, 0, sts);
      begin
        @(posedge clk iff u_pfxmgr.take_next);
        @(negedge clk);
        flip_bucket_bit(grand_table, grand_bucket, grand_slot * SlotBits + 1 + bit_index);
        bad = v_row[grand_table][grand_bucket][grand_slot];
      end
    join
    idle_cycles(100);
    $display("move_bad2: status %s, %0d bucket writes", sts.status.name(), seen_writes.size());
    foreach (seen_writes[index]) $display("  write %0d/%0d", seen_writes[index].table_sel, seen_writes[index].bucket);
    if (sts.status != StTableError) begin $display("FAULT: status"); faults++; end
    if (u_pfxmgr.label_free !== free_before) begin $display("FAULT: free list changed"); faults++; end
    if (row_after(grand_table, grand_bucket)[grand_slot] !== bad) begin $display("FAULT: bad entry changed"); faults++; end
    foreach (seen_writes[index])
      for (int slot = 0; slot < SlotsPerBucket; slot++)
        if (seen_writes[index].row[slot] === bad) begin $display("FAULT: bad entry written"); faults++; end
    if (row_after(parent_table, parent_bucket)[parent_slot] !== '0) begin
      $display("FAULT: stale copy of %0d left at the parent: %h", m1, row_after(parent_table, parent_bucket)[parent_slot]);
      faults++;
    end
    if (row_after(leaf_table, leaf_bucket)[s_free].label != LabelW'(m1)) begin $display("FAULT: m1 not at the leaf"); faults++; end
    loc = esn_pfx_label_t'(label_row_read(m1));
    if (^loc || loc.table_sel != 1'(s_table[leaf]) || loc.bucket != BucketW'(leaf_bucket) || loc.slot != SlotW'(s_free)) begin
      $display("FAULT: m1 location %p", loc); faults++;
    end
    if (other_label != 0 && label_row_read(other_label) !== other_before) begin $display("FAULT: other label changed"); faults++; end
    if (row_after(leaf_table, leaf_bucket) !== v_row[leaf_table][leaf_bucket] && 0) ;
    // release every holder of m1, then its prefix must not probe as m1
    begin
      automatic bit [KeyBits-1:0] key = label_key[m1];
      esn_pm_sts_t found;
      for (int holder = 0; holder < label_count[m1]; holder++)
        pm_run(PmRelease, 1'b0, 0, '0, m1, 0, found);
      pm_run(PmCheck, 1'b0, 32, key[AddrW-1:0], 0, 0, found);
      $display("move_bad2: after releasing m1, its prefix probes as %0d", found.label);
      if (found.label == LabelW'(m1)) begin $display("FAULT: m1 still probes"); faults++; end
    end
    if (faults != 0) $fatal(1, "move_bad2: %0d faults", faults);
  endtask


  // LAST RELEASE OVER A BAD ENTRY
  // One rule holds the prefix, its release reads the entry bad and must not
  // free the label. REBUILD_LABEL with a count of 0 restores the entry, and
  // an acquire and release of the prefix then free the label.
  task automatic test_release_last();
    int label, again;
    bit [AddrW-1:0] prefix;
    esn_pm_sts_t sts;
    logic [LabelEntryW-1:0] stored;

    prefix = AddrW'($urandom()) & mask_of(1'b0, 24);
    acquire(1'b0, 24, prefix, label);
    if (label == 0 || label_count[label] != 1) $fatal(1, "release last setup");
    pm_run(PmReleaseCheck, 1'b0, 0, '0, label, 0, sts);
    if (sts.status != StOk) $fatal(1, "release check of label %0d: %p", label, sts);
    label_flip = label;
    flip_label_bit(label, 8);
    pm_run(PmRelease, 1'b0, 0, '0, label, 0, sts);
    stored = label_row_read(label);
    $display("release_last: release of label %0d: %s, entry %h", label, sts.status.name(), stored);
    if (sts.status != StTableError) $fatal(1, "release over a bad entry: %p", sts);
    pm_run(PmCheck, 1'b0, 24, prefix, 0, 0, sts);
    if (sts.label != LabelW'(label)) $fatal(1, "label %0d freed by a release over its bad entry", label);
    pm_run(PmRebuild, 1'b0, 24, prefix, label, 0, sts);
    $display("release_last: REBUILD_LABEL of label %0d with count 0: %s, entry %h", label,
             sts.status.name(), label_row_read(label));
    if (sts.status != StOk) $fatal(1, "label %0d not rebuilt with count 0", label);
    label_flip = 0;
    label_count[label] = 0;
    acquire(1'b0, 24, prefix, again);
    if (again != label) $fatal(1, "prefix acquired again as label %0d, expected %0d", again, label);
    release_label(label);
    pm_run(PmCheck, 1'b0, 24, prefix, 0, 0, sts);
    $display("release_last: after acquire and release the prefix probes as label %0d", sts.label);
    if (sts.label == LabelW'(label)) $fatal(1, "label %0d still held", label);
  endtask

  // LABEL-TABLE REPORT DROPS
  // The manager holds one label-table report until the pipeline advances. A
  // report that meets a different one there drops one of the two, and the
  // drop is counted. A command's report replaces a waiting one, and a scrub
  // report is dropped while one waits.
  task automatic report_check(input int label);
    esn_pm_sts_t sts;
    pm_run(PmReleaseCheck, 1'b0, 0, '0, label, 0, sts);
    if (sts.status != StTableError) $fatal(1, "release check of bad label %0d: %p", label, sts);
  endtask

  // Waits until the scrub has passed the rows, so that both are read after
  // their flips, then stops the pipeline as the idle slot of the last row
  // leaves stage 0.
  task automatic hold_after_scrub(input int first_row, input int last_row);
    while (scrub_row != (last_row + 8) % 512) @(negedge clk);
    flip_label_bit(first_row, 8);
    label_bad[first_row] = 1'b1;
    if (last_row != first_row) begin
      flip_label_bit(last_row, 8);
      label_bad[last_row] = 1'b1;
    end
    hold_after_row = last_row;
    while (!hold_adv) @(negedge clk);
    idle_cycles(8);
  endtask

  task automatic release_hold(input int expected_row, input string what);
    if (label_rows.size() != 0) $fatal(1, "%s: label report %0d while held", what, label_rows[0]);
    hold_adv = 1'b0;
    while (label_rows.size() == 0) @(negedge clk);
    if (label_rows[0] != expected_row)
      $fatal(1, "%s: first label report after the hold names %0d, expected %0d", what,
             label_rows[0], expected_row);
  endtask

  task automatic report_drop_case(input int drops_before, input int expected, input string what);
    if (label_drops - drops_before != expected)
      $fatal(1, "%s: %0d label report drops counted, expected %0d", what,
             label_drops - drops_before, expected);
    $display("report_drop: %s, %0d drop counted", what, label_drops - drops_before);
  endtask

  task automatic heal_labels();
    foreach (label_bad[label]) flip_label_bit(label, 8);
    idle_cycles(20);
    label_bad.delete();
    label_rows.delete();
  endtask

  task automatic test_report_drop();
    int labels[$];
    int label, drops_before;

    for (int index = 0; index < 4; index++) begin
      acquire(1'b0, 24, AddrW'(32'h0a00_0000 + (index << 8)), label);
      labels.push_back(label);
    end
    if (labels[1] != labels[0] + 1) $fatal(1, "labels %0d and %0d are not adjacent", labels[0], labels[1]);
    keys_on = 1'b0;
    stall_percent = 0;
    idle_cycles(40);

    // two refused commands, then the second again, which is a repeat
    hold_adv = 1'b1;
    idle_cycles(8);
    flip_label_bit(labels[0], 8);
    flip_label_bit(labels[1], 8);
    label_bad[labels[0]] = 1'b1;
    label_bad[labels[1]] = 1'b1;
    drops_before = label_drops;
    report_check(labels[0]);
    report_check(labels[1]);
    report_check(labels[1]);
    idle_cycles(4);
    report_drop_case(drops_before, 1, "two commands while held");
    release_hold(labels[1], "two commands");
    heal_labels();

    // a scrub report waits and a command's report replaces it
    hold_after_scrub(labels[2], labels[2]);
    flip_label_bit(labels[3], 8);
    label_bad[labels[3]] = 1'b1;
    label_rows.delete();
    drops_before = label_drops;
    report_check(labels[3]);
    idle_cycles(4);
    report_drop_case(drops_before, 1, "command over a scrub report");
    release_hold(labels[3], "command over a scrub report");
    heal_labels();

    // the scrub reports two adjacent rows on consecutive advances
    drops_before = label_drops;
    hold_after_scrub(labels[0], labels[1]);
    label_rows.delete();
    report_drop_case(drops_before, 1, "scrub report while one waits");
    release_hold(labels[0], "two scrub reports");
    heal_labels();

    // a scrub report equal to the command's waiting one is a repeat
    hold_after_scrub(labels[2], labels[2]);
    label_rows.delete();
    drops_before = label_drops;
    report_check(labels[2]);
    idle_cycles(4);
    report_drop_case(drops_before, 0, "command equal to the waiting scrub report");
    release_hold(labels[2], "equal reports");
    heal_labels();

    stall_percent = 20;
    keys_on = 1'b1;
    release_all(labels);
  endtask

  // DUAL LANES
  // Each lane reads its own copy of the buckets. A flip in one copy flags
  // only the keys of that copy's lane, the manager reads the good copy, and
  // a heal writes the good copy's slot to every copy.
  function automatic void model_heal(int table_index, int bucket, int named, output bit healed,
                                     output bit unhealed);
    healed   = 1'b0;
    unhealed = 1'b0;
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      int good = -1;
      bit any_bad = 1'b0;
      for (int copy = 0; copy < NumCopies; copy++) begin
        if (bad_slot(c_row[copy][table_index][bucket][slot])) any_bad = 1'b1;
        else if (good < 0) good = copy;
      end
      if (good >= 0 && any_bad) healed = 1'b1;
      if (good >= 0)
        for (int copy = 0; copy < NumCopies; copy++)
        c_row[copy][table_index][bucket][slot] = c_row[good][table_index][bucket][slot];
      if (slot == named && good < 0) unhealed = 1'b1;
    end
    count_bad();
  endfunction

  // sends a heal read and write at the target, keys held off
  task automatic heal_run(input esn_table_e table_id, input int table_index, input int bucket,
                          input int slot, output bit seen, output esn_heal_sts_t sts);
    int statuses = heal_seen.size();
    keys_on = 1'b0;
    idle_cycles(40);
    update_repair_target = '0;
    update_repair_target.table_id = table_id;
    update_repair_target.part = ErrPartW'(slot);
    update_repair_target.row = ErrRowW'(table_index * NumBuckets + bucket);
    heal_pending = 0;
    while (heal_pending >= 0) @(negedge clk);
    idle_cycles(40);
    seen = (heal_seen.size() != statuses);
    sts = seen ? heal_seen[$] : '0;
    if (heal_seen.size() > statuses + 1)
      $fatal(1, "%0d heal statuses for one heal", heal_seen.size() - statuses);
    keys_on = 1'b1;
  endtask

  task automatic heal_expect(input int table_index, input int bucket, input int slot,
                             input string what);
    bit seen, healed, unhealed;
    esn_heal_sts_t sts;
    model_heal(table_index, bucket, slot, healed, unhealed);
    heal_run(TblSipBucket, table_index, bucket, slot, seen, sts);
    $display("dual: heal %s of %0d/%0d slot %0d: %p", what, table_index, bucket, slot, sts);
    if (!seen || sts.healed !== healed || sts.unhealed !== unhealed)
      $fatal(1, "heal %s: status %p (seen %0b), expected healed %0b unhealed %0b", what, sts, seen,
             healed, unhealed);
    compare_copies(table_index, bucket, {"heal ", what});
  endtask

  task automatic keys_window(input int cycles, input string what, input int flag_lane);
    int flagged_0 = keys_flagged;
    int flagged_1 = lane_flagged;
    int checked_1 = lane_checked;
    int crossed = lane_cross;
    keys_on = 1'b1;
    idle_cycles(cycles);
    keys_on = 1'b0;
    idle_cycles(40);
    $display("dual: %s: lane 0 flagged %0d, lane 1 flagged %0d, lane 1 checked %0d (%0d over copy 0's bad row)",
             what, keys_flagged - flagged_0, lane_flagged - flagged_1, lane_checked - checked_1,
             lane_cross - crossed);
    if ((flag_lane == 0) != (keys_flagged != flagged_0))
      $fatal(1, "%s: lane 0 flagged %0d keys", what, keys_flagged - flagged_0);
    if ((flag_lane == 1) != (lane_flagged != flagged_1))
      $fatal(1, "%s: lane 1 flagged %0d keys", what, lane_flagged - flagged_1);
    if (lane_checked == checked_1) $fatal(1, "%s: no lane 1 key checked", what);
    if (flag_lane == 0 && lane_cross == crossed)
      $fatal(1, "%s: no lane 1 key read the row that is bad in copy 0", what);
  endtask

  task automatic test_dual();
    int labels[$];
    int crowd[$];
    int label, table_index, bucket, slot, reports_before;
    bit seen;
    esn_heal_sts_t sts;

    if (NumCopies != 2) $fatal(1, "the dual test needs the dual-lane build");
    for (int index = 0; index < 12; index++) begin
      acquire(1'b0, 24, AddrW'($urandom()), label);
      labels.push_back(label);
    end
    // three prefixes of one bucket pair, the first and third in one row
    for (int index = 0; index < 3; index++) begin
      acquire(1'b0, 32, crowd_prefix(1, 1), label);
      crowd.push_back(label);
    end
    if (loc_stash[crowd[0]] || loc_table[crowd[2]] != loc_table[crowd[0]]
        || loc_bucket[crowd[2]] != loc_bucket[crowd[0]])
      $fatal(1, "dual setup: labels %0d and %0d do not share a row", crowd[0], crowd[2]);
    table_index = loc_group[crowd[0]] * 2 + loc_table[crowd[0]];
    bucket = loc_bucket[crowd[0]];
    slot = loc_slot[crowd[0]];

    // two lanes, no error
    keys_window(600, "clean", -1);

    // a prefix bit of one slot in copy 0
    reports_before = scrub_reports;
    flip_copy_bit(0, table_index, bucket, slot * SlotBits + LabelW + 3);
    keys_window(800, "copy 0 bad", 0);
    if (scrub_reports == reports_before || copy_reports != 0)
      $fatal(1, "copy 0 bad: %0d reports, %0d of copy 1", scrub_reports - reports_before,
             copy_reports);

    // The release of the row's other label reads the row from the good copy
    // and writes it to both.
    release_label(crowd[2]);
    crowd.delete(2);
    compare_copies(table_index, bucket, "release over a slot bad in copy 0");
    clear_flipped();
    keys_window(300, "after the release", -1);

    // heal of a slot bad in copy 0, then of one bad in copy 1
    flip_copy_bit(0, table_index, bucket, slot * SlotBits + 1);
    keys_window(400, "copy 0 bad again", 0);
    heal_expect(table_index, bucket, slot, "copy 0 bad");
    clear_flipped();
    keys_window(300, "after the heal", -1);
    reports_before = copy_reports;
    flip_copy_bit(1, table_index, bucket, slot * SlotBits + LabelW + 7);
    keys_window(400, "copy 1 bad", 1);
    if (copy_reports == reports_before) $fatal(1, "copy 1 bad: no report of copy 1");
    heal_expect(table_index, bucket, slot, "copy 1 bad");
    clear_flipped();
    keys_window(300, "after the second heal", -1);

    // a slot bad in both copies stays, and another engine's target is left
    flip_bucket_bit(table_index, bucket, slot * SlotBits + 4);
    heal_expect(table_index, bucket, slot, "both copies bad");
    heal_run(TblDipBucket, table_index, bucket, slot, seen, sts);
    if (seen) $fatal(1, "heal of the other engine's buckets gave status %p", sts);
    compare_copies(table_index, bucket, "heal of the other engine");
    flip_bucket_bit(table_index, bucket, slot * SlotBits + 4);
    clear_flipped();
    keys_window(300, "after both copies were restored", -1);

    release_all(crowd);
    release_all(labels);
    if (model_label.size() != 0) $fatal(1, "dual test left labels");
    $display("dual: lane 1 keys checked %0d, flagged %0d, copy 1 reports %0d", lane_checked,
             lane_flagged, copy_reports);
  endtask

  // MAIN SCENARIO
  task automatic test_main();
    int labels[$];
    int label;
    esn_pm_sts_t sts;

    // an idle op finishes at once and changes nothing
    pm_run(PmIdle, 1'b0, 8, 32'h0a00_0000, 0, 0, sts);
    if (sts.status != StOk || sts.label != '0 || sts.fresh) $fatal(1, "idle op: %p", sts);

    // nested IPv4
    check_prefix(1'b0, 8, 32'h0a00_0000);
    acquire(1'b0, 8, 32'h0a00_0000, label);
    labels.push_back(label);
    acquire(1'b0, 16, 32'h0a01_0000, label);
    labels.push_back(label);
    acquire(1'b0, 24, 32'h0a01_0200, label);
    labels.push_back(label);
    check_prefix(1'b0, 16, 32'h0a01_0000);
    acquire(1'b0, 16, 32'h0a01_0000, label);
    labels.push_back(label);
    acquire(1'b0, 32, 32'h0a01_0203, label);
    labels.push_back(label);

    // IPv6
    acquire(1'b1, 48, 128'h2001_0db8_0001_0000_0000_0000_0000_0000, label);
    labels.push_back(label);
    acquire(1'b1, 64, 128'h2001_0db8_0001_0002_0000_0000_0000_0000, label);
    labels.push_back(label);
    acquire(1'b1, 128, 128'h2001_0db8_0001_0002_0000_0000_0000_0001, label);
    labels.push_back(label);

    // zero prefixes and /0
    check_prefix(1'b0, 0, '0);
    acquire(1'b0, 0, '0, label);
    acquire(1'b0, 24, 32'h0000_0000, label);
    labels.push_back(label);
    acquire(1'b1, 16, '0, label);
    labels.push_back(label);
    idle_cycles(300);
    cover_all();

    // crowded bucket pair: no path exists, so the stash fills
    begin
      automatic bit [AddrW-1:0] base = AddrW'(32'h0a01_0200);
      automatic logic [BucketW-1:0] h0 = pfx_hash0(base);
      automatic logic [BucketW-1:0] h1 = pfx_hash1(base);
      automatic int found = 0;
      for (
          int value = 0; value < (1 << 24) && found < 2 * SlotsPerBucket + StashDepth + 2; value++
      ) begin
        automatic bit [AddrW-1:0] candidate = AddrW'(value) << 8;
        if (candidate != base && pfx_hash0(candidate) == h0 && pfx_hash1(candidate) == h1) begin
          check_prefix(1'b0, 24, candidate);
          acquire(1'b0, 24, candidate, label);
          if (label != 0) labels.push_back(label);
          found++;
        end
      end
      if (model_free_stash() >= 0)
        $fatal(1, "crowded group did not fill the stash (%0d found)", found);
    end
    idle_cycles(300);
    cover_all();

    // parity errors in every bucket of group 0 table 0, then in a stash entry
    corrupt_window(1'b0);
    corrupt_window(1'b1);

    // A parity error in a label table row is reported by its release, which
    // still counts down and keeps the entry flagged. The reference is then
    // taken back, so the rest of the scenario is unchanged.
    begin
      automatic bit [KeyBits-1:0] key = label_key[labels[0]];
      automatic logic [LabelEntryW-1:0] expected;
      automatic int again;
      label_flip = labels[0];
      flip_label_row(label_flip);
      pm_run(PmRelease, 1'b0, 0, '0, label_flip, 0, sts);
      if (sts.status != StTableError) $fatal(1, "release over a bad label row: %p", sts);
      idle_cycles(20);
      if (label_reports != 1) $fatal(1, "%0d label table reports, expected 1", label_reports);
      label_count[label_flip]--;
      expected = model_label_entry(label_flip) ^ LabelEntryW'(1);
      if (label_row_read(label_flip) !== expected)
        $fatal(1, "label %0d reads %h after a release over its bad row, expected %h", label_flip,
               label_row_read(label_flip), expected);
      flip_label_row(label_flip);
      label_flip = 0;
      acquire(key[KeyBits-1], int'(key[AddrW+:PfxLenW]), key[AddrW-1:0], again);
      if (again != labels[0]) $fatal(1, "label %0d taken back as %0d", labels[0], again);
    end

    // release the crowd, then the rest
    while (labels.size() > 9) begin
      release_label(labels.pop_back());
    end

    // A free label's row is zero from its last release. A second release
    // must not read it, so a bad bit there is neither reported nor a failure.
    begin
      automatic int free_label = labels.pop_back();
      release_label(free_label);
      flip_label_row(free_label);
      release_label(free_label);
      idle_cycles(20);
      flip_label_row(free_label);
    end
    idle_cycles(100);
    cover_all();
    release_label(labels[1]);
    labels.delete(1);
    idle_cycles(100);
    cover_all();

    // groups full
    for (int length = 1; length <= 32; length++) begin
      automatic bit [AddrW-1:0] prefix = AddrW'(32'hc0a8_0000 + $urandom());
      check_prefix(1'b0, length, prefix);
      acquire(1'b0, length, prefix, label);
      if (label != 0) labels.push_back(label);
    end
    cover_all();
    while (labels.size() > 0) release_label(labels.pop_back());
    foreach (group_valid[group]) if (group_valid[group]) $fatal(1, "group %0d left in use", group);
    idle_cycles(100);

    // labels full
    begin
      // Three lengths leave one group free for the new-length case below.
      automatic int lengths[3] = '{8, 16, 24};
      automatic int attempts = 0;
      while (model_free_label() != 0 && attempts < 2000) begin
        automatic int length = lengths[$urandom_range(2, 0)];
        automatic bit [AddrW-1:0] prefix = AddrW'($urandom());
        attempts++;
        acquire(1'b0, length, prefix, label);
        if (label != 0) labels.push_back(label);
      end
      $display("labels phase: %0d attempts, %0d labels held, next free label %0d", attempts,
               model_label.size(), model_free_label());
      begin
        automatic bit [AddrW-1:0] spare = AddrW'(32'h1234_5600);
        while (model_label.exists(key_of(1'b0, 24, spare))) spare += 256;
        check_prefix(1'b0, 24, spare);
        acquire(1'b0, 24, spare, label);
      end
      if (label != 0) $fatal(1, "label granted past the last one");
      check_prefix(1'b0, 12, 32'h5a50_0000);
      acquire(1'b0, 12, 32'h5a50_0000, label);
      if (label != 0) $fatal(1, "new length granted a label past the last one");
      cover_all();
      while (labels.size() > 0) release_label(labels.pop_back());
      check_cover(1'b0, 0, '0, StOk);
    end

    // one prefix in every rule of the full build
    // The count reaches 1024 here even in the reduced build, so its top bit is
    // set and the label row parity must cover it.
    begin
      automatic int unsigned shares = 1024;
      for (int index = 0; index < shares; index++) begin
        acquire(1'b0, 20, 32'hac10_0000, label);
      end
      if (label == 0 || label_count[label] != shares) $fatal(1, "shared prefix not counted");
      repeat (shares) release_label(label);
      if (model_label.size() != 0) $fatal(1, "shared prefix still held");
    end

    foreach (status_seen[code])
    $display("check and acquire status %s: %0d", code.name(), status_seen[code]);
    if (!status_seen.exists(
            StGroupsFull
        ) || !status_seen.exists(
            StLabelsFull
        ) || !status_seen.exists(
            StStashFull
        ))
      $fatal(1, "a full status was never reached");
  endtask

  // SCENARIO
  initial begin
    string test_name;
    test_name = "main";
    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("test=%s", test_name)) begin
    end
    void'($urandom(seed));
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      for (int bucket = 0; bucket < NumBuckets; bucket++) begin
        m_row[table_index][bucket] = '0;
        v_row[table_index][bucket] = '0;
      end
    end
    for (int copy = 0; copy < NumCopies; copy++)
    for (int table_index = 0; table_index < NumTables; table_index++)
    for (int bucket = 0; bucket < NumBuckets; bucket++) c_row[copy][table_index][bucket] = '0;
    update_repair_target = '0;
    foreach (m_stash[entry]) begin
      m_stash[entry] = '0;
      v_stash[entry] = '0;
    end
    update_pfxmgr_cmd = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (NumStages + 256 + 4) @(negedge clk);
    init_done = 1'b1;
    idle_cycles(20);

    case (test_name)
      "main": test_main();
      "fill": test_fill();
      "paths": test_paths();
      "parity": test_parity();
      "rebuild": test_rebuild();
      "free_stash": test_free_stash();
      "move_bad": test_move_bad();
      "release_window": test_release_window();
      "release_last": test_release_last();
      "move_bad2": test_move_bad2();
      "report_drop": test_report_drop();
      "dual": test_dual();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    idle_cycles(200);
    $display("keys checked: %0d, flagged: %0d, cycles: %0d", keys_checked, keys_flagged, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
