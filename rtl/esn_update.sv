// Command execution, placement, column passes and commits.
module esn_update
  import esn_pkg::*;
  import esn_update_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake_adv,
    input esn_slot_t [NumStages-1:0] intake_slot,
    input logic intake_init_done,
    // COMMANDS AND STATUS
    input esn_cmd_t host_update_cmd,
    input logic host_update_cmd_valid,
    output logic update_host_cmd_ready,
    output esn_sts_t update_host_sts,
    output logic update_host_sts_valid,
    input logic host_update_sts_ready,
    output logic update_host_busy,
    // SLOTS
    output esn_slot_req_t update_intake_req,
    input logic intake_update_grant,
    // PREFIX MANAGERS
    output esn_pm_cmd_t [NumEngines-1:0] update_pfxmgr_cmd,
    input esn_pm_sts_t [NumEngines-1:0] pfxmgr_update_sts,
    input esn_slot_req_t [NumEngines-1:0] pfxmgr_update_req,
    output logic [NumEngines-1:0] update_pfxmgr_grant,
    // VALUE MAPS
    output esn_vmap_eth_ctl_t update_vmap_eth_ctl,
    input esn_vmap_eth_sts_t vmap_update_eth_sts,
    output esn_vmap_proto_ctl_t update_vmap_proto_ctl,
    input esn_vmap_proto_sts_t vmap_update_proto_sts,
    // POSTED OPERANDS
    output esn_pass_t update_pass,
    output esn_commit_t update_resolve_commit,
    output esn_meta_t update_resolve_meta,
    output esn_act_wr_t update_action_wr,
    // PLACEMENT
    // verilator lint_off UNUSEDSIGNAL
    // Placement reads the valid bits with the block metadata instead.
    input logic [NumCols-1:0] resolve_valid,
    // verilator lint_on UNUSEDSIGNAL
    output logic [BlockW-1:0] update_resolve_block,
    input esn_col_info_t [BlockCols-1:0] resolve_update_block_info,
    // RESPONSES
    // verilator lint_off UNUSEDSIGNAL
    // A move copies the action as read; a read error is the action store's to report.
    input esn_act_rsp_t action_update_act_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input esn_count_rsp_t action_update_count_rsp,
    output esn_err_rpt_t update_scrub_err,
    // PART REPAIR AND HEAL
    input esn_err_rpt_t scrub_update_logged,
    output esn_target_t update_repair_target,
    output logic [NumCols-1:0] update_written,
    output logic update_repair_clear,
    input logic bvmem_update_repair_ok,
    input logic range_update_repair_ok
);


  localparam int unsigned StepW = $clog2(PassSteps);

  seq_state_e  state_q;
  seq_state_e  state_next;
  esn_slot_req_t req_q;
  esn_cmd_t    cmd_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the column, codes and labels of the old version are released.
  rule_entry_t old_q;
  // verilator lint_on UNUSEDSIGNAL
  rule_entry_t new_q;
  esn_status_e code_q;

  logic is_insert;
  logic is_modify;
  logic is_delete;
  logic is_move;

  assign is_insert = (cmd_q.opcode == OpInsert);
  assign is_modify = (cmd_q.opcode == OpModify);
  assign is_delete = (cmd_q.opcode == OpDelete);
  assign is_move   = (cmd_q.opcode == OpMove);

  logic is_repair_open;
  logic is_repair_rule;
  logic is_rebuild_rule;
  logic is_rebuild_label;
  logic repair_flow;  // spec checked against the rule's own entry

  assign is_repair_open   = (cmd_q.opcode == OpRepairOpen);
  assign is_repair_rule   = (cmd_q.opcode == OpRepairRule);
  assign is_rebuild_rule  = (cmd_q.opcode == OpRebuildRule);
  assign is_rebuild_label = (cmd_q.opcode == OpRebuildLabel);
  assign repair_flow      = is_repair_rule || is_rebuild_rule;

  // REPAIR AND REBUILD STATE
  logic                                     repair_target_bad;
  logic                                     label_target_bad;
  logic                                     repair_member;
  logic        [                       5:0] repair_table;
  logic                                     owed_valid;
  logic        [                  ColW-1:0] owed_column;
  logic                                     repair_label;
  logic                                     repair_ok;
  logic                                     label_engine;
  logic                                     target_bad;
  logic                                     check_fail;  // any verify check failed
  esn_status_e                              verify_code;
  logic                                     repair_close;
  logic        [              EthCodeW-1:0] derived_eth_code;
  logic        [            ProtoCodeW-1:0] derived_proto_code;
  rule_entry_t                              rebuild_entry;
  logic                                     rebuild_accept;
  logic                                     meta_ok;
  logic                                     spec_differ;
  logic                                     labels_differ;
  logic                                     scan_error;
  logic                                     scan_block_last;
  logic                                     scan_last;
  logic        [             RefCountW-1:0] label_count_q;

  // COMMAND INTAKE
  // A waiting heal goes ahead of the next command, but never twice in a row
  // while a command waits.
  logic cmd_pop;
  logic heal_valid;
  logic heal_go;
  logic heal_last_q;

  assign heal_go = (state_q == SeqIdle) && intake_init_done && heal_valid &&
      !(heal_last_q && host_update_cmd_valid && host_update_sts_ready);
  assign update_host_cmd_ready = (state_q == SeqIdle) && intake_init_done && host_update_sts_ready &&
      !heal_go;
  assign cmd_pop = update_host_cmd_ready && host_update_cmd_valid;
  assign update_host_busy = (state_q != SeqIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_last_q <= 1'b0;
    end else if (heal_go) begin
      heal_last_q <= 1'b1;
    end else if (cmd_pop) begin
      heal_last_q <= 1'b0;
    end
  end

  // RULE TABLE
  logic                    index_bad;
  logic                    rtab_read;
  logic                    rtab_write;
  logic        [RuleW-1:0] rtab_rule;
  rule_entry_t             rtab_wdata;
  rule_entry_t             rtab_rdata;
  logic                    rtab_error;
  logic                    scan_read;
  logic        [RuleW-1:0] scan_rule;

  assign rtab_read  = ((state_q == SeqRead) && !index_bad) || (state_q == SeqShiftRead) || scan_read;
  assign rtab_write = (state_q == SeqWrite) || (state_q == SeqShiftWrite);

  esn_update_rtab #(
      .EntryW($bits(rule_entry_t))
  ) u_rtab (
      .clk           (clk),
      .rst_n         (rst_n),
      .intake_adv    (intake_adv),
      .intake_slot_s0(intake_slot[StageKey]),
      .rtab_read     (rtab_read),
      .rtab_write    (rtab_write),
      .rtab_rule     (rtab_rule),
      .rtab_wdata    (rtab_wdata),
      .rtab_rdata    (rtab_rdata),
      .rtab_error    (rtab_error),
      .rtab_scrub_err(update_scrub_err)
  );

  // SPEC CHECKS
  logic                                      spec_check_fail;
  esn_status_e                               check_code;
  logic                                      check_mac;
  logic                                      check_ipv6;
  logic        [NumEngines-1:0][PfxLenW-1:0] check_length;
  logic        [NumEngines-1:0][  AddrW-1:0] check_prefix;
  esn_pass_t                                 check_pass;

  esn_update_check u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_cmd_q   (cmd_q),
      .rtab_valid     (rtab_rdata.valid),
      .rtab_error     (rtab_error),
      .check_index_bad(index_bad),
      .check_fail     (spec_check_fail),
      .check_code     (check_code),
      .check_mac      (check_mac),
      .check_ipv6     (check_ipv6),
      .check_length   (check_length),
      .check_prefix   (check_prefix),
      .check_pass     (check_pass)
  );

  // VALUE MAP ROOM
  logic eth_needed;
  logic proto_needed;
  logic map_full;

  assign eth_needed = !check_pass.eth_any;
  assign proto_needed = !check_pass.proto_any;
  assign map_full = (eth_needed && !vmap_update_eth_sts.hit && !vmap_update_eth_sts.room) ||
      (proto_needed && !vmap_update_proto_sts.hit && !vmap_update_proto_sts.room);

  // PLACEMENT
  logic                    place_start;
  logic                    place_started_q;
  logic                    place_done;
  logic                    place_shift;
  logic                    place_evict_ready;
  logic                    evict_q;
  logic                    shift_q;
  logic        [ ColW-1:0] shift_cursor;
  logic        [ ColW-1:0] move_source;
  logic        [ ColW-1:0] move_target;
  logic                    shift_last;
  logic        [PrioW-1:0] move_prio_q;
  logic        [RuleW-1:0] move_rule_q;
  logic                    copy_flow;
  esn_status_e             place_status;
  logic        [ ColW-1:0] place_column;

  assign place_start = ((state_q == SeqPlace) || (state_q == SeqEvictPlace)) && !place_started_q;

  // Repair checks and the rebuild scan read the metadata of other blocks.
  logic [BlockW-1:0] place_block;
  logic [BlockW-1:0] scan_block;

  always_comb begin
    update_resolve_block = place_block;
    if (state_q == SeqRepMeta) begin
      update_resolve_block = BlockW'(old_q.column >> BlockColW);
    end else if (state_q == SeqRbScan) begin
      update_resolve_block = scan_block;
    end
  end

  esn_update_place u_place (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .place_start              (place_start),
      .place_mac                (new_q.mac),
      .place_prio               (cmd_q.prio),
      .place_rule               (cmd_q.rule),
      .place_evict              (state_q == SeqEvictPlace),
      .update_resolve_block     (place_block),
      .resolve_update_block_info(resolve_update_block_info),
      .place_done               (place_done),
      .place_status             (place_status),
      .place_column             (place_column),
      .place_shift              (place_shift),
      .place_evict_ready        (place_evict_ready),
      .mark_write               ((state_q == SeqWrite) && new_q.valid),
      .mark_column              (new_q.column),
      .mark_mac                 (new_q.mac),
      .shift_latch              (state_q == SeqShiftStart),
      .shift_step               (state_q == SeqShiftWrite),
      .shift_active             (shift_q),
      .shift_cursor             (shift_cursor),
      .shift_source             (move_source),
      .shift_last               (shift_last),
      .shift_prio               (move_prio_q),
      .shift_rule               (move_rule_q)
  );

  // NEIGHBOUR SHIFT
  rule_entry_t            shift_entry;
  logic        [ColW-1:0] clear_column;

  assign clear_column = shift_q ? move_source :
      ((state_q == SeqVerify) ? rtab_rdata.column : old_q.column);

  assign move_target = shift_q ? shift_cursor : new_q.column;
  assign copy_flow = is_move || shift_q;

  always_comb begin
    shift_entry = rtab_rdata;
    shift_entry.column = shift_cursor;
  end

  assign rtab_rule  = scan_read ? scan_rule : (shift_q ? move_rule_q : cmd_q.rule);
  assign rtab_wdata = shift_q ? shift_entry : new_q;

  // PREFIX MANAGER OPS
  logic                                     pm_run;
  logic                                     pm_engine;
  logic                                     pm_done;
  logic                                     pm_skipped;
  esn_pm_op_e                               pm_op;
  logic        [NumEngines-1:0]             pm_skip;
  logic        [NumEngines-1:0][LabelW-1:0] pm_label;
  logic        [NumEngines-1:0]             acquired_q;
  // verilator lint_off UNUSEDSIGNAL
  esn_pm_sts_t                              pm_result;  // the fresh flag is not needed here
  // verilator lint_on UNUSEDSIGNAL
  logic                                     slot_grant;

  assign pm_run = (state_q == SeqPmCheck) || (state_q == SeqPmAcquire) ||
      (state_q == SeqPmCover) || (state_q == SeqPmUndo) || (state_q == SeqPmRelease) ||
      (state_q == SeqRlRebuild);
  assign pm_skipped = pm_skip[pm_engine];

  always_comb begin
    pm_op   = PmIdle;
    pm_skip = '0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      pm_label[engine] = (state_q == SeqPmRelease) ? old_q.label[engine] : new_q.label[engine];
      if (state_q == SeqRlRebuild) begin
        pm_label[engine] = cmd_q.target.row[LabelW-1:0];
      end
      unique case (state_q)
        SeqPmCheck: begin
          pm_op = PmCheck;
          pm_skip[engine] = (check_length[engine] == '0);
        end
        SeqPmAcquire: begin
          pm_op = PmAcquire;
          pm_skip[engine] = (check_length[engine] == '0);
        end
        SeqPmCover: begin
          pm_op = PmCover;
          pm_skip[engine] = is_repair_rule && (label_engine != 1'(engine));
        end
        SeqRlRebuild: begin
          pm_op = PmRebuild;
          pm_skip[engine] = label_engine != 1'(engine);
        end
        SeqPmUndo: begin
          pm_op = PmRelease;
          pm_skip[engine] = !acquired_q[engine] || (new_q.label[engine] == '0);
        end
        SeqPmRelease: begin
          pm_op = PmRelease;
          pm_skip[engine] = (old_q.label[engine] == '0);
        end
        default: begin
        end
      endcase
    end
  end

  esn_update_pm u_pm (
      .clk                (clk),
      .rst_n              (rst_n),
      .pm_run             (pm_run),
      .pm_restart         (state_next != state_q),
      .pm_op              (pm_op),
      .pm_skip            (pm_skip),
      .pm_ipv6            (check_ipv6),
      .pm_length          (check_length),
      .pm_prefix          (check_prefix),
      .pm_label           (pm_label),
      .pm_count           (label_count_q),
      .pm_engine          (pm_engine),
      .pm_done            (pm_done),
      .pm_result          (pm_result),
      .update_pfxmgr_cmd  (update_pfxmgr_cmd),
      .pfxmgr_update_sts  (pfxmgr_update_sts),
      .pfxmgr_update_req  (pfxmgr_update_req),
      .update_pfxmgr_grant(update_pfxmgr_grant),
      .engine_req         (req_q),
      .engine_grant       (slot_grant),
      .update_intake_req  (update_intake_req),
      .intake_update_grant(intake_update_grant)
  );

  // SLOT REQUESTS
  logic          [StepW-1:0] step_q;
  logic                      slot_state;
  logic                      slot_last;
  esn_slot_req_t             slot_next;

  always_comb begin
    slot_next = '0;
    slot_next.valid = 1'b1;
    slot_state = 1'b1;
    slot_last = 1'b1;
    unique case (state_q)
      SeqPass: begin
        slot_next.uop = UopPass;
        slot_next.arg = SlotArgW'(step_q);
        slot_last = (step_q == StepW'(PassSteps - 1));
      end
      SeqActRead: begin
        slot_next.uop = UopActRead;
        slot_next.arg = SlotArgW'(shift_q ? move_source : old_q.column);
      end
      SeqMeta: begin
        slot_next.uop = UopMeta;
      end
      SeqActWrite: begin
        slot_next.uop = UopActWrite;
      end
      SeqCommit: begin
        slot_next.uop = UopValid;
      end
      SeqRepAcc: begin
        slot_next.uop = UopRepAcc;
      end
      SeqRepRead, SeqRepWrite: begin
        slot_next.uop = UopRepWrite;
        slot_next.arg[0] = (state_q == SeqRepWrite);
      end
      SeqHealRead, SeqHealWrite: begin
        slot_next.uop = UopHeal;
        slot_next.arg[0] = (state_q == SeqHealWrite);
      end
      SeqCountClear, SeqCount: begin
        slot_next.uop = UopCount;
        slot_next.parity_en = 1'b1;
        slot_next.parity = step_q[0];
        slot_next.arg = SlotArgW'(cmd_q.rule);
        slot_next.arg[CountClearBit] = (state_q == SeqCountClear) || cmd_q.clear;
        slot_last = step_q[0];
      end
      default: begin
        slot_state = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (slot_grant) begin
      req_q.valid <= 1'b0;
    end else if (slot_state && !req_q.valid) begin
      req_q <= slot_next;
    end
  end

  // RESPONSES
  logic       valid_done;
  logic [1:0] count_seen;

  assign valid_done = intake_adv && (intake_slot[StageResult].kind == SlotUpdate) &&
      (intake_slot[StageResult].uop == UopValid);

  // A repair or heal slot has done its work once it reaches stage 8: the
  // accumulator and the rebuild compare are loaded and any write is made.
  logic       slot_seen;
  esn_uop_e   slot_wait_uop;
  logic       slot_wait_write;

  always_comb begin
    slot_wait_uop   = UopRepAcc;
    slot_wait_write = 1'b0;
    unique case (state_q)
      SeqRepReadWait: slot_wait_uop = UopRepWrite;
      SeqRepWriteWait: begin
        slot_wait_uop   = UopRepWrite;
        slot_wait_write = 1'b1;
      end
      SeqHealWait: begin
        slot_wait_uop   = UopHeal;
        slot_wait_write = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign slot_seen = (intake_slot[StageMetaSelect].kind == SlotUpdate) &&
      (intake_slot[StageMetaSelect].uop == slot_wait_uop) &&
      (intake_slot[StageMetaSelect].arg[0] == slot_wait_write);

  // OPERANDS, MAPS AND STATUS
  esn_update_post u_post (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .post_pass              (((state_next == SeqPass) && (state_q != SeqPass)) ||
                               ((state_next == SeqRepAcc) && (state_q != SeqRepAcc))),
      .post_commit            ((state_next == SeqCommit) && (state_q != SeqCommit)),
      .post_meta              ((state_next == SeqMeta) && (state_q != SeqMeta)),
      .post_act               ((state_next == SeqActWrite) && (state_q != SeqActWrite)),
      .post_copy              (copy_flow),
      .post_shift             (shift_q),
      .post_insert            (is_insert),
      .post_delete            (is_delete),
      .check_pass             (check_pass),
      .post_eth_code          (new_q.eth_code),
      .post_proto_code        (new_q.proto_code),
      .post_pass_column       (repair_flow ? new_q.column :
                               ((state_q == SeqPlace) ? place_column : move_target)),
      .post_source            (shift_q ? move_source : old_q.column),
      .post_target            (move_target),
      .post_clear_column      (clear_column),
      .post_prio              (shift_q ? move_prio_q : cmd_q.prio),
      .post_rule              (shift_q ? move_rule_q : cmd_q.rule),
      .post_action            (copy_flow ? action_update_act_rsp.action : cmd_q.action),
      .update_pass            (update_pass),
      .update_resolve_commit  (update_resolve_commit),
      .update_resolve_meta    (update_resolve_meta),
      .update_action_wr       (update_action_wr),
      .map_take               (state_q == SeqTake),
      .map_undo               (state_q == SeqUndoMap),
      .map_drop               (state_q == SeqDropMap),
      .map_eth_value          (cmd_q.spec.ethertype_value),
      .map_proto_value        (cmd_q.spec.proto_value),
      .map_new_eth_any        (new_q.eth_any),
      .map_new_eth_code       (new_q.eth_code),
      .map_new_proto_any      (new_q.proto_any),
      .map_new_proto_code     (new_q.proto_code),
      .map_old_eth_any        (old_q.eth_any),
      .map_old_eth_code       (old_q.eth_code),
      .map_old_proto_any      (old_q.proto_any),
      .map_old_proto_code     (old_q.proto_code),
      .update_vmap_eth_ctl    (update_vmap_eth_ctl),
      .update_vmap_proto_ctl  (update_vmap_proto_ctl),
      .count_clear            (cmd_pop),
      .count_enable           ((state_q == SeqCount) || (state_q == SeqCountWait)),
      .action_update_count_rsp(action_update_count_rsp),
      .count_seen             (count_seen),
      .status_seq             (cmd_q.seq),
      .status_opcode          (cmd_q.opcode),
      .status_rule            (cmd_q.rule),
      .status_code            (code_q),
      .status_owed_valid      ((is_repair_open || is_repair_rule) && owed_valid),
      .status_owed_column     ((is_repair_open || is_repair_rule) ? owed_column : '0),
      .update_host_sts        (update_host_sts)
  );

  // SEQUENCER
  // The branch a command takes once its rule-table entry has been read.
  seq_state_e verify_next;

  always_comb begin
    verify_next = SeqCount;
    unique case (state_q)
      SeqVerify: begin
        if (check_fail) begin
          verify_next = SeqStatus;
        end else if (is_insert || is_modify) begin
          verify_next = SeqMap;
        end else if (is_move) begin
          verify_next = SeqPlace;
        end else if (is_delete) begin
          verify_next = SeqCommit;
        end else if (is_repair_open) begin
          verify_next = SeqRepOpen;
        end else if (is_repair_rule) begin
          verify_next = SeqRepMeta;
        end else if (is_rebuild_rule) begin
          verify_next = SeqRbScan;
        end else if (is_rebuild_label) begin
          verify_next = SeqRlScan;
        end else begin
          verify_next = SeqCount;
        end
      end
      default: begin
      end
    endcase
  end

  esn_update_seq u_seq (
      .state_q          (state_q),
      .state_next       (state_next),
      .cmd_pop          (cmd_pop),
      .heal_go          (heal_go),
      .verify_next      (verify_next),
      .is_insert        (is_insert),
      .is_move          (is_move),
      .is_repair_rule   (is_repair_rule),
      .is_rebuild_rule  (is_rebuild_rule),
      .repair_flow      (repair_flow),
      .map_full         (map_full),
      .spec_differ      (spec_differ),
      .labels_differ    (labels_differ),
      .meta_ok          (meta_ok),
      .repair_label     (repair_label),
      .pm_done          (pm_done),
      .pm_skipped       (pm_skipped),
      .pm_engine        (pm_engine),
      .pm_status        (pm_result.status),
      .place_done       (place_done),
      .place_evict_ready(place_evict_ready),
      .place_status     (place_status),
      .place_shift      (place_shift),
      .slot_grant       (slot_grant),
      .slot_last        (slot_last),
      .slot_seen        (slot_seen),
      .copy_flow        (copy_flow),
      .act_rsp_valid    (action_update_act_rsp.valid),
      .valid_done       (valid_done),
      .shift_q          (shift_q),
      .evict_q          (evict_q),
      .shift_last       (shift_last),
      .count_seen       (count_seen),
      .sts_ready        (host_update_sts_ready),
      .owed_valid       (owed_valid),
      .repair_ok        (repair_ok),
      .scan_block_last  (scan_block_last),
      .scan_last        (scan_last),
      .scan_error       (scan_error),
      .rebuild_accept   (rebuild_accept)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SeqIdle;
      step_q  <= '0;
    end else begin
      state_q <= state_next;
      if (state_next != state_q) begin
        step_q <= '0;
      end else if (slot_grant) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // PLACEMENT START
  // After an eviction the rule is placed again, and it finds the column the
  // evicted rule left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_started_q <= 1'b0;
      evict_q <= 1'b0;
    end else begin
      place_started_q <= ((state_q == SeqPlace) || (state_q == SeqEvictPlace)) && !place_done;
      if (state_q == SeqIdle) begin
        evict_q <= 1'b0;
      end else if ((state_q == SeqEvictPlace) && place_done) begin
        evict_q <= (place_status == StOk);
      end else if (state_q == SeqShiftDone) begin
        evict_q <= 1'b0;
      end
    end
  end

  // COMMAND REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
      old_q <= '0;
      new_q <= '0;
      code_q <= StOk;
      acquired_q <= '0;
    end else begin
      unique case (state_q)
        SeqIdle: begin
          if (cmd_pop) begin
            cmd_q <= host_update_cmd;
            code_q <= StOk;
            acquired_q <= '0;
          end
        end
        SeqVerify: begin
          old_q <= rtab_rdata;
          code_q <= verify_code;
          new_q <= rtab_rdata;
          new_q.prio <= cmd_q.prio;
          if (is_insert || is_modify) begin
            new_q.valid <= 1'b1;
            new_q.mac <= check_mac;
            new_q.label <= '0;
            new_q.eth_any <= check_pass.eth_any;
            new_q.proto_any <= check_pass.proto_any;
          end else if (is_delete) begin
            new_q <= '0;
          end
        end
        SeqMap: begin
          if (is_repair_rule) begin
            code_q <= spec_differ ? StSpecDiffer : code_q;
          end else if (is_rebuild_rule) begin
            new_q.eth_any    <= check_pass.eth_any;
            new_q.eth_code   <= derived_eth_code;
            new_q.proto_any  <= check_pass.proto_any;
            new_q.proto_code <= derived_proto_code;
          end else if (map_full) begin
            code_q <= StMapFull;
          end
        end
        SeqPmCheck: begin
          if (pm_done && !pm_skipped && !repair_flow) begin
            code_q <= pm_result.status;
          end
        end
        SeqRepNext: begin
          if (owed_valid) begin
            code_q <= StRepairOwed;
          end
        end
        SeqRepMeta: begin
          if (!meta_ok) begin
            code_q <= StNoRepair;
          end
        end
        SeqRepLabels: begin
          if (labels_differ) begin
            code_q <= StSpecDiffer;
          end
        end
        SeqRepReadWait: begin
          if (slot_seen && !repair_ok) begin
            code_q <= StMismatch;
          end
        end
        SeqRbCompare: begin
          new_q <= rebuild_entry;
          code_q <= rebuild_accept ? StOk : StMismatch;
        end
        SeqRlScan: begin
          if (scan_error) begin
            code_q <= StTableError;
          end
        end
        SeqRlRebuild: begin
          if (pm_done && !pm_skipped) begin
            code_q <= pm_result.status;
          end
        end
        SeqPlace: begin
          if (place_done) begin
            code_q <= place_status;
            new_q.column <= place_column;
          end
        end
        SeqEvictPlace: begin
          if (place_done && (place_status != StOk)) begin
            code_q <= StMacFull;
          end
        end
        SeqShiftWrite: begin
          if (move_rule_q == cmd_q.rule) begin
            old_q.column <= shift_cursor;
          end
        end
        SeqTake: begin
          new_q.eth_code   <= eth_needed ? vmap_update_eth_sts.code : '0;
          new_q.proto_code <= proto_needed ? vmap_update_proto_sts.code : '0;
        end
        SeqPmAcquire: begin
          if (pm_done && !pm_skipped) begin
            code_q <= pm_result.status;
            if (pm_result.status == StOk) begin
              new_q.label[pm_engine] <= pm_result.label;
              acquired_q[pm_engine]  <= 1'b1;
            end
          end
        end
        SeqPmCover: begin
          if (pm_done && !pm_skipped) begin
            code_q <= pm_result.status;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign update_host_sts_valid = (state_q == SeqStatus);

  // REPAIR CHECKS

  assign repair_label = (repair_table == TblSipLabel) || (repair_table == TblDipLabel);
  assign repair_ok = (repair_table >= TblSportHigh) ? range_update_repair_ok : bvmem_update_repair_ok;
  assign label_engine = is_rebuild_label ? (cmd_q.target.table_id == TblDipLabelTab) :
      (repair_table == TblDipLabel);

  // The target is checked ahead of the spec; a label rebuild needs a prefix.
  assign target_bad = (is_repair_open && repair_target_bad) ||
      (is_rebuild_label && label_target_bad);
  assign check_fail = target_bad || spec_check_fail ||
      (is_rebuild_label && (check_length[label_engine] == '0));

  always_comb begin
    verify_code = check_code;
    if (target_bad) begin
      verify_code = StBadIndex;
    end else if (check_fail && !spec_check_fail) begin
      verify_code = StBadSpec;
    end
  end

  // Every table-changing command closes an open repair when it is dequeued.
  always_comb begin
    unique case (host_update_cmd.opcode)
      OpInsert, OpModify, OpDelete, OpMove, OpRepairOpen, OpRebuildRule, OpRebuildLabel: begin
        repair_close = cmd_pop;
      end
      default: begin
        repair_close = 1'b0;
      end
    endcase
    if ((state_q == SeqRepWriteWait) && slot_seen) begin
      repair_close = 1'b1;
    end
  end

  esn_update_repair u_repair (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_target          (cmd_q.target),
      .repair_target_bad   (repair_target_bad),
      .label_target_bad    (label_target_bad),
      .repair_close        (repair_close),
      .repair_open         (state_q == SeqRepOpen),
      .repair_window       (state_q == SeqRepWindow),
      .resolve_valid       (resolve_valid),
      .repair_supply       ((state_q == SeqRepAccWait) && slot_seen),
      .repair_column       (old_q.column),
      .repair_member       (repair_member),
      .repair_table        (repair_table),
      .owed_valid          (owed_valid),
      .owed_column         (owed_column),
      .scrub_update_logged (scrub_update_logged),
      .heal_valid          (heal_valid),
      .heal_done           ((state_q == SeqHealWait) && slot_seen),
      .post_repair         (((state_next == SeqRepAcc) && (state_q != SeqRepAcc)) ||
                            ((state_next == SeqRepRead) && (state_q != SeqRepRead))),
      .pass_done           ((state_q == SeqPass) && slot_grant && slot_last),
      .pass_column         (update_pass.column),
      .update_written      (update_written),
      .post_heal           (heal_go),
      .update_repair_target(update_repair_target)
  );

  assign update_repair_clear = (state_q == SeqRepOpen);

  // SPEC CHECKS, ENTRY REBUILD AND LABEL COUNT
  esn_update_rebuild u_rebuild (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .verify                   (state_q == SeqVerify),
      .cmd_rule                 (cmd_q.rule),
      .cmd_label                (cmd_q.target.row[LabelW-1:0]),
      .old_entry                (old_q),
      .new_entry                (new_q),
      .check_pass               (check_pass),
      .check_mac                (check_mac),
      .vmap_update_eth_sts      (vmap_update_eth_sts),
      .vmap_update_proto_sts    (vmap_update_proto_sts),
      .probe_done               ((state_q == SeqPmCheck) && pm_done),
      .probe_engine             (pm_engine),
      .probe_skipped            (pm_skipped),
      .probe_label              (pm_result.label),
      .repair_member            (repair_member),
      .meta_ok                  (meta_ok),
      .spec_differ              (spec_differ),
      .labels_differ            (labels_differ),
      .derived_eth_code         (derived_eth_code),
      .derived_proto_code       (derived_proto_code),
      .block_scan               (state_q == SeqRbScan),
      .scan_block               (scan_block),
      .scan_block_last          (scan_block_last),
      .resolve_update_block_info(resolve_update_block_info),
      .rebuild_entry            (rebuild_entry),
      .rebuild_accept           (rebuild_accept),
      .label_scan               (state_q == SeqRlScan),
      .label_engine             (label_engine),
      .rtab_rdata               (rtab_rdata),
      .rtab_error               (rtab_error),
      .scan_read                (scan_read),
      .scan_rule                (scan_rule),
      .scan_last                (scan_last),
      .scan_error               (scan_error),
      .label_count              (label_count_q)
  );

endmodule
