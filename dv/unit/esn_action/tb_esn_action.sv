// Unit testbench of the action store and the counter pipe.
module tb_esn_action;
  import esn_pkg::*;

  localparam int unsigned NumPieces = NumCols / BankRows;
  localparam int unsigned EntryW = ActionW + 1;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned NumHotRules = 8;

  typedef struct packed {
    esn_slot_kind_e      kind;
    esn_uop_e            uop;
    logic [SlotArgW-1:0] arg;
    logic                hit;
    logic [RuleW-1:0]    rule;
    logic [ColW-1:0]     column;
    logic [PktLenW-1:0]  pkt_len;
    logic [ActionW-1:0]  action;
    logic                force_bad;
    logic                check;
    logic [ActionW-1:0]  expect_action;
    logic                expect_bad;  // stored entry bad when read in stage 11
    logic                healed;  // a heal wrote heal_piece in stage 11
    logic                frees;  // a commit that clears the valid bit of column
    logic [1:0]          heal_piece;
    // second lane of a key slot, and the copy heal
    logic                lane_b;  // lane 1 holds a key
    logic                hit_b;
    logic [RuleW-1:0]    rule_b;
    logic [ColW-1:0]     column_b;
    logic [PktLenW-1:0]  pkt_len_b;
    logic [ActionW-1:0]  expect_action_b;  // copy 1 entry when read in stage 11
    logic                expect_bad_b;
    logic                heal_other;  // the heal names another table
  } item_t;

  typedef struct packed {
    logic                  check;
    logic                  clear;
    logic [RuleW-1:0]      rule;
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
  } count_expect_t;

  // DUT
  logic                           clk;
  logic                           rst_n;
  logic                           intake_adv;
  esn_slot_t      [NumStages-1:0] intake_slot;
  esn_key_t       [ NumLanes-1:0] intake_key_s0;
  esn_lookup_t    [ NumLanes-1:0] resolve_lookup_s11;
  esn_lookup_t    [ NumLanes-1:0] resolve_lookup_s12;
  logic           [ NumLanes-1:0][ActionW-1:0] action_intake_action_s12;
  logic           [ NumLanes-1:0] action_intake_error_s12;
  esn_target_t                    update_repair_target;
  esn_heal_sts_t                  action_update_heal_sts;
  esn_err_rpt_t                   action_scrub_err;
  logic           [  NumCols-1:0] valid_mask;
  esn_act_wr_t                    update_action_wr;
  esn_act_rsp_t                   action_update_act_rsp;
  esn_count_rsp_t                 action_update_count_rsp;

  esn_action u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .intake_adv              (intake_adv),
      .intake_slot             (intake_slot),
      .intake_key_s0           (intake_key_s0),
      .resolve_lookup_s11      (resolve_lookup_s11),
      .resolve_lookup_s12      (resolve_lookup_s12),
      .action_intake_action_s12(action_intake_action_s12),
      .action_intake_error_s12 (action_intake_error_s12),
      .action_scrub_err        (action_scrub_err),
      .resolve_action_valid    (valid_mask),
      .update_action_wr        (update_action_wr),
      .update_repair_target    (update_repair_target),
      .action_update_heal_sts  (action_update_heal_sts),
      .action_update_act_rsp   (action_update_act_rsp),
      .action_update_count_rsp (action_update_count_rsp)
  );

  // CLOCK AND WATCHDOG
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end
  end

  // REFERENCE STATE
  logic [ActionW-1:0] action_model[NumCols];
  bit stored_bad[NumCols];  // entry stored with bad parity
  logic [ActionW-1:0] action_model_b[NumCols];  // copy 1, dual-lane build
  bit stored_bad_b[NumCols];
  bit copy_heal_open_model;  // a copy heal has read and not yet written
  logic [ActionW-1:0] heal_snap_action[2];
  bit heal_snap_bad[2];
  int unsigned heals_healed;
  int unsigned heals_unhealed;
  bit act_late_valid;  // dual-lane build: an action read answers one advance late
  item_t act_late_item;
  bit copy_bad_model;  // the last action read found its entry bad
  bit write_open_model;  // an action write waits for its commit
  bit heal_armed_model;
  int unsigned heal_column_model;
  bit arm_request;
  int unsigned arm_column;
  int unsigned heals_done;
  int model_last_source;  // source of the last report, copy major, -1 after reset
  int unsigned report_log[$];  // rows of the scrub reports of idle slots
  int unsigned stored_reports[NumCols];
  logic [PktCountW-1:0] packets_model[2][NumRules];
  logic [ByteCountW-1:0] bytes_model[2][NumRules];
  longint unsigned hits_total[NumRules];
  longint unsigned bytes_total[NumRules];
  longint unsigned read_packets_total[NumRules];
  longint unsigned read_bytes_total[NumRules];
  count_expect_t count_expect[$];
  item_t issue_queue[$];
  int unsigned stall_percent;
  int unsigned errors_seen;
  int unsigned checks_done;

  // counter wrap section
  int unsigned wrap_rule;
  bit wrap_active;
  longint unsigned wrap_hits[2];
  longint unsigned wrap_len[2];
  longint unsigned wrap_read_packets;
  longint unsigned wrap_read_bytes;
  int unsigned wrap_reads;

  // SLOT PIPE
  item_t pipe_q[NumStages];
  logic parity_pipe_q[NumStages];  // parity of each slot
  logic parity_q;
  logic [StrideAddrW-1:0] idle_row_q;

  function automatic item_t idle_item(input logic [StrideAddrW-1:0] row);
    item_t item;
    item = '0;
    item.kind = SlotIdle;
    item.arg = SlotArgW'(row);
    return item;
  endfunction

  always_comb begin
    for (int stage = 0; stage < NumStages; stage++) begin
      intake_slot[stage].kind = pipe_q[stage].kind;
      intake_slot[stage].uop = pipe_q[stage].uop;
      intake_slot[stage].arg = pipe_q[stage].arg;
      intake_slot[stage].engine = 1'b0;
      intake_slot[stage].tag = '0;
      intake_slot[stage].parity = parity_pipe_q[stage];
      intake_slot[stage].lanes = '0;
      if (pipe_q[stage].kind == SlotKey) begin
        intake_slot[stage].lanes = NumLanes'({pipe_q[stage].lane_b, 1'b1});
      end
    end
    intake_key_s0 = '0;
    intake_key_s0[0].pkt_len = pipe_q[StageKey].pkt_len;
    resolve_lookup_s11 = '0;
    resolve_lookup_s11[0].hit = (pipe_q[StageActionRead].kind == SlotKey) && pipe_q[StageActionRead].hit;
    resolve_lookup_s11[0].rule = pipe_q[StageActionRead].rule;
    resolve_lookup_s11[0].column = pipe_q[StageActionRead].column;
    resolve_lookup_s12 = '0;
    resolve_lookup_s12[0].hit = (pipe_q[StageResult].kind == SlotKey) && pipe_q[StageResult].hit;
    resolve_lookup_s12[0].rule = resolve_lookup_s12[0].hit ? pipe_q[StageResult].rule : '0;
    resolve_lookup_s12[0].column = pipe_q[StageResult].column;
