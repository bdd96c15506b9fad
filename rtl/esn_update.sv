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
    input logic [NumCols-1:0] resolve_valid,
    output logic [BlockW-1:0] update_resolve_block,
    input esn_col_info_t [BlockCols-1:0] resolve_update_block_info,
    input logic [BlockCols-1:0] resolve_update_block_bad,
    output esn_meta_rpt_t update_resolve_meta_rpt,
    // RESPONSES
    // verilator lint_off UNUSEDSIGNAL
    // A move copies the action as read; a read error is the action store's to report.
    input esn_act_rsp_t action_update_act_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input esn_count_rsp_t action_update_count_rsp,
    output esn_err_rpt_t update_scrub_err,
    // PART REPAIR AND HEAL
    input esn_err_rpt_t scrub_update_logged,
    input esn_err_rpt_t scrub_update_heal_req,
    input esn_err_rpt_t scrub_update_popped,
    output esn_err_rpt_t update_scrub_healed,
    input esn_heal_sts_t bvmem_update_heal_sts,
    input esn_heal_sts_t range_update_heal_sts,
    input esn_heal_sts_t [NumEngines-1:0] pfx_update_heal_sts,
    input esn_heal_sts_t action_update_heal_sts,
    output esn_target_t update_repair_target,
    output logic [NumCols-1:0] update_written,
    output logic update_repair_clear,
    input logic bvmem_update_repair_ok,
    input logic range_update_repair_ok
);


  localparam int unsigned StepW = $clog2(PassSteps);

  seq_state_e  state_q;
  seq_state_e  state_next;
  logic        entered_q;  // first cycle of a state
  logic [StepW-1:0] step_q;
  esn_slot_req_t req_q;
  esn_cmd_t    cmd_q;
  // verilator lint_off UNUSEDSIGNAL
  // Not every field of the old version is read.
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
  logic                                     rebuild_meta_bad;
  logic                                     meta_done;
  logic                                     meta_ok;
  logic                                     spec_differ;
  logic                                     spec_differ_q;
  logic                                     labels_differ;
  logic                                     scan_error;
  logic                                     scan_block_last;
  logic                                     scan_last;
  logic        [             RefCountW-1:0] label_count_q;

  // COMMAND INTAKE
  logic cmd_pop;
  logic heal_valid;
  logic heal_go;

  // RULE TABLE
  logic                    index_bad;
  logic                    rtab_read;
  logic                    rtab_write;
  logic                    rtab_keep_bad;
  logic        [RuleW-1:0] rtab_rule;
  rule_entry_t             rtab_wdata;
  rule_entry_t             rtab_rdata;
  logic                    rtab_error;
  logic                    scan_read;
  logic        [RuleW-1:0] scan_rule;

  assign rtab_read  = ((state_q == SeqRead) && !index_bad) || (state_q == SeqShiftRead) || scan_read;
  assign rtab_write = (state_q == SeqWrite) || (state_q == SeqShiftWrite);

  // A shift writes the moved rule's entry with its new column. An entry that
  // read bad keeps bad parity, so the shift never seals a flipped bit.
  assign rtab_keep_bad = (state_q == SeqShiftWrite) && rtab_error;

  esn_update_rtab #(
      .EntryW($bits(rule_entry_t))
  ) u_rtab (
      .clk           (clk),
      .rst_n         (rst_n),
      .intake_adv    (intake_adv),
      .intake_slot_s0(intake_slot[StageKey]),
      .rtab_read     (rtab_read),
      .rtab_write    (rtab_write),
      .rtab_keep_bad (rtab_keep_bad),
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

  // PLACEMENT
  logic                    place_start;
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
  logic                    move_bad_q;  // the moved column's metadata read bad
  logic                    shift_checked;
  logic                    shift_refused;
  logic                    copy_flow;
  esn_status_e             place_status;
  logic        [ ColW-1:0] place_column;

  // Repair checks and the rebuild scan read the metadata of other blocks.
  logic [BlockW-1:0] place_block;
  logic [BlockW-1:0] scan_block;
  logic [BlockW-1:0] found_block;

  // The block is sent a cycle ahead of its read. esn_resolve registers the
  // answer, so the metadata of a block arrives in the cycle after the block
  // is selected.
  logic [BlockW-1:0] block_next;

  always_comb begin
    block_next = place_block;
    if (state_q == SeqRepMeta) begin
      block_next = BlockW'(old_q.column >> BlockColW);
    end else if (state_q == SeqRbScan) begin
      block_next = scan_block;
    end else if (is_rebuild_rule && ((state_q == SeqMap) || (state_q == SeqPmCheck))) begin
      block_next = found_block;
    end
  end

  assign update_resolve_block = block_next;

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
      .resolve_update_block_bad (resolve_update_block_bad),
      .place_report             (update_resolve_meta_rpt),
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
      .shift_cancel             (state_q == SeqStatus),
      .shift_active             (shift_q),
      .shift_cursor             (shift_cursor),
      .shift_source             (move_source),
      .shift_last               (shift_last),
      .shift_prio               (move_prio_q),
      .shift_rule               (move_rule_q),
      .shift_bad                (move_bad_q)
  );

  // The metadata of a moved column is read in the first cycle of the check
  // state and its parity decides in the second.
  assign shift_checked = (state_q == SeqShiftCheck) && !entered_q;
  assign shift_refused = shift_checked && move_bad_q;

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
  logic                                     pm_engine;
  logic                                     pm_done;
  logic                                     pm_skipped;
  logic        [NumEngines-1:0]             acquired_q;
  // verilator lint_off UNUSEDSIGNAL
  esn_pm_sts_t                              pm_result;  // the fresh flag is not needed here
  // verilator lint_on UNUSEDSIGNAL
  logic                                     slot_grant;

  esn_update_pm u_pm (
      .clk                (clk),
      .rst_n              (rst_n),
      .state_q            (state_q),
      .pm_restart         (state_next != state_q),
      .is_repair_rule     (is_repair_rule),
      .label_engine       (label_engine),
      .acquired           (acquired_q),
      .old_label          (old_q.label),
      .new_label          (new_q.label),
      .rebuild_label      (cmd_q.target.row[LabelW-1:0]),
      .pm_ipv6            (check_ipv6),
      .pm_length          (check_length),
      .pm_prefix          (check_prefix),
      .pm_count           (label_count_q),
      .pm_engine          (pm_engine),
      .pm_skipped         (pm_skipped),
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

  // SLOT REQUESTS AND RESPONSES
  logic             slot_last;
  logic             slot_seen;
  logic             valid_done;
  logic [      1:0] count_seen;

  esn_update_slot #(
      .StepW(StepW)
  ) u_slot (
      .clk        (clk),
      .rst_n      (rst_n),
      .intake_adv (intake_adv),
      .intake_slot(intake_slot),
      .state_q    (state_q),
      .step_q     (step_q),
      .slot_column(shift_q ? move_source : old_q.column),
      .slot_rule  (cmd_q.rule),
      .slot_clear (cmd_q.clear),
      .slot_req   (req_q),
      .slot_grant (slot_grant),
      .slot_last  (slot_last),
      .slot_seen  (slot_seen),
      .valid_done (valid_done)
  );

  // OPERANDS, MAPS AND STATUS
  // Wide operands are loaded in the first cycle of the state that requests
  // their slots, which keeps the next-state logic off their enables. The
  // request itself is made at the end of that cycle.
  esn_update_post u_post (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .post_pass              (entered_q && ((state_q == SeqPass) || (state_q == SeqRepAcc))),
      .post_commit            (entered_q && (state_q == SeqCommit)),
      .post_meta              (entered_q && (state_q == SeqMeta)),
      .post_act               (copy_flow ? ((state_q == SeqActWait) && action_update_act_rsp.valid) :
                               (entered_q && (state_q == SeqActWrite))),
      .post_copy              (copy_flow),
      .post_shift             (shift_q),
      .post_insert            (is_insert),
      .post_delete            (is_delete),
      .check_pass             (check_pass),
      .post_eth_code          (new_q.eth_code),
      .post_proto_code        (new_q.proto_code),
      .post_pass_column       (repair_flow ? new_q.column : move_target),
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
      .status_pass_done       ((state_q == SeqPass) && slot_grant && slot_last),
      .status_evict_done      ((state_q == SeqShiftDone) && evict_q),
      .update_host_sts        (update_host_sts)
  );

  // SEQUENCER
  esn_update_seq #(
      .StepW(StepW)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .state_q              (state_q),
      .state_next           (state_next),
      .entered_q            (entered_q),
      .step_q               (step_q),
      .intake_init_done     (intake_init_done),
      .host_update_cmd_valid(host_update_cmd_valid),
      .update_host_cmd_ready(update_host_cmd_ready),
      .update_host_busy     (update_host_busy),
      .cmd_pop              (cmd_pop),
      .heal_valid           (heal_valid),
      .heal_go              (heal_go),
      .check_fail           (check_fail),
      .is_insert            (is_insert),
      .is_modify            (is_modify),
      .is_delete            (is_delete),
      .is_move              (is_move),
      .is_repair_open       (is_repair_open),
      .is_rebuild_label     (is_rebuild_label),
      .is_repair_rule       (is_repair_rule),
      .is_rebuild_rule      (is_rebuild_rule),
      .check_refused        (code_q != StOk),
      .spec_differ          (spec_differ_q),
      .labels_differ        (labels_differ),
      .meta_done            (meta_done),
      .meta_ok              (meta_ok),
      .repair_label         (repair_label),
      .pm_done              (pm_done),
      .pm_skipped           (pm_skipped),
      .pm_engine            (pm_engine),
      .pm_status            (pm_result.status),
      .place_start          (place_start),
      .place_done           (place_done),
      .place_evict_ready    (place_evict_ready),
      .place_status         (place_status),
      .place_shift          (place_shift),
      .slot_grant           (slot_grant),
      .slot_last            (slot_last),
      .slot_seen            (slot_seen),
      .copy_flow            (copy_flow),
      .act_rsp_valid        (action_update_act_rsp.valid),
      .valid_done           (valid_done),
      .shift_q              (shift_q),
      .evict_q              (evict_q),
      .shift_last           (shift_last),
      .shift_checked        (shift_checked),
      .shift_bad            (move_bad_q),
      .count_seen           (count_seen),
      .sts_ready            (host_update_sts_ready),
      .owed_valid           (owed_valid),
      .repair_ok            (repair_ok),
      .scan_block_last      (scan_block_last),
      .scan_last            (scan_last),
      .scan_error           (scan_error),
      .rebuild_accept       (rebuild_accept)
  );

  // COMMAND REGISTERS
  esn_update_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .state_q              (state_q),
      .cmd_pop              (cmd_pop),
      .host_update_cmd      (host_update_cmd),
      .is_insert            (is_insert),
      .is_modify            (is_modify),
      .is_delete            (is_delete),
      .is_repair_rule       (is_repair_rule),
      .is_rebuild_rule      (is_rebuild_rule),
      .repair_flow          (repair_flow),
      .rtab_rdata           (rtab_rdata),
      .verify_code          (verify_code),
      .check_mac            (check_mac),
      .check_eth_any        (check_pass.eth_any),
      .check_proto_any      (check_pass.proto_any),
      .spec_differ          (spec_differ),
      .spec_differ_q        (spec_differ_q),
      .derived_eth_code     (derived_eth_code),
      .derived_proto_code   (derived_proto_code),
      .vmap_update_eth_sts  (vmap_update_eth_sts),
      .vmap_update_proto_sts(vmap_update_proto_sts),
      .pm_done              (pm_done),
      .pm_skipped           (pm_skipped),
      .pm_engine            (pm_engine),
      .pm_status            (pm_result.status),
      .pm_label             (pm_result.label),
      .place_done           (place_done),
      .place_status         (place_status),
      .place_column         (place_column),
      .move_rule            (move_rule_q),
      .shift_cursor         (shift_cursor),
      .shift_refused        (shift_refused),
      .owed_valid           (owed_valid),
      .meta_done            (meta_done),
      .meta_ok              (meta_ok),
      .labels_differ        (labels_differ),
      .slot_seen            (slot_seen),
      .repair_ok            (repair_ok),
      .rebuild_entry        (rebuild_entry),
      .rebuild_accept       (rebuild_accept),
      .rebuild_meta_bad     (rebuild_meta_bad),
      .scan_error           (scan_error),
      .cmd_q                (cmd_q),
      .old_q                (old_q),
      .new_q                (new_q),
      .code_q               (code_q),
      .acquired_q           (acquired_q)
  );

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
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_target            (cmd_q.target),
      .repair_target_bad     (repair_target_bad),
      .label_target_bad      (label_target_bad),
      .repair_close          (repair_close),
      .repair_open           (state_q == SeqRepOpen),
      .repair_window         (state_q == SeqRepWindow),
      .resolve_valid         (resolve_valid),
      .repair_supply         ((state_q == SeqRepAccWait) && slot_seen),
      .repair_column         (old_q.column),
      .repair_member         (repair_member),
      .repair_table          (repair_table),
      .owed_valid            (owed_valid),
      .owed_column           (owed_column),
      .scrub_update_logged   (scrub_update_logged),
      .scrub_update_heal_req (scrub_update_heal_req),
      .scrub_update_popped   (scrub_update_popped),
      .bvmem_update_heal_sts (bvmem_update_heal_sts),
      .range_update_heal_sts (range_update_heal_sts),
      .pfx_update_heal_sts   (pfx_update_heal_sts),
      .action_update_heal_sts(action_update_heal_sts),
      .update_scrub_healed   (update_scrub_healed),
      .heal_valid            (heal_valid),
      .heal_done             ((state_q == SeqHealWait) && slot_seen),
      .post_repair           (entered_q && ((state_q == SeqRepAcc) || (state_q == SeqRepRead))),
      .pass_done             ((state_q == SeqPass) && slot_grant && slot_last),
      .pass_column           (update_pass.column),
      .update_written        (update_written),
      .post_heal             (heal_go),
      .update_repair_target  (update_repair_target)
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
      .meta_check               (state_q == SeqRepMeta),
      .meta_done                (meta_done),
      .meta_ok                  (meta_ok),
      .spec_differ              (spec_differ),
      .labels_differ            (labels_differ),
      .derived_eth_code         (derived_eth_code),
      .derived_proto_code       (derived_proto_code),
      .block_scan               (state_q == SeqRbScan),
      .scan_block               (scan_block),
      .scan_block_last          (scan_block_last),
      .found_block              (found_block),
      .prio_fetch               (is_rebuild_rule && (state_q == SeqPmCheck)),
      .resolve_update_block_info(resolve_update_block_info),
      .resolve_update_block_bad (resolve_update_block_bad),
      .rebuild_entry            (rebuild_entry),
      .rebuild_accept           (rebuild_accept),
      .rebuild_meta_bad         (rebuild_meta_bad),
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
