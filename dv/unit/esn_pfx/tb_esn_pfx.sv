// Unit testbench of one prefix engine with its manager.
module tb_esn_pfx;
  import esn_pkg::*;
  import esn_pfx_pkg::*;

  localparam int unsigned Engine = 0;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned KeyBits = 1 + PfxLenW + AddrW;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic intake_adv;
  esn_slot_t [NumStages-1:0] intake_slot;
  esn_key_t intake_key_s0;
  logic [LabelW-1:0] pfx_bvmem_label_s5;
  logic pfx_resolve_error_s4;
  esn_err_rpt_t pfx_scrub_err, pfxmgr_scrub_err;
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
      .pfxmgr_scrub_err   (pfxmgr_scrub_err)
  );

  // REFERENCE MODEL
  // Labelled prefixes are keyed by {ipv6, length, prefix}. Placement is
  // modelled with the specified hashes so the stash and its overflow can be
  // predicted.
  int model_label[bit [KeyBits-1:0]];
  int label_count[NumLabels];
  bit [KeyBits-1:0] label_key[NumLabels];
  bit label_used[NumLabels];
  int label_where[NumLabels];  // bucket index {group, table, bucket}, or -1 - entry for the stash
  int bucket_fill[NumGroups*2*NumBuckets];
  bit stash_taken[StashDepth];
  bit group_valid[NumGroups];
  bit group_ipv6[NumGroups];
  int group_length[NumGroups];
  int group_entries[NumGroups];

  function automatic bit [AddrW-1:0] mask_of(bit ipv6, int length);
    bit [AddrW-1:0] mask = '0;
    int top = ipv6 ? AddrW : Ipv4W;
    for (int bit_index = top - length; bit_index < top; bit_index++) mask[bit_index] = 1'b1;
    return mask;
  endfunction

  function automatic bit [KeyBits-1:0] key_of(bit ipv6, int length, bit [AddrW-1:0] prefix);
    return {ipv6, PfxLenW'(length), prefix & mask_of(ipv6, length)};
  endfunction

  // Bit-serial form of the specified hash rows.
  function automatic int model_hash(bit [AddrW-1:0] value, int table_sel);
    int result = 0;
    for (int out = 0; out < BucketW; out++) begin
      bit acc = 1'b0;
      for (int bit_index = 0; bit_index < AddrW; bit_index++) begin
        if (value[bit_index])
          acc ^= table_sel ? HashRows1[out][bit_index] : HashRows0[out][bit_index];
      end
      result |= int'(acc) << out;
    end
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

  // expected outcome of a check or an acquire of a new prefix
  function automatic esn_status_e model_status(bit ipv6, int length, bit [AddrW-1:0] prefix);
    int group;
    if (length == 0 || model_label.exists(key_of(ipv6, length, prefix))) return StOk;
    group = model_group(ipv6, length);
    if (group < 0 && model_free_group() < 0) return StGroupsFull;
    if (model_free_label() == 0) return StLabelsFull;
    if (group >= 0) begin
      bit [AddrW-1:0] masked = prefix & mask_of(ipv6, length);
      int fill0 = bucket_fill[(group*2+0)*NumBuckets+model_hash(masked, 0)];
      int fill1 = bucket_fill[(group*2+1)*NumBuckets+model_hash(masked, 1)];
      if (fill0 == SlotsPerBucket && fill1 == SlotsPerBucket && model_free_stash() < 0)
        return StStashFull;
    end
    return StOk;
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
  bit flip_active = 1'b0;  // bucket reads return bad parity
  bit report_window = 1'b0;  // reports of reads made while flip_active may arrive
  bit stash_flip = 1'b0;  // the corruption is in stash entry 3, not in the buckets
  int label_flip = 0;  // label whose label table row is corrupted
  int scrub_reports = 0;
  int label_reports = 0;
  int keys_checked = 0;
  int scrub_row = 0;
  logic adv_q;
  logic grant_roll_q;
  bit [AddrW-1:0] tb_addr[NumStages];
  bit tb_ipv6[NumStages];
  int tb_label[NumStages];
  bit tb_error[NumStages];

  // pending model change of the running command, applied when its write leaves stage 2
  bit pending_valid = 1'b0;
  bit pending_add;
  int pending_label;
  bit [KeyBits-1:0] pending_key;

  // row copy order of the running command
  int copy_state = 0;  // 0 none, 1 read seen, 2 write seen, 3 entry written
  int copy_ancestor, copy_label;

  assign intake_adv = adv_q;
  assign update_pfxmgr_grant = intake_adv && init_done && pfxmgr_update_req.valid
      && (intake_slot[0].kind != SlotUpdate) && grant_roll_q;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      adv_q <= !init_done || ($urandom_range(99, 0) >= stall_percent);

      // checks at stage 4 and 5
      if (intake_slot[StageLongest].kind == SlotKey) begin
        if (pfx_resolve_error_s4 !== tb_error[StageLongest])
          $fatal(
              1, "key error flag %0b, expected %0b", pfx_resolve_error_s4, tb_error[StageLongest]
          );
      end else if (pfx_resolve_error_s4 !== 1'b0) begin
        $fatal(1, "error flag on a slot that is not a key");
      end
      if (intake_slot[StageStrideRead].kind == SlotKey) begin
        if (pfx_bvmem_label_s5 !== LabelW'(tb_label[StageStrideRead]))
          $fatal(
              1,
              "key %h ipv6 %0b label %0d, expected %0d",
              tb_addr[StageStrideRead],
              tb_ipv6[StageStrideRead],
              pfx_bvmem_label_s5,
              tb_label[StageStrideRead]
          );
        if (intake_adv) keys_checked++;
      end

      // scrub reports
      if (pfx_scrub_err.valid) begin
        if (!intake_adv || !(intake_slot[StageBucketCheck].kind inside {SlotKey, SlotIdle}))
          $fatal(1, "scrub report outside an advancing key or idle slot");
        if (!report_window) $fatal(1, "unexpected scrub report %p", pfx_scrub_err);
        if (stash_flip) begin
          if (pfx_scrub_err.table_id != TblSipStash || pfx_scrub_err.row != 3)
            $fatal(1, "scrub report %p does not name stash entry 3", pfx_scrub_err);
        end else if (pfx_scrub_err.table_id != TblSipBucket || pfx_scrub_err.part != 0
            || pfx_scrub_err.row[ErrRowW-1:BucketW] != 0)
          $fatal(1, "scrub report %p does not name group 0 table 0 slot 0", pfx_scrub_err);
        if (!stash_flip && intake_slot[StageBucketCheck].kind == SlotIdle
            && pfx_scrub_err.row[BucketW-1:0] != intake_slot[StageBucketCheck].arg[BucketW-1:0])
          $fatal(1, "scrub report %p is not the idle slot's bucket", pfx_scrub_err);
        scrub_reports++;
      end
      if (pfxmgr_scrub_err.valid) begin
        if (!intake_adv || label_flip == 0 || pfxmgr_scrub_err.table_id != TblSipLabelTab
            || pfxmgr_scrub_err.row != ErrRowW'(label_flip))
          $fatal(1, "unexpected label table report %p", pfxmgr_scrub_err);
        label_reports++;
      end

      if (adv_q) begin
        esn_slot_t next_slot;
        bit [AddrW-1:0] key_addr;
        bit key_ipv6;

        // the running command's write becomes visible as it leaves stage 2
        if (slot_is(intake_slot[StageBucketRead], UopPfxWrite)) begin
          if (copy_state == 2) copy_state = 3;
          if (pending_valid) begin
            if (pending_add) model_label[pending_key] = pending_label;
            else model_label.delete(pending_key);
            pending_valid = 1'b0;
          end
        end
        if (slot_is(intake_slot[StageStrideRead], UopRowRead)) begin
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
        if (slot_is(intake_slot[StageStrideRead], UopRowWrite)) begin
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
          tb_error[StageBucketCheck] <= flip_active;
        end

        // new slot
        next_slot = '0;
        next_slot.parity = !intake_slot[0].parity;
        pick_key(key_ipv6, key_addr);
        if (!init_done) begin
          next_slot.kind = SlotInit;
          next_slot.arg  = SlotArgW'(init_count);
          init_count++;
        end else if (update_pfxmgr_grant) begin
          next_slot.kind = SlotUpdate;
          next_slot.uop = pfxmgr_update_req.uop;
          next_slot.engine = pfxmgr_update_req.engine;
          next_slot.arg = pfxmgr_update_req.arg;
        end else if (keys_on && $urandom_range(99, 0) < key_percent) begin
          next_slot.kind = SlotKey;
          intake_key_s0 <= '0;
          intake_key_s0.key_type <= key_ipv6;
          intake_key_s0.sip <= key_addr;
          intake_key_s0.dip <= ~key_addr;
          tb_addr[0] <= key_addr;
          tb_ipv6[0] <= key_ipv6;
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

  // COMMANDS
  task automatic pm_run(input esn_pm_op_e op, input bit ipv6, input int length,
                        input bit [AddrW-1:0] prefix, input int label, output esn_pm_sts_t sts);
    @(negedge clk);
    update_pfxmgr_cmd = '0;
    update_pfxmgr_cmd.start = 1'b1;
    update_pfxmgr_cmd.op = op;
    update_pfxmgr_cmd.ipv6 = ipv6;
    update_pfxmgr_cmd.length = PfxLenW'(length);
    update_pfxmgr_cmd.prefix = prefix & mask_of(ipv6, length);
    update_pfxmgr_cmd.label = LabelW'(label);
    @(negedge clk);
    update_pfxmgr_cmd.start = 1'b0;
    while (!pfxmgr_update_sts.done) @(negedge clk);
    sts = pfxmgr_update_sts;
  endtask

  task automatic check_prefix(input bit ipv6, input int length, input bit [AddrW-1:0] prefix);
    esn_pm_sts_t sts;
    esn_status_e expected = model_status(ipv6, length, prefix);
    bit [KeyBits-1:0] key = key_of(ipv6, length, prefix);
    bit exists = (length > 0) && model_label.exists(key);
    pm_run(PmCheck, ipv6, length, prefix, 0, sts);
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
  endtask

  task automatic acquire(input bit ipv6, input int length, input bit [AddrW-1:0] prefix,
                         output int label);
    esn_pm_sts_t sts;
    esn_status_e expected = model_status(ipv6, length, prefix);
    bit [KeyBits-1:0] key = key_of(ipv6, length, prefix);
    bit exists = (length > 0) && model_label.exists(key);
    int expected_label = 0;
    int group, where;
    if (length > 0 && exists) expected_label = model_label[key];
    if (length > 0 && !exists && expected == StOk) begin
      bit [AddrW-1:0] masked = prefix & mask_of(ipv6, length);
      int bucket0, bucket1;
      expected_label = model_free_label();
      group = model_group(ipv6, length);
      if (group < 0) begin
        group = model_free_group();
        group_valid[group] = 1'b1;
        group_ipv6[group] = ipv6;
        group_length[group] = length;
      end
      bucket0 = (group * 2 + 0) * NumBuckets + model_hash(masked, 0);
      bucket1 = (group * 2 + 1) * NumBuckets + model_hash(masked, 1);
      if (bucket_fill[bucket0] < SlotsPerBucket || bucket_fill[bucket1] < SlotsPerBucket) begin
        // the emptier bucket, table 0 on a tie
        where = (bucket_fill[bucket1] < bucket_fill[bucket0]) ? bucket1 : bucket0;
        bucket_fill[where]++;
      end else begin
        where = -1 - model_free_stash();
        stash_taken[-1-where] = 1'b1;
      end
      group_entries[group]++;
      label_used[expected_label] = 1'b1;
      label_key[expected_label] = key;
      label_where[expected_label] = where;
      copy_ancestor = model_ancestor(ipv6, length, prefix);
      copy_label = expected_label;
      copy_state = 0;
      pending_valid = 1'b1;
      pending_add = 1'b1;
      pending_key = key;
      pending_label = expected_label;
    end
    pm_run(PmAcquire, ipv6, length, prefix, 0, sts);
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
    if (pending_valid) $fatal(1, "acquire finished before its entry was written");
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
    if (last) begin
      pending_valid = 1'b1;
      pending_add   = 1'b0;
      pending_key   = label_key[label];
    end
    pm_run(PmRelease, 1'b0, 0, '0, label, sts);
    if (sts.status != StOk) $fatal(1, "release %0d: %p", label, sts);
    if (pending_valid)
      $fatal(1, "release of %0d finished before its entry was cleared: %p", label, sts);
    if (label != 0 && label_count[label] > 0) begin
      label_count[label]--;
      if (last) begin
        int where = label_where[label];
        int group = -1;
        for (int index = 0; index < NumGroups; index++) begin
          if (group_valid[index] && group_ipv6[index] == label_key[label][KeyBits-1]
              && group_length[index] == int'(label_key[label][AddrW+:PfxLenW]))
            group = index;
        end
        if (where >= 0) bucket_fill[where]--;
        else stash_taken[-1-where] = 1'b0;
        label_used[label] = 1'b0;
        group_entries[group]--;
        if (group_entries[group] == 0) group_valid[group] = 1'b0;
      end
    end
  endtask

  task automatic check_cover(input bit ipv6, input int length, input bit [AddrW-1:0] prefix,
                             input esn_status_e expected_status);
    esn_pm_sts_t sts;
    bit [NumLabels-1:0] expected = '0;
    bit [AddrW-1:0] mask = mask_of(ipv6, length);
    pm_run(PmCover, ipv6, length, prefix, 0, sts);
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
    check_cover(1'b0, 0, '0, StOk);
    foreach (label_used[label]) begin
      if (label_used[label] && $urandom_range(3, 0) == 0) begin
        bit [KeyBits-1:0] key = label_key[label];
        int length = int'(key[AddrW+:PfxLenW]);
        check_cover(key[KeyBits-1], length, key[AddrW-1:0], StOk);
        if (length > 4) check_cover(key[KeyBits-1], length - 4, key[AddrW-1:0], StOk);
      end
    end
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic flip_table0();
    for (int bucket = 0; bucket < NumBuckets; bucket++) begin
      u_pfx.g_table[0].u_bucket_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_32x46.u_macro
          .mem[bucket][0] ^= 1'b1;
    end
  endtask

  task automatic flip_stash3();
    u_pfx.stash_q[3][0] = !u_pfx.stash_q[3][0];
  endtask

  task automatic flip_label_row(input int label);
    u_pfxmgr.u_label_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_512x8.u_macro.mem[label][0] ^= 1'b1;
  endtask

  // corrupt, run keys and a cover scan, repair
  task automatic corrupt_window(input bit stash);
    int reports_before = scrub_reports;
    keys_on = 1'b0;
    idle_cycles(40);
    stash_flip = stash;
    if (stash) flip_stash3();
    else flip_table0();
    flip_active = 1'b1;
    report_window = 1'b1;
    keys_on = 1'b1;
    idle_cycles(400);
    check_cover(1'b0, 8, 32'h0a00_0000, StTableError);
    keys_on = 1'b0;
    idle_cycles(40);
    if (stash) flip_stash3();
    else flip_table0();
    flip_active = 1'b0;
    idle_cycles(40);
    report_window = 1'b0;
    keys_on = 1'b1;
    if (scrub_reports == reports_before) $fatal(1, "no scrub report for the corruption");
    $display("scrub reports during the %s corruption: %0d", stash ? "stash" : "bucket",
             scrub_reports - reports_before);
  endtask

  // SCENARIO
  int labels[$];
  int label;

  initial begin
    esn_pm_sts_t sts;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    update_pfxmgr_cmd = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (NumStages + 256 + 4) @(negedge clk);
    init_done = 1'b1;
    idle_cycles(20);

    // an idle op finishes at once and changes nothing
    pm_run(PmIdle, 1'b0, 8, 32'h0a00_0000, 0, sts);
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

    // crowded group
    begin
      automatic bit [AddrW-1:0] base = AddrW'(32'h0a01_0200);
      automatic logic [BucketW-1:0] h0 = pfx_hash0(base);
      automatic logic [BucketW-1:0] h1 = pfx_hash1(base);
      automatic int found = 0;
      // The engine's own hash only picks the stimulus. Outcomes come from the model.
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

    // parity error in a label table row fails its release and changes nothing
    begin
      esn_pm_sts_t sts;
      label_flip = labels[0];
      flip_label_row(label_flip);
      pm_run(PmRelease, 1'b0, 0, '0, label_flip, sts);
      if (sts.status != StTableError) $fatal(1, "release over a bad label row: %p", sts);
      idle_cycles(20);
      if (label_reports != 1) $fatal(1, "%0d label table reports, expected 1", label_reports);
      flip_label_row(label_flip);
      label_flip = 0;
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

    idle_cycles(200);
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
    $display("keys checked: %0d, cycles: %0d", keys_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