`ifdef ESN_BUILD_DUAL
    // An empty lane still carries a hit, rule and column, which must be ignored.
    intake_key_s0[1].pkt_len = pipe_q[StageKey].pkt_len_b;
    resolve_lookup_s11[1].hit = (pipe_q[StageActionRead].kind == SlotKey) &&
        pipe_q[StageActionRead].hit_b;
    resolve_lookup_s11[1].rule = pipe_q[StageActionRead].rule_b;
    resolve_lookup_s11[1].column = pipe_q[StageActionRead].column_b;
    resolve_lookup_s12[1].hit = (pipe_q[StageResult].kind == SlotKey) && pipe_q[StageResult].hit_b;
    resolve_lookup_s12[1].rule = pipe_q[StageResult].rule_b;
    resolve_lookup_s12[1].column = pipe_q[StageResult].column_b;
`endif
    update_action_wr = '0;
    if (pipe_q[StageActionRead].kind == SlotUpdate && pipe_q[StageActionRead].uop == UopActWrite) begin
      update_action_wr.column = pipe_q[StageActionRead].column;
      update_action_wr.action = pipe_q[StageActionRead].action;
    end
  end



  function automatic void fail(input string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endfunction

  // STAGE 12 CHECKS
  // Called before the advance with the outputs of the slot leaving stage 12.
  task automatic check_stage12();
    item_t item;
    logic bank;
    esn_err_rpt_t expect_err;
    bit request[NumCopies*NumPieces];  // bad entries this slot may report, copy major
    item = pipe_q[StageResult];
    bank = parity_pipe_q[StageResult];
    expect_err = '0;
    request = '{default: 0};

    if (item.kind == SlotKey && item.hit) begin
      if (action_intake_error_s12[0] !== (item.force_bad || item.expect_bad)) begin
        fail($sformatf(
             "key on column %0d error %b, expected %b",
             item.column,
             action_intake_error_s12[0],
             item.force_bad || item.expect_bad
             ));
      end
      if (!item.force_bad && action_intake_action_s12[0] !== item.expect_action) begin
        fail($sformatf(
             "key on column %0d action %h, expected %h",
             item.column,
             action_intake_action_s12[0],
             item.expect_action
             ));
      end
      if (item.force_bad || item.expect_bad) begin
        request[item.column/BankRows] = 1;
        if (item.force_bad) errors_seen++;
      end else begin
        count_hit(bank, item.rule, item.pkt_len);
      end
      checks_done++;
    end else if (action_intake_error_s12[0] !== 1'b0) begin
      fail("error flagged on a slot that is not a hit key");
    end

`ifdef ESN_BUILD_DUAL
    if (item.kind == SlotKey && item.lane_b && item.hit_b) begin
      if (action_intake_error_s12[1] !== item.expect_bad_b) begin
        fail($sformatf("lane 1 key on column %0d error %b, expected %b", item.column_b,
                       action_intake_error_s12[1], item.expect_bad_b));
      end
      if (action_intake_action_s12[1] !== item.expect_action_b) begin
        fail($sformatf("lane 1 key on column %0d action %h, expected %h", item.column_b,
                       action_intake_action_s12[1], item.expect_action_b));
      end
      if (item.expect_bad_b) begin
        request[NumPieces+item.column_b/BankRows] = 1;
      end else begin
        count_hit(bank, item.rule_b, item.pkt_len_b);
      end
      checks_done++;
    end else if (action_intake_error_s12[1] !== 1'b0) begin
      fail("lane 1 error flagged without a hit key in lane 1");
    end
`endif

    // An idle slot reads every piece of every copy. A piece that a heal
    // wrote instead of reading is left out.
    if (item.kind == SlotIdle) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        for (int piece = 0; piece < NumPieces; piece++) begin
          int unsigned column;
          column = piece * BankRows + item.arg[BankRowW-1:0];
          request[copy*NumPieces+piece] = (copy == 0 && item.force_bad &&
              (item.column / BankRows) == piece) || (stored_bad_in(copy, column) &&
              !(item.healed && item.heal_piece == 2'(piece)));
        end
      end
      if (item.force_bad) errors_seen++;
    end

    // The report is the first requesting source after the one reported
    // last, wrapping to source 0.
    for (int step = 1; step <= NumCopies * NumPieces && !expect_err.valid; step++) begin
      int source;
      int copy;
      int piece;
      source = (model_last_source + step) % (NumCopies * NumPieces);
      copy = source / NumPieces;
      piece = source % NumPieces;
      if (request[source]) begin
        expect_err.valid = 1'b1;
        expect_err.copy = CopyW'(copy);
        expect_err.table_id = TblAction;
        if (item.kind == SlotKey) begin
          expect_err.row = ErrRowW'((copy == 0) ? item.column : item.column_b);
        end else begin
          expect_err.row = ErrRowW'(piece * BankRows + item.arg[BankRowW-1:0]);
        end
        model_last_source = source;
      end
    end

    if (item.kind == SlotIdle) begin
      if (expect_err.valid && expect_err.copy == 0) report_log.push_back(int'(expect_err.row));
      if (expect_err.valid && stored_bad_in(expect_err.copy, expect_err.row)) begin
        stored_reports[expect_err.row]++;
        if (!valid_mask[expect_err.row] && !heal_armed_model) begin
          arm_request = 1;
          arm_column  = expect_err.row;
        end
      end
    end

    if (action_scrub_err.valid !== expect_err.valid) begin
      fail($sformatf("scrub report valid %b, expected %b", action_scrub_err.valid, expect_err.valid
           ));
    end
    if (expect_err.valid && action_scrub_err !== expect_err) begin
      fail($sformatf("scrub report %h, expected %h", action_scrub_err, expect_err));
    end

    // The dual-lane build answers an action read on the advance after it
    // leaves stage 12, with the first copy that read good.
    if (NumCopies > 1) begin
      if (act_late_valid) begin
        check_act_rsp(act_late_item);
      end else if (action_update_act_rsp.valid !== 1'b0) begin
        fail("action response without an action read");
      end
      act_late_valid = (item.kind == SlotUpdate && item.uop == UopActRead);
      act_late_item = item;
    end else if (item.kind == SlotUpdate && item.uop == UopActRead) begin
      check_act_rsp(item);
    end else if (action_update_act_rsp.valid !== 1'b0) begin
      fail("action response without an action read");
    end

    if (item.kind == SlotUpdate && item.uop == UopCount) begin
      count_expect_t expect_count;
      logic [RuleW-1:0] rule;
      rule = item.arg[RuleW-1:0];
      expect_count.check = item.check;
      expect_count.clear = item.arg[CountClearBit];
      expect_count.rule = rule;
      expect_count.packets = packets_model[bank][rule];
      expect_count.bytes = bytes_model[bank][rule];
      count_expect.push_back(expect_count);
      if (item.arg[CountClearBit]) begin
        packets_model[bank][rule] = '0;
        bytes_model[bank][rule]   = '0;
      end
    end
  endtask

  function automatic bit stored_bad_in(input int copy, input int unsigned column);
    return (copy == 0) ? stored_bad[column] : stored_bad_b[column];
  endfunction

  // Counts of both lanes go to one model count per bank and rule, because a
  // count slot answers their sum.
  function automatic void count_hit(input logic bank, input logic [RuleW-1:0] rule,
                                    input logic [PktLenW-1:0] pkt_len);
    packets_model[bank][rule] += 1;
    bytes_model[bank][rule] += ByteCountW'(pkt_len);
    hits_total[rule] += 1;
    bytes_total[rule] += pkt_len;
    if (wrap_active && rule == RuleW'(wrap_rule)) begin
      wrap_hits[bank] += 1;
      wrap_len[bank] += pkt_len;
    end
  endfunction

  task automatic check_act_rsp(input item_t item);
    logic [ActionW-1:0] read_action;
    logic read_bad;
    read_action = item.expect_action;
    if (item.force_bad) read_action[0] = ~read_action[0];
    read_bad = item.force_bad || item.expect_bad;
    if (NumCopies > 1 && read_bad && !item.expect_bad_b) begin
      read_action = item.expect_action_b;
      read_bad = 1'b0;
    end
    if (action_update_act_rsp.valid !== 1'b1 || action_update_act_rsp.error !== read_bad ||
        action_update_act_rsp.action !== read_action) begin
      fail($sformatf(
           "action read of column %0d gave %h error %b, expected %h error %b",
           item.column,
           action_update_act_rsp.action,
           action_update_act_rsp.error,
           read_action,
           read_bad
           ));
    end
    copy_bad_model = read_bad;
    checks_done++;
  endtask

  task automatic check_count_rsp();
    count_expect_t expect_count;
    if (action_update_count_rsp.valid !== 1'b1) begin
      return;
    end
    if (count_expect.size() == 0) begin
      fail("count response without a count slot");
    end
    expect_count = count_expect.pop_front();
    if (!expect_count.check) begin
      return;
    end
    if (action_update_count_rsp.packets !== expect_count.packets ||
        action_update_count_rsp.bytes !== expect_count.bytes) begin
      fail($sformatf(
           "count of rule %0d gave %0d/%0d, expected %0d/%0d",
           expect_count.rule,
           action_update_count_rsp.packets,
           action_update_count_rsp.bytes,
           expect_count.packets,
           expect_count.bytes
           ));
    end
    if (wrap_active && expect_count.clear && expect_count.rule == RuleW'(wrap_rule)) begin
      wrap_read_packets += action_update_count_rsp.packets;
      wrap_read_bytes += action_update_count_rsp.bytes;
      wrap_reads++;
    end
    if (expect_count.clear) begin
      read_packets_total[expect_count.rule] += action_update_count_rsp.packets;
      read_bytes_total[expect_count.rule] += action_update_count_rsp.bytes;
    end
    checks_done++;
  endtask

  // INTAKE MODEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // the pipeline leaves reset holding init slots, as the intake's does
      for (int stage = 0; stage < NumStages; stage++) begin
        item_t init_item;
        init_item = '0;
        init_item.kind = SlotInit;
        pipe_q[stage] <= init_item;
        parity_pipe_q[stage] <= 1'b0;
      end
      parity_q   <= 1'b0;
      idle_row_q <= '0;
      intake_adv <= 1'b0;
    end else begin
      if (intake_adv) begin
        item_t entering;
        item_t leaving11;
        check_count_rsp();
        check_stage12();

        // stage 11 exit: action model and snapshots
        leaving11 = pipe_q[StageActionRead];
        leaving11.expect_bad = stored_bad[leaving11.column];
        leaving11.expect_action = action_model[leaving11.column];
        if (leaving11.kind == SlotKey) begin
          leaving11.expect_bad_b = stored_bad_b[leaving11.column_b];
          leaving11.expect_action_b = action_model_b[leaving11.column_b];
        end else begin
          leaving11.expect_bad_b = stored_bad_b[leaving11.column];
          leaving11.expect_action_b = action_model_b[leaving11.column];
        end
        check_heal(leaving11);
        if (leaving11.kind == SlotUpdate && leaving11.uop == UopActWrite) begin
          action_model[leaving11.column] = leaving11.action;
          stored_bad[leaving11.column] = copy_bad_model;
          action_model_b[leaving11.column] = leaving11.action;
          stored_bad_b[leaving11.column] = copy_bad_model;
          copy_bad_model = 0;
          write_open_model = 1;
          if (heal_armed_model && heal_column_model == leaving11.column) heal_armed_model = 0;
          if (arm_request && arm_column == leaving11.column) arm_request = 0;
          arm_request = arm_request && !heal_armed_model;
        end else if (leaving11.kind == SlotUpdate && leaving11.uop == UopValid) begin
          write_open_model = 0;
          copy_bad_model = 0;
        end else if (leaving11.kind == SlotIdle && heal_armed_model) begin
          bit blocked;
          blocked = write_open_model || copy_heal_open_model || valid_mask[heal_column_model];
          for (int stage = StageStrideCheck + 1; stage < StageActionRead; stage++) begin
            if (pipe_q[stage].kind == SlotUpdate && pipe_q[stage].uop == UopValid) blocked = 1;
          end
          if (valid_mask[heal_column_model]) begin
            heal_armed_model = 0;
            arm_request = 0;
          end else if (!blocked) begin
            action_model[heal_column_model] = '0;
            stored_bad[heal_column_model] = 0;
            action_model_b[heal_column_model] = '0;
            stored_bad_b[heal_column_model] = 0;
            leaving11.healed = 1;
            leaving11.heal_piece = 2'(heal_column_model / BankRows);
            heal_armed_model = 0;
            arm_request = 0;
            heals_done++;
          end
        end
        if (arm_request && !heal_armed_model) begin
          heal_armed_model = 1;
          heal_column_model = arm_column;
        end
        arm_request = 0;

        // a freeing commit clears the valid bit as it leaves stage 6
        if (pipe_q[StageStrideCheck].kind == SlotUpdate && pipe_q[StageStrideCheck].uop == UopValid &&
            pipe_q[StageStrideCheck].frees) begin
          valid_mask[pipe_q[StageStrideCheck].column] = 1'b0;
        end

        for (int stage = NumStages - 1; stage > 0; stage--) begin
          pipe_q[stage] <= (stage == StageResult) ? leaving11 : pipe_q[stage-1];
          parity_pipe_q[stage] <= parity_pipe_q[stage-1];
        end

        if (issue_queue.size() != 0) begin
          entering = issue_queue.pop_front();
        end else begin
          entering = idle_item(idle_row_q);
          idle_row_q <= idle_row_q + 1'b1;
        end
        pipe_q[StageKey] <= entering;
        parity_pipe_q[StageKey] <= parity_q;
        parity_q <= ~parity_q;
        if (entering.kind == SlotUpdate && entering.uop == UopHeal && !entering.arg[0]) begin
          update_repair_target.table_id <= entering.heal_other ? TblSipBucket : TblAction;
          update_repair_target.part <= '0;
          update_repair_target.row <= ErrRowW'(entering.column);
        end
      end else if (action_update_count_rsp.valid || action_update_act_rsp.valid ||
                   action_scrub_err.valid || action_update_heal_sts.valid) begin
        fail("response while the pipeline stands");
      end
      // The update engine may post its next target once the heal write has
      // spent one cycle in stage 8, even while the write is held there.
      if (pipe_q[StageMetaSelect].kind == SlotUpdate && pipe_q[StageMetaSelect].uop == UopHeal &&
          pipe_q[StageMetaSelect].arg[0]) begin
        update_repair_target.table_id <= TblSipBucket;
        update_repair_target.row <= ErrRowW'($urandom);
      end
      intake_adv <= ($urandom_range(99) >= stall_percent);
    end
  end

  // COPY HEAL MODEL
  // Called for the slot leaving stage 11, before the advance. The read
  // takes both copies of the entry, and the write puts the first good one
  // into both and sets the status. The single-lane build ignores heal slots.
  task automatic check_heal(input item_t item);
    esn_heal_sts_t expect_sts;
    bit heal_slot;
    heal_slot = NumCopies > 1 && item.kind == SlotUpdate && item.uop == UopHeal && !item.heal_other;
    expect_sts = '0;
    if (heal_slot && !item.arg[0]) begin
      heal_snap_action[0] = action_model[item.column];
      heal_snap_action[1] = action_model_b[item.column];
      heal_snap_bad[0] = stored_bad[item.column];
      heal_snap_bad[1] = stored_bad_b[item.column];
      copy_heal_open_model = 1;
    end else if (heal_slot) begin
      expect_sts.valid = 1'b1;
      expect_sts.healed = heal_snap_bad[0] != heal_snap_bad[1];
      expect_sts.unhealed = heal_snap_bad[0] && heal_snap_bad[1];
      if (!expect_sts.unhealed) begin
        logic [ActionW-1:0] good;
        good = heal_snap_bad[0] ? heal_snap_action[1] : heal_snap_action[0];
        action_model[item.column] = good;
        action_model_b[item.column] = good;
        stored_bad[item.column] = 0;
        stored_bad_b[item.column] = 0;
      end
      if (expect_sts.healed) heals_healed++;
      if (expect_sts.unhealed) heals_unhealed++;
      copy_heal_open_model = 0;
      checks_done++;
    end
    if (action_update_heal_sts !== expect_sts) begin
      fail($sformatf("heal status %b, expected %b", action_update_heal_sts, expect_sts));
    end
  endtask

  // FORCED PARITY ERROR
  // Flip one stored bit as seen at the read port while the marked key is in stage 12.
  logic [NumPieces-1:0][NumCopies-1:0][EntryW-1:0] forced_rdata;
  logic                             forcing;

  initial forcing = 1'b0;

  always @(negedge clk) begin
    if ((pipe_q[StageResult].kind inside {SlotKey, SlotIdle} || (pipe_q[StageResult].kind == SlotUpdate &&
        pipe_q[StageResult].uop == UopActRead)) && pipe_q[StageResult].force_bad) begin
      if (!forcing) begin
        forced_rdata = u_dut.piece_rdata;
        forced_rdata[pipe_q[StageResult].column/BankRows][0][pipe_q[StageResult].pkt_len%EntryW] ^= 1'b1;
        force u_dut.piece_rdata = forced_rdata;
        forcing = 1'b1;
      end
    end else if (forcing) begin
      release u_dut.piece_rdata;
      forcing = 1'b0;
    end
  end

  // STIMULUS HELPERS
  function automatic item_t key_item(input logic hit, input int unsigned rule,
                                     input int unsigned column, input logic force_bad);
    item_t item;
    item = '0;
    item.kind = SlotKey;
    item.hit = hit;
    item.rule = RuleW'(rule);
    item.column = ColW'(column);
    item.pkt_len = PktLenW'($urandom);
    item.force_bad = force_bad;
    return item;
  endfunction

  function automatic item_t update_item(input esn_uop_e uop, input int unsigned column,
                                        input logic [ActionW-1:0] action);
    item_t item;
    item = '0;
    item.kind = SlotUpdate;
    item.uop = uop;
    item.column = ColW'(column);
    item.arg = SlotArgW'(column);
    item.action = action;
    return item;
  endfunction

  function automatic item_t count_item(input int unsigned rule, input logic clear,
                                       input logic check);
    item_t item;
    item = '0;
    item.kind = SlotUpdate;
    item.uop = UopCount;
    item.arg = SlotArgW'(rule);
    item.arg[CountClearBit] = clear;
    item.check = check;
    return item;
  endfunction

  task automatic drain();
    while (issue_queue.size() != 0) @(posedge clk);
    repeat (4 * NumStages) @(posedge clk);
    while (!intake_adv || count_expect.size() != 0) @(posedge clk);
    repeat (4 * NumStages) @(posedge clk);
  endtask

  int unsigned hot_rule[NumHotRules];

  function automatic int unsigned pick_rule();
    if ($urandom_range(3) != 0) return hot_rule[$urandom_range(NumHotRules-1)];
    return $urandom_range(NumRules - 1);
  endfunction

  // COUNTER PRELOAD
  task automatic preload_count(input int unsigned bank, input int unsigned rule,
                               input logic [127:0] word);
`ifdef ESN_BUILD_SMALL
    if (bank == 0) begin
      u_dut.g_lane[0].u_count.g_bank[0].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[rule] = word;
    end else begin
      u_dut.g_lane[0].u_count.g_bank[1].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[rule] = word;
    end
`else
    case ({bank[0], 2'(rule / BankRows)})
      3'd0: u_dut.g_lane[0].u_count.g_bank[0].u_ram.g_quarters.g_quarter[0].u_row.g_tile[0].g_macro.u_tile.g_256x128
          .u_macro.mem[rule%BankRows] = word;
      3'd1: u_dut.g_lane[0].u_count.g_bank[0].u_ram.g_quarters.g_quarter[1].u_row.g_tile[0].g_macro.u_tile.g_256x128
          .u_macro.mem[rule%BankRows] = word;
      3'd2: u_dut.g_lane[0].u_count.g_bank[0].u_ram.g_quarters.g_quarter[2].u_row.g_tile[0].g_macro.u_tile.g_256x128
          .u_macro.mem[rule%BankRows] = word;
      3'd3: u_dut.g_lane[0].u_count.g_bank[0].u_ram.g_quarters.g_quarter[3].u_row.g_tile[0].g_macro.u_tile.g_256x128
          .u_macro.mem[rule%BankRows] = word;
      3'd4: u_dut.g_lane[0].u_count.g_bank[1].u_ram.g_quarters.g_quarter[0].u_row.g_tile[0].g_macro.u_tile.g_256x128
          .u_macro.mem[rule%BankRows] = word;
      3'd5: u_dut.g_lane[0].u_count.g_bank[1].u_ram.g_quarters.g_quarter[1].u_row.g_tile[0].g_macro.u_tile.g_256x128
          .u_macro.mem[rule%BankRows] = word;
      3'd6: u_dut.g_lane[0].u_count.g_bank[1].u_ram.g_quarters.g_quarter[2].u_row.g_tile[0].g_macro.u_tile.g_256x128
          .u_macro.mem[rule%BankRows] = word;
      default: u_dut.g_lane[0].u_count.g_bank[1].u_ram.g_quarters.g_quarter[3].u_row.g_tile[0].g_macro.u_tile
          .g_256x128.u_macro.mem[rule%BankRows] = word;
    endcase
`endif
  endtask

  // TWO BAD PIECES
  // Two committed columns of one row, in different pieces, hold copied bad
  // actions and stay bad. Scrub reads of the row must report them in turn,
  // and between keys that keep reporting the first one, the scrub must
  // report the second. The reduced build has one piece, so there the case
  // does not run.
  task automatic two_piece_case();
    int unsigned row;
    int unsigned source;
    int unsigned column[2];
    int unsigned log_start;
    int unsigned count[2];
    item_t item;
    if (NumPieces < 2) begin
      $display("tb_esn_action: two bad pieces not run, the build has one piece");
      return;
    end
    stall_percent = 15;
    drain();
    do begin
      bit clash;
      row = $urandom_range(BankRows - 1);
      source = $urandom_range(NumCols - 1);
      column[0] = $urandom_range(NumPieces - 2) * BankRows + row;
      column[1] = $urandom_range(column[0] / BankRows + 1, NumPieces - 1) * BankRows + row;
      clash = (source % BankRows) == row;
      for (int piece = 0; piece < NumPieces; piece++) begin
        if (stored_bad[piece * BankRows + row]) clash = 1;
      end
      if (!clash) break;
    end while (1);
    for (int index = 0; index < 2; index++) begin
      logic [ActionW-1:0] copied;
      item = update_item(UopActRead, source, '0);
      item.force_bad = 1'b1;
      issue_queue.push_back(item);
      drain();
      copied = action_model[source];
      copied[0] = ~copied[0];
      issue_queue.push_back(update_item(UopActWrite, column[index], copied));
      issue_queue.push_back(update_item(UopValid, 0, '0));
      drain();
      if (!stored_bad[column[index]]) fail("copy of a bad read not modelled bad");
    end

    // scrub reads alone alternate
    log_start = report_log.size();
    repeat (12) issue_queue.push_back(idle_item(StrideAddrW'(row)));
    drain();
    count = '{0, 0};
    for (int entry = log_start; entry < report_log.size(); entry++) begin
      if (report_log[entry] == column[0]) count[0]++;
      else if (report_log[entry] == column[1]) count[1]++;
      if (entry > log_start && report_log[entry] == report_log[entry-1]) begin
        fail($sformatf("column %0d reported twice in a row beside column %0d", report_log[entry],
                       report_log[entry] == column[0] ? column[1] : column[0]));
      end
    end
    if (count[0] < 6 || count[1] < 6) begin
      fail($sformatf("scrub reports: column %0d %0d times, column %0d %0d times", column[0],
                     count[0], column[1], count[1]));
    end

    // keys that report the first column, each followed by a scrub read
    log_start = report_log.size();
    for (int key = 0; key < 12; key++) begin
      issue_queue.push_back(key_item(1'b1, pick_rule(), column[0], 1'b0));
      issue_queue.push_back(idle_item(StrideAddrW'(row)));
    end
    drain();
    count = '{0, 0};
    for (int entry = log_start; entry < report_log.size(); entry++) begin
      if (report_log[entry] == column[1]) count[1]++;
    end
    if (count[1] < 12) begin
      fail($sformatf("column %0d reported by %0d scrub reads between keys on column %0d",
                     column[1], count[1], column[0]));
    end
    $display("tb_esn_action: columns %0d and %0d of row %0d reported in turn", column[0],
             column[1], row);

    // fresh writes seal both again
    issue_queue.push_back(update_item(UopActWrite, column[0], ActionW'($urandom)));
    issue_queue.push_back(update_item(UopActWrite, column[1], ActionW'($urandom)));
    issue_queue.push_back(update_item(UopValid, 0, '0));
    drain();
    if (stored_bad[column[0]] || stored_bad[column[1]]) fail("fresh writes left a column bad");
  endtask

`ifdef ESN_BUILD_DUAL
  // DUAL-LANE CASES
  function automatic item_t lane_item(input logic hit, input int unsigned rule,
                                      input int unsigned column, input logic lane_b,
                                      input logic hit_b, input int unsigned rule_b,
                                      input int unsigned column_b);
    item_t item;
    item = key_item(hit, rule, column, 1'b0);
    item.lane_b = lane_b;
    item.hit_b = hit_b;
    item.rule_b = RuleW'(rule_b);
    item.column_b = ColW'(column_b);
    item.pkt_len_b = PktLenW'($urandom);
    return item;
  endfunction

  // Lane 1 holds a key in about half the beats. An empty lane 1 still
  // carries a hit on a random rule and column.
  function automatic item_t random_lane_item();
    return lane_item(1'($urandom_range(9) != 0), pick_rule(), $urandom_range(NumCols - 1),
                     1'($urandom_range(1)), 1'($urandom_range(6) != 0), pick_rule(),
                     $urandom_range(NumCols - 1));
  endfunction

  function automatic item_t heal_item(input int unsigned column, input logic write,
                                      input logic other);
    item_t item;
    item = update_item(UopHeal, column, '0);
    item.arg = '0;
    item.arg[0] = write;
    item.heal_other = other;
    return item;
  endfunction

  // Flip one stored bit of a piece-0 entry in one copy of the macro model.
  // An idle slot in stage 12 is checked against the model as it is now, so
  // the flip waits until that slot has not already read the entry.
  task automatic flip_entry(input int copy, input int unsigned column, input int unsigned index);
    do @(negedge clk);
    while (pipe_q[StageResult].kind == SlotIdle && pipe_q[StageResult].arg[BankRowW-1:0] == column);
    if (copy == 0) begin
      u_dut.g_piece[0].g_copy[0].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34.u_macro
          .mem[column][index] ^= 1'b1;
      stored_bad[column] = !stored_bad[column];
      if (index < ActionW) action_model[column][index] = !action_model[column][index];
    end else begin
      u_dut.g_piece[0].g_copy[1].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34.u_macro
          .mem[column][index] ^= 1'b1;
      stored_bad_b[column] = !stored_bad_b[column];
      if (index < ActionW) action_model_b[column][index] = !action_model_b[column][index];
    end
  endtask

  task automatic dual_cases();
    // actions written, then read by both lanes
    stall_percent = 30;
    for (int column = 0; column < NumCols; column++) begin
      issue_queue.push_back(update_item(UopActWrite, column, ActionW'($urandom)));
    end
    issue_queue.push_back(update_item(UopValid, 0, '0));
    for (int column = 0; column < NumCols; column++) begin
      issue_queue.push_back(lane_item(1'b1, pick_rule(), column, 1'b1, 1'b1, pick_rule(),
                                      NumCols - 1 - column));
      if ((column % 16) == 0) begin
        issue_queue.push_back(update_item(UopActRead, column, '0));
      end
    end
    drain();

    // random lane occupancy with counts, reads, writes and stalls
    for (int slot = 0; slot < 6000; slot++) begin
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < 60) begin
        issue_queue.push_back(random_lane_item());
      end else if (choice < 66) begin
        issue_queue.push_back(update_item(
                              UopActWrite, $urandom_range(NumCols - 1), ActionW'($urandom)));
      end else if (choice < 71) begin
        issue_queue.push_back(update_item(UopActRead, $urandom_range(NumCols - 1), '0));
      end else if (choice < 86) begin
        issue_queue.push_back(count_item(pick_rule(), 1'($urandom_range(1)), 1'b1));
      end else begin
        issue_queue.push_back(idle_item(StrideAddrW'($urandom)));
      end
      if ((slot % 1000) == 999) begin
        stall_percent = $urandom_range(60);
      end
    end
    drain();

    // both lanes hit one rule in every beat, with read-and-clear of both
    // banks in between
    stall_percent = 0;
    for (int slot = 0; slot < 400; slot++) begin
      issue_queue.push_back(lane_item(1'b1, hot_rule[0], $urandom_range(NumCols - 1), 1'b1, 1'b1,
                                      hot_rule[0], $urandom_range(NumCols - 1)));
      if ((slot % 25) == 12) begin
        issue_queue.push_back(count_item(hot_rule[0], 1'b1, 1'b1));
        issue_queue.push_back(count_item(hot_rule[0], 1'b1, 1'b1));
      end
    end
    drain();
    stall_percent = 40;
    for (int slot = 0; slot < 400; slot++) begin
      issue_queue.push_back(lane_item(1'b1, hot_rule[1], $urandom_range(NumCols - 1), 1'b1, 1'b1,
                                      hot_rule[1], $urandom_range(NumCols - 1)));
      if ((slot % 37) == 3) begin
        issue_queue.push_back(count_item(hot_rule[1], 1'($urandom_range(1)), 1'b1));
      end
    end
    drain();

    // ONE BAD COPY
    // An entry flipped in one copy flags only the lane that reads that
    // copy, an action read returns the other copy, and a heal writes the
    // good copy back. The heal write follows its read at a random distance
    // and with random stalls.
    for (int round = 0; round < 12; round++) begin
      int unsigned column;
      int unsigned other;
      int bad_copy;
      int unsigned healed_before;
      item_t item;
      bad_copy = round % 2;
      column = $urandom_range(BankRows - 1);
      other = (column + 1) % BankRows;
      stall_percent = (round < 4) ? 0 : $urandom_range(50);
      issue_queue.push_back(update_item(UopActWrite, column, ActionW'($urandom)));
      issue_queue.push_back(update_item(UopValid, 0, '0));
      drain();
      flip_entry(bad_copy, column, $urandom_range(ActionW));
      repeat (4) begin
        issue_queue.push_back(lane_item(1'b1, pick_rule(), column, 1'b1, 1'b1, pick_rule(),
                                        column));
        issue_queue.push_back(idle_item(StrideAddrW'(column)));
        // an empty lane 1 on the bad column reports nothing
        issue_queue.push_back(lane_item(1'b1, pick_rule(), other, 1'b0, 1'b1, pick_rule(),
                                        column));
      end
      issue_queue.push_back(update_item(UopActRead, column, '0));
      // the copy buffer then holds another column when the heal starts
      issue_queue.push_back(update_item(UopActRead, other, '0));
      drain();
      healed_before = heals_healed;
      issue_queue.push_back(heal_item(column, 1'b0, 1'b0));
      repeat (round % 4) begin
        issue_queue.push_back(lane_item(1'b1, pick_rule(), column, 1'b1, 1'b1, pick_rule(),
                                        column));
      end
      issue_queue.push_back(heal_item(column, 1'b1, 1'b0));
      repeat (3) begin
        issue_queue.push_back(lane_item(1'b1, pick_rule(), column, 1'b1, 1'b1, pick_rule(),
                                        column));
      end
      issue_queue.push_back(idle_item(StrideAddrW'(column)));
      drain();
      if (heals_healed != healed_before + 1 || stored_bad[column] || stored_bad_b[column]) begin
        fail($sformatf("column %0d: copy %0d not healed", column, bad_copy));
      end
    end

    // BOTH COPIES BAD
    // The heal finds no good copy, writes nothing and reports unhealed. A
    // heal of another table's target leaves the entry alone.
    begin
      int unsigned column;
      column = $urandom_range(BankRows - 1);
      stall_percent = 20;
      issue_queue.push_back(update_item(UopActWrite, column, ActionW'($urandom)));
      issue_queue.push_back(update_item(UopValid, 0, '0));
      drain();
      flip_entry(0, column, $urandom_range(ActionW));
      flip_entry(1, column, $urandom_range(ActionW));
      // the read finds both copies bad, and the commit ends its copy
      issue_queue.push_back(update_item(UopActRead, column, '0));
      drain();
      issue_queue.push_back(update_item(UopValid, 0, '0));
      issue_queue.push_back(heal_item(column, 1'b0, 1'b0));
      issue_queue.push_back(heal_item(column, 1'b1, 1'b0));
      issue_queue.push_back(lane_item(1'b1, pick_rule(), column, 1'b1, 1'b1, pick_rule(), column));
      drain();
      if (heals_unhealed != 1 || !stored_bad[column] || !stored_bad_b[column]) begin
        fail("a heal with no good copy changed the entry or was not reported unhealed");
      end
      flip_entry(1, column, ActionW);
      issue_queue.push_back(heal_item(column, 1'b0, 1'b1));
      issue_queue.push_back(heal_item(column, 1'b1, 1'b1));
      issue_queue.push_back(lane_item(1'b1, pick_rule(), column, 1'b1, 1'b1, pick_rule(), column));
      drain();
      if (!stored_bad[column]) fail("a heal of another table changed the action store");
      issue_queue.push_back(update_item(UopActWrite, column, ActionW'($urandom)));
      issue_queue.push_back(update_item(UopValid, 0, '0));
      issue_queue.push_back(lane_item(1'b1, pick_rule(), column, 1'b1, 1'b1, pick_rule(), column));
      drain();
      if (stored_bad[column] || stored_bad_b[column]) fail("fresh write left the column bad");
    end
    $display("tb_esn_action: %0d heals healed, %0d unhealed", heals_healed, heals_unhealed);
  endtask
`endif

  // TEST SEQUENCE
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_esn_action: seed %0d, %0d columns, %0d rules", seed, NumCols, NumRules);
    stall_percent = 0;
    errors_seen   = 0;
    checks_done   = 0;
    wrap_active   = 0;
    valid_mask    = '1;
    copy_bad_model = 0;
    write_open_model = 0;
    heal_armed_model = 0;
    heal_column_model = 0;
    arm_request = 0;
    heals_done = 0;
    model_last_source = -1;
    copy_heal_open_model = 0;
    heals_healed = 0;
    heals_unhealed = 0;
    act_late_valid = 0;
    update_repair_target = '0;
    for (int column = 0; column < NumCols; column++) begin
      stored_bad[column] = 0;
      stored_bad_b[column] = 0;
      stored_reports[column] = 0;
    end
    for (int rule = 0; rule < NumRules; rule++) begin
      hits_total[rule] = 0;
      bytes_total[rule] = 0;
      read_packets_total[rule] = 0;
      read_bytes_total[rule] = 0;
    end
    for (int index = 0; index < NumHotRules; index++) begin
      hot_rule[index] = $urandom_range(NumRules - 1);
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // init slots clear the action store
    for (int row = 0; row < BankRows; row++) begin
      item_t item;
      item = '0;
      item.kind = SlotInit;
      item.arg = SlotArgW'(row);
      issue_queue.push_back(item);
    end
    for (int column = 0; column < NumCols; column++) begin
      action_model[column] = '0;
      action_model_b[column] = '0;
    end
    drain();

    // counters start undefined, so clear both banks of every rule first
    for (int rule = 0; rule < NumRules; rule++) begin
      issue_queue.push_back(count_item(rule, 1'b1, 1'b0));
      issue_queue.push_back(count_item(rule, 1'b1, 1'b0));
    end
    drain();
    for (int rule = 0; rule < NumRules; rule++) begin
      packets_model[0][rule] = '0;
      packets_model[1][rule] = '0;
      bytes_model[0][rule]   = '0;
      bytes_model[1][rule]   = '0;
    end

`ifdef ESN_BUILD_DUAL
    dual_cases();
`else
    // actions written then read by key slots, all columns
    stall_percent = 30;
    for (int column = 0; column < NumCols; column++) begin
      issue_queue.push_back(update_item(UopActWrite, column, ActionW'($urandom)));
    end
    for (int column = 0; column < NumCols; column++) begin
      issue_queue.push_back(key_item(1'b1, pick_rule(), column, 1'b0));
      if ((column % 16) == 0) begin
        issue_queue.push_back(update_item(UopActRead, column, '0));
      end
    end
    drain();

    // random mix with stalls
    for (int slot = 0; slot < 6000; slot++) begin
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < 55) begin
        issue_queue.push_back(key_item(1'b1, pick_rule(), $urandom_range(NumCols - 1), 1'b0));
      end else if (choice < 62) begin
        issue_queue.push_back(key_item(1'b0, 0, 0, 1'b0));
      end else if (choice < 70) begin
        issue_queue.push_back(update_item(
                              UopActWrite, $urandom_range(NumCols - 1), ActionW'($urandom)));
      end else if (choice < 75) begin
        issue_queue.push_back(update_item(UopActRead, $urandom_range(NumCols - 1), '0));
      end else if (choice < 88) begin
        issue_queue.push_back(count_item(pick_rule(), 1'($urandom_range(1)), 1'b1));
      end else begin
        issue_queue.push_back(idle_item(StrideAddrW'($urandom)));
      end
      if ((slot % 1000) == 999) begin
        stall_percent = $urandom_range(60);
      end
    end
    drain();

    // one rule hit in every slot, with counts of both banks in between
    stall_percent = 0;
    for (int slot = 0; slot < 400; slot++) begin
      issue_queue.push_back(key_item(1'b1, hot_rule[0], $urandom_range(NumCols - 1), 1'b0));
      if ((slot % 50) == 25) begin
        issue_queue.push_back(count_item(hot_rule[0], 1'b1, 1'b1));
        issue_queue.push_back(count_item(hot_rule[0], 1'b1, 1'b1));
      end
    end
    drain();
    stall_percent = 40;
    for (int slot = 0; slot < 400; slot++) begin
      issue_queue.push_back(key_item(1'b1, hot_rule[1], $urandom_range(NumCols - 1), 1'b0));
      if ((slot % 37) == 3) begin
        issue_queue.push_back(count_item(hot_rule[1], 1'($urandom_range(1)), 1'b1));
      end
    end
    drain();

    // forced parity error on a key read, not counted and reported
    stall_percent = 20;
    for (int trial = 0; trial < 4; trial++) begin
      issue_queue.push_back(key_item(1'b1, hot_rule[2], $urandom_range(NumCols - 1), 1'b1));
      repeat (3)
      issue_queue.push_back(key_item(1'b1, hot_rule[2], $urandom_range(NumCols - 1), 1'b0));
    end
    // forced parity error seen by the scrub on an idle slot
    for (int trial = 0; trial < 4; trial++) begin
      item_t item;
      int unsigned column;
      column = $urandom_range(NumCols - 1);
      item = idle_item(StrideAddrW'({$urandom_range(1), column[BankRowW-1:0]}));
      item.column = ColW'(column);
      item.force_bad = 1'b1;
      issue_queue.push_back(item);
      repeat (3)
      issue_queue.push_back(key_item(1'b1, hot_rule[2], $urandom_range(NumCols - 1), 1'b0));
    end
    drain();
    if (errors_seen != 8) begin
      fail($sformatf("%0d forced errors seen, expected 8", errors_seen));
    end

    // COPIED BAD ACTIONS AND FREE ENTRY HEAL
    // An action read that finds its entry bad is copied by the next action
    // write with the parity still bad. Copies go into a column that is
    // scrubbed between its write and its commit and must not be zeroed, into
    // a committed column, which stays bad and is reported on every pass, and
    // into two free columns of neighbouring rows, which the scrub reports and
    // the block zeroes one after the other. The committed column is then
    // freed by a commit that keys ahead of it still hit.
    begin
      int unsigned source;
      int unsigned target[4];  // pending, committed, free, its neighbour
      item_t item;
      stall_percent = 15;
      drain();
      source = $urandom_range(NumCols - 1);
      for (int index = 0; index < 4; index++) begin
        bit clash;
        do begin
          target[index] = (index == 3) ? target[2] + 1 : $urandom_range(NumCols - 2);
          clash = (target[index] % BankRows) == (source % BankRows);
          if (index == 2) clash = clash || ((target[2] + 1) % BankRows) == (source % BankRows);
          for (int other = 0; other < index; other++) begin
            if ((target[index] % BankRows) == (target[other] % BankRows)) clash = 1;
            if (index == 2 && ((target[2] + 1) % BankRows) == (target[other] % BankRows)) clash = 1;
          end
          if (index == 3 && clash) fail("neighbour column clashes");
        end while (clash);
      end
      valid_mask[target[0]] = 1'b0;
      valid_mask[target[2]] = 1'b0;
      valid_mask[target[3]] = 1'b0;
      for (int round = 0; round < 4; round++) begin
        logic [ActionW-1:0] copied;
        item = update_item(UopActRead, source, '0);
        item.force_bad = 1'b1;
        issue_queue.push_back(item);
        repeat (20) issue_queue.push_back(idle_item(StrideAddrW'($urandom)));
        drain();
        copied = action_model[source];
        copied[0] = ~copied[0];
        issue_queue.push_back(update_item(UopActWrite, target[round], copied));
        if (round == 0) begin
          // scrubbed while its commit is still to come
          repeat (12) issue_queue.push_back(idle_item(StrideAddrW'(target[0] % BankRows)));
          drain();
          if (stored_reports[target[0]] == 0) fail("pending column not scrubbed");
          valid_mask[target[0]] = 1'b1;
        end
        repeat (3) issue_queue.push_back(idle_item(StrideAddrW'($urandom)));
        issue_queue.push_back(update_item(UopValid, 0, '0));
        drain();
        if (round < 2 && !stored_bad[target[round]]) fail("copy of a bad read not modelled bad");
      end
      // keys on the committed columns see the error; the scrub passes every row twice
      for (int slot = 0; slot < 2 * BankRows + 40; slot++) begin
        issue_queue.push_back(idle_item(StrideAddrW'(slot)));
        if ((slot % 50) == 10) begin
          issue_queue.push_back(key_item(1'b1, pick_rule(), target[slot % 2], 1'b0));
        end
      end
      drain();
      if (heals_done != 2) fail($sformatf("%0d heals, expected 2", heals_done));
      for (int round = 0; round < 4; round++) begin
        if ((round < 2) != stored_bad[target[round]] || stored_reports[target[round]] == 0 ||
            (round < 2 && stored_reports[target[round]] < 2)) begin
          fail($sformatf("column %0d: bad %b, %0d reports", target[round],
                         stored_bad[target[round]], stored_reports[target[round]]));
        end
        if (round >= 2 && action_model[target[round]] !== '0) fail("healed column not zero");
      end
      // The scrub reports the committed column four slots ahead of the commit
      // that frees it, so the heal falls while the commit is between the
      // valid mask and the action read, and a key ahead of the commit still
      // reads the column after the next idle slot.
      issue_queue.push_back(idle_item(StrideAddrW'(target[1] % BankRows)));
      issue_queue.push_back(idle_item(StrideAddrW'($urandom)));
      issue_queue.push_back(idle_item(StrideAddrW'($urandom)));
      issue_queue.push_back(key_item(1'b1, pick_rule(), target[1], 1'b0));
      item = update_item(UopValid, target[1], '0);
      item.frees = 1'b1;
      issue_queue.push_back(item);
      for (int slot = 0; slot < 2 * BankRows; slot++) begin
        issue_queue.push_back(idle_item(StrideAddrW'(slot)));
      end
      drain();
      if (heals_done != 3 || stored_bad[target[1]]) fail("freed column not healed");
      // a fresh write seals a committed column again
      issue_queue.push_back(update_item(UopActWrite, target[0], ActionW'($urandom)));
      issue_queue.push_back(idle_item('0));
      issue_queue.push_back(update_item(UopValid, 0, '0));
      issue_queue.push_back(key_item(1'b1, pick_rule(), target[0], 1'b0));
      drain();
      if (stored_bad[target[0]]) fail("fresh write left the column bad");
      valid_mask = '1;
      $display("tb_esn_action: columns %0d, %0d and %0d healed, %0d rewritten", target[1],
               target[2], target[3], target[0]);
    end

    two_piece_case();

    // COUNTER WRAP
    // Both banks of one rule are preloaded just below 2^36 packets and 2^48
    // bytes by writing the counter macro models' arrays through the
    // hierarchy. Each bank is one 256x128 macro in the reduced build and
    // four at full size, one per quarter of the rule index, holding
    // {packets, bytes} in their low 84 bits. The rule is then hit past the
    // wrap, and the counts read back are checked against sums taken modulo
    // 2^36 and 2^48 here.
    begin
      longint unsigned packet_base[2];
      longint unsigned byte_base[2];
      longint unsigned expect_packets;
      longint unsigned expect_bytes;
      bit crossed_packets;
      bit crossed_bytes;
      do wrap_rule = $urandom_range(NumRules - 1); while (wrap_rule inside {hot_rule});
      stall_percent = 25;
      drain();
      for (int bank = 0; bank < 2; bank++) begin
        logic [127:0] word;
        packet_base[bank] = (64'd1 << PktCountW) - 64'($urandom_range(12, 4));
        byte_base[bank] = (64'd1 << ByteCountW) - 64'($urandom_range(40000, 2000));
        word = '0;
        word[ByteCountW+:PktCountW] = PktCountW'(packet_base[bank]);
        word[ByteCountW-1:0] = ByteCountW'(byte_base[bank]);
        packets_model[bank][wrap_rule] = PktCountW'(packet_base[bank]);
        bytes_model[bank][wrap_rule] = ByteCountW'(byte_base[bank]);
        wrap_hits[bank] = 0;
        wrap_len[bank] = 0;
        preload_count(bank, wrap_rule, word);
      end
      wrap_read_packets = 0;
      wrap_read_bytes = 0;
      wrap_reads = 0;
      wrap_active = 1;
      for (int slot = 0; slot < 120; slot++) begin
        issue_queue.push_back(key_item(1'b1, wrap_rule, $urandom_range(NumCols - 1), 1'b0));
        if ((slot % 29) == 7) begin
          issue_queue.push_back(count_item(wrap_rule, 1'b0, 1'b1));
        end
      end
      issue_queue.push_back(count_item(wrap_rule, 1'b1, 1'b1));
      issue_queue.push_back(count_item(wrap_rule, 1'b1, 1'b1));
      drain();
      wrap_active = 0;
      expect_packets = 0;
      expect_bytes = 0;
      crossed_packets = 1;
      crossed_bytes = 1;
      for (int bank = 0; bank < 2; bank++) begin
        if (packet_base[bank] + wrap_hits[bank] < (64'd1 << PktCountW)) crossed_packets = 0;
        if (byte_base[bank] + wrap_len[bank] < (64'd1 << ByteCountW)) crossed_bytes = 0;
        expect_packets += (packet_base[bank] + wrap_hits[bank]) % (64'd1 << PktCountW);
        expect_bytes += (byte_base[bank] + wrap_len[bank]) % (64'd1 << ByteCountW);
      end
      if (!crossed_packets || !crossed_bytes) begin
        fail("the wrap section did not take both banks past the wrap");
      end
      if (wrap_reads != 2 || wrap_read_packets != expect_packets ||
          wrap_read_bytes != expect_bytes) begin
        fail($sformatf(
             "rule %0d after the wrap: %0d reads gave %0d/%0d, expected %0d/%0d",
             wrap_rule,
             wrap_reads,
             wrap_read_packets,
             wrap_read_bytes,
             expect_packets,
             expect_bytes
             ));
      end
      $display("tb_esn_action: rule %0d wrapped to %0d packets, %0d bytes", wrap_rule,
               expect_packets, expect_bytes);
    end

`endif

    // final reads: cleared reads of both banks add up to every counted hit
    for (int index = 0; index < NumHotRules; index++) begin
      issue_queue.push_back(count_item(hot_rule[index], 1'b1, 1'b1));
      issue_queue.push_back(count_item(hot_rule[index], 1'b1, 1'b1));
    end
    drain();
    for (int index = 0; index < NumHotRules; index++) begin
      int unsigned rule;
      rule = hot_rule[index];
      if (read_packets_total[rule] != hits_total[rule] ||
          read_bytes_total[rule] != bytes_total[rule]) begin
        fail($sformatf(
             "rule %0d: reads add up to %0d/%0d, hits were %0d/%0d",
             rule,
             read_packets_total[rule],
             read_bytes_total[rule],
             hits_total[rule],
             bytes_total[rule]
             ));
      end
    end
    if (hits_total[hot_rule[0]] < 400) begin
      fail("hot rule saw fewer hits than issued");
    end

    $display("tb_esn_action: %0d checks", checks_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
