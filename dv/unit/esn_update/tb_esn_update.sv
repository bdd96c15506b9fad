// Unit testbench of the update engine with behavioural models of its neighbours.
module tb_esn_update;
  import esn_pkg::*;

  localparam int unsigned Watchdog = 3000000;
  localparam int unsigned SyntheticRule = 600;  // rule indices of preloaded columns
  localparam int unsigned FillRule = (1 << RuleW) - 1;  // unordered filler columns
  localparam int unsigned EvictRule = 100;  // rule of column c of block 0 is EvictRule + c

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle_count;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // DUT PORTS
  logic                                 intake_adv;
  esn_slot_t           [ NumStages-1:0] intake_slot;
  logic                                 intake_init_done;
  esn_cmd_t                             host_update_cmd;
  logic                                 host_update_cmd_valid;
  logic                                 update_host_cmd_ready;
  esn_sts_t                             update_host_sts;
  logic                                 update_host_sts_valid;
  logic                                 host_update_sts_ready;
  logic                                 update_host_busy;
  esn_slot_req_t                        update_intake_req;
  logic                                 intake_update_grant;
  esn_pm_cmd_t         [NumEngines-1:0] update_pfxmgr_cmd;
  esn_pm_sts_t         [NumEngines-1:0] pfxmgr_update_sts;
  esn_slot_req_t       [NumEngines-1:0] pfxmgr_update_req;
  logic                [NumEngines-1:0] update_pfxmgr_grant;
  esn_vmap_eth_ctl_t                    update_vmap_eth_ctl;
  esn_vmap_eth_sts_t                    vmap_update_eth_sts;
  esn_vmap_proto_ctl_t                  update_vmap_proto_ctl;
  esn_vmap_proto_sts_t                  vmap_update_proto_sts;
  esn_pass_t                            update_pass;
  esn_commit_t                          update_resolve_commit;
  esn_meta_t                            update_resolve_meta;
  esn_act_wr_t                          update_action_wr;
  logic                [   NumCols-1:0] resolve_valid;
  logic                [    BlockW-1:0] update_resolve_block;
  esn_col_info_t       [ BlockCols-1:0] resolve_update_block_info;
  logic                [ BlockCols-1:0] resolve_update_block_bad;
  esn_meta_rpt_t                        update_resolve_meta_rpt;
  esn_act_rsp_t                         action_update_act_rsp;
  esn_count_rsp_t                       action_update_count_rsp;
  esn_err_rpt_t                         update_scrub_err;
  logic [NumLanes-1:0][  EthCodeW-1:0] vmap_eth_code_s2;
  logic [NumLanes-1:0][ProtoCodeW-1:0] vmap_proto_code_s2;
  logic                [  NumLanes-1:0] vmap_error_s2;
  esn_err_rpt_t                         vmap_scrub_err;
  esn_key_t            [  NumLanes-1:0] intake_key_s0;
  esn_err_rpt_t                         scrub_update_logged;
  esn_err_rpt_t                         scrub_update_heal_req;
  esn_err_rpt_t                         scrub_update_popped;
  esn_err_rpt_t                         update_scrub_healed;
  esn_heal_sts_t                        bvmem_update_heal_sts;
  esn_heal_sts_t                        range_update_heal_sts;
  esn_heal_sts_t       [NumEngines-1:0] pfx_update_heal_sts;
  esn_heal_sts_t                        action_update_heal_sts;
  esn_target_t                          update_repair_target;
  logic                [   NumCols-1:0] update_written;
  logic                                 update_repair_clear;
  logic                                 bvmem_update_repair_ok;
  logic                                 range_update_repair_ok;

  esn_update dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .intake_adv               (intake_adv),
      .intake_slot              (intake_slot),
      .intake_init_done         (intake_init_done),
      .host_update_cmd          (host_update_cmd),
      .host_update_cmd_valid    (host_update_cmd_valid),
      .update_host_cmd_ready    (update_host_cmd_ready),
      .update_host_sts          (update_host_sts),
      .update_host_sts_valid    (update_host_sts_valid),
      .host_update_sts_ready    (host_update_sts_ready),
      .update_host_busy         (update_host_busy),
      .update_intake_req        (update_intake_req),
      .intake_update_grant      (intake_update_grant),
      .update_pfxmgr_cmd        (update_pfxmgr_cmd),
      .pfxmgr_update_sts        (pfxmgr_update_sts),
      .pfxmgr_update_req        (pfxmgr_update_req),
      .update_pfxmgr_grant      (update_pfxmgr_grant),
      .update_vmap_eth_ctl      (update_vmap_eth_ctl),
      .vmap_update_eth_sts      (vmap_update_eth_sts),
      .update_vmap_proto_ctl    (update_vmap_proto_ctl),
      .vmap_update_proto_sts    (vmap_update_proto_sts),
      .update_pass              (update_pass),
      .update_resolve_commit    (update_resolve_commit),
      .update_resolve_meta      (update_resolve_meta),
      .update_action_wr         (update_action_wr),
      .resolve_valid            (resolve_valid),
      .update_resolve_block     (update_resolve_block),
      .resolve_update_block_info(resolve_update_block_info),
      .resolve_update_block_bad (resolve_update_block_bad),
      .update_resolve_meta_rpt  (update_resolve_meta_rpt),
      .action_update_act_rsp    (action_update_act_rsp),
      .action_update_count_rsp  (action_update_count_rsp),
      .update_scrub_err         (update_scrub_err),
      .scrub_update_logged      (scrub_update_logged),
      .scrub_update_heal_req    (scrub_update_heal_req),
      .scrub_update_popped      (scrub_update_popped),
      .update_scrub_healed      (update_scrub_healed),
      .bvmem_update_heal_sts    (bvmem_update_heal_sts),
      .range_update_heal_sts    (range_update_heal_sts),
      .pfx_update_heal_sts      (pfx_update_heal_sts),
      .action_update_heal_sts   (action_update_heal_sts),
      .update_repair_target     (update_repair_target),
      .update_written           (update_written),
      .update_repair_clear      (update_repair_clear),
      .bvmem_update_repair_ok   (bvmem_update_repair_ok),
      .range_update_repair_ok   (range_update_repair_ok)
  );

  esn_vmap u_vmap (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .intake_adv              (intake_adv),
      .intake_slot             (intake_slot),
      .intake_key_s0           (intake_key_s0),
      .vmap_bvmem_eth_code_s2  (vmap_eth_code_s2),
      .vmap_bvmem_proto_code_s2(vmap_proto_code_s2),
      .vmap_resolve_error_s2   (vmap_error_s2),
      .vmap_scrub_err          (vmap_scrub_err),
      .update_vmap_eth_ctl     (update_vmap_eth_ctl),
      .vmap_update_eth_sts     (vmap_update_eth_sts),
      .update_vmap_proto_ctl   (update_vmap_proto_ctl),
      .vmap_update_proto_sts   (vmap_update_proto_sts)
  );

  assign intake_key_s0 = '0;

  int unsigned errors;

  task automatic fail(input string what);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle_count, what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // INTAKE MODEL
  // Registered advance, one slot per advance, the spacing rule of the
  // architecture and 256 init slots after reset.
  logic              key_load;
  int unsigned       stall_pct;
  logic              parity_q;
  int unsigned       since_update_q;
  int unsigned       init_issued_q;
  int unsigned       init_drain_q;
  logic        [8:0] scrub_row_q;
  esn_slot_t         next_slot;
  logic              spacing_ok;
  logic              parity_ok;

  assign spacing_ok = key_load ? (since_update_q >= 7) : (since_update_q >= 1);
  assign parity_ok = !update_intake_req.parity_en || (update_intake_req.parity == parity_q);
  assign intake_update_grant = intake_adv && intake_init_done && update_intake_req.valid &&
      parity_ok && spacing_ok;

  always_comb begin
    next_slot = '0;
    next_slot.parity = parity_q;
    if (init_issued_q < InitSteps) begin
      next_slot.kind = SlotInit;
      next_slot.arg  = SlotArgW'(init_issued_q);
    end else if (intake_update_grant) begin
      next_slot.kind = SlotUpdate;
      next_slot.uop = update_intake_req.uop;
      next_slot.engine = update_intake_req.engine;
      next_slot.arg = update_intake_req.arg;
    end else if (key_load && intake_init_done) begin
      next_slot.kind = SlotKey;
    end else begin
      next_slot.kind = SlotIdle;
      next_slot.arg  = SlotArgW'(scrub_row_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_adv <= 1'b0;
      intake_slot <= '0;
      parity_q <= 1'b0;
      since_update_q <= 8;
      init_issued_q <= 0;
      init_drain_q <= 0;
      intake_init_done <= 1'b0;
      scrub_row_q <= '0;
    end else begin
      intake_adv <= ($urandom_range(99) >= stall_pct);
      if (intake_adv) begin
        intake_slot[0] <= next_slot;
        for (int k = 1; k < NumStages; k++) intake_slot[k] <= intake_slot[k-1];
        parity_q <= ~parity_q;
        since_update_q <= intake_update_grant ? 0 : since_update_q + 1;
        if (init_issued_q < InitSteps) init_issued_q <= init_issued_q + 1;
        else if (init_drain_q < NumStages) init_drain_q <= init_drain_q + 1;
        else intake_init_done <= 1'b1;
        if (next_slot.kind == SlotIdle) scrub_row_q <= scrub_row_q + 1'b1;
      end
    end
  end

  // SLOT LOG
  // Every granted update slot of the engine itself, in order.
  typedef struct {
    esn_uop_e    uop;
    logic [15:0] arg;
    logic        parity_en;
    logic        parity;
  } slot_log_t;

  slot_log_t   slot_log  [$];
  int unsigned pfx_slots;

  always @(posedge clk) begin
    if (intake_update_grant) begin
      if (update_intake_req.uop inside {UopPfxRead, UopPfxWrite, UopPfxProbe, UopPfxScan,
                                        UopRowRead, UopRowWrite}) begin
        pfx_slots++;
      end else begin
        slot_log.push_back('{update_intake_req.uop, update_intake_req.arg,
                           update_intake_req.parity_en, update_intake_req.parity});
        if (update_intake_req.parity_en && (update_intake_req.parity != parity_q)) begin
          fail("update slot granted on the wrong parity");
        end
      end
    end
  end

  // RESOLVE MODEL
  logic [NumCols-1:0]            col_valid;
  logic [NumCols-1:0][PrioW-1:0] col_prio;
  logic [NumCols-1:0][RuleW-1:0] col_rule;
  logic [NumCols-1:0]            col_bad;  // metadata entry fails parity

  assign resolve_valid = col_valid;

  // The block is sent a cycle before its read, as esn_resolve registers it.
  logic [BlockW-1:0] read_block_q;

  always @(posedge clk) read_block_q <= update_resolve_block;

  always_comb begin
    /* verilator unroll_disable */
    for (int c = 0; c < BlockCols; c++) begin
      resolve_update_block_info[c].valid = col_valid[read_block_q*BlockCols+c];
      resolve_update_block_info[c].prio  = col_prio[read_block_q*BlockCols+c];
      resolve_update_block_info[c].rule  = col_rule[read_block_q*BlockCols+c];
      resolve_update_block_bad[c] = col_valid[read_block_q*BlockCols+c] &&
          col_bad[read_block_q*BlockCols+c];
    end
  end

  // Placement reports of bad metadata entries, by column.
  int unsigned meta_reports[int unsigned];

  always @(posedge clk) begin
    if (update_resolve_meta_rpt.valid) meta_reports[update_resolve_meta_rpt.column]++;
  end

  // ACTION AND COUNTER MODEL
  logic      [   ActionW-1:0] act_store   [NumCols];
  logic      [ PktCountW-1:0] bank_packets[      2] [NumRules];
  logic      [ByteCountW-1:0] bank_bytes  [      2] [NumRules];
  esn_slot_t                  slot_s11;
  esn_slot_t                  slot_s12;

  assign slot_s11 = intake_slot[StageActionRead];
  assign slot_s12 = intake_slot[StageResult];

  always_comb begin
    action_update_act_rsp   = '0;
    action_update_count_rsp = '0;
    if (intake_adv && (slot_s11.kind == SlotUpdate) && (slot_s11.uop == UopActRead)) begin
      action_update_act_rsp.valid  = 1'b1;
      action_update_act_rsp.action = act_store[slot_s11.arg[ColW-1:0]];
    end
    if (intake_adv && (slot_s12.kind == SlotUpdate) && (slot_s12.uop == UopCount)) begin
      action_update_count_rsp.valid   = 1'b1;
      action_update_count_rsp.packets = bank_packets[slot_s12.parity][slot_s12.arg[RuleW-1:0]];
      action_update_count_rsp.bytes   = bank_bytes[slot_s12.parity][slot_s12.arg[RuleW-1:0]];
    end
  end

  // OPERAND CHECKS AT THE CONSUMING STAGES
  logic        check_operands;
  esn_pass_t   exp_pass;
  esn_commit_t exp_commit;
  esn_meta_t   exp_meta;
  esn_act_wr_t exp_act;
  int unsigned passes_seen;
  int unsigned commits_seen;

  function automatic logic same_commit(input esn_commit_t seen, input esn_commit_t expected);
    return (seen.set_en == expected.set_en) && (seen.clear_en == expected.clear_en) &&
        (!seen.set_en || (seen.set_column == expected.set_column)) &&
        (!seen.clear_en || (seen.clear_column == expected.clear_column));
  endfunction

  function automatic logic is_update(input esn_slot_t slot, input esn_uop_e uop);
    return (slot.kind == SlotUpdate) && (slot.uop == uop);
  endfunction

  always @(posedge clk) begin
    if (intake_adv) begin
      if (is_update(
              intake_slot[StageStrideRead], UopPass
          ) || is_update(
              intake_slot[StageStrideCheck], UopPass
          )) begin
        if (check_operands && (update_pass !== exp_pass)) begin
          fail($sformatf("pass operand %h, expected %h", update_pass, exp_pass));
        end
      end
      if (is_update(intake_slot[StageStrideCheck], UopPass)) passes_seen++;
      if (is_update(intake_slot[StageStrideCheck], UopValid)) begin
        commits_seen++;
        if (check_operands && !same_commit(update_resolve_commit, exp_commit)) begin
          fail($sformatf("commit operand %h, expected %h", update_resolve_commit, exp_commit));
        end
        if (update_resolve_commit.clear_en) col_valid[update_resolve_commit.clear_column] <= 1'b0;
        if (update_resolve_commit.set_en) begin
          if (col_valid[update_resolve_commit.set_column] &&
              !(update_resolve_commit.clear_en &&
                (update_resolve_commit.clear_column == update_resolve_commit.set_column))) begin
            fail($sformatf(
                 "commit sets column %0d, which is valid", update_resolve_commit.set_column));
          end
          col_valid[update_resolve_commit.set_column] <= 1'b1;
        end
      end
      if (is_update(intake_slot[StageMetaSelect], UopMeta)) begin
        if (check_operands && (update_resolve_meta !== exp_meta)) begin
          fail($sformatf("meta operand %h, expected %h", update_resolve_meta, exp_meta));
        end
        col_prio[update_resolve_meta.column] <= update_resolve_meta.prio;
        col_rule[update_resolve_meta.column] <= update_resolve_meta.rule;
        col_bad[update_resolve_meta.column]  <= 1'b0;
      end
      if (is_update(slot_s11, UopActWrite)) begin
        if (check_operands && (update_action_wr !== exp_act)) begin
          fail($sformatf("action operand %h, expected %h", update_action_wr, exp_act));
        end
        act_store[update_action_wr.column] <= update_action_wr.action;
      end
      if (is_update(slot_s12, UopCount) && slot_s12.arg[CountClearBit]) begin
        bank_packets[slot_s12.parity][slot_s12.arg[RuleW-1:0]] <= '0;
        bank_bytes[slot_s12.parity][slot_s12.arg[RuleW-1:0]]   <= '0;
      end
    end
  end

  // PREFIX MANAGER MODEL
  // Labels are handed out per distinct prefix and reference counted. Each op
  // takes a few cycles; acquire and cover ops ask for slots of their own.
  typedef logic [AddrW+PfxLenW:0] pfx_key_t;

  int unsigned pm_label_of    [NumEngines] [pfx_key_t];
  int unsigned pm_refs        [NumEngines] [NumLabels];
  int unsigned pm_next_label  [NumEngines];
  esn_status_e pm_inject      [NumEngines] [        8];  // one-shot status per op
  logic        pm_busy_q      [NumEngines];
  int unsigned pm_wait_q      [NumEngines];
  int unsigned pm_slots_left_q[NumEngines];
  esn_pm_cmd_t pm_cmd_q       [NumEngines];
  esn_pm_cmd_t pm_rebuild_cmd [NumEngines];
  int unsigned pm_ops         [NumEngines] [        8];
  logic        pm_stray_start;

  for (genvar e = 0; e < NumEngines; e++) begin : g_pm
    always_comb begin
      pfxmgr_update_req[e] = '0;
      if (pm_busy_q[e] && (pm_slots_left_q[e] != 0)) begin
        pfxmgr_update_req[e].valid = 1'b1;
        pfxmgr_update_req[e].uop = (pm_cmd_q[e].op == PmCover) ? UopPfxScan : UopPfxWrite;
        pfxmgr_update_req[e].engine = 1'(e);
        pfxmgr_update_req[e].arg = SlotArgW'(pm_slots_left_q[e]);
      end
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pfxmgr_update_sts[e] <= '0;
        pm_busy_q[e] <= 1'b0;
        pm_wait_q[e] <= 0;
        pm_slots_left_q[e] <= 0;
      end else begin
        pfxmgr_update_sts[e].done <= 1'b0;
        if (update_pfxmgr_cmd[e].start) begin
          if (pm_busy_q[e]) pm_stray_start <= 1'b1;
          pm_busy_q[e] <= 1'b1;
          pfxmgr_update_sts[e].busy <= 1'b1;
          pm_cmd_q[e] <= update_pfxmgr_cmd[e];
          pm_wait_q[e] <= $urandom_range(12, 2);
          pm_slots_left_q[e] <= (update_pfxmgr_cmd[e].op inside {PmAcquire, PmCover}) ? 2 : 0;
          if (update_pfxmgr_cmd[e].op == PmRebuild) pm_rebuild_cmd[e] <= update_pfxmgr_cmd[e];
          pm_ops[e][update_pfxmgr_cmd[e].op]++;
        end else if (pm_busy_q[e]) begin
          if (update_pfxmgr_grant[e]) pm_slots_left_q[e] <= pm_slots_left_q[e] - 1;
          if (pm_wait_q[e] != 0) begin
            pm_wait_q[e] <= pm_wait_q[e] - 1;
          end else if (pm_slots_left_q[e] == 0) begin
            pm_busy_q[e] <= 1'b0;
            pfxmgr_update_sts[e].busy <= 1'b0;
            pfxmgr_update_sts[e].done <= 1'b1;
            pm_finish(e);
          end
        end
        if (update_pfxmgr_grant[e] && !(pm_busy_q[e] && (pm_slots_left_q[e] != 0))) begin
          pm_stray_start <= 1'b1;
        end
      end
    end
  end

  task automatic pm_finish(input int e);
    pfx_key_t    key;
    esn_status_e status;
    int unsigned label;
    key = {pm_cmd_q[e].ipv6, pm_cmd_q[e].length, pm_cmd_q[e].prefix};
    status = pm_inject[e][pm_cmd_q[e].op];
    pm_inject[e][pm_cmd_q[e].op] = StOk;
    label = 0;
    if (pm_cmd_q[e].length == 0 && (pm_cmd_q[e].op inside {PmCheck, PmAcquire})) begin
      fail("prefix op sent for a /0 prefix");
    end
    if (status == StOk) begin
      unique case (pm_cmd_q[e].op)
        PmCheck: begin
          label = pm_label_of[e].exists(key) ? pm_label_of[e][key] : 0;
        end
        PmAcquire: begin
          if (!pm_label_of[e].exists(key)) begin
            pm_label_of[e][key] = pm_next_label[e];
            pm_next_label[e]++;
          end
          label = pm_label_of[e][key];
          pm_refs[e][label]++;
        end
        PmRelease: begin
          if (pm_refs[e][pm_cmd_q[e].label] == 0) begin
            fail($sformatf("engine %0d release of unused label %0d", e, pm_cmd_q[e].label));
          end else begin
            pm_refs[e][pm_cmd_q[e].label]--;
          end
        end
        default: begin
        end
      endcase
    end
    pfxmgr_update_sts[e].status <= status;
    pfxmgr_update_sts[e].label  <= LabelW'(label);
  endtask

  function automatic int unsigned pm_total_refs(input int e);
    int unsigned total = 0;
    for (int l = 0; l < NumLabels; l++) total += pm_refs[e][l];
    return total;
  endfunction

  // REFERENCE RULE SET
  logic        ref_valid [NumRules];
  esn_cmd_t    ref_cmd   [NumRules];
  int unsigned ref_column[NumRules];

  function automatic int unsigned ref_sip_len(input esn_spec_t spec);
    int unsigned n = 0;
    for (int i = 0; i < AddrW; i++) n += spec.sip_mask[i];
    return n;
  endfunction

  function automatic int unsigned ref_dip_len(input esn_spec_t spec);
    int unsigned n = 0;
    for (int i = 0; i < AddrW; i++) n += spec.dip_mask[i];
    return n;
  endfunction

  function automatic int unsigned ref_prefixed(input int e);
    int unsigned n = 0;
    /* verilator unroll_disable */
    for (int r = 0; r < NumRules; r++) begin
      if (ref_valid[r]) begin
        if ((e == 0) && (ref_sip_len(ref_cmd[r].spec) != 0)) n++;
        if ((e == 1) && (ref_dip_len(ref_cmd[r].spec) != 0)) n++;
      end
    end
    return n;
  endfunction

  // Reference value maps: lowest free entry, reference counted.
  logic        [EthTypeW-1:0] ref_eth_value  [  NumEthEntries];
  int unsigned                ref_eth_count  [  NumEthEntries];
  logic        [  ProtoW-1:0] ref_proto_value[NumProtoEntries];
  int unsigned                ref_proto_count[NumProtoEntries];

  function automatic int ref_eth_code(input logic [EthTypeW-1:0] value);
    for (int i = 0; i < NumEthEntries; i++) begin
      if ((ref_eth_count[i] != 0) && (ref_eth_value[i] == value)) return i;
    end
    for (int i = 0; i < NumEthEntries; i++) begin
      if (ref_eth_count[i] == 0) return i;
    end
    return -1;
  endfunction

  function automatic int ref_proto_code(input logic [ProtoW-1:0] value);
    for (int i = 0; i < NumProtoEntries; i++) begin
      if ((ref_proto_count[i] != 0) && (ref_proto_value[i] == value)) return i;
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      if (ref_proto_count[i] == 0) return i;
    end
    return -1;
  endfunction

  task automatic ref_take(input esn_spec_t spec);
    int code;
    if (spec.ethertype_mask != 0) begin
      code = ref_eth_code(spec.ethertype_value);
      ref_eth_value[code] = spec.ethertype_value;
      ref_eth_count[code]++;
    end
    if (spec.proto_mask != 0) begin
      code = ref_proto_code(spec.proto_value);
      ref_proto_value[code] = spec.proto_value;
      ref_proto_count[code]++;
    end
  endtask

  task automatic ref_drop(input esn_spec_t spec);
    if (spec.ethertype_mask != 0) ref_eth_count[ref_eth_code(spec.ethertype_value)]--;
    if (spec.proto_mask != 0) ref_proto_count[ref_proto_code(spec.proto_value)]--;
  endtask

  task automatic check_maps();
    for (int i = 0; i < NumEthEntries; i++) begin
      if ((u_vmap.eth_entry_q[i].valid != (ref_eth_count[i] != 0)) ||
          (u_vmap.eth_entry_q[i].valid && ((u_vmap.eth_entry_q[i].value != ref_eth_value[i]) ||
          (u_vmap.eth_entry_q[i].count != RefCountW'(ref_eth_count[i]))))) begin
        fail($sformatf(
             "EtherType entry %0d: valid %0b value %h count %0d, expected count %0d",
             i,
             u_vmap.eth_entry_q[i].valid,
             u_vmap.eth_entry_q[i].value,
             u_vmap.eth_entry_q[i].count,
             ref_eth_count[i]
             ));
      end
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      if ((u_vmap.proto_entry_q[i].valid != (ref_proto_count[i] != 0)) ||
          (u_vmap.proto_entry_q[i].valid &&
          (u_vmap.proto_entry_q[i].count != RefCountW'(ref_proto_count[i])))) begin
        fail($sformatf(
             "protocol entry %0d count %0d, expected %0d",
             i,
             u_vmap.proto_entry_q[i].count,
             ref_proto_count[i]
             ));
      end
    end
    for (int e = 0; e < NumEngines; e++) begin
      if (pm_total_refs(e) != ref_prefixed(e)) begin
        fail($sformatf(
             "engine %0d holds %0d label references, expected %0d",
             e,
             pm_total_refs(
                 e
             ),
             ref_prefixed(
                 e
             )
             ));
      end
    end
  endtask

  // REFERENCE PLACEMENT
  // Worked out column by column from the placement rules: the cost of a
  // block is the number of shifts, 0 for a free column in the gap, and the
  // cheapest block wins, ties to the earlier block and then the upper side.
  function automatic logic ranks_above(input int c, input logic [PrioW-1:0] prio,
                                       input int unsigned rule);
    return col_valid[c] && ((col_prio[c] > prio) || ((col_prio[c] == prio) && (col_rule[c] < rule)));
  endfunction

  function automatic logic ranks_below(input int c, input logic [PrioW-1:0] prio,
                                       input int unsigned rule);
    return col_valid[c] && ((col_prio[c] < prio) || ((col_prio[c] == prio) && (col_rule[c] > rule)));
  endfunction

  typedef enum int {
    OrderMac,
    OrderAny,
    OrderEvicted
  } order_e;

  typedef struct {
    bit found;
    bit passed;  // a block was passed over for a bad metadata entry
    int column;  // column the rule takes
    int free;    // free column the shifts start from
    int cost;
  } plan_t;

  function automatic int order_blocks(input order_e order);
    if (order == OrderMac) return NumMacBlocks;
    if (order == OrderEvicted) return NumBlocks - NumMacBlocks;
    return NumBlocks;
  endfunction

  function automatic int order_block(input order_e order, input int i);
    if (order == OrderMac) return i;
    return (i + NumMacBlocks) % NumBlocks;
  endfunction

  function automatic bit block_bad(input int block);
    /* verilator unroll_disable */
    for (int c = block * BlockCols; c < (block + 1) * BlockCols; c++) begin
      if (col_valid[c] && col_bad[c]) return 1;
    end
    return 0;
  endfunction

  function automatic int lowest_bad(input int block);
    /* verilator unroll_disable */
    for (int c = block * BlockCols; c < (block + 1) * BlockCols; c++) begin
      if (col_valid[c] && col_bad[c]) return c;
    end
    return -1;
  endfunction

  // last column that outranks the rule (-1) and first one it outranks (64)
  function automatic void rank_bounds(input int block, input logic [PrioW-1:0] prio,
                                      input int unsigned rule, output int a, output int z);
    a = -1;
    z = BlockCols;
    /* verilator unroll_disable */
    for (int c = 0; c < BlockCols; c++) begin
      if (ranks_above(block * BlockCols + c, prio, rule)) a = c;
    end
    /* verilator unroll_disable */
    for (int c = BlockCols - 1; c >= 0; c--) begin
      if (ranks_below(block * BlockCols + c, prio, rule)) z = c;
    end
  endfunction

  function automatic plan_t ref_plan(input order_e order, input logic [PrioW-1:0] prio,
                                     input int unsigned rule);
    plan_t best;
    best = '{found: 0, passed: 0, column: -1, free: -1, cost: -1};
    for (int i = 0; i < order_blocks(order); i++) begin
      int block = order_block(order, i);
      int base = block * BlockCols;
      int a, z, up, down, cost, column, free;
      if (block_bad(block)) begin
        best.passed = 1;
        continue;
      end
      rank_bounds(block, prio, rule, a, z);
      cost = -1;
      for (int c = a + 1; c < z; c++) begin
        if (!col_valid[base+c]) begin
          cost = 0;
          column = c;
          free = c;
          break;
        end
      end
      if (cost < 0) begin
        up = -1;
        down = -1;
        /* verilator unroll_disable */
        for (int c = a + 1; c < BlockCols; c++) begin
          if (!col_valid[base+c]) begin
            up = c;
            break;
          end
        end
        for (int c = a; c >= 0; c--) begin
          if (!col_valid[base+c]) begin
            down = c;
            break;
          end
        end
        if ((up >= 0) && ((down < 0) || (up - a - 1 <= a - down))) begin
          cost = up - a - 1;
          column = a + 1;
          free = up;
        end else if (down >= 0) begin
          cost = a - down;
          column = a;
          free = down;
        end
      end
      if ((cost >= 0) && (!best.found || (cost < best.cost))) begin
        best.found = 1;
        best.cost = cost;
        best.column = base + column;
        best.free = base + free;
      end
    end
    return best;
  endfunction

  // A column holds a rule matching a MAC address when its owner is a real
  // rule with a MAC spec. Eviction cases keep synthetic columns out of the
  // MAC blocks.
  function automatic bit column_mac(input int c);
    /* verilator unroll_disable */
    for (int r = 0; r < NumRules; r++) begin
      if (ref_valid[r] && (ref_column[r] == c)) begin
        return (ref_cmd[r].spec.dmac_mask != 0) || (ref_cmd[r].spec.smac_mask != 0);
      end
    end
    return 0;
  endfunction

  // Eviction candidate: the column whose cost for the MAC rule, as the only
  // free column of its block, is least.
  function automatic plan_t ref_evict(input logic [PrioW-1:0] prio, input int unsigned rule);
    plan_t best;
    best = '{found: 0, passed: 0, column: -1, free: -1, cost: -1};
    for (int block = 0; block < NumMacBlocks; block++) begin
      int a, z, cost;
      if (block_bad(block)) begin
        best.passed = 1;
        continue;
      end
      rank_bounds(block, prio, rule, a, z);
      // lower side first, so that a tie found later on the upper side wins
      for (int c = a; c >= 0; c--) begin
        if (col_valid[block*BlockCols+c] && !column_mac(block * BlockCols + c)) begin
          cost = a - c;
          if (!best.found || (cost < best.cost)) begin
            best = '{found: 1, passed: best.passed, column: block * BlockCols + c, free: -1,
                     cost: cost};
          end
          break;
        end
      end
      /* verilator unroll_disable */
      for (int c = a + 1; c < BlockCols; c++) begin
        if (col_valid[block*BlockCols+c] && !column_mac(block * BlockCols + c)) begin
          cost = c - a - 1;
          if (!best.found || (cost < best.cost) ||
              ((cost == best.cost) && (best.column / BlockCols == block))) begin
            best = '{found: 1, passed: best.passed, column: block * BlockCols + c, free: -1,
                     cost: cost};
          end
          break;
        end
      end
    end
    return best;
  endfunction

  // Column passes of an insert, modify or move, and whether it evicts; -1
  // when the command is refused.
  task automatic ref_passes(input logic mac, input logic [PrioW-1:0] prio, input int unsigned rule,
                            output int passes, output bit evicted);
    plan_t plan;
    plan_t victim;
    plan_t moved;
    plan = ref_plan(mac ? OrderMac : OrderAny, prio, rule);
    passes = plan.found ? plan.cost + 1 : -1;
    evicted = 0;
    if (mac && !plan.found) begin
      victim = ref_evict(prio, rule);
      if (victim.found) begin
        moved = ref_plan(OrderEvicted, col_prio[victim.column], col_rule[victim.column]);
        if (moved.found) begin
          passes = moved.cost + 1 + victim.cost + 1;
          evicted = 1;
        end
      end
    end
  endtask

  function automatic int ref_place(input logic mac, input logic [PrioW-1:0] prio,
                                   input int unsigned rule);
    plan_t plan;
    plan = ref_plan(mac ? OrderMac : OrderAny, prio, rule);
    return (plan.found && (plan.cost == 0)) ? plan.column : -1;
  endfunction

  function automatic int free_columns(input logic mac);
    int n = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < (mac ? NumMacCols : NumCols); c++) n += !col_valid[c];
    return n;
  endfunction

  // Blocks stay sorted and every rule sits in at most one valid column.
  task automatic check_columns();
    int owner[int unsigned];  // by rule index, or by priority and index for synthetic columns
    for (int b = 0; b < NumBlocks; b++) begin
      int prev = -1;
      /* verilator unroll_disable */
      for (int c = 0; c < BlockCols; c++) begin
        int col = b * BlockCols + c;
        int unsigned key;
        if (col_valid[col] && (col_rule[col] != RuleW'(FillRule))) begin
          if ((prev >= 0) && ((col_prio[prev] < col_prio[col]) ||
              ((col_prio[prev] == col_prio[col]) && (col_rule[prev] > col_rule[col])))) begin
            fail($sformatf("columns %0d and %0d out of rank order", prev, col));
          end
          key = (col_rule[col] >= SyntheticRule) ? {col_prio[col], col_rule[col]} : col_rule[col];
          if (owner.exists(key)) begin
            fail($sformatf(
                 "rule %0d valid in columns %0d and %0d", col_rule[col], owner[key], col
                 ));
          end
          owner[key] = col;
          prev = col;
        end
      end
    end
    /* verilator unroll_disable */
    for (int r = 0; r < NumRules; r++) begin
      if (ref_valid[r] && (!owner.exists(r) || (col_prio[owner[r]] != ref_cmd[r].prio))) begin
        fail($sformatf("rule %0d is not in a valid column with its priority", r));
      end else if (ref_valid[r]) begin
        ref_column[r] = owner[r];
        if (act_store[owner[r]] != ref_cmd[r].action) begin
          fail($sformatf(
               "rule %0d column %0d action %h, expected %h",
               r,
               owner[r],
               act_store[owner[r]],
               ref_cmd[r].action
               ));
        end
      end else if (!ref_valid[r] && owner.exists(r)) begin
        fail($sformatf("deleted rule %0d still in column %0d", r, owner[r]));
      end
    end
  endtask

  // COMMAND DRIVER
  esn_sts_t    last_sts;
  int          exp_passes = -1;  // STS_PASSES of the next command, -1 unchecked
  bit          exp_evicted;
  int unsigned last_cycles;
  logic [SeqW-1:0] next_seq;

  task automatic run_cmd(input esn_cmd_t cmd);
    int unsigned start;
    cmd.seq = next_seq;
    next_seq++;
    @(negedge clk);
    host_update_cmd = cmd;
    host_update_cmd_valid = 1'b1;
    while (!update_host_cmd_ready) @(negedge clk);
    start = cycle_count;
    @(negedge clk);
    host_update_cmd_valid = 1'b0;
    host_update_cmd = '0;
    while (!(update_host_sts_valid && host_update_sts_ready)) @(negedge clk);
    last_sts = update_host_sts;
    last_cycles = cycle_count - start;
    @(negedge clk);
    if ((last_sts.seq != cmd.seq) || (last_sts.opcode != cmd.opcode) ||
        (last_sts.rule != cmd.rule)) begin
      fail($sformatf(
           "status seq %0d opcode %0d rule %0d for command %0d %0d %0d",
           last_sts.seq,
           last_sts.opcode,
           last_sts.rule,
           cmd.seq,
           cmd.opcode,
           cmd.rule
           ));
    end
  endtask

  task automatic expect_code(input esn_cmd_t cmd, input esn_status_e code, input string what);
    slot_log.delete();
    run_cmd(cmd);
    if (last_sts.code != code) begin
      fail($sformatf("%s: status %s, expected %s", what, last_sts.code.name(), code.name()));
    end
    if ((code != StOk) && (slot_log.size() != 0)) begin
      fail($sformatf("%s: rejected command used %0d update slots", what, slot_log.size()));
    end
    if (!((cmd.opcode == OpCounters) && (code == StOk)) &&
        ((last_sts.packets != 0) || (last_sts.bytes != 0))) begin
      fail($sformatf("%s: nonzero counts in the status", what));
    end
    if ((code != StOk) || !(cmd.opcode inside {OpInsert, OpModify, OpMove})) begin
      exp_passes  = 0;
      exp_evicted = 0;
    end
    if ((exp_passes >= 0) &&
        ((last_sts.passes != PassCountW'(exp_passes)) || (last_sts.evicted != exp_evicted))) begin
      fail($sformatf("%s: %0d passes, eviction %0b, expected %0d and %0b", what, last_sts.passes,
                     last_sts.evicted, exp_passes, exp_evicted));
    end
    exp_passes = -1;
  endtask

  // SPECS
  function automatic esn_spec_t wildcard_spec();
    esn_spec_t spec = '0;
    spec.sport_hi = '1;
    spec.dport_hi = '1;
    return spec;
  endfunction

  function automatic esn_spec_t mac_spec();
    esn_spec_t spec = wildcard_spec();
    spec.smac_mask  = 48'hFFFF_FF00_0000;
    spec.smac_value = 48'h0012_3400_0000;
    return spec;
  endfunction

  function automatic esn_spec_t dmac_spec();
    esn_spec_t spec = wildcard_spec();
    spec.dmac_mask  = '1;
    spec.dmac_value = 48'h0200_5E00_0001;
    return spec;
  endfunction

  function automatic esn_spec_t random_spec(input logic mac);
    esn_spec_t   spec = wildcard_spec();
    int unsigned length;
    spec.policy_value = 4'($urandom());
    spec.policy_mask = 4'($urandom());
    spec.key_type_mask = 1'b1;
    spec.key_type_value = 1'($urandom());
    spec.in_port_value = 16'($urandom());
    spec.in_port_mask = ($urandom_range(1) != 0) ? '1 : '0;
    spec.vlan_value = 12'($urandom());
    spec.vlan_mask = 12'($urandom());
    spec.dscp_value = 6'($urandom());
    spec.dscp_mask = 6'($urandom());
    if (mac) begin
      spec.dmac_value = {16'($urandom()), 32'($urandom())};
      spec.dmac_mask  = '1;
    end
    if ($urandom_range(1) != 0) begin
      spec.ethertype_value = 16'h0800 + 16'($urandom_range(3));
      spec.ethertype_mask  = '1;
    end
    if ($urandom_range(1) != 0) begin
      spec.proto_value = 8'($urandom_range(6, 17));
      spec.proto_mask  = '1;
    end
    length = spec.key_type_value ? $urandom_range(128) : $urandom_range(32);
    spec.sip_value = {$urandom(), $urandom(), $urandom(), $urandom()};

    if (spec.key_type_value) begin
      spec.sip_mask = (length == 0) ? '0 : ~((128'(1) << (128 - length)) - 1'b1);
    end else begin
      spec.sip_mask = (length == 0) ? '0 : 128'(~((33'(1) << (32 - length)) - 1'b1) & 32'hFFFF_FFFF);
    end
    spec.dip_value = {$urandom(), $urandom(), $urandom(), $urandom()};
    spec.dip_mask  = '0;
    spec.sport_lo  = 16'($urandom_range(1000));
    spec.sport_hi  = spec.sport_lo + 16'($urandom_range(1000));
    spec.dport_lo  = 16'($urandom_range(60000));
    spec.dport_hi  = spec.dport_lo;
    return spec;
  endfunction

  function automatic esn_cmd_t make_cmd(input esn_opcode_e op, input int unsigned rule,
                                        input int unsigned prio, input esn_spec_t spec);
    esn_cmd_t cmd = '0;
    cmd.opcode = op;
    cmd.rule   = RuleW'(rule);
    cmd.prio   = PrioW'(prio);
    cmd.action = $urandom();
    cmd.spec   = spec;
    return cmd;
  endfunction

  function automatic esn_pass_t expected_pass(input esn_spec_t spec, input int column);
    esn_pass_t pass = '0;
    pass.mode = PassWrite;
    pass.column = ColW'(column);
    pass.eth_any = (spec.ethertype_mask == 0);
    pass.proto_any = (spec.proto_mask == 0);
    if (!pass.eth_any) pass.eth_code = EthCodeW'(ref_eth_code(spec.ethertype_value));
    if (!pass.proto_any) pass.proto_code = ProtoCodeW'(ref_proto_code(spec.proto_value));
    pass.small_value = {
      spec.policy_value,
      spec.key_type_value,
      spec.in_port_value,
      spec.vlan_value,
      spec.pcp_value,
      spec.dscp_value
    };
    pass.small_mask = {
      spec.policy_mask,
      spec.key_type_mask,
      spec.in_port_mask,
      spec.vlan_mask,
      spec.pcp_mask,
      spec.dscp_mask
    };
    pass.mac_value = {spec.dmac_value, spec.smac_value};
    pass.mac_mask = {spec.dmac_mask, spec.smac_mask};
    pass.sport_lo = spec.sport_lo;
    pass.sport_hi = spec.sport_hi;
    pass.dport_lo = spec.dport_lo;
    pass.dport_hi = spec.dport_hi;
    return pass;
  endfunction

  // CHECKED COMMANDS
  // Each sets the expected operands from the reference models, runs the
  // command and updates the references when it succeeds.
  task automatic insert_ok(input int unsigned rule, input int unsigned prio, input esn_spec_t spec,
                           input logic check_slots);
    esn_cmd_t cmd;
    int column;
    logic mac;
    mac = (spec.dmac_mask != 0) || (spec.smac_mask != 0);
    cmd = make_cmd(OpInsert, rule, prio, spec);
    column = ref_place(mac, cmd.prio, rule);
    ref_passes(mac, cmd.prio, rule, exp_passes, exp_evicted);
    check_operands = (column >= 0);
    exp_pass = expected_pass(spec, column);
    exp_commit = '{set_en: 1'b1, set_column: ColW'(column), clear_en: 1'b0, clear_column: '0};
    exp_meta = '{column: ColW'(column), prio: cmd.prio, rule: cmd.rule};
    exp_act = '{column: ColW'(column), action: cmd.action};
    expect_code(cmd, StOk, $sformatf("insert %0d", rule));
    check_operands  = 1'b0;
    ref_valid[rule] = 1'b1;
    ref_cmd[rule]   = cmd;
    ref_take(spec);
    if (check_slots) check_insert_slots(rule);
    check_maps();
    check_columns();
  endtask

  task automatic check_insert_slots(input int unsigned rule);
    int unsigned n;
    n = slot_log.size();
    if (n != PassSteps + 5) begin
      fail($sformatf("insert used %0d slots, expected %0d", n, PassSteps + 5));
      return;
    end
    for (int s = 0; s < PassSteps; s++) begin
      if ((slot_log[s].uop != UopPass) || (slot_log[s].arg != 16'(s))) begin
        fail($sformatf(
             "slot %0d is %s arg %0d, expected pass step %0d",
             s,
             slot_log[s].uop.name(),
             slot_log[s].arg,
             s
             ));
        return;
      end
    end
    if ((slot_log[n-5].uop != UopMeta) || (slot_log[n-4].uop != UopActWrite) ||
        (slot_log[n-3].uop != UopCount) || (slot_log[n-2].uop != UopCount) ||
        (slot_log[n-1].uop != UopValid)) begin
      fail("insert slots after the pass are not meta, action, count, count, valid");
    end
    if (!slot_log[n-3].parity_en || !slot_log[n-2].parity_en ||
        (slot_log[n-3].parity == slot_log[n-2].parity) ||
        (slot_log[n-3].arg != (16'(rule) | 16'h8000)) ||
        (slot_log[n-2].arg != (16'(rule) | 16'h8000))) begin
      fail("insert counter clears are not one of each parity with the clear bit");
    end
  endtask

  task automatic delete_ok(input int unsigned rule);
    esn_cmd_t cmd;
    cmd = make_cmd(OpDelete, rule, 0, '0);
    check_operands = 1'b1;
    exp_commit = '{
        set_en: 1'b0,
        set_column: '0,
        clear_en: 1'b1,
        clear_column: ColW'(ref_column[rule])
    };
    expect_code(cmd, StOk, $sformatf("delete %0d", rule));
    check_operands = 1'b0;
    if ((slot_log.size() != 1) || (slot_log[0].uop != UopValid)) begin
      fail("delete is not exactly one valid slot");
    end
    ref_valid[rule] = 1'b0;
    ref_drop(ref_cmd[rule].spec);
    check_maps();
    check_columns();
  endtask

  task automatic modify_ok(input int unsigned rule, input int unsigned prio, input esn_spec_t spec);
    esn_cmd_t cmd;
    int column;
    logic mac;
    mac = (spec.dmac_mask != 0) || (spec.smac_mask != 0);
    cmd = make_cmd(OpModify, rule, prio, spec);
    column = ref_place(mac, cmd.prio, rule);
    ref_passes(mac, cmd.prio, rule, exp_passes, exp_evicted);
    check_operands = (column >= 0);
    ref_take(spec);
    exp_pass = expected_pass(spec, column);
    ref_drop(spec);
    exp_commit = '{
        set_en: 1'b1,
        set_column: ColW'(column),
        clear_en: 1'b1,
        clear_column: ColW'(ref_column[rule])
    };
    exp_meta = '{column: ColW'(column), prio: cmd.prio, rule: cmd.rule};
    exp_act = '{column: ColW'(column), action: cmd.action};
    expect_code(cmd, StOk, $sformatf("modify %0d", rule));
    check_operands = 1'b0;
    ref_take(spec);
    ref_drop(ref_cmd[rule].spec);
    ref_cmd[rule] = cmd;
    check_maps();
    check_columns();
  endtask

  task automatic move_ok(input int unsigned rule, input int unsigned prio);
    esn_cmd_t cmd;
    int column;
    logic mac;
    mac = (ref_cmd[rule].spec.dmac_mask != 0) || (ref_cmd[rule].spec.smac_mask != 0);
    cmd = make_cmd(OpMove, rule, prio, '0);
    column = ref_place(mac, cmd.prio, rule);
    ref_passes(mac, cmd.prio, rule, exp_passes, exp_evicted);
    check_operands = (column >= 0);
    exp_pass = '0;
    exp_pass.mode = PassCopy;
    exp_pass.column = ColW'(column);
    exp_pass.source = ColW'(ref_column[rule]);
    exp_commit = '{
        set_en: 1'b1,
        set_column: ColW'(column),
        clear_en: 1'b1,
        clear_column: ColW'(ref_column[rule])
    };
    exp_meta = '{column: ColW'(column), prio: cmd.prio, rule: cmd.rule};
    exp_act = '{column: ColW'(column), action: ref_cmd[rule].action};
    expect_code(cmd, StOk, $sformatf("move %0d", rule));
    check_operands = 1'b0;
    ref_cmd[rule].prio = cmd.prio;
    check_maps();
    check_columns();
  endtask

  // Synthetic columns let placement see a crowded table without running an
  // insert for each of them. In the full build their rule indices repeat
  // across the table, but never within one priority.
  function automatic logic [RuleW-1:0] synth_rule(input int column);
    return RuleW'(SyntheticRule + column % (FillRule - SyntheticRule));
  endfunction

  task automatic preload_block(input int block, input int first, input int last,
                               input int unsigned top_prio);
    @(negedge clk);
    for (int c = first; c <= last; c++) begin
      col_valid[block*BlockCols+c] = 1'b1;
      col_prio[block*BlockCols+c]  = PrioW'(top_prio - c);
      col_rule[block*BlockCols+c]  = synth_rule(block * BlockCols + c);
    end
  endtask

  task automatic fill_block(input int block);
    @(negedge clk);
    /* verilator unroll_disable */
    for (int c = block * BlockCols; c < (block + 1) * BlockCols; c++) begin
      if (!col_valid[c]) begin
        col_valid[c] = 1'b1;
        col_prio[c]  = 16'd0;
        col_rule[c]  = RuleW'(FillRule);
      end
    end
  endtask

  task automatic clear_block(input int block);
    @(negedge clk);
    /* verilator unroll_disable */
    for (int c = 0; c < BlockCols; c++) begin
      if (col_rule[block*BlockCols+c] >= SyntheticRule) col_valid[block*BlockCols+c] = 1'b0;
    end
  endtask

  // REPAIR MODEL
  // The bit-vector units are replaced by two ok flags the test sets, and the
  // operands of every repair and heal slot are checked where the units use
  // them: the posted target at stage 5 and the pass operand of an accumulate
  // at stage 6.
  logic        model_bvmem_ok;
  logic        model_range_ok;
  esn_target_t exp_target;
  logic        check_target;
  int unsigned repair_clears;
  int          acc_columns[$];

  assign bvmem_update_repair_ok = model_bvmem_ok;
  assign range_update_repair_ok = model_range_ok;

  always @(posedge clk) begin
    if (update_repair_clear) repair_clears++;
    if (intake_adv) begin
      if (is_update(intake_slot[StageStrideRead], UopRepAcc) ||
          is_update(intake_slot[StageStrideRead], UopRepWrite) ||
          is_update(intake_slot[StageStrideRead], UopHeal)) begin
        if (check_target && (update_repair_target !== exp_target)) begin
          fail($sformatf("repair target %h, expected %h", update_repair_target, exp_target));
        end
      end
      if (is_update(intake_slot[StageStrideCheck], UopRepAcc)) begin
        acc_columns.push_back(int'(update_pass.column));
        if (check_operands && (update_pass !== exp_pass)) begin
          fail($sformatf("accumulate operand %h, expected %h", update_pass, exp_pass));
        end
      end
    end
  end

  // Columns of a part, from the part layout: a column belongs to every part
  // that holds one of its code bits.
  function automatic int table_bits(input int table_id);
    if ((table_id == 19) || (table_id == 21)) return 3;
    if ((table_id == 20) || (table_id == 22)) return 2;
    return 1;
  endfunction

  function automatic bit in_part(input int table_id, input int part, input int column);
    int bits = table_bits(table_id);
    int columns = ((table_id >= 8) && (table_id <= 18)) ? NumMacCols : NumCols;
    if (column >= columns) return 0;
    return ((column * bits) / 128 <= part) && ((column * bits + bits - 1) / 128 >= part);
  endfunction

  int supplied[int];

  function automatic int next_owed(input int table_id, input int part);
    /* verilator unroll_disable */
    for (int c = 0; c < NumCols; c++) begin
      if (col_valid[c] && in_part(table_id, part, c) && !supplied.exists(c)) return c;
    end
    return -1;
  endfunction

  function automatic string slot_text();
    string text = "";
    /* verilator unroll_disable */
    foreach (slot_log[i]) text = {text, $sformatf(" %s/%0d", slot_log[i].uop.name(), slot_log[i].arg[0])};
    return text;
  endfunction

  task automatic repair_cmd(input esn_cmd_t cmd, input esn_status_e code, input int owed,
                            input string slots, input string what);
    slot_log.delete();
    run_cmd(cmd);
    if (last_sts.code != code) begin
      fail($sformatf("%s: status %s, expected %s", what, last_sts.code.name(), code.name()));
    end
    if ((owed < 0) ? (last_sts.owed_valid || (last_sts.owed_column != '0)) :
        (!last_sts.owed_valid || (last_sts.owed_column != ColW'(owed)))) begin
      fail($sformatf("%s: owed %0b column %0d, expected %0d", what, last_sts.owed_valid,
                     last_sts.owed_column, owed));
    end
    if (slot_text() != slots) begin
      fail($sformatf("%s: slots '%s', expected '%s'", what, slot_text(), slots));
    end
    if ((last_sts.passes != 0) || last_sts.evicted) begin
      fail($sformatf("%s: %0d passes posted", what, last_sts.passes));
    end
  endtask

  function automatic logic unit_ok(input int table_id);
    return (table_id >= 19) ? model_range_ok : model_bvmem_ok;
  endfunction

  function automatic esn_cmd_t open_cmd(input int table_id, input int part, input int row);
    esn_cmd_t cmd = make_cmd(OpRepairOpen, 0, 0, '0);
    cmd.target = '{table_id: 6'(table_id), part: ErrPartW'(part), row: ErrRowW'(row)};
    return cmd;
  endfunction

  // Opens a repair and checks the owed column against the layout.
  task automatic open_ok(input int table_id, input int part, input int row, input string what);
    int owed;
    int unsigned clears;
    supplied.delete();
    owed = next_owed(table_id, part);
    exp_target = '{table_id: 6'(table_id), part: ErrPartW'(part), row: ErrRowW'(row)};
    clears = repair_clears;
    if (owed >= 0) begin
      repair_cmd(open_cmd(table_id, part, row), StRepairOwed, owed, "", what);
    end else begin
      repair_cmd(open_cmd(table_id, part, row), unit_ok(table_id) ? StOk : StMismatch, -1,
                 unit_ok(table_id) ? " UopRepWrite/0 UopRepWrite/1" : " UopRepWrite/0", what);
    end
    if (repair_clears != clears + 1) fail($sformatf("%s: accumulator cleared %0d times", what,
                                                    repair_clears - clears));
  endtask

  // Supplies a committed rule of the open part with its own spec.
  task automatic supply_ok(input int unsigned rule, input string what);
    esn_cmd_t cmd;
    int owed;
    esn_status_e code;
    string slots;
    cmd = make_cmd(OpRepairRule, rule, 0, ref_cmd[rule].spec);
    supplied[ref_column[rule]] = 1;
    owed = next_owed(exp_target.table_id, exp_target.part);
    slots = " UopRepAcc/0";
    code = StRepairOwed;
    if (owed < 0) begin
      slots = {slots, " UopRepWrite/0"};
      code = StMismatch;
      if (unit_ok(exp_target.table_id)) begin
        slots = {slots, " UopRepWrite/1"};
        code = StOk;
      end
    end
    check_operands = 1'b1;
    exp_pass = expected_pass(ref_cmd[rule].spec, ref_column[rule]);
    acc_columns.delete();
    repair_cmd(cmd, code, (code == StOk) ? -1 : owed, slots, what);
    check_operands = 1'b0;
    if ((acc_columns.size() != 1) || (acc_columns[0] != ref_column[rule])) begin
      fail($sformatf("%s: accumulated columns %p", what, acc_columns));
    end
  endtask

  // Waits until the engine has been idle for a while.
  task automatic settle();
    int unsigned quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = update_host_busy ? 0 : quiet + 1;
    end
  endtask

  task automatic log_entry(input int table_id, input int part, input int row);
    @(negedge clk);
    scrub_update_logged = '{valid: 1'b1, copy: '0, table_id: 6'(table_id),
                            part: ErrPartW'(part), row: ErrRowW'(row)};
    @(negedge clk);
    scrub_update_logged = '0;
  endtask

  // HEAL OUTCOME MODEL
  // The unit that owns the posted table answers for one cycle after the heal
  // write slot leaves its write stage: stage 6 for the strides and range
  // tables, 2 for the buckets and 11 for the action store. The target posted
  // when the write slot was granted must still be posted then.
  typedef logic [$bits(esn_target_t)-1:0] target_key_t;

  int          heal_outcome[target_key_t];  // 1 healed, 2 unhealed, else neither
  esn_target_t heal_granted[$];
  int unsigned heal_answers;
  esn_target_t healed_seen[$];

  function automatic int heal_stage(input int table_id);
    if (table_id <= 22) return StageStrideCheck;
    if (table_id <= 24) return StageBucketRead;
    return StageActionRead;
  endfunction

  function automatic esn_target_t target(input int table_id, input int part, input int row);
    return '{table_id: 6'(table_id), part: ErrPartW'(part), row: ErrRowW'(row)};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvmem_update_heal_sts  <= '0;
      range_update_heal_sts  <= '0;
      pfx_update_heal_sts    <= '0;
      action_update_heal_sts <= '0;
    end else begin
      esn_heal_sts_t answer;
      int            table_id;
      bvmem_update_heal_sts  <= '0;
      range_update_heal_sts  <= '0;
      pfx_update_heal_sts    <= '0;
      action_update_heal_sts <= '0;
      if (intake_update_grant && (update_intake_req.uop == UopHeal) && update_intake_req.arg[0]) begin
        heal_granted.push_back(update_repair_target);
      end
      table_id = int'(update_repair_target.table_id);
      if (intake_adv && is_update(intake_slot[heal_stage(table_id)], UopHeal) &&
          intake_slot[heal_stage(table_id)].arg[0]) begin
        answer = '{valid: 1'b1, healed: 1'b0, unhealed: 1'b0};
        if (heal_outcome.exists(update_repair_target)) begin
          answer.healed   = (heal_outcome[update_repair_target] == 1);
          answer.unhealed = (heal_outcome[update_repair_target] == 2);
        end
        if (heal_granted.size() == 0) begin
          fail("a heal write slot that was never granted");
        end else if (heal_granted.pop_front() !== update_repair_target) begin
          fail($sformatf("heal target changed to %h before the write stage", update_repair_target));
        end
        heal_answers++;
        if (table_id <= 18) bvmem_update_heal_sts <= answer;
        else if (table_id <= 22) range_update_heal_sts <= answer;
        else if (table_id <= 24) pfx_update_heal_sts[table_id-23] <= answer;
        else action_update_heal_sts <= answer;
      end
      if (update_scrub_healed.valid) begin
        healed_seen.push_back('{table_id: update_scrub_healed.table_id,
                                part: update_scrub_healed.part, row: update_scrub_healed.row});
        if (update_scrub_healed.copy != '0) fail("healed notice with a copy");
      end
    end
  end

`ifdef ESN_BUILD_DUAL
  // COPY HEAL CASES
  task automatic heal_request(input esn_target_t part, input int copy);
    @(negedge clk);
    scrub_update_heal_req = '{valid: 1'b1, copy: CopyW'(copy), table_id: part.table_id,
                              part: part.part, row: part.row};
    @(negedge clk);
    scrub_update_heal_req = '0;
  endtask

  task automatic log_pop(input esn_target_t part, input int copy);
    @(negedge clk);
    scrub_update_popped = '{valid: 1'b1, copy: CopyW'(copy), table_id: part.table_id,
                            part: part.part, row: part.row};
    @(negedge clk);
    scrub_update_popped = '0;
  endtask

  // Requests a part, waits, and checks the heal slots and healed notices
  // against the number of heals expected.
  task automatic heal_case(input esn_target_t part, input int heals, input int healed,
                           input string what);
    string slots = "";
    for (int heal = 0; heal < heals; heal++) slots = {slots, " UopHeal/0 UopHeal/1"};
    slot_log.delete();
    healed_seen.delete();
    heal_request(part, 0);
    settle();
    if (slot_text() != slots) fail($sformatf("%s: slots '%s', expected '%s'", what, slot_text(), slots));
    if (healed_seen.size() != healed) begin
      fail($sformatf("%s: %0d healed notices, expected %0d", what, healed_seen.size(), healed));
    end
    foreach (healed_seen[index]) begin
      if (healed_seen[index] !== part) begin
        fail($sformatf("%s: healed notice of %h, expected %h", what, healed_seen[index], part));
      end
    end
  endtask

  task automatic copy_heal_cases();
    esn_target_t part;
    esn_target_t blocked[5];
    string       slots;
    stall_pct = 10;
    settle();

    // repeats of one part, of either copy and while its heal runs, queue one heal
    part = target(5, 1, 7);
    exp_target = part;
    check_target = 1'b1;
    slot_log.delete();
    repeat (3) heal_request(part, 0);
    heal_request(part, 1);
    while (slot_log.size() < 2) heal_request(part, slot_log.size() % 2);
    repeat (2) heal_request(part, 0);
    settle();
    if (slot_text() != " UopHeal/0 UopHeal/1") fail($sformatf("repeats of one part ran '%s'", slot_text()));
    heal_case(part, 1, 0, "the part once more after its heal");

    // a healed outcome is passed on with the target, from every owning unit
    part = target(29, 0, 100);
    heal_outcome[part] = 1;
    exp_target = part;
    heal_case(part, 1, 1, "healed action entry");
    part = target(20, 1, 3);
    heal_outcome[part] = 1;
    exp_target = part;
    heal_case(part, 1, 1, "healed low sport part");
    part = target(24, 3, 40);
    heal_outcome[part] = 1;
    exp_target = part;
    heal_case(part, 1, 1, "healed DIP bucket slot");
    part = target(12, 0, 200);
    heal_outcome[part] = 1;
    exp_target = part;
    heal_case(part, 1, 1, "healed MAC stride part");

    // tables without copies are not healed
    heal_case(target(25, 0, 3), 0, 0, "SIP stash");
    heal_case(target(27, 0, 3), 0, 0, "EtherType map");
    heal_case(target(30, 0, 3), 0, 0, "rule table");
    heal_case(target(33, 0, 3), 0, 0, "column metadata");

    // an unhealed part waits for the pop of its own log entry
    part = target(23, 2, 40);
    heal_outcome[part] = 2;
    exp_target = part;
    heal_case(part, 1, 0, "unhealed SIP bucket slot");
    heal_case(part, 0, 0, "blocked SIP bucket slot");
    log_pop(target(23, 2, 41), 0);
    log_pop(target(23, 3, 40), 0);
    log_pop(target(24, 2, 40), 0);
    heal_case(part, 0, 0, "blocked SIP bucket slot after other pops");
    log_pop(part, 1);
    heal_outcome[part] = 1;
    heal_case(part, 1, 1, "SIP bucket slot after its pop");

    // four blocked parts fill the list; the fifth is healed on each request
    for (int index = 0; index < 5; index++) begin
      blocked[index] = target(3 + index, 0, 50);
      heal_outcome[blocked[index]] = 2;
      exp_target = blocked[index];
      heal_case(blocked[index], 1, 0, $sformatf("unhealed part %0d", index));
    end
    for (int index = 0; index < 4; index++) begin
      heal_case(blocked[index], 0, 0, $sformatf("blocked part %0d", index));
    end
    exp_target = blocked[4];
    heal_case(blocked[4], 1, 0, "unhealed part with the list full");
    log_pop(blocked[0], 0);
    exp_target = blocked[0];
    heal_case(blocked[0], 1, 0, "first blocked part after its pop");
    heal_case(blocked[0], 0, 0, "first blocked part blocked again");
    log_pop(blocked[1], 0);
    exp_target = blocked[4];
    heal_case(blocked[4], 1, 0, "fifth part with room in the list");
    heal_case(blocked[4], 0, 0, "fifth part blocked");
    check_target = 1'b0;

    // six quick requests: four wait and two find the queue full
    slot_log.delete();
    for (int index = 0; index < 6; index++) heal_request(target(29, 0, index), index % 2);
    settle();
    slots = "";
    for (int index = 0; index < 4; index++) slots = {slots, " UopHeal/0 UopHeal/1"};
    if (slot_text() != slots) fail($sformatf("six quick requests ran '%s'", slot_text()));

    // at most one heal ahead of a waiting command, at full key load
    key_load = 1'b1;
    model_bvmem_ok = 1'b1;
    slot_log.delete();
    heal_request(target(6, 0, 9), 0);
    heal_request(target(29, 1, 9), 0);
    run_cmd(open_cmd(4, 1, 300));
    settle();
    if (slot_text() != " UopHeal/0 UopHeal/1 UopRepWrite/0 UopRepWrite/1 UopHeal/0 UopHeal/1") begin
      fail($sformatf("heals and a waiting command ran as '%s'", slot_text()));
    end
    key_load = 1'b0;
    if (heal_granted.size() != 0) fail($sformatf("%0d heal writes never answered", heal_granted.size()));
    $display("copy heal cases: %0d heal outcomes", heal_answers);
  endtask
`endif

  // PLACEMENT CASES
  // Expected columns and pass counts are worked out by hand below and also
  // checked against the reference placement by the insert task.
  task automatic set_column(input int column, input bit valid, input int unsigned prio,
                            input int unsigned rule);
    @(negedge clk);
    col_valid[column] = valid;
    col_prio[column]  = PrioW'(prio);
    col_rule[column]  = RuleW'(rule);
  endtask

  task automatic clear_all();
    /* verilator unroll_disable */
    for (int r = 0; r < NumRules; r++) begin
      if (ref_valid[r]) delete_ok(r);
    end
    /* verilator unroll_disable */
    for (int b = 0; b < NumBlocks; b++) clear_block(b);
    @(negedge clk);
    col_bad = '0;
  endtask

  // every block full except the ones named
  task automatic fill_except(input int first, input int second);
    /* verilator unroll_disable */
    for (int b = 0; b < NumBlocks; b++) begin
      if ((b != first) && (b != second)) fill_block(b);
    end
  endtask

  // two full blocks ranked from priority 3000 down, every other block full
  task automatic two_blocks(input int first, input int second);
    fill_except(first, second);
    preload_block(first, 0, BlockCols - 1, 3000);
    preload_block(second, 0, BlockCols - 1, 3000);
  endtask

  task automatic place_case(input int unsigned rule, input int unsigned prio, input int column,
                            input int passes, input string what);
    insert_ok(rule, prio, wildcard_spec(), 1'b0);
    if ((ref_column[rule] != column) || (last_sts.passes != PassCountW'(passes))) begin
      fail($sformatf("%s: rule %0d in column %0d after %0d passes, expected %0d after %0d", what,
                     rule, ref_column[rule], last_sts.passes, column, passes));
    end
  endtask

  task automatic placement_cases();
    int first;
    int second;
    int last;
    first  = NumMacBlocks;
    second = NumMacBlocks + 1;
    last   = NumMacBlocks - 1;
    clear_all();

    // A free column nine shifts below the gap beats one forty shifts above.
    // Rule 40 ranks between columns 19 and 20 of the first block.
    fill_except(first, -1);
    preload_block(first, 0, BlockCols - 1, 3000);
    set_column(first * BlockCols + 10, 0, 0, 0);
    set_column(first * BlockCols + 60, 0, 0, 0);
    place_case(40, 2980, first * BlockCols + 19, 10, "near free column below");
    if ((col_rule[first*BlockCols+10] != synth_rule(first * BlockCols + 11)) ||
        (col_rule[first*BlockCols+18] != synth_rule(first * BlockCols + 19)) ||
        col_valid[first*BlockCols+60]) begin
      fail("near free column below: columns 11 to 19 did not move down by one");
    end
    clear_all();

    // The first block needs 20 shifts, the second 2, so the second is used.
    two_blocks(first, second);
    set_column(first * BlockCols + 40, 0, 0, 0);
    set_column(second * BlockCols + 22, 0, 0, 0);
    place_case(41, 2980, second * BlockCols + 20, 3, "nearest free column in a later block");
    clear_all();

    // Equal costs: five shifts either way in both blocks. The upper side
    // of the earlier block is taken.
    two_blocks(first, second);
    for (int b = first; b <= second; b++) begin
      set_column(b * BlockCols + 14, 0, 0, 0);
      set_column(b * BlockCols + 25, 0, 0, 0);
    end
    place_case(43, 2980, first * BlockCols + 20, 6, "ties to the earlier block and the upper side");
    clear_all();

    // Only the last block in the search order has a free column, below the
    // gap of rule 42 (between columns 9 and 10).
    /* verilator unroll_disable */
    for (int b = 0; b < NumBlocks; b++) begin
      if (b != last) preload_block(b, 0, BlockCols - 1, 5000);
    end
    preload_block(last, 0, BlockCols - 1, 3000);
    set_column(last * BlockCols + 5, 0, 0, 0);
    place_case(42, 2990, last * BlockCols + 9, 5, "every block but one full");
    clear_all();

    // A bad metadata entry in a column the shift would move: the second
    // block is passed over and reported, and the first one takes the rule
    // after 20 shifts.
    two_blocks(first, second);
    set_column(first * BlockCols + 40, 0, 0, 0);
    set_column(second * BlockCols + 22, 0, 0, 0);
    @(negedge clk);
    col_bad[second*BlockCols+21] = 1'b1;
    col_bad[second*BlockCols+30] = 1'b1;
    meta_reports.delete();
    place_case(44, 2980, first * BlockCols + 20, 21, "bad entry in the cheapest block");
    if (!meta_reports.exists(second * BlockCols + 21) || (meta_reports.size() != 1)) begin
      fail($sformatf("bad entry in the cheapest block: reports %p", meta_reports));
    end
    if (!col_bad[second*BlockCols+21] || (col_rule[second*BlockCols+21] !=
        synth_rule(second * BlockCols + 21)) || col_valid[second*BlockCols+22]) begin
      fail("bad entry in the cheapest block: a column of that block changed");
    end
    clear_all();

    // The only block with room reads bad: TABLE_ERROR, before any slot.
    fill_except(second, -1);
    preload_block(second, 0, BlockCols - 1, 3000);
    set_column(second * BlockCols + 22, 0, 0, 0);
    @(negedge clk);
    col_bad[second*BlockCols+5] = 1'b1;
    meta_reports.delete();
    expect_code(make_cmd(OpInsert, 45, 2980, wildcard_spec()), StTableError,
                "bad entry in the only block with room");
    if (!meta_reports.exists(second * BlockCols + 5)) fail("bad entry not reported");
    set_column(second * BlockCols + 22, 1, 0, FillRule);
    expect_code(make_cmd(OpInsert, 45, 2980, wildcard_spec()), StTableError,
                "bad entry in a full block, table full");
    @(negedge clk);
    col_bad = '0;
    col_bad[3] = 1'b1;
    // Block 0 is passed over, and whatever the other MAC blocks offer for
    // eviction, the evicted rule finds no column.
    expect_code(make_cmd(OpInsert, 45, 2980, mac_spec()), StTableError,
                "MAC rule, MAC block 0 reads bad");
    @(negedge clk);
    col_bad = '0;
    expect_code(make_cmd(OpInsert, 45, 2980, wildcard_spec()), StRulesFull, "table full again");
    clear_all();
  endtask

  // Eviction with candidates in every MAC block, full build only. The MAC
  // blocks hold real rules 200 + i in column i with priority 4000 - i, and
  // rules in columns 30, 114, 168 and 202 match no MAC address. The blocks
  // without MAC strides hold synthetic columns ranked below them all.
  task automatic eviction_cases();
    int nonmac[4] = '{30, 114, 168, 202};
    clear_all();
    /* verilator unroll_disable */
    for (int b = NumMacBlocks; b < NumBlocks; b++) preload_block(b, 0, BlockCols - 1, 3000);
    for (int i = 0; i < NumMacCols; i++) begin
      insert_ok(200 + i, 4000 - i, (i inside {nonmac}) ? wildcard_spec() : mac_spec(), 1'b0);
      if (ref_column[200+i] != i) fail($sformatf("rule %0d not in column %0d", 200 + i, i));
    end

    // Rule 150 ranks between columns 119 and 120. The candidates cost 33,
    // 5, 40 and 10 shifts; block 1 reads bad, so column 202 goes, to column
    // 3 of the first block without MAC strides after 3 shifts there, and
    // rule 150 takes column 192 after 10 shifts.
    expect_code(make_cmd(OpInsert, 150, 3880, dmac_spec()), StMacFull,
                "eviction, no column for the evicted rule");
    @(negedge clk);
    col_bad[BlockCols+7] = 1'b1;
    expect_code(make_cmd(OpInsert, 150, 3880, dmac_spec()), StTableError,
                "eviction, no column for the evicted rule, a MAC block passed over");
    set_column(NumMacBlocks * BlockCols + 3, 0, 0, 0);
    meta_reports.delete();
    insert_ok(150, 3880, dmac_spec(), 1'b0);
    if ((ref_column[150] != 192) || (ref_column[402] != NumMacBlocks * BlockCols) ||
        (last_sts.passes != 15) || !last_sts.evicted) begin
      fail($sformatf("eviction past a bad block: rule 150 in %0d, rule 402 in %0d, %0d passes",
                     ref_column[150], ref_column[402], last_sts.passes));
    end
    if (!meta_reports.exists(BlockCols + 7)) fail("eviction: bad entry of block 1 not reported");

    // With block 1 good again its candidate, column 114 at 5 shifts, goes.
    @(negedge clk);
    col_bad = '0;
    set_column((NumMacBlocks + 1) * BlockCols + 3, 0, 0, 0);
    insert_ok(151, 3880, dmac_spec(), 1'b0);
    if ((ref_column[151] != BlockCols + 55) || (ref_column[314] != (NumMacBlocks + 1) * BlockCols)
        || (last_sts.passes != 10) || !last_sts.evicted) begin
      fail($sformatf("eviction: rule 151 in %0d, rule 314 in %0d, %0d passes", ref_column[151],
                     ref_column[314], last_sts.passes));
    end
    clear_all();
  endtask

  // METADATA FLIPS DURING MOVES
  // A metadata bit flips after the scan that chose a placement and before a
  // move reads the entry. The flips are timed from the engine's placement
  // results and its eviction, because no port shows those windows.
  int unsigned flip_columns[$];
  int unsigned flip_after_run;  // flip after this placement result, 0 for none
  bit          flip_after_evict;
  int unsigned place_runs;

  always @(posedge clk) begin
    if (update_host_cmd_ready && host_update_cmd_valid) place_runs <= 0;
    if (dut.u_place.place_done) place_runs <= place_runs + 1;
    if (((flip_after_run != 0) && dut.u_place.place_done && (place_runs + 1 == flip_after_run)) ||
        (flip_after_evict && (dut.state_q == esn_update_pkg::SeqShiftDone) && dut.evict_q)) begin
      /* verilator unroll_disable */
      foreach (flip_columns[i]) col_bad[flip_columns[i]] <= 1'b1;
      flip_after_run   <= 0;
      flip_after_evict <= 1'b0;
    end
  end

  // Arms the flips of the given columns after the given placement result of
  // the command, or after its eviction when that is 0, runs the command and
  // checks that it is refused after the given moves and reports the entries.
  task automatic expect_flip_refusal(input esn_cmd_t cmd, input int unsigned flips[$],
                                     input int unsigned after_run, input int passes,
                                     input bit evicted, input int unsigned reported[$],
                                     input string what);
    int unsigned passes_before;
    flip_columns = flips;
    flip_after_run = after_run;
    flip_after_evict = (after_run == 0);
    meta_reports.delete();
    passes_before = passes_seen;
    run_cmd(cmd);
    if (last_sts.code != StTableError) begin
      fail($sformatf("%s: status %s, expected TABLE_ERROR", what, last_sts.code.name()));
    end
    if ((last_sts.passes != PassCountW'(passes)) || (last_sts.evicted != evicted)) begin
      fail($sformatf("%s: %0d passes, eviction %0b, expected %0d and %0b", what, last_sts.passes,
                     last_sts.evicted, passes, evicted));
    end
    if (passes_seen - passes_before != passes * PassSteps) begin
      fail($sformatf("%s: %0d pass slots, expected %0d", what, passes_seen - passes_before,
                     passes * PassSteps));
    end
    /* verilator unroll_disable */
    foreach (reported[i]) begin
      if (!meta_reports.exists(reported[i])) begin
        fail($sformatf("%s: column %0d not reported, reports %p", what, reported[i],
                       meta_reports));
      end
    end
    if ((flip_after_run != 0) || flip_after_evict) fail($sformatf("%s: no flip happened", what));
    flip_columns.delete();
    check_columns();
  endtask

  // Flips the low priority bit of the next rule-table write of a command's
  // own entry, and of no shift's write.
  task automatic flip_rule_write();
    @(negedge clk);
    while (dut.state_q != esn_update_pkg::SeqWrite) @(negedge clk);
    force dut.u_rtab.piece_wdata = {^dut.new_q, dut.new_q ^ 2};
    @(negedge clk);
    release dut.u_rtab.piece_wdata;
  endtask

  task automatic expect_column(input int column, input bit valid, input int unsigned rule,
                               input bit bad, input string what);
    if ((col_valid[column] != valid) || (valid && (col_rule[column] != RuleW'(rule))) ||
        (col_bad[column] != bad)) begin
      fail($sformatf("%s: column %0d valid %0b rule %0d bad %0b, expected %0b %0d %0b", what,
                     column, col_valid[column], col_rule[column], col_bad[column], valid, rule,
                     bad));
    end
  endtask

  // The MAC blocks hold rule 100 + i in column i with priority 4000 - i, all
  // matching a MAC address but rule 123. The first block without MAC strides
  // is empty and every other one full. A MAC rule 90 at priority 3980 ranks
  // between columns 19 and 20, so rule 123 is evicted at a cost of three
  // shifts, into the empty block at no cost, and rule 90 then takes column
  // 20 after shifting columns 20 to 22 up by one.
  localparam int unsigned MovedBase = 100;
  localparam int unsigned MovedNonMac = 23;

  task automatic eviction_setup();
    int first;
    first = NumMacBlocks;
    clear_all();
    /* verilator unroll_disable */
    for (int b = NumMacBlocks; b < NumBlocks; b++) preload_block(b, 0, BlockCols - 1, 3000);
    for (int i = 0; i < NumMacCols; i++) begin
      insert_ok(MovedBase + i, 4000 - i, (i == MovedNonMac) ? wildcard_spec() : mac_spec(), 1'b0);
      if (ref_column[MovedBase+i] != i) fail($sformatf("rule %0d not in column %0d", MovedBase + i, i));
    end
    clear_block(first);
  endtask

  task automatic moved_meta_cases();
    int first;
    int unsigned every_mac[$];
    first = NumMacBlocks;
    /* verilator unroll_disable */
    for (int b = 0; b < NumMacBlocks; b++) every_mac.push_back(b * BlockCols + 5);

    // Rule 40 at priority 2980 ranks between columns 19 and 20 of the first
    // block, whose free column is 22: two shifts, 21 to 22 and 20 to 21.
    // The source of the first shift turns bad after the scan: nothing moves.
    clear_all();
    fill_except(first, -1);
    preload_block(first, 0, BlockCols - 1, 3000);
    set_column(first * BlockCols + 22, 0, 0, 0);
    expect_flip_refusal(make_cmd(OpInsert, 40, 2980, wildcard_spec()), '{first * BlockCols + 21}, 1,
                        0, 0, '{first * BlockCols + 21}, "first shift source turns bad");
    expect_column(first * BlockCols + 21, 1, synth_rule(first * BlockCols + 21), 1,
                  "first shift source turns bad");
    expect_column(first * BlockCols + 22, 0, 0, 0, "first shift source turns bad");

    // The source of the second shift turns bad: the first shift stays.
    @(negedge clk);
    col_bad = '0;
    expect_flip_refusal(make_cmd(OpInsert, 40, 2980, wildcard_spec()), '{first * BlockCols + 20}, 1,
                        1, 0, '{first * BlockCols + 20}, "second shift source turns bad");
    expect_column(first * BlockCols + 22, 1, synth_rule(first * BlockCols + 21), 0,
                  "second shift source turns bad");
    expect_column(first * BlockCols + 21, 0, 0, 0, "second shift source turns bad");
    expect_column(first * BlockCols + 20, 1, synth_rule(first * BlockCols + 20), 1,
                  "second shift source turns bad");

    // With the entry rewritten the insert goes through, one shift now. Its
    // rule-table entry is written with the low priority bit flipped.
    @(negedge clk);
    col_bad = '0;
    fork
      flip_rule_write();
    join_none
    place_case(40, 2980, first * BlockCols + 20, 2, "insert after the refused shifts");

    // With column 21 freed, rule 41 at priority 2990 shifts columns 10 to
    // 20 up by one, rule 40 first. The shift rewrites rule 40's entry with
    // column 21 and keeps it bad, so commands on rule 40 are refused until a
    // rebuild.
    set_column(first * BlockCols + 21, 0, 0, 0);
    insert_ok(41, 2990, wildcard_spec(), 1'b0);
    if ((ref_column[41] != first * BlockCols + 10) || (ref_column[40] != first * BlockCols + 21)) begin
      fail($sformatf("shift of a bad rule-table entry: rules 41 and 40 in columns %0d and %0d",
                     ref_column[41], ref_column[40]));
    end
    expect_code(make_cmd(OpDelete, 40, 0, '0), StTableError,
                "delete a rule whose bad rule-table entry was shifted");
    expect_code(make_cmd(OpRebuildRule, 40, 0, wildcard_spec()), StOk,
                "rebuild a rule whose bad rule-table entry was shifted");
    delete_ok(40);
    delete_ok(41);

    // The evicted rule's own entry turns bad after the MAC rule's scan: the
    // eviction is refused before anything moves.
    eviction_setup();
    expect_flip_refusal(make_cmd(OpInsert, 90, 3980, dmac_spec()), '{MovedNonMac}, 1, 0, 0,
                        '{MovedNonMac}, "evicted rule's entry turns bad");
    expect_column(MovedNonMac, 1, MovedBase + MovedNonMac, 1, "evicted rule's entry turns bad");

    // A MAC-block entry turns bad after the eviction and before the MAC
    // rule's second scan: every MAC block is passed over, and the eviction
    // stays.
    @(negedge clk);
    col_bad = '0;
    expect_flip_refusal(make_cmd(OpInsert, 90, 3980, dmac_spec()), every_mac, 0, 1, 1, every_mac,
                        "MAC block entry turns bad after the eviction");
    if (ref_column[MovedBase+MovedNonMac] != first * BlockCols) begin
      fail($sformatf("eviction before the refusal: rule %0d in column %0d",
                     MovedBase + MovedNonMac, ref_column[MovedBase+MovedNonMac]));
    end
    expect_column(MovedNonMac, 0, 0, 0, "MAC block entry turns bad after the eviction");

    // The evicted rule goes back to its column for the next case.
    @(negedge clk);
    col_bad = '0;
    delete_ok(MovedBase + MovedNonMac);
    preload_block(first, 0, BlockCols - 1, 3000);
    insert_ok(MovedBase + MovedNonMac, 4000 - MovedNonMac, wildcard_spec(), 1'b0);
    if (ref_column[MovedBase+MovedNonMac] != MovedNonMac) fail("evicted rule not back in place");
    clear_block(first);

    // The source of the MAC rule's second shift turns bad after its second
    // scan: the eviction and the first shift (22 to 23) stay.
    expect_flip_refusal(make_cmd(OpInsert, 90, 3980, dmac_spec()), '{21}, 3, 2, 1, '{21},
                        "MAC rule's shift source turns bad after the eviction");
    expect_column(23, 1, MovedBase + 22, 0, "MAC rule's shift source turns bad after the eviction");
    expect_column(22, 0, 0, 0, "MAC rule's shift source turns bad after the eviction");
    expect_column(21, 1, MovedBase + 21, 1, "MAC rule's shift source turns bad after the eviction");

    // Good again, the MAC rule takes column 20 after two shifts.
    @(negedge clk);
    col_bad = '0;
    insert_ok(90, 3980, dmac_spec(), 1'b0);
    if ((ref_column[90] != 20) || (last_sts.passes != 3) || last_sts.evicted) begin
      fail($sformatf("MAC rule after the refusals: column %0d, %0d passes, eviction %0b",
                     ref_column[90], last_sts.passes, last_sts.evicted));
    end
    clear_all();
  endtask

  // STATUS ORDER CASES
  // Each case meets two refusals, and the code expected is the first of them
  // in the status table of the interface document. A bad label-table entry is
  // modelled by a table error on every op that reads the label.
  function automatic esn_spec_t ipv4_spec(input logic [31:0] sip, input int unsigned sip_length,
                                          input logic [31:0] dip, input int unsigned dip_length);
    esn_spec_t spec = wildcard_spec();
    spec.key_type_mask = 1'b1;
    spec.key_type_value = 1'b0;
    spec.sip_value = 128'(sip);
    spec.sip_mask = (sip_length == 0) ? '0 : 128'(~((33'(1) << (32 - sip_length)) - 1'b1) &
                                                  32'hFFFF_FFFF);
    spec.dip_value = 128'(dip);
    spec.dip_mask = (dip_length == 0) ? '0 : 128'(~((33'(1) << (32 - dip_length)) - 1'b1) &
                                                  32'hFFFF_FFFF);
    return spec;
  endfunction

  function automatic esn_spec_t with_ethertype(input esn_spec_t spec, input logic [15:0] value);
    esn_spec_t result = spec;
    result.ethertype_mask  = '1;
    result.ethertype_value = value;
    return result;
  endfunction

  task automatic bad_label(input int engine);
    pm_inject[engine][PmReleaseCheck] = StTableError;
    pm_inject[engine][PmAcquire] = StTableError;
    pm_inject[engine][PmRelease] = StTableError;
  endtask

  task automatic clear_injects();
    for (int e = 0; e < NumEngines; e++) begin
      for (int o = 0; o < 8; o++) pm_inject[e][o] = StOk;
    end
  endtask

  task automatic expect_first(input esn_cmd_t cmd, input esn_status_e code, input string what);
    expect_code(cmd, code, what);
    clear_injects();
    check_maps();
  endtask

  task automatic status_order_cases();
    localparam logic [15:0] NewEthertype = 16'hB000;
    localparam int unsigned Held = 200;  // holds the prefixes below
    localparam int unsigned Plain = 201;  // no prefix, no exact value
    localparam int unsigned Target = 202;
    esn_spec_t held_spec;
    esn_spec_t spec;
    esn_cmd_t cmd;
    int unsigned distinct;
    logic [NumCols-1:0] saved_valid;
    logic [NumCols-1:0][PrioW-1:0] saved_prio;
    logic [NumCols-1:0][RuleW-1:0] saved_rule;

    distinct = 0;
    for (int i = 0; i < NumEthEntries; i++) distinct += (ref_eth_count[i] != 0);
    if (distinct != NumEthEntries) fail("the EtherType map is not full for the status order cases");
    clear_injects();
    held_spec = ipv4_spec(32'h0A01_0000, 16, 32'h0A02_0000, 16);
    insert_ok(Held, 40, held_spec, 1'b0);
    insert_ok(Plain, 41, wildcard_spec(), 1'b0);

    // label-table entry against the later checks
    for (int e = 0; e < NumEngines; e++) begin
      bad_label(e);
      expect_first(make_cmd(OpModify, Plain, 41, with_ethertype(held_spec, NewEthertype)),
                   StTableError, $sformatf("modify to a held prefix with a bad engine %0d label and a full map", e));
    end
    bad_label(1);
    pm_inject[0][PmCheck] = StGroupsFull;
    expect_first(make_cmd(OpInsert, Target, 5, ipv4_spec(32'h0A05_0000, 16, 32'h0A02_0000, 16)),
                 StTableError, "insert, SIP groups full, held DIP prefix with a bad label");
    bad_label(0);
    pm_inject[1][PmCheck] = StStashFull;
    expect_first(make_cmd(OpInsert, Target, 5, ipv4_spec(32'h0A01_0000, 16, 32'h0A06_0000, 16)),
                 StTableError, "insert, held SIP prefix with a bad label, DIP stash full");
    bad_label(0);
    pm_inject[1][PmCheck] = StLabelsFull;
    expect_first(make_cmd(OpInsert, Target, 5, ipv4_spec(32'h0A01_0000, 16, 32'h0A06_0000, 16)),
                 StTableError, "insert, held SIP prefix with a bad label, DIP labels full");

    // value map against the prefix checks
    pm_inject[0][PmCheck] = StGroupsFull;
    expect_first(make_cmd(OpInsert, Target, 5, with_ethertype(ipv4_spec(32'h0A05_0000, 16, 0, 0),
                                                              NewEthertype)),
                 StMapFull, "insert, full map and SIP groups full");
    pm_inject[1][PmCheck] = StLabelsFull;
    expect_first(make_cmd(OpInsert, Target, 5, with_ethertype(ipv4_spec(0, 0, 32'h0A06_0000, 16),
                                                              NewEthertype)),
                 StMapFull, "insert, full map and DIP labels full");
    pm_inject[1][PmCheck] = StStashFull;
    expect_first(make_cmd(OpInsert, Target, 5, with_ethertype(ipv4_spec(0, 0, 32'h0A06_0000, 16),
                                                              NewEthertype)),
                 StMapFull, "insert, full map and DIP stash full");

    // the two engines against each other
    pm_inject[0][PmCheck] = StLabelsFull;
    pm_inject[1][PmCheck] = StGroupsFull;
    expect_first(make_cmd(OpInsert, Target, 5, ipv4_spec(32'h0A05_0000, 16, 32'h0A06_0000, 16)),
                 StGroupsFull, "insert, SIP labels full and DIP groups full");
    pm_inject[0][PmCheck] = StStashFull;
    pm_inject[1][PmCheck] = StLabelsFull;
    expect_first(make_cmd(OpInsert, Target, 5, ipv4_spec(32'h0A05_0000, 16, 32'h0A06_0000, 16)),
                 StLabelsFull, "insert, SIP stash full and DIP labels full");
    pm_inject[0][PmCheck] = StGroupsFull;
    pm_inject[1][PmCheck] = StStashFull;
    expect_first(make_cmd(OpModify, Plain, 41, ipv4_spec(32'h0A05_0000, 16, 32'h0A06_0000, 16)),
                 StGroupsFull, "modify, SIP groups full and DIP stash full");

    // spec and old labels against the rest
    spec = with_ethertype(held_spec, NewEthertype);
    spec.sport_lo = 16'd9;
    spec.sport_hi = 16'd8;
    expect_first(make_cmd(OpInsert, Target, 5, spec), StBadSpec, "insert, bad spec and full map");
    bad_label(0);
    expect_first(make_cmd(OpModify, Held, 40, spec), StBadSpec,
                 "modify, bad spec and a bad old SIP label");
    bad_label(1);
    expect_first(make_cmd(OpModify, Held, 40, with_ethertype(held_spec, NewEthertype)),
                 StTableError, "modify, bad old DIP label and full map");
    pm_inject[0][PmReleaseCheck] = StTableError;
    pm_inject[1][PmCheck] = StGroupsFull;
    expect_first(make_cmd(OpModify, Held, 40, ipv4_spec(32'h0A05_0000, 16, 32'h0A06_0000, 16)),
                 StTableError, "modify, bad old SIP label and DIP groups full");
    cmd = make_cmd(OpRebuildLabel, 0, 0, wildcard_spec());
    cmd.target = '{table_id: 6'd30, part: '0, row: 12'd1};
    expect_first(cmd, StBadIndex, "label rebuild of table 30 with a /0 prefix");
    spec = wildcard_spec();
    spec.dport_lo = 16'd2;
    spec.dport_hi = 16'd1;
    if (NumRules < (1 << RuleW)) begin
      expect_first(make_cmd(OpRebuildRule, NumRules, 0, spec), StBadIndex,
                   "rule rebuild past the last rule with a bad spec");
      expect_first(make_cmd(OpRepairRule, NumRules, 0, spec), StBadIndex,
                   "repair rule past the last rule with a bad spec");
    end
    expect_first(make_cmd(OpRepairRule, Target, 0, spec), StAbsent,
                 "repair rule of an unused index with a bad spec, no repair open");
    expect_first(make_cmd(OpRepairRule, Held, 0, spec), StBadSpec,
                 "repair rule with a bad spec, no repair open");

    // prefix checks against placement, with every column taken
    @(negedge clk);
    saved_valid = col_valid;
    saved_prio  = col_prio;
    saved_rule  = col_rule;
    /* verilator unroll_disable */
    for (int b = 0; b < NumBlocks; b++) fill_block(b);
    expect_first(make_cmd(OpInsert, Target, 5, held_spec), StRulesFull,
                 "insert of held prefixes, table full");
    bad_label(0);
    expect_first(make_cmd(OpInsert, Target, 5, held_spec), StTableError,
                 "insert, bad SIP label and table full");
    spec = held_spec;
    spec.dmac_mask = '1;
    bad_label(1);
    expect_first(make_cmd(OpInsert, Target, 5, spec), StTableError,
                 "MAC insert, bad DIP label and MAC blocks full");
    bad_label(1);
    expect_first(make_cmd(OpModify, Plain, 41, held_spec), StTableError,
                 "modify, bad DIP label and table full");
    expect_first(make_cmd(OpInsert, Target, 5, with_ethertype(wildcard_spec(), NewEthertype)),
                 StMapFull, "insert, full map and table full");
    pm_inject[0][PmCheck] = StStashFull;
    expect_first(make_cmd(OpInsert, Target, 5, ipv4_spec(32'h0A05_0000, 16, 0, 0)), StStashFull,
                 "insert, SIP stash full and table full");
    pm_inject[1][PmCheck] = StGroupsFull;
    expect_first(make_cmd(OpInsert, Target, 5, spec), StGroupsFull,
                 "MAC insert, DIP groups full and MAC blocks full");
    @(negedge clk);
    col_valid = saved_valid;
    col_prio  = saved_prio;
    col_rule  = saved_rule;
    check_columns();

    delete_ok(Held);
    delete_ok(Plain);
  endtask

  // REBUILD WITH BAD COLUMN METADATA
  // Rule Rebuilt gets a rule-table entry with a flipped parity bit, so a
  // rebuild with its own spec would be accepted, and then its column's
  // metadata entry is made to read bad.
  task automatic rebuild_meta_cases();
    localparam int unsigned Rebuilt = 203;
    localparam int unsigned Other = 204;
    esn_cmd_t cmd;
    int column;

    force dut.u_rtab.piece_wdata = {~(^dut.new_q), dut.new_q};
    insert_ok(Rebuilt, 33, wildcard_spec(), 1'b0);
    release dut.u_rtab.piece_wdata;
    column = ref_column[Rebuilt];
    @(negedge clk);
    col_bad[column] = 1'b1;
    slot_log.delete();
    expect_code(make_cmd(OpRebuildRule, Rebuilt, 0, wildcard_spec()), StTableError,
                "rule rebuild with bad metadata in the rule's column");
    cmd = make_cmd(OpRebuildRule, Rebuilt, 0, wildcard_spec());
    cmd.spec.sport_lo = 16'd9;
    cmd.spec.sport_hi = 16'd8;
    expect_code(cmd, StBadSpec, "rule rebuild with a bad spec and bad metadata");

    // a flipped rule index hides the column from the scan
    @(negedge clk);
    col_rule[column] = RuleW'(Other);
    expect_code(make_cmd(OpRebuildRule, Rebuilt, 0, wildcard_spec()), StTableError,
                "rule rebuild with a bad rule index in the stored column's metadata");
    @(negedge clk);
    col_rule[column] = RuleW'(Rebuilt);
    col_bad[column]  = 1'b0;
    expect_code(make_cmd(OpDelete, Rebuilt, 0, '0), StTableError,
                "delete after the refused rebuilds, entry still bad");
    expect_code(make_cmd(OpRebuildRule, Rebuilt, 0, wildcard_spec()), StOk,
                "rule rebuild once the metadata reads good");
    delete_ok(Rebuilt);
  endtask

  // WATCHDOG
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // MAIN
  int unsigned seed;
  esn_spec_t   spec;
  esn_cmd_t    cmd;
  int unsigned idle_cycles;
  int unsigned load_cycles;
  int unsigned evict_cycles;
  int unsigned scrub_reports;
  int unsigned freed_column;

  // Reports are counted out of reset only, because a random start state can
  // show one in the cycle before the first reset edge.
  always @(posedge clk) begin
    if (rst_n && update_scrub_err.valid) begin
      scrub_reports++;
      if (update_scrub_err.table_id != TblRule) fail("rule table report with a wrong table");
    end
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle_count = 0;
    key_load = 1'b0;
    stall_pct = 0;
    check_operands = 1'b0;
    host_update_cmd = '0;
    host_update_cmd_valid = 1'b0;
    host_update_sts_ready = 1'b1;
    next_seq = '0;
    pfx_slots = 0;
    passes_seen = 0;
    commits_seen = 0;
    scrub_reports = 0;
    pm_stray_start = 1'b0;
    col_valid = '0;
    col_bad = '0;
    col_prio = '0;
    col_rule = '0;
    /* verilator unroll_disable */
    for (int c = 0; c < NumCols; c++) act_store[c] = '0;
    /* verilator unroll_disable */
    for (int r = 0; r < NumRules; r++) begin
      ref_valid[r] = 1'b0;
      ref_cmd[r] = '0;
      ref_column[r] = 0;
      for (int b = 0; b < 2; b++) begin
        bank_packets[b][r] = '0;
        bank_bytes[b][r]   = '0;
      end
    end
    for (int i = 0; i < NumEthEntries; i++) ref_eth_count[i] = 0;
    for (int i = 0; i < NumProtoEntries; i++) ref_proto_count[i] = 0;
    for (int e = 0; e < NumEngines; e++) begin
      pm_next_label[e] = 1;
      for (int l = 0; l < NumLabels; l++) pm_refs[e][l] = 0;
      for (int o = 0; o < 8; o++) begin
        pm_inject[e][o] = StOk;
        pm_ops[e][o] = 0;
      end
    end
    scrub_update_logged = '0;
    scrub_update_heal_req = '0;
    scrub_update_popped = '0;
    heal_answers = 0;
    model_bvmem_ok = 1'b0;
    model_range_ok = 1'b0;
    check_target = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // No command is taken before init is done.
    @(negedge clk);
    host_update_cmd = make_cmd(OpDelete, 1, 0, '0);
    host_update_cmd_valid = 1'b1;
    while (!intake_init_done) begin
      if (update_host_cmd_ready) fail("command taken before init done");
      @(negedge clk);
    end
    host_update_cmd_valid = 1'b0;
    repeat (4) @(negedge clk);

`ifdef ESN_BUILD_DUAL
    copy_heal_cases();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
`endif

    // The evicted rule's own entry turns bad after its search and before its
    // move, which reads the entry once more: the command is refused before
    // anything moves, so STS_PASSES is 0 with bit 16 clear (interface
    // document, Placement).
    if ($test$plusargs("test=evict_refused")) begin
      eviction_setup();
      expect_flip_refusal(make_cmd(OpInsert, 90, 3980, dmac_spec()), '{MovedNonMac}, 2, 0, 0,
                          '{MovedNonMac}, "evicted rule's entry turns bad before its move");
      expect_column(MovedNonMac, 1, MovedBase + MovedNonMac, 1,
                    "evicted rule's entry turns bad before its move");
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("test=place")) begin
      placement_cases();
      if (NumMacBlocks > 1) eviction_cases();
      moved_meta_cases();
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // MALFORMED COMMANDS
    spec = wildcard_spec();
    cmd = make_cmd(OpInsert, 5, 10, spec);
    cmd.opcode = 4'd0;
    expect_code(cmd, StBadOpcode, "opcode 0");
    cmd.opcode = 4'd10;
    cmd.rule   = RuleW'(NumRules + 1);
    expect_code(cmd, StBadOpcode, "opcode 10 with a bad index");
    cmd.opcode = 4'd15;
    expect_code(cmd, StBadOpcode, "opcode 15");
    if (NumRules < (1 << RuleW)) begin
      cmd = make_cmd(OpInsert, NumRules, 10, spec);
      cmd.spec.ethertype_mask = 16'h00FF;
      expect_code(cmd, StBadIndex, "insert past the last rule, bad spec too");
      cmd = make_cmd(OpCounters, (1 << RuleW) - 1, 0, '0);
      expect_code(cmd, StBadIndex, "counters on the last index");
    end
    expect_code(make_cmd(OpModify, 7, 1, spec), StAbsent, "modify unused");
    expect_code(make_cmd(OpDelete, 7, 1, spec), StAbsent, "delete unused");
    expect_code(make_cmd(OpMove, 7, 1, spec), StAbsent, "move unused");
    expect_code(make_cmd(OpCounters, 7, 1, spec), StAbsent, "counters unused");
    cmd = make_cmd(OpModify, 7, 1, spec);
    cmd.spec.sport_lo = 16'd9;
    cmd.spec.sport_hi = 16'd8;
    expect_code(cmd, StAbsent, "modify unused with a bad spec");

    // SPEC CHECKS
    cmd = make_cmd(OpInsert, 9, 1, wildcard_spec());
    cmd.spec.sip_mask = 128'h1;
    expect_code(cmd, StBadSpec, "address mask without a family");
    cmd.spec.key_type_mask = 1'b1;
    cmd.spec.key_type_value = 1'b0;
    cmd.spec.sip_mask = 128'hFFFF_FF00;
    expect_code(cmd, StOk, "IPv4 /24");
    ref_valid[9] = 1'b1;
    ref_cmd[9]   = cmd;
    check_maps();
    check_columns();
    delete_ok(9);
    cmd.spec.sip_mask = 128'h1_FFFF_FF00;
    expect_code(cmd, StBadSpec, "IPv4 mask above bit 31");
    cmd.spec.sip_mask = 128'hFF00_FF00;
    expect_code(cmd, StBadSpec, "IPv4 mask with a hole");
    cmd.spec.sip_mask = 128'h7FFF_FFFF;
    expect_code(cmd, StBadSpec, "IPv4 mask without bit 31");
    cmd.spec.sip_mask = '0;
    cmd.spec.key_type_value = 1'b1;
    cmd.spec.dip_mask = {64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0001};
    expect_code(cmd, StBadSpec, "IPv6 mask with a hole");
    cmd.spec.dip_mask = 128'hFFFF_FFFF;
    expect_code(cmd, StBadSpec, "IPv6 mask from bit 31");
    cmd.spec.dip_mask = '0;
    cmd.spec.ethertype_mask = 16'hFF00;
    expect_code(cmd, StBadSpec, "EtherType mask FF00");
    cmd.spec.ethertype_mask = '0;
    cmd.spec.proto_mask = 8'h0F;
    expect_code(cmd, StBadSpec, "protocol mask 0F");
    cmd.spec.proto_mask = '0;
    cmd.spec.sport_lo   = 16'd10;
    cmd.spec.sport_hi   = 16'd9;
    expect_code(cmd, StBadSpec, "source port range reversed");
    cmd.spec.sport_lo = 16'd0;
    cmd.spec.dport_lo = 16'd2;
    cmd.spec.dport_hi = 16'd1;
    expect_code(cmd, StBadSpec, "destination port range reversed");
    check_maps();

    // INSERT AT IDLE, SLOT SEQUENCE AND OPERANDS
    spec = random_spec(1'b0);
    spec.key_type_value = 1'b1;
    spec.sip_mask = {{64{1'b1}}, 64'd0};
    spec.dip_mask = '1;
    spec.ethertype_mask = '1;
    spec.ethertype_value = 16'h86DD;
    spec.proto_mask = '1;
    spec.proto_value = 8'd6;
    insert_ok(20, 100, spec, 1'b1);
    idle_cycles = last_cycles;
    if (pfx_slots == 0) fail("no prefix manager slot was passed through");
    cmd = make_cmd(OpInsert, 20, 5, wildcard_spec());
    cmd.spec.sport_lo = 16'd3;
    cmd.spec.sport_hi = 16'd2;
    expect_code(cmd, StExists, "insert on a used rule with a bad spec");

    // INSERT AT FULL KEY LOAD
    key_load = 1'b1;
    insert_ok(21, 90, random_spec(1'b0), 1'b1);
    load_cycles = last_cycles;
    key_load = 1'b0;

    // RANDOM INSERTS, MODIFIES, MOVES AND DELETES
    for (int i = 0; i < 12; i++) begin
      insert_ok(30 + i, $urandom_range(50, 150), random_spec(i % 4 == 0), 1'b0);
    end
    stall_pct = 20;
    modify_ok(30, 120, random_spec(1'b0));
    modify_ok(34, 60, random_spec(1'b1));
    move_ok(31, 200);
    move_ok(35, 10);
    stall_pct = 0;
    delete_ok(32);
    delete_ok(30);

    // VALUE MAP FULL
    begin
      int unsigned distinct;
      esn_spec_t   map_spec;
      distinct = 0;
      for (int i = 0; i < NumEthEntries; i++) distinct += (ref_eth_count[i] != 0);
      for (int i = 0; distinct < NumEthEntries; i++) begin
        map_spec = wildcard_spec();
        map_spec.ethertype_mask = '1;
        map_spec.ethertype_value = 16'h9000 + 16'(i);
        insert_ok(100 + i, 7, map_spec, 1'b0);
        distinct++;
      end
      map_spec.ethertype_value = 16'hA000;
      expect_code(make_cmd(OpInsert, 99, 7, map_spec), StMapFull, "32nd EtherType");
      map_spec.ethertype_value = 16'h9000;
      insert_ok(99, 7, map_spec, 1'b0);
      delete_ok(99);
      delete_ok(100);
      map_spec.ethertype_value = 16'hA000;
      insert_ok(99, 7, map_spec, 1'b0);
    end

    // PREFIX MANAGER FAILURES
    spec = random_spec(1'b0);
    spec.key_type_value = 1'b0;
    spec.sip_mask = 128'hFFFF_0000;
    spec.dip_mask = 128'hFFFF_FF00;
    spec.ethertype_mask = '0;
    spec.proto_mask = '0;
    pm_inject[0][PmCheck] = StGroupsFull;
    expect_code(make_cmd(OpInsert, 50, 1, spec), StGroupsFull, "SIP groups full");
    pm_inject[1][PmCheck] = StLabelsFull;
    expect_code(make_cmd(OpInsert, 50, 1, spec), StLabelsFull, "DIP labels full");
    pm_inject[1][PmAcquire] = StStashFull;
    expect_code(make_cmd(OpInsert, 50, 1, spec), StStashFull, "DIP acquire fails");
    check_maps();
    pm_inject[1][PmCover] = StTableError;
    expect_code(make_cmd(OpInsert, 50, 1, spec), StTableError, "DIP cover table error");
    check_maps();
    check_columns();
    pm_inject[0][PmCheck] = StGroupsFull;
    cmd = make_cmd(OpModify, 31, 1, spec);
    expect_code(cmd, StGroupsFull, "modify with SIP groups full");
    check_maps();
    check_columns();

    // RELEASE OF A BAD LABEL
    begin
      int unsigned refs[NumEngines];
      insert_ok(50, 1, spec, 1'b0);
      for (int e = 0; e < NumEngines; e++) refs[e] = pm_total_refs(e);
      pm_inject[1][PmReleaseCheck] = StTableError;
      expect_code(make_cmd(OpDelete, 50, 0, '0), StTableError, "delete releasing a bad DIP label");
      check_maps();
      check_columns();
      pm_inject[0][PmReleaseCheck] = StTableError;
      expect_code(make_cmd(OpModify, 50, 2, spec), StTableError, "modify releasing a bad SIP label");
      check_maps();
      check_columns();
      for (int e = 0; e < NumEngines; e++) begin
        if (pm_total_refs(e) != refs[e]) fail($sformatf("engine %0d references changed", e));
      end
      delete_ok(50);
    end
    for (int e = 0; e < NumEngines; e++) begin
      for (int o = 0; o < 8; o++) begin
        if (pm_inject[e][o] != StOk)
          fail($sformatf("injected failure %0d of engine %0d unused", o, e));
      end
    end

    status_order_cases();
    rebuild_meta_cases();

    // COUNTERS
    bank_packets[0][33] = 36'd1000;
    bank_bytes[0][33] = 48'd64000;
    bank_packets[1][33] = 36'hF_FFFF_FFF0;
    bank_bytes[1][33] = 48'd5;
    cmd = make_cmd(OpCounters, 33, 0, '0);
    expect_code(cmd, StOk, "counter read");
    if ((last_sts.packets != 36'd1000 + 36'hF_FFFF_FFF0) || (last_sts.bytes != 48'd64005)) begin
      fail($sformatf("counter read %0d %0d", last_sts.packets, last_sts.bytes));
    end
    if ((slot_log.size() != 2) || (slot_log[0].parity == slot_log[1].parity) ||
        slot_log[0].arg[CountClearBit]) begin
      fail("counter read is not two plain count slots of each parity");
    end
    cmd.clear = 1'b1;
    expect_code(cmd, StOk, "counter read and clear");
    cmd.clear = 1'b0;
    expect_code(cmd, StOk, "counter read after clear");
    if ((last_sts.packets != 0) || (last_sts.bytes != 0)) fail("counters not cleared");

    // COLUMN FULL CASES
    // Fill every block around the real rules with synthetic columns.
    /* verilator unroll_disable */
    for (int b = 0; b < NumBlocks; b++) begin
      /* verilator unroll_disable */
      for (int c = 0; c < BlockCols; c++) begin
        if (!col_valid[b*BlockCols+c]) begin
          @(negedge clk);
          col_valid[b*BlockCols+c] = 1'b1;
          col_prio[b*BlockCols+c]  = 16'd0;
          col_rule[b*BlockCols+c]  = RuleW'(FillRule);
        end
      end
    end
    expect_code(make_cmd(OpInsert, 51, 1, mac_spec()), StMacFull, "MAC rule, table full");
    expect_code(make_cmd(OpInsert, 51, 1, wildcard_spec()), StRulesFull, "table full");
    expect_code(make_cmd(OpModify, 33, 1, wildcard_spec()), StRulesFull, "modify, table full");
    expect_code(make_cmd(OpMove, 33, 1, '0), StRulesFull, "move, table full");
    /* verilator unroll_disable */
    for (int r = 0; r < NumRules; r++) begin
      if (ref_valid[r]) delete_ok(r);
    end

    // NEIGHBOUR SHIFT
    // The only free column is at the end of block 1; a rule ranked in the
    // middle of that block needs the columns after it shifted up.
    /* verilator unroll_disable */
    for (int b = 1; b < NumBlocks; b++) clear_block(b);
    fill_block(0);
    /* verilator unroll_disable */
    for (int b = 2; b < NumBlocks; b++) preload_block(b, 0, BlockCols - 1, 5000);
    preload_block(1, 0, BlockCols - 2, 3000);
    insert_ok(52, 3000 - 59, wildcard_spec(), 1'b0);
    if (ref_column[52] != BlockCols + 59) begin
      fail($sformatf("shifted insert landed in column %0d", ref_column[52]));
    end
    /* verilator unroll_disable */
    for (int c = 60; c < BlockCols; c++) begin
      if (!col_valid[BlockCols+c] || (col_rule[BlockCols+c] != RuleW'(SyntheticRule + BlockCols + c - 1))) begin
        fail($sformatf(
             "column %0d after the shift holds rule %0d", BlockCols + c, col_rule[BlockCols+c]));
      end
    end
    delete_ok(52);

    // MAC BLOCK EVICTION
    // Block 0 holds real rules ranked by column, two of them without MAC
    // match, and every other block is full of synthetic columns. Expected
    // columns below are worked out by hand from the placement rules: the
    // evicted rule is the one without MAC match nearest to the gap.
    /* verilator unroll_disable */
    for (int b = 0; b < NumBlocks; b++) clear_block(b);
    for (int b = 1; b < NumMacBlocks; b++) fill_block(b);
    /* verilator unroll_disable */
    for (int b = NumMacBlocks; b < NumBlocks; b++) preload_block(b, 0, BlockCols - 1, 5000);
    /* verilator unroll_disable */
    for (int c = 0; c < BlockCols; c++) begin
      insert_ok(EvictRule + c, 5001 - c, ((c == 20) || (c == 60)) ? wildcard_spec() : mac_spec(),
                1'b0);
      if (ref_column[EvictRule+c] != c)
        fail($sformatf("rule %0d not in column %0d", EvictRule + c, c));
    end
    expect_code(make_cmd(OpInsert, EvictRule + 70, 4945, dmac_spec()), StMacFull,
                "MAC rule, no column free for an evicted rule");

    // The rule of column 60 leaves for block 2 column 59 after four shifts
    // there, and the MAC rule takes column 57 after three shifts in block 0.
    @(negedge clk);
    col_valid[2*BlockCols+63] = 1'b0;
    begin
      int unsigned commits_before;
      commits_before = commits_seen;
      insert_ok(EvictRule + 70, 4945, dmac_spec(), 1'b0);
      evict_cycles = last_cycles;
      if (commits_seen - commits_before != 9) begin
        fail($sformatf("eviction used %0d commits, expected 9", commits_seen - commits_before));
      end
    end
    if ((ref_column[EvictRule+60] != 2 * BlockCols + 59) || (ref_column[EvictRule+70] != 57) ||
        (ref_column[EvictRule+57] != 58) || (ref_column[EvictRule+59] != 60)) begin
      fail($sformatf(
           "evicted, inserted and shifted rules in columns %0d %0d %0d %0d, expected %0d 57 58 60",
           ref_column[EvictRule+60],
           ref_column[EvictRule+70],
           ref_column[EvictRule+57],
           ref_column[EvictRule+59],
           2 * BlockCols + 59
           ));
    end
    /* verilator unroll_disable */
    for (int c = 60; c < BlockCols; c++) begin
      if (!col_valid[2*BlockCols+c] ||
          (col_rule[2*BlockCols+c] != RuleW'(SyntheticRule + 2 * BlockCols + c - 1))) begin
        fail($sformatf(
             "column %0d after the eviction shift holds rule %0d",
             2 * BlockCols + c,
             col_rule[2*BlockCols+c]
             ));
      end
    end

    // A modify to a MAC spec evicts the old version of the same rule, which
    // then holds block 3 column 19 until the commit clears it.
    @(negedge clk);
    col_valid[3*BlockCols+20] = 1'b0;
    begin
      int unsigned commits_before;
      commits_before = commits_seen;
      modify_ok(EvictRule + 20, 4981, dmac_spec());
      if (commits_seen - commits_before != 3) begin
        fail($sformatf("self eviction used %0d commits", commits_seen - commits_before));
      end
    end
    if ((ref_column[EvictRule+20] != 20) || col_valid[3*BlockCols+19] ||
        (col_rule[3*BlockCols+20] != RuleW'(SyntheticRule + 3 * BlockCols + 19))) begin
      fail("modify with a self eviction left the wrong columns");
    end
    expect_code(make_cmd(OpInsert, EvictRule + 71, 4945, dmac_spec()), StMacFull,
                "MAC rule, every MAC column holds a MAC rule");
    /* verilator unroll_disable */
    for (int r = 0; r < NumRules; r++) begin
      if (ref_valid[r]) delete_ok(r);
    end
    /* verilator unroll_disable */
    for (int b = 0; b < NumBlocks; b++) clear_block(b);
    fill_block(0);

    placement_cases();
    moved_meta_cases();
    fill_block(0);

    // RULE TABLE PARITY
    // Rule 60 is written with a flipped parity bit; the rule stays in place
    // but every command that reads it gets TABLE_ERROR ahead of the state check.
    /* verilator unroll_disable */
    for (int b = 1; b < NumBlocks; b++) clear_block(b);
    force dut.u_rtab.piece_wdata = {~(^dut.new_q), dut.new_q};
    insert_ok(60, 77, wildcard_spec(), 1'b0);
    release dut.u_rtab.piece_wdata;
    expect_code(make_cmd(OpInsert, 60, 1, wildcard_spec()), StTableError, "insert on a bad entry");
    expect_code(make_cmd(OpModify, 60, 1, wildcard_spec()), StTableError, "modify a bad entry");
    expect_code(make_cmd(OpMove, 60, 1, '0), StTableError, "move a bad entry");
    expect_code(make_cmd(OpDelete, 60, 1, '0), StTableError, "delete a bad entry");
    expect_code(make_cmd(OpCounters, 60, 1, '0), StTableError, "counters of a bad entry");
    scrub_reports = 0;
    repeat (1200) @(negedge clk);
    if (scrub_reports == 0) fail("the idle slots never reported the bad rule table entry");

    // LABEL ENTRY REBUILD
    // Rule 60's entry still reads bad, so a count over the rule table fails.
    spec = wildcard_spec();
    spec.key_type_mask = 1'b1;
    spec.sip_mask = 128'hFFFF_0000;
    spec.sip_value = 128'h0A0B_0000;
    cmd = make_cmd(OpRebuildLabel, 0, 0, spec);
    cmd.target = '{table_id: 6'd31, part: '0, row: 12'd1};
    expect_code(cmd, StTableError, "label rebuild over a bad rule entry");

    // RULE ENTRY REBUILD
    spec = wildcard_spec();
    spec.dmac_mask = '1;
    spec.ethertype_mask = '1;
    expect_code(make_cmd(OpRebuildRule, 60, 0, spec), StMismatch, "rule rebuild, wrong spec");
    expect_code(make_cmd(OpRebuildRule, 60, 0, wildcard_spec()), StOk, "rule rebuild");
    expect_code(make_cmd(OpRebuildRule, 60, 0, wildcard_spec()), StMismatch,
                "rule rebuild of a good entry");
    expect_code(make_cmd(OpRebuildRule, 70, 0, wildcard_spec()), StMismatch,
                "rule rebuild of an unused good entry");
    cmd = make_cmd(OpRebuildRule, 60, 0, wildcard_spec());
    cmd.spec.sport_lo = 16'd9;
    cmd.spec.sport_hi = 16'd8;
    expect_code(cmd, StBadSpec, "rule rebuild with a bad spec");
    delete_ok(60);

    // A data bit of the entry flipped: the priority's low bit.
    spec = wildcard_spec();
    spec.key_type_mask = 1'b1;
    spec.sip_mask = 128'hFFFF_0000;
    spec.sip_value = 128'h0A0B_0000;
    spec.ethertype_mask = '1;
    spec.ethertype_value = 16'h0800;
    force dut.u_rtab.piece_wdata = {^dut.new_q, dut.new_q ^ 2};
    insert_ok(61, 78, spec, 1'b0);
    release dut.u_rtab.piece_wdata;
    expect_code(make_cmd(OpDelete, 61, 1, '0), StTableError, "delete a bad entry");
    cmd = make_cmd(OpRebuildRule, 61, 0, spec);
    cmd.spec.dmac_mask = '1;
    cmd.spec.ethertype_mask = '0;
    expect_code(cmd, StMismatch, "rule rebuild, two fields wrong");
    expect_code(make_cmd(OpRebuildRule, 61, 0, spec), StOk, "rule rebuild of a data bit");
    freed_column = ref_column[61];
    delete_ok(61);
    if (!update_written[freed_column]) fail("a deleted column is not in the written set");

    // LABEL ENTRY REBUILD, COUNTS
    for (int r = 62; r < 66; r++) begin
      spec.sip_value = (r == 65) ? 128'h0A0C_0000 : 128'h0A0B_0000;
      spec.dip_mask = 128'hFF00_0000;
      spec.dip_value = 128'h0B00_0000;
      insert_ok(r, 400 - r, spec, 1'b0);
    end
    /* verilator unroll_disable */
    for (int c = 0; c < NumCols; c++) begin
      if (update_written[c] != col_valid[c]) begin
        fail($sformatf("column %0d written %0b after a pass", c, update_written[c]));
      end
    end
    begin
      pfx_key_t    key;
      int unsigned label;
      int unsigned rebuilds;
      key = {1'b0, PfxLenW'(16), 128'h0A0B_0000};
      label = pm_label_of[0][key];
      spec.sip_value = 128'h0A0B_0000;
      cmd = make_cmd(OpRebuildLabel, 0, 0, spec);
      cmd.target = '{table_id: 6'd31, part: '0, row: ErrRowW'(label)};
      rebuilds = pm_ops[1][PmRebuild];
      expect_code(cmd, StOk, "SIP label rebuild");
      if ((pm_rebuild_cmd[0].count != 3) || (pm_rebuild_cmd[0].label != LabelW'(label)) ||
          (pm_rebuild_cmd[0].length != 16) || (pm_rebuild_cmd[0].prefix != 128'h0A0B_0000) ||
          (pm_ops[1][PmRebuild] != rebuilds)) begin
        fail($sformatf("SIP label rebuild sent %p", pm_rebuild_cmd[0]));
      end
      if (last_cycles < NumRules) fail($sformatf("label count took %0d cycles", last_cycles));
      pm_inject[0][PmRebuild] = StMismatch;
      expect_code(cmd, StMismatch, "SIP label rebuild refused by the manager");
      key = {1'b0, PfxLenW'(8), 128'h0B00_0000};
      cmd.target = '{table_id: 6'd32, part: '0, row: ErrRowW'(pm_label_of[1][key])};
      expect_code(cmd, StOk, "DIP label rebuild");
      if ((pm_rebuild_cmd[1].count != 4) || (pm_rebuild_cmd[1].length != 8)) begin
        fail($sformatf("DIP label rebuild sent %p", pm_rebuild_cmd[1]));
      end
      cmd.target.table_id = 6'd30;
      expect_code(cmd, StBadIndex, "label rebuild of table 30");
      cmd.target = '{table_id: 6'd31, part: '0, row: 12'd0};
      expect_code(cmd, StBadIndex, "label rebuild of label 0");
      cmd.target.row = 12'd512;
      expect_code(cmd, StBadIndex, "label rebuild of label 512");
      cmd.target.row = ErrRowW'(label);
      cmd.spec.sip_mask = '0;
      expect_code(cmd, StBadSpec, "label rebuild of a /0 prefix");
      cmd.spec.sip_mask = 128'hFFFF_0000;
      cmd.spec.dport_lo = 16'd9;
      cmd.spec.dport_hi = 16'd8;
      expect_code(cmd, StBadSpec, "label rebuild with a reversed port range");
    end

    // PART REPAIR
    // Rules 62 to 65 sit in block 1, in part 0 of every one-bit table.
    clear_block(0);
    model_bvmem_ok = 1'b1;
    model_range_ok = 1'b1;
    check_target = 1'b1;
    stall_pct = 15;
    repair_cmd(make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec), StNoRepair, -1, "",
               "repair rule with no repair open");
    repair_cmd(open_cmd(23, 0, 0), StBadIndex, -1, "", "open table 23");
    repair_cmd(open_cmd(3, NumCols / 128, 0), StBadIndex, -1, "", "open past the last part");
    repair_cmd(open_cmd(8, (NumMacCols + 127) / 128, 0), StBadIndex, -1, "",
               "open past the last MAC part");
    repair_cmd(open_cmd(19, 3 * NumCols / 128, 0), StBadIndex, -1, "",
               "open past the last high range part");
    repair_cmd(open_cmd(22, 2 * NumCols / 128, 0), StBadIndex, -1, "",
               "open past the last low range part");
    repair_cmd(open_cmd(5, 0, 256), StBadIndex, -1, "", "open row 256 of a 256-row table");
    repair_cmd(open_cmd(0, 0, 512), StBadIndex, -1, "", "open row 512");
    open_ok(4, 1, 300, "open an empty part");
    model_bvmem_ok = 1'b0;
    open_ok(4, 1, 300, "open an empty part that reads good");
    repair_cmd(make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec), StNoRepair, -1, "",
               "repair rule outside the part");
    model_bvmem_ok = 1'b1;
    open_ok(4, 0, 300, "open part 0");
    begin
      int owed;
      owed = next_owed(4, 0);
      repair_cmd(make_cmd(OpRepairRule, 70, 0, ref_cmd[62].spec), StAbsent, owed, "",
                 "repair rule of an unused index");
      cmd = make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec);
      cmd.spec.sport_lo = 16'd9;
      cmd.spec.sport_hi = 16'd8;
      repair_cmd(cmd, StBadSpec, owed, "", "repair rule with a bad spec");
      cmd = make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec);
      cmd.spec.ethertype_value = 16'h86DD;
      repair_cmd(cmd, StSpecDiffer, owed, "", "repair rule with another EtherType");
      cmd = make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec);
      cmd.spec.smac_mask = 48'hFF;
      repair_cmd(cmd, StSpecDiffer, owed, "", "repair rule with a MAC match");
      cmd = make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec);
      cmd.spec.sip_value = 128'h0A0C_0000;
      repair_cmd(cmd, StSpecDiffer, owed, "", "repair rule with another prefix");
      @(negedge clk);
      col_rule[ref_column[62]] = RuleW'(SyntheticRule);
      repair_cmd(make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec), StNoRepair, owed, "",
                 "repair rule whose column names another rule");
      @(negedge clk);
      col_rule[ref_column[62]] = RuleW'(62);
    end
    supply_ok(62, "supply rule 62");
    expect_code(make_cmd(OpCounters, 62, 0, '0), StOk, "counter read in a repair");
    supply_ok(63, "supply rule 63 after a counter read");
    supply_ok(62, "supply rule 62 again");
    cmd = make_cmd(OpRepairRule, 62, 0, '0);
    cmd.opcode = 4'd12;
    expect_code(cmd, StBadOpcode, "opcode 12 in a repair");
    supply_ok(64, "supply rule 64 after a bad opcode");
    model_bvmem_ok = 1'b0;
    supply_ok(65, "supply the last rule, part mismatch");
    model_bvmem_ok = 1'b1;
    supply_ok(65, "supply the last rule again");
    repair_cmd(make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec), StNoRepair, -1, "",
               "repair rule after the repair closed");

    // The write step takes the ok flag of the unit that owns the table.
    open_ok(20, 1, 7, "open a low range part");
    model_range_ok = 1'b0;
    for (int r = 62; r < 66; r++) supply_ok(r, "supply to a low range part");
    model_range_ok = 1'b1;
    model_bvmem_ok = 1'b0;
    supply_ok(62, "resupply to a low range part");
    model_bvmem_ok = 1'b1;

    // Table-changing commands close the repair; a rebuild does too.
    open_ok(4, 0, 300, "open before an insert");
    insert_ok(66, 100, ref_cmd[62].spec, 1'b0);
    repair_cmd(make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec), StNoRepair, -1, "",
               "repair rule after an insert");
    open_ok(4, 0, 300, "open before a rule rebuild");
    expect_code(make_cmd(OpRebuildRule, 62, 0, ref_cmd[62].spec), StMismatch,
                "rebuild of a good entry");
    repair_cmd(make_cmd(OpRepairRule, 62, 0, ref_cmd[62].spec), StNoRepair, -1, "",
               "repair rule after a rule rebuild");

    // A label-table part builds the cover of the rule's own engine.
    begin
      int unsigned covers[NumEngines];
      for (int e = 0; e < NumEngines; e++) covers[e] = pm_ops[e][PmCover];
      open_ok(1, 0, 5, "open a SIP label part");
      for (int r = 62; r < 67; r++) supply_ok(r, "supply to a SIP label part");
      if ((pm_ops[0][PmCover] != covers[0] + 5) || (pm_ops[1][PmCover] != covers[1])) begin
        fail("a SIP label repair did not build one SIP cover per rule");
      end
    end

    // Columns 42 and 85 straddle two high range parts.
    preload_block(0, 42, 42, 4000);
    preload_block(1, 85 - BlockCols, 85 - BlockCols, 50);
    open_ok(19, 0, 5, "open high range part 0");
    open_ok(19, 1, 5, "open high range part 1");
    open_ok(19, 2, 5, "open high range part 2");
    open_ok(20, 0, 5, "open low range part 0");
    if ((next_owed(19, 0) != 42) || (next_owed(19, 2) != 85)) begin
      fail("straddling columns not owed by both parts");
    end
    clear_block(0);
    clear_block(1);

    // FREE-COLUMN HEAL
    stall_pct = 0;
    settle();
    exp_target = '{table_id: 6'd5, part: 5'd1, row: 12'd7};
    slot_log.delete();
    log_entry(5, 1, 7);
    settle();
    if (slot_text() != " UopHeal/0 UopHeal/1") fail($sformatf("heal slots '%s'", slot_text()));
    slot_log.delete();
    log_entry(23, 0, 3);
    log_entry(30, 0, 3);
    settle();
    if (slot_log.size() != 0) fail("a bucket or rule-table log entry was healed");
    check_target = 1'b0;
    for (int t = 0; t < 6; t++) log_entry(t, 0, 9);
    settle();
    if (slot_log.size() != 8) fail($sformatf("six quick log entries gave %0d heal slots, expected 8",
                                             slot_log.size()));
    slot_log.delete();
    log_entry(5, 1, 7);
    log_entry(6, 0, 9);
    run_cmd(make_cmd(OpCounters, 62, 0, '0));
    settle();
    if (slot_text() != " UopHeal/0 UopHeal/1 UopCount/0 UopCount/0 UopHeal/0 UopHeal/1") begin
      fail($sformatf("heals and a waiting command ran as '%s'", slot_text()));
    end
    check_target = 1'b1;

    // A heal leaves an open repair alone.
    open_ok(3, 0, 11, "open before a heal");
    exp_target = '{table_id: 6'd7, part: 5'd0, row: 12'd11};
    log_entry(7, 0, 11);
    settle();
    exp_target = '{table_id: 6'd3, part: 5'd0, row: 12'd11};
    for (int r = 62; r < 67; r++) supply_ok(r, "supply after a heal");
    check_target = 1'b0;

    // STATUS BACKPRESSURE
    @(negedge clk);
    host_update_sts_ready = 1'b0;
    host_update_cmd = make_cmd(OpCounters, 33, 0, '0);
    host_update_cmd.seq = next_seq;
    host_update_cmd_valid = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (update_host_cmd_ready) fail("command taken without status room");
    end
    host_update_cmd_valid = 1'b0;
    host_update_sts_ready = 1'b1;

    if (pm_stray_start)
      fail("prefix manager started while busy or granted a slot it did not ask for");
    $display("insert cycles: idle %0d, full key load %0d, with an eviction %0d", idle_cycles,
             load_cycles, evict_cycles);
    $display("update slots per insert %0d", PassSteps + 5);
    $display("passes %0d commits %0d prefix slots %0d scrub reports %0d", passes_seen,
             commits_seen, pfx_slots, scrub_reports);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
