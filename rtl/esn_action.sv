// Column-indexed action store and per-rule counters.
module esn_action
  import esn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           intake_adv,
    input  esn_slot_t      [NumStages-1:0] intake_slot,
    // Only pkt_len of the key, the hit and column in stage 11, and the hit, error
    // and rule in stage 12 are used.
    // verilator lint_off UNUSEDSIGNAL
    input  esn_key_t                       intake_key_s0,
    input  esn_lookup_t                    resolve_lookup_s11,
    input  esn_lookup_t                    resolve_lookup_s12,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [  ActionW-1:0] action_intake_action_s12,
    output logic                           action_intake_error_s12,
    output esn_err_rpt_t                   action_scrub_err,
    input  logic           [  NumCols-1:0] resolve_action_valid,
    input  esn_act_wr_t                    update_action_wr,
    output esn_act_rsp_t                   action_update_act_rsp,
    output esn_count_rsp_t                 action_update_count_rsp
);

  localparam int unsigned NumPieces = NumCols / BankRows;
  localparam int unsigned PieceW = (NumPieces > 1) ? $clog2(NumPieces) : 1;
  localparam int unsigned EntryW = ActionW + 1;  // parity on top
  localparam int unsigned NumBanks = 2;
  localparam int unsigned CountW = PktCountW + ByteCountW;
  localparam int unsigned CountAddrW = $clog2(NumRules);
  localparam int unsigned ColIndexW = $clog2(NumCols);
  localparam int unsigned HighW = ByteCountW - PktLenW;  // byte count bits above the length
  localparam int unsigned HighLowW = HighW / 2;
  localparam int unsigned PacketLowW = PktCountW / 2;

  typedef struct packed {
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
  } count_t;

  // verilator lint_off UNUSEDSIGNAL
  esn_slot_t slot_s11;  // engine and tag are not needed here
  esn_slot_t slot_s12;
  // verilator lint_on UNUSEDSIGNAL

  assign slot_s11 = intake_slot[StageActionRead];
  assign slot_s12 = intake_slot[StageResult];

  // STAGE 11 DECODE
  logic                init_s11;
  logic                idle_s11;
  logic                key_read_s11;
  logic                act_write_s11;
  logic                act_read_s11;
  logic                commit_s11;
  logic [    ColW-1:0] column_s11;
  logic [BankRowW-1:0] row_s11;
  logic [  PieceW-1:0] piece_s11;
  logic [  EntryW-1:0] write_entry_s11;

  assign init_s11 = (slot_s11.kind == SlotInit);
  assign idle_s11 = (slot_s11.kind == SlotIdle);
  assign key_read_s11 = (slot_s11.kind == SlotKey) && resolve_lookup_s11.hit;
  assign act_write_s11 = (slot_s11.kind == SlotUpdate) && (slot_s11.uop == UopActWrite);
  assign act_read_s11 = (slot_s11.kind == SlotUpdate) && (slot_s11.uop == UopActRead);
  assign commit_s11 = (slot_s11.kind == SlotUpdate) && (slot_s11.uop == UopValid);

  always_comb begin
    column_s11 = slot_s11.arg[ColW-1:0];
    if (key_read_s11) begin
      column_s11 = resolve_lookup_s11.column;
    end else if (act_write_s11) begin
      column_s11 = update_action_wr.column;
    end
  end

  // Init and idle slots use the same row of every piece.
  assign row_s11 = (init_s11 || idle_s11) ? slot_s11.arg[BankRowW-1:0] : column_s11[BankRowW-1:0];

  if (NumPieces > 1) begin : g_piece_select
    assign piece_s11 = column_s11[BankRowW+:PieceW];
  end else begin : g_piece_single
    assign piece_s11 = '0;
  end

  // COPIED PARITY
  // The update engine reads an action only to copy it into the write that
  // follows. When the read found the entry bad, that write inverts its parity,
  // so a copied bad action stays flagged instead of being sealed. A write or
  // a commit ends the copy.
  logic copy_bad_q;

  assign write_entry_s11 = act_write_s11 ?
      {^update_action_wr.action ^ copy_bad_q, update_action_wr.action} : '0;

  // FREE ENTRY HEAL
  // An idle read that finds the entry of a column without a committed rule
  // bad arms a heal, and the next idle slot writes that entry to zero with
  // good parity in its piece instead of reading it. A write of the column's
  // action disarms the heal. The heal waits while a commit is between the
  // valid mask and this stage, because keys ahead of a commit that frees the
  // column may still read its action here. It also waits from an action
  // write until the next commit has passed, because the written column is
  // not yet valid and may hold a copied bad action on purpose. A heal whose
  // column has meanwhile been committed is dropped.
  logic                write_open_q;
  logic                heal_armed_q;
  logic [    ColW-1:0] heal_column_q;
  logic                heal_blocked_s11;
  logic                heal_now_s11;
  logic                heal_drop_s11;
  logic [  PieceW-1:0] heal_piece;
  logic [BankRowW-1:0] heal_row;

  assign heal_row = heal_column_q[BankRowW-1:0];

  if (NumPieces > 1) begin : g_heal_piece
    assign heal_piece = heal_column_q[BankRowW+:PieceW];
  end else begin : g_heal_single
    assign heal_piece = '0;
  end

  always_comb begin
    heal_blocked_s11 = write_open_q || resolve_action_valid[heal_column_q[ColIndexW-1:0]];
    for (int stage = StageStrideCheck + 1; stage < StageActionRead; stage++) begin
      if ((intake_slot[stage].kind == SlotUpdate) && (intake_slot[stage].uop == UopValid)) begin
        heal_blocked_s11 = 1'b1;
      end
    end
  end

  assign heal_now_s11 = heal_armed_q && idle_s11 && !heal_blocked_s11;
  assign heal_drop_s11 = heal_armed_q && idle_s11 &&
      resolve_action_valid[heal_column_q[ColIndexW-1:0]];

  // ACTION STORE
  logic [NumPieces-1:0]             piece_ce;
  logic [NumPieces-1:0]             piece_we;
  logic [NumPieces-1:0][EntryW-1:0] piece_rdata;
  logic [NumPieces-1:0]             piece_bad;
  logic [NumPieces-1:0]             piece_heal_s11;

  for (genvar piece = 0; piece < NumPieces; piece++) begin : g_piece
    logic                selected;
    logic [BankRowW-1:0] piece_row;

    assign selected = (piece_s11 == PieceW'(piece));
    assign piece_heal_s11[piece] = heal_now_s11 && (heal_piece == PieceW'(piece));
    assign piece_row = piece_heal_s11[piece] ? heal_row : row_s11;
    assign piece_we[piece] = intake_adv && (init_s11 || (act_write_s11 && selected) ||
        piece_heal_s11[piece]);
    assign piece_ce[piece] = piece_we[piece] || (intake_adv && (idle_s11 ||
        ((key_read_s11 || act_read_s11) && selected)));

    esn_ram_sp #(
        .Depth(BankRows),
        .Width(EntryW)
    ) u_ram (
        .clk  (clk),
        .ce   (piece_ce[piece]),
        .we   (piece_we[piece]),
        .addr (piece_row),
        .wdata(write_entry_s11),
        .rdata(piece_rdata[piece])
    );

    assign piece_bad[piece] = ^piece_rdata[piece];
  end

  // STAGE 12
  logic                key_read_s12_q;
  logic                idle_s12_q;
  logic                act_read_s12_q;
  logic [    ColW-1:0] column_s12_q;
  logic [BankRowW-1:0] row_s12_q;
  logic [  PieceW-1:0] piece_s12_q;
  logic [NumPieces-1:0] heal_s12_q;  // pieces written by a heal, not read

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_read_s12_q <= 1'b0;
      idle_s12_q <= 1'b0;
      act_read_s12_q <= 1'b0;
      column_s12_q <= '0;
      row_s12_q <= '0;
      piece_s12_q <= '0;
      heal_s12_q <= '0;
    end else if (intake_adv) begin
      key_read_s12_q <= key_read_s11;
      idle_s12_q <= idle_s11;
      act_read_s12_q <= act_read_s11;
      column_s12_q <= column_s11;
      row_s12_q <= row_s11;
      piece_s12_q <= piece_s11;
      heal_s12_q <= piece_heal_s11;
    end
  end

  logic [ActionW-1:0] action_s12;
  logic               entry_bad_s12;
  logic               idle_bad_s12;
  logic [ PieceW-1:0] idle_piece_s12;

  always_comb begin
    action_s12 = '0;
    entry_bad_s12 = 1'b0;
    for (int piece = 0; piece < NumPieces; piece++) begin
      if (piece_s12_q == PieceW'(piece)) begin
        action_s12 = piece_rdata[piece][ActionW-1:0];
        entry_bad_s12 = piece_bad[piece];
      end
    end
  end

  // REPORT PICK
  // A slot picks its piece once, in its first cycle in stage 12, so the
  // pointer moves once per report and the late advance stays off the pick. A
  // slot held in stage 12 reports the piece picked then, because the pieces
  // hold their read data until the next advance. A key requests only the
  // piece it read.
  logic                 fresh_s12_q;
  logic [NumPieces-1:0] report_request_s12;
  logic [NumPieces-1:0] report_grant_s12;
  logic [   PieceW-1:0] grant_piece_s12;
  logic [   PieceW-1:0] held_piece_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_s12_q <= 1'b0;
    end else begin
      fresh_s12_q <= intake_adv;
    end
  end

  always_comb begin
    for (int piece = 0; piece < NumPieces; piece++) begin
      report_request_s12[piece] = fresh_s12_q && piece_bad[piece] &&
          ((key_read_s12_q && (piece_s12_q == PieceW'(piece))) ||
           (idle_s12_q && !heal_s12_q[piece]));
    end
  end

  esn_report_pick #(
      .NumSources(NumPieces)
  ) u_report_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .report_request(report_request_s12),
      .report_grant  (report_grant_s12)
  );

  always_comb begin
    grant_piece_s12 = '0;
    for (int piece = 0; piece < NumPieces; piece++) begin
      grant_piece_s12 |= PieceW'(piece) & {PieceW{report_grant_s12[piece]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_piece_q <= '0;
    end else if (fresh_s12_q) begin
      held_piece_q <= grant_piece_s12;
    end
  end

  assign idle_piece_s12 = fresh_s12_q ? grant_piece_s12 : held_piece_q;
  assign idle_bad_s12 = |(piece_bad & ~heal_s12_q);

  assign action_intake_action_s12 = action_s12;
  assign action_intake_error_s12  = key_read_s12_q && entry_bad_s12;

  always_comb begin
    action_scrub_err = '0;
    action_scrub_err.table_id = TblAction;
    if (key_read_s12_q) begin
      action_scrub_err.valid = intake_adv && entry_bad_s12;
      action_scrub_err.row   = ErrRowW'(column_s12_q);
    end else if (idle_s12_q) begin
      action_scrub_err.valid = intake_adv && idle_bad_s12;
      action_scrub_err.row   = (ErrRowW'(idle_piece_s12) << BankRowW) | ErrRowW'(row_s12_q);
    end
  end

  // HEAL AND COPY STATE
  logic [ColW-1:0] idle_bad_column_s12;
  logic            heal_arm;

  assign idle_bad_column_s12 = ColW'({idle_piece_s12, row_s12_q});
  assign heal_arm = intake_adv && idle_s12_q && idle_bad_s12 &&
      !resolve_action_valid[idle_bad_column_s12[ColIndexW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_armed_q <= 1'b0;
      heal_column_q <= '0;
      copy_bad_q <= 1'b0;
      write_open_q <= 1'b0;
    end else begin
      if (intake_adv && act_write_s11) begin
        write_open_q <= 1'b1;
      end else if (intake_adv && commit_s11) begin
        write_open_q <= 1'b0;
      end
      if (intake_adv && act_write_s11 && (update_action_wr.column == heal_column_q)) begin
        heal_armed_q <= 1'b0;
      end else if (intake_adv && (heal_now_s11 || heal_drop_s11)) begin
        heal_armed_q <= 1'b0;
      end else if (heal_arm && !heal_armed_q && !(act_write_s11 &&
                   (update_action_wr.column == idle_bad_column_s12))) begin
        heal_armed_q <= 1'b1;
        heal_column_q <= idle_bad_column_s12;
      end
      if (intake_adv && act_read_s12_q) begin
        copy_bad_q <= entry_bad_s12;
      end else if (intake_adv && (act_write_s11 || commit_s11)) begin
        copy_bad_q <= 1'b0;
      end
    end
  end

  always_comb begin
    action_update_act_rsp = '0;
    action_update_act_rsp.valid = intake_adv && act_read_s12_q;
    action_update_act_rsp.action = action_s12;
    action_update_act_rsp.error = entry_bad_s12;
  end

  // PACKET LENGTH DELAY LINE
  logic [NumStages-1:1][PktLenW-1:0] pkt_len_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      pkt_len_q[1] <= intake_key_s0.pkt_len;
      for (int stage = 2; stage < NumStages; stage++) begin
        pkt_len_q[stage] <= pkt_len_q[stage-1];
      end
    end
  end

  // COUNTER OPERATION IN STAGE 12
  // A hit key reads its bank before the action parity is known, so the parity
  // tree stays off the macro enable. A key whose action is bad is dropped when
  // it enters the pipe and is never written back or forwarded.
  logic             key_hit_s12;
  logic             count_s12;
  logic             read_s12;
  logic             op_s12;
  logic [RuleW-1:0] op_rule_s12;

  assign key_hit_s12 = (slot_s12.kind == SlotKey) && resolve_lookup_s12.hit &&
      !resolve_lookup_s12.error;
  assign count_s12 = (slot_s12.kind == SlotUpdate) && (slot_s12.uop == UopCount);
  assign read_s12 = key_hit_s12 || count_s12;
  assign op_s12 = count_s12 || (key_hit_s12 && !action_intake_error_s12);
  assign op_rule_s12 = count_s12 ? slot_s12.arg[RuleW-1:0] : resolve_lookup_s12.rule;

  // COUNTER PIPE
  // A bank reads on the advance its slot leaves stage 12, the data is taken on
  // the next advance, the sum on the one after, and the write goes out on the
  // third. Reads fall on advances of the bank's parity and writes on the others.
  logic                              read_valid_q;
  logic                              read_bank_q;
  logic   [   RuleW-1:0]             read_rule_q;
  logic                              read_count_q;
  logic                              read_clear_q;
  logic   [ PktLenW-1:0]             read_len_q;

  logic                              data_valid_q;
  logic                              data_bank_q;
  logic   [   RuleW-1:0]             data_rule_q;
  logic                              data_count_q;
  logic                              data_clear_q;
  logic   [ PktLenW-1:0]             data_len_q;
  count_t                            data_value_q;
  logic   [PacketLowW:0]             data_packets_low_plus_q;  // carry on top
  logic   [PktCountW-1:PacketLowW]   data_packets_high_plus_q;
  logic   [HighLowW:0]               data_high_low_plus_q;  // carry on top
  logic   [HighW-1:HighLowW]         data_high_high_plus_q;

  logic                              sum_valid_q;
  logic                              sum_bank_q;
  logic   [CountAddrW-1:0]           sum_rule_q;
  count_t                            sum_value_q;

  logic   [NumBanks-1:0]             bank_read;
  logic   [NumBanks-1:0]             bank_write;
  logic   [NumBanks-1:0][CountW-1:0] bank_rdata;
  logic                              forward_q;
  count_t                            read_value;
  count_t                            next_sum;
  logic   [ PktLenW:0]               low_sum;

  // Two slots apart in the same bank the write is still in the sum register.
  // The match is decided one advance early, from the operations that move
  // into the read and sum registers together, so the forward select comes
  // straight from a flop.
  assign read_value = forward_q ? sum_value_q : count_t'(bank_rdata[read_bank_q]);

  // SPLIT ADD
  // The read stage increments each half of the packet count and of the byte
  // count above the length bits, with the carry out of each lower half. The
  // add stage then only adds the length to the low bits and picks the upper
  // bits by the carries. A full 48-bit add in one stage, or a 34-bit increment
  // behind the bank select, left too little slack for layout.
  logic [ByteCountW-1:PktLenW] high_next;

  assign low_sum = {1'b0, data_value_q.bytes[PktLenW-1:0]} + {1'b0, data_len_q};

  always_comb begin
    high_next[PktLenW+:HighLowW] = data_high_low_plus_q[HighLowW-1:0];
    high_next[ByteCountW-1:PktLenW+HighLowW] = data_high_low_plus_q[HighLowW] ?
        data_high_high_plus_q : data_value_q.bytes[ByteCountW-1:PktLenW+HighLowW];
  end

  always_comb begin
    next_sum = data_value_q;
    if (data_count_q) begin
      if (data_clear_q) begin
        next_sum = '0;
      end
    end else begin
      next_sum.packets[PacketLowW-1:0] = data_packets_low_plus_q[PacketLowW-1:0];
      if (data_packets_low_plus_q[PacketLowW]) begin
        next_sum.packets[PktCountW-1:PacketLowW] = data_packets_high_plus_q;
      end
      next_sum.bytes[PktLenW-1:0] = low_sum[PktLenW-1:0];
      if (low_sum[PktLenW]) begin
        next_sum.bytes[ByteCountW-1:PktLenW] = high_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_bank_q  <= 1'b0;
      read_count_q <= 1'b0;
      read_clear_q <= 1'b0;
      data_valid_q <= 1'b0;
      data_bank_q  <= 1'b0;
      data_count_q <= 1'b0;
      data_clear_q <= 1'b0;
      sum_valid_q  <= 1'b0;
      sum_bank_q   <= 1'b0;
      forward_q    <= 1'b0;
    end else if (intake_adv) begin
      read_valid_q <= op_s12;
      read_bank_q  <= slot_s12.parity;
      read_count_q <= count_s12;
      read_clear_q <= slot_s12.arg[CountClearBit];
      data_valid_q <= read_valid_q;
      data_bank_q  <= read_bank_q;
      data_count_q <= read_count_q;
      data_clear_q <= read_clear_q;
      sum_valid_q  <= data_valid_q;
      sum_bank_q   <= data_bank_q;
      forward_q    <= data_valid_q && (data_bank_q == slot_s12.parity) &&
          (data_rule_q == op_rule_s12);
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      read_rule_q  <= op_rule_s12;
      read_len_q   <= pkt_len_q[StageResult];
      data_rule_q  <= read_rule_q;
      data_len_q   <= read_len_q;
      data_value_q <= read_value;
      data_packets_low_plus_q <= {1'b0, read_value.packets[PacketLowW-1:0]} + 1'b1;
      data_packets_high_plus_q <= read_value.packets[PktCountW-1:PacketLowW] + 1'b1;
      data_high_low_plus_q <= {1'b0, read_value.bytes[PktLenW+:HighLowW]} + 1'b1;
      data_high_high_plus_q <= read_value.bytes[ByteCountW-1:PktLenW+HighLowW] + 1'b1;
      sum_rule_q   <= data_rule_q[CountAddrW-1:0];
      sum_value_q  <= next_sum;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign bank_read[bank]  = read_s12 && (slot_s12.parity == 1'(bank));
    assign bank_write[bank] = sum_valid_q && (sum_bank_q == 1'(bank));

    esn_ram_sp #(
        .Depth(NumRules),
        .Width(CountW)
    ) u_ram (
        .clk  (clk),
        .ce   (intake_adv && (bank_read[bank] || bank_write[bank])),
        .we   (bank_write[bank]),
        .addr (bank_write[bank] ? sum_rule_q : op_rule_s12[CountAddrW-1:0]),
        .wdata(sum_value_q),
        .rdata(bank_rdata[bank])
    );
  end

  // COUNT RESPONSE
  // The count is answered on the second advance after the slot left stage 12,
  // when it sits in the data register with any forwarded sum applied.
  always_comb begin
    action_update_count_rsp = '0;
    action_update_count_rsp.valid = intake_adv && data_valid_q && data_count_q;
    action_update_count_rsp.packets = data_value_q.packets;
    action_update_count_rsp.bytes = data_value_q.bytes;
  end

endmodule
