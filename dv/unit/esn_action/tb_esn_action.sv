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
  esn_key_t                       intake_key_s0;
  esn_lookup_t                    resolve_lookup_s11;
  esn_lookup_t                    resolve_lookup_s12;
  logic           [  ActionW-1:0] action_intake_action_s12;
  logic                           action_intake_error_s12;
  esn_err_rpt_t                   action_scrub_err;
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
      .update_action_wr        (update_action_wr),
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
    end
    intake_key_s0 = '0;
    intake_key_s0.pkt_len = pipe_q[StageKey].pkt_len;
    resolve_lookup_s11 = '0;
    resolve_lookup_s11.hit = (pipe_q[StageActionRead].kind == SlotKey) && pipe_q[StageActionRead].hit;
    resolve_lookup_s11.rule = pipe_q[StageActionRead].rule;
    resolve_lookup_s11.column = pipe_q[StageActionRead].column;
    resolve_lookup_s12 = '0;
    resolve_lookup_s12.hit = (pipe_q[StageResult].kind == SlotKey) && pipe_q[StageResult].hit;
    resolve_lookup_s12.rule = resolve_lookup_s12.hit ? pipe_q[StageResult].rule : '0;
    resolve_lookup_s12.column = pipe_q[StageResult].column;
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
    item = pipe_q[StageResult];
    bank = parity_pipe_q[StageResult];
    expect_err = '0;

    if (item.kind == SlotKey && item.hit) begin
      if (action_intake_error_s12 !== item.force_bad) begin
        fail($sformatf(
             "key on column %0d error %b, expected %b",
             item.column,
             action_intake_error_s12,
             item.force_bad
             ));
      end
      if (!item.force_bad && action_intake_action_s12 !== item.expect_action) begin
        fail($sformatf(
             "key on column %0d action %h, expected %h",
             item.column,
             action_intake_action_s12,
             item.expect_action
             ));
      end
      if (item.force_bad) begin
        expect_err.valid = 1'b1;
        expect_err.table_id = TblAction;
        expect_err.row = ErrRowW'(item.column);
        errors_seen++;
      end else begin
        packets_model[bank][item.rule] += 1;
        bytes_model[bank][item.rule] += ByteCountW'(item.pkt_len);
        hits_total[item.rule] += 1;
        bytes_total[item.rule] += item.pkt_len;
        if (wrap_active && item.rule == RuleW'(wrap_rule)) begin
          wrap_hits[bank] += 1;
          wrap_len[bank] += item.pkt_len;
        end
      end
      checks_done++;
    end else if (action_intake_error_s12 !== 1'b0) begin
      fail("error flagged on a slot that is not a hit key");
    end

    // an idle slot reports the bad row of the piece that was corrupted
    if (item.kind == SlotIdle && item.force_bad) begin
      expect_err.valid = 1'b1;
      expect_err.table_id = TblAction;
      expect_err.row = ErrRowW'(item.column);
      errors_seen++;
    end

    if (action_scrub_err.valid !== expect_err.valid) begin
      fail($sformatf("scrub report valid %b, expected %b", action_scrub_err.valid, expect_err.valid
           ));
    end
    if (expect_err.valid && action_scrub_err !== expect_err) begin
      fail($sformatf("scrub report %h, expected %h", action_scrub_err, expect_err));
    end

    if (item.kind == SlotUpdate && item.uop == UopActRead) begin
      if (action_update_act_rsp.valid !== 1'b1 || action_update_act_rsp.error !== 1'b0 ||
          action_update_act_rsp.action !== item.expect_action) begin
        fail($sformatf(
             "action read of column %0d gave %h, expected %h",
             item.column,
             action_update_act_rsp.action,
             item.expect_action
             ));
      end
      checks_done++;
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
      for (int stage = 0; stage < NumStages; stage++) begin
        pipe_q[stage] <= idle_item('0);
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
        if (leaving11.kind == SlotUpdate && leaving11.uop == UopActWrite) begin
          action_model[leaving11.column] = leaving11.action;
        end
        leaving11.expect_action = action_model[leaving11.column];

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
      end else if (action_update_count_rsp.valid || action_update_act_rsp.valid ||
                   action_scrub_err.valid) begin
        fail("response while the pipeline stands");
      end
      intake_adv <= ($urandom_range(99) >= stall_percent);
    end
  end

  // FORCED PARITY ERROR
  // Flip one stored bit as seen at the read port while the marked key is in stage 12.
  logic [NumPieces-1:0][EntryW-1:0] forced_rdata;
  logic                             forcing;

  initial forcing = 1'b0;

  always @(negedge clk) begin
    if (pipe_q[StageResult].kind inside {SlotKey, SlotIdle} && pipe_q[StageResult].force_bad) begin
      if (!forcing) begin
        forced_rdata = u_dut.piece_rdata;
        forced_rdata[pipe_q[StageResult].column/BankRows][pipe_q[StageResult].pkt_len%EntryW] ^= 1'b1;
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

    // COUNTER WRAP
    // Both banks of one rule are preloaded just below 2^36 packets and 2^48
    // bytes by writing the counter macro models' arrays through the
    // hierarchy; this bench runs the reduced build, where each bank is one
    // 256x128 macro holding {packets, bytes} in its low 84 bits. The rule is
    // then hit past the wrap, and the counts read back are checked against
    // sums taken modulo 2^36 and 2^48 here.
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
        if (bank == 0) begin
          u_dut.g_bank[0].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[wrap_rule]
              = word;
        end else begin
          u_dut.g_bank[1].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[wrap_rule]
              = word;
        end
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
