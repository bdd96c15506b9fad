// Formal harness for the counter pipe of esn_action: a ghost count per bank.
module esn_action_props
  import esn_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        intake_adv,
    input esn_slot_t                   slot_issue,
    input esn_key_t                    intake_key_s0,
    input esn_lookup_t                 resolve_lookup_s11,
    input logic          [NumCols-1:0] resolve_action_valid,
    input esn_act_wr_t                 update_action_wr,
    input esn_target_t                 update_repair_target,
    input logic          [  RuleW-1:0] watch_rule  // free choice of the rule to follow
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned CountAddrW = $clog2(NumRules);

  typedef struct packed {
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
  } count_t;

  // one counter operation on the watched rule
  typedef struct packed {
    logic               valid;
    logic               bank;
    logic               count;  // UopCount, else a hit
    logic               clear;
    logic [PktLenW-1:0] length;
    count_t             prior;  // bank value ahead of the operation
    count_t             result;
  } op_t;

  esn_slot_t      [NumStages-1:0] intake_slot;
  logic           [NumStages-1:0] slot_issued;
  esn_lookup_t                    resolve_lookup_s12;
  logic           [  ActionW-1:0] action_intake_action_s12;
  logic                           action_intake_error_s12;
  esn_err_rpt_t                   action_scrub_err;
  esn_act_rsp_t                   action_update_act_rsp;
  esn_count_rsp_t                 action_update_count_rsp;
  esn_heal_sts_t                  action_update_heal_sts;

  esn_slot_line u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .intake_adv (intake_adv),
      .slot_issue (slot_issue),
      .intake_slot(intake_slot),
      .slot_issued(slot_issued),
      .slot_parity()
  );

  esn_action u_action (.*);

  // RESET AT START
  // One reset at the start. Counters are not cleared by the init slots, so
  // the ghost counts start from what the banks hold then.
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // LOOKUP RESULT SHIFT
  always_ff @(posedge clk) begin
    if (intake_adv) resolve_lookup_s12 <= resolve_lookup_s11;
  end

  // WATCHED BANK ENTRIES
  // The row is read at the watched index, not by a loop over every row, so
  // the solver keeps the banks as arrays. A bank of 1,024 rules is four rows
  // of macros, one per quarter of the rule index.
  localparam int unsigned MacroRows = 256;
  localparam int unsigned MacroAddrW = 8;
  localparam int unsigned NumQuarters = NumRules / MacroRows;

  count_t [NumBanks-1:0] entry;

  if (NumQuarters > 1) begin : g_quarter_entry
    localparam int unsigned QuarterW = $clog2(NumQuarters);

    count_t [NumBanks-1:0][NumQuarters-1:0] quarter_entry;

    for (genvar quarter = 0; quarter < NumQuarters; quarter++) begin : g_quarter
      assign quarter_entry[0][quarter] = u_action.g_lane[0].u_count.g_bank[0].u_ram.g_quarters.g_quarter[quarter].u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[watch_rule[MacroAddrW-1:0]][$bits(count_t)-1:0];
      assign quarter_entry[1][quarter] = u_action.g_lane[0].u_count.g_bank[1].u_ram.g_quarters.g_quarter[quarter].u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[watch_rule[MacroAddrW-1:0]][$bits(count_t)-1:0];
    end

    assign entry[0] = quarter_entry[0][watch_rule[CountAddrW-1-:QuarterW]];
    assign entry[1] = quarter_entry[1][watch_rule[CountAddrW-1-:QuarterW]];
  end else begin : g_row_entry
    assign entry[0] = u_action.g_lane[0].u_count.g_bank[0].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[watch_rule[CountAddrW-1:0]][$bits(count_t)-1:0];
    assign entry[1] = u_action.g_lane[0].u_count.g_bank[1].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x128.u_macro.mem[watch_rule[CountAddrW-1:0]][$bits(count_t)-1:0];
  end

  // ENVIRONMENT
  // A key hit without a lookup error and a counter read name a rule below
  // NumRules in stage 12, where the counter pipe takes the rule. Rule indices
  // are range-checked by the update engine before they reach the metadata or
  // a slot, and the bound checker asserts the same in simulation.
  always_comb begin
    assume (int'(watch_rule) < int'(NumRules));
    assume (!(intake_slot[StageResult].kind == SlotKey && resolve_lookup_s12.hit
        && !resolve_lookup_s12.error) || int'(resolve_lookup_s12.rule) < int'(NumRules));
    assume (!(intake_slot[StageResult].kind == SlotUpdate
        && intake_slot[StageResult].uop == UopCount)
        || int'(intake_slot[StageResult].arg[RuleW-1:0]) < int'(NumRules));
  end

  logic [RuleW-1:0] watch_rule_q;

  always_ff @(posedge clk) watch_rule_q <= watch_rule;

  always_comb begin
    if (started_q) assume (watch_rule == watch_rule_q);
  end

  // PACKET LENGTHS
  // Stage k holds the length of the key taken k advances ago. The line has
  // no reset, so it starts equal to the design's.
  logic [NumStages-1:1][PktLenW-1:0] length_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      length_q[1] <= intake_key_s0.pkt_len;
      for (int stage = 2; stage < NumStages; stage++) length_q[stage] <= length_q[stage-1];
    end
  end

  // GHOST COUNTS
  // A hit of the watched rule leaving stage 12 adds one packet and its length
  // to the bank of its slot, a counter read with clear zeroes that bank. A
  // read returns the bank's ghost count as it stood when the read left stage 12.
  esn_slot_t slot_s12;
  logic      hit_s12;
  logic      count_s12;
  op_t       op_s12;
  count_t [NumBanks-1:0] ghost_q;

  assign slot_s12 = intake_slot[StageResult];
  assign hit_s12 = intake_adv && slot_s12.kind == SlotKey && resolve_lookup_s12.hit
      && !resolve_lookup_s12.error && !action_intake_error_s12
      && resolve_lookup_s12.rule == watch_rule;
  assign count_s12 = intake_adv && slot_s12.kind == SlotUpdate && slot_s12.uop == UopCount
      && slot_s12.arg[RuleW-1:0] == watch_rule;

  always_comb begin
    op_s12 = '0;
    op_s12.valid = hit_s12 || count_s12;
    op_s12.bank = slot_s12.parity;
    op_s12.count = count_s12;
    op_s12.clear = count_s12 && slot_s12.arg[CountClearBit];
    op_s12.length = length_q[StageResult];
    op_s12.prior = ghost_q[slot_s12.parity];
    op_s12.result = op_s12.prior;
    if (hit_s12) begin
      op_s12.result.packets = op_s12.prior.packets + 1'b1;
      op_s12.result.bytes = op_s12.prior.bytes + ByteCountW'(op_s12.length);
    end else if (op_s12.clear) begin
      op_s12.result = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!started_q) begin
      ghost_q <= entry;
    end else if (op_s12.valid) begin
      ghost_q[op_s12.bank] <= op_s12.result;
    end
  end

  // OPERATIONS IN FLIGHT
  // The watched operations and every counter read, on the design's advances.
  op_t read_op_q;
  op_t data_op_q;
  op_t sum_op_q;
  logic read_count_q;  // a counter read of any rule
  logic data_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_op_q <= '0;
      data_op_q <= '0;
      sum_op_q <= '0;
      read_count_q <= 1'b0;
      data_count_q <= 1'b0;
    end else if (intake_adv) begin
      read_op_q <= op_s12;
      data_op_q <= read_op_q;
      sum_op_q <= data_op_q;
      read_count_q <= slot_s12.kind == SlotUpdate && slot_s12.uop == UopCount;
      data_count_q <= read_count_q;
    end
  end

  // PROPERTIES
  a_count_rsp_when : assert property (@(posedge clk)
      !rst_n || action_update_count_rsp.valid == (intake_adv && data_count_q));
  a_count_rsp_value : assert property (@(posedge clk)
      !rst_n || !(action_update_count_rsp.valid && data_op_q.valid && data_op_q.count)
      || (action_update_count_rsp.packets == data_op_q.prior.packets
      && action_update_count_rsp.bytes == data_op_q.prior.bytes));

  // REPORT PICK
  // Each grant is one requesting piece, the first after the piece granted
  // last, and every request is granted. The harness keeps the last grant,
  // and the design's mask of the pieces above it is an invariant.
  localparam int unsigned NumPieces = NumCols / MacroRows;
  localparam int unsigned PieceW = (NumPieces > 1) ? $clog2(NumPieces) : 1;

  logic [NumPieces-1:0] pick_request;
  logic [NumPieces-1:0] pick_grant;
  logic                 pick_granted_q;
  logic [   PieceW-1:0] pick_last_q;
  int unsigned          pick_index;
  logic                 pick_skipped;
  logic [NumPieces-1:0] pick_above;

  assign pick_request = u_action.report_request_s12;
  assign pick_grant = u_action.report_grant_s12;

  always_comb begin
    pick_index = 0;
    for (int piece = 0; piece < NumPieces; piece++) begin
      if (pick_grant[piece]) pick_index = piece;
    end
    pick_skipped = 1'b0;
    pick_above = '0;
    for (int piece = 0; piece < NumPieces; piece++) begin
      logic ahead;
      if (!pick_granted_q) begin
        ahead = piece < pick_index;
      end else if (int'(pick_last_q) < pick_index) begin
        ahead = (piece > int'(pick_last_q)) && (piece < pick_index);
      end else begin
        ahead = (piece > int'(pick_last_q)) || (piece < pick_index);
      end
      pick_skipped |= pick_request[piece] && ahead;
      pick_above[piece] = pick_granted_q && (piece > int'(pick_last_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_granted_q <= 1'b0;
      pick_last_q <= '0;
    end else if (|pick_grant) begin
      pick_granted_q <= 1'b1;
      pick_last_q <= PieceW'(pick_index);
    end
  end

  a_pick_one : assert property (@(posedge clk) !rst_n || (pick_grant & (pick_grant - 1'b1)) == '0);
  a_pick_requested : assert property (@(posedge clk) !rst_n || (pick_grant & ~pick_request) == '0);
  a_pick_on_request : assert property (@(posedge clk) !rst_n || !(|pick_request) || (|pick_grant));
  a_pick_order : assert property (@(posedge clk) !rst_n || !(|pick_grant) || !pick_skipped);
  i_pick_mask : assert property (@(posedge clk)
      !rst_n || u_action.u_report_pick.after_q == pick_above);

  // INDUCTION INVARIANTS
  // Each watched operation sits in the design's register of its stage, with
  // the value it read. A bank entry lags its ghost count by the watched
  // operations of that bank not yet written, and the oldest of them read it.
  count_t read_value;
  count_t data_value;
  count_t sum_value;

  assign read_value = u_action.g_lane[0].u_count.read_value;
  assign data_value = u_action.g_lane[0].u_count.data_value_q;
  assign sum_value = u_action.g_lane[0].u_count.sum_value_q;

  logic read_watch;
  logic data_watch;
  logic sum_watch;

  assign read_watch = u_action.g_lane[0].u_count.read_valid_q && u_action.g_lane[0].u_count.read_rule_q == watch_rule;
  assign data_watch = u_action.g_lane[0].u_count.data_valid_q && u_action.g_lane[0].u_count.data_rule_q == watch_rule;
  assign sum_watch = u_action.g_lane[0].u_count.sum_valid_q
      && u_action.g_lane[0].u_count.sum_rule_q == watch_rule[CountAddrW-1:0];

  count_t [NumBanks-1:0] entry_expected;
  count_t [NumBanks-1:0] newest_result;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      entry_expected[bank] = ghost_q[bank];
      newest_result[bank] = ghost_q[bank];
      if (read_op_q.valid && read_op_q.bank == 1'(bank)) begin
        entry_expected[bank] = read_op_q.prior;
        newest_result[bank] = read_op_q.result;
      end
      if (data_op_q.valid && data_op_q.bank == 1'(bank)) begin
        entry_expected[bank] = data_op_q.prior;
        if (!(read_op_q.valid && read_op_q.bank == 1'(bank))) newest_result[bank] = data_op_q.result;
      end
      if (sum_op_q.valid && sum_op_q.bank == 1'(bank)) begin
        entry_expected[bank] = sum_op_q.prior;
        if (!(read_op_q.valid && read_op_q.bank == 1'(bank))
            && !(data_op_q.valid && data_op_q.bank == 1'(bank))) begin
          newest_result[bank] = sum_op_q.result;
        end
      end
    end
  end

  function automatic logic op_math_ok(input op_t op);
    if (!op.valid) return 1'b1;
    if (op.count) return op.result == (op.clear ? '0 : op.prior);
    return op.result.packets == op.prior.packets + 1'b1
        && op.result.bytes == op.prior.bytes + ByteCountW'(op.length);
  endfunction

  logic lengths_ok;

  always_comb begin
    lengths_ok = 1'b1;
    for (int stage = 1; stage < NumStages; stage++) begin
      lengths_ok &= length_q[stage] == u_action.g_lane[0].u_count.pkt_len_q[stage];
    end
  end

  always_comb begin
    if (!started_q) assume (lengths_ok);
  end

  i_lengths : assert property (@(posedge clk) !rst_n || lengths_ok);
  i_ghost : assert property (@(posedge clk)
      !rst_n || (entry == entry_expected && ghost_q == newest_result));
  i_op_math : assert property (@(posedge clk)
      !rst_n || (op_math_ok(read_op_q) && op_math_ok(data_op_q) && op_math_ok(sum_op_q)));
  i_chain : assert property (@(posedge clk)
      !rst_n || !(read_op_q.valid && sum_op_q.valid && read_op_q.bank == sum_op_q.bank)
      || read_op_q.prior == sum_op_q.result);
  i_read_op : assert property (@(posedge clk)
      !rst_n || (read_op_q.valid == read_watch && (!read_watch
      || (read_op_q.bank == u_action.g_lane[0].u_count.read_bank_q && read_op_q.count == u_action.g_lane[0].u_count.read_count_q
      && read_op_q.clear == (u_action.g_lane[0].u_count.read_count_q && u_action.g_lane[0].u_count.read_clear_q)
      && read_op_q.length == u_action.g_lane[0].u_count.read_len_q && read_value == read_op_q.prior))));
  i_data_op : assert property (@(posedge clk)
      !rst_n || (data_op_q.valid == data_watch && (!data_watch
      || (data_op_q.bank == u_action.g_lane[0].u_count.data_bank_q && data_op_q.count == u_action.g_lane[0].u_count.data_count_q
      && data_op_q.clear == (u_action.g_lane[0].u_count.data_count_q && u_action.g_lane[0].u_count.data_clear_q)
      && data_op_q.length == u_action.g_lane[0].u_count.data_len_q && data_value == data_op_q.prior))));
  i_sum_op : assert property (@(posedge clk)
      !rst_n || (sum_op_q.valid == sum_watch && (!sum_watch
      || (sum_op_q.bank == u_action.g_lane[0].u_count.sum_bank_q && sum_value == sum_op_q.result))));
  i_count_flags : assert property (@(posedge clk)
      !rst_n || ((read_count_q == (u_action.g_lane[0].u_count.read_valid_q && u_action.g_lane[0].u_count.read_count_q))
      && (data_count_q == (u_action.g_lane[0].u_count.data_valid_q && u_action.g_lane[0].u_count.data_count_q))));

  // The read stage increments are taken with the read value.
  localparam int unsigned HighW = ByteCountW - PktLenW;
  localparam int unsigned HighLowW = HighW / 2;
  localparam int unsigned PacketLowW = PktCountW / 2;

  i_increments : assert property (@(posedge clk)
      !rst_n || !u_action.g_lane[0].u_count.data_valid_q
      || (u_action.g_lane[0].u_count.data_packets_low_plus_q == {1'b0, data_value.packets[PacketLowW-1:0]} + 1'b1
      && u_action.g_lane[0].u_count.data_packets_high_plus_q == data_value.packets[PktCountW-1:PacketLowW] + 1'b1
      && u_action.g_lane[0].u_count.data_high_low_plus_q == {1'b0, data_value.bytes[PktLenW+:HighLowW]} + 1'b1
      && u_action.g_lane[0].u_count.data_high_high_plus_q
      == data_value.bytes[ByteCountW-1:PktLenW+HighLowW] + 1'b1));

  // Operations alternate in bank with the slots behind them.
  i_banks : assert property (@(posedge clk)
      !rst_n || ((!u_action.g_lane[0].u_count.read_valid_q || (slot_issued[StageResult]
      && u_action.g_lane[0].u_count.read_bank_q != slot_s12.parity))
      && (!u_action.g_lane[0].u_count.data_valid_q || (slot_issued[StageResult]
      && u_action.g_lane[0].u_count.data_bank_q == slot_s12.parity))
      && (!u_action.g_lane[0].u_count.sum_valid_q || (slot_issued[StageResult]
      && u_action.g_lane[0].u_count.sum_bank_q != slot_s12.parity))));
  i_forward : assert property (@(posedge clk)
      !rst_n || !u_action.g_lane[0].u_count.read_valid_q || u_action.g_lane[0].u_count.forward_q == (u_action.g_lane[0].u_count.sum_valid_q
      && u_action.g_lane[0].u_count.sum_bank_q == u_action.g_lane[0].u_count.read_bank_q
      && u_action.g_lane[0].u_count.sum_rule_q == u_action.g_lane[0].u_count.read_rule_q[CountAddrW-1:0]));
  i_read_rules : assert property (@(posedge clk)
      !rst_n || ((!u_action.g_lane[0].u_count.read_valid_q || int'(u_action.g_lane[0].u_count.read_rule_q) < int'(NumRules))
      && (!u_action.g_lane[0].u_count.data_valid_q || int'(u_action.g_lane[0].u_count.data_rule_q) < int'(NumRules))));

endmodule
