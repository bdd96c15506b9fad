// Rule table with parity, cleared by the init slots and scrubbed by idle slots.
module esn_update_rtab
  import esn_pkg::*;
#(
    parameter int unsigned EntryW = 57
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      intake_adv,
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot kind and the row part of the argument are used.
    input  esn_slot_t                 intake_slot_s0,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      rtab_read,
    input  logic                      rtab_write,
    input  logic                      rtab_keep_bad,  // write with inverted parity
    input  logic         [ RuleW-1:0] rtab_rule,
    input  logic         [EntryW-1:0] rtab_wdata,
    output logic         [EntryW-1:0] rtab_rdata,
    output logic                      rtab_error,
    output esn_err_rpt_t              rtab_scrub_err
);

  localparam int unsigned NumPieces = NumRules / BankRows;
  localparam int unsigned PieceW = (NumPieces > 1) ? $clog2(NumPieces) : 1;
  localparam int unsigned WordW = EntryW + 1;

  // ACCESS SELECT
  logic                            init_s0;
  logic                            scrub_s0;
  logic                            engine_access;
  logic [   PieceW-1:0]            engine_piece;
  logic [NumPieces-1:0]            piece_ce;
  logic                            piece_we;
  logic [ BankRowW-1:0]            piece_addr;
  logic [    WordW-1:0]            piece_wdata;
  logic [NumPieces-1:0][WordW-1:0] piece_rdata;

  assign init_s0 = intake_adv && (intake_slot_s0.kind == SlotInit);
  assign engine_access = rtab_read || rtab_write;
  assign scrub_s0 = intake_adv && (intake_slot_s0.kind == SlotIdle) && !engine_access;
  assign engine_piece = (NumPieces > 1) ? PieceW'(rtab_rule >> BankRowW) : '0;

  always_comb begin
    piece_ce = '0;
    piece_we = 1'b0;
    piece_addr = rtab_rule[BankRowW-1:0];
    piece_wdata = {(^rtab_wdata) ^ rtab_keep_bad, rtab_wdata};
    if (init_s0) begin
      piece_ce = '1;
      piece_we = 1'b1;
      piece_addr = intake_slot_s0.arg[BankRowW-1:0];
      piece_wdata = '0;
    end else if (engine_access) begin
      for (int piece = 0; piece < NumPieces; piece++) begin
        piece_ce[piece] = (engine_piece == PieceW'(piece));
      end
      piece_we = rtab_write;
    end else if (scrub_s0) begin
      piece_ce   = '1;
      piece_addr = intake_slot_s0.arg[BankRowW-1:0];
    end
  end

  // PIECES
  for (genvar piece = 0; piece < NumPieces; piece++) begin : g_piece
    esn_ram_sp #(
        .Depth(BankRows),
        .Width(WordW)
    ) u_ram (
        .clk  (clk),
        .ce   (piece_ce[piece]),
        .we   (piece_we),
        .addr (piece_addr),
        .wdata(piece_wdata),
        .rdata(piece_rdata[piece])
    );
  end

  // ENGINE READ
  logic [WordW-1:0] read_word;

  if (NumPieces > 1) begin : g_read_select
    logic [PieceW-1:0] read_piece_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_piece_q <= '0;
      end else if (rtab_read) begin
        read_piece_q <= engine_piece;
      end
    end

    assign read_word = piece_rdata[read_piece_q];
  end else begin : g_read_single
    assign read_word = piece_rdata[0];
  end

  assign rtab_rdata = read_word[EntryW-1:0];
  assign rtab_error = ^read_word;

  // SCRUB CHECK
  // The idle slot reads in stage 0 and is checked in stage 1. A stall keeps
  // the result in a flop, so the report still goes out once, on the advance.
  logic                 scrub_check_q;
  logic [ BankRowW-1:0] scrub_row_q;
  logic [NumPieces-1:0] scrub_bad;
  logic                 scrub_hold_q;
  logic [  ErrRowW-1:0] scrub_hold_row_q;
  logic [  ErrRowW-1:0] scrub_bad_row;

  always_comb begin
    for (int piece = 0; piece < NumPieces; piece++) begin
      scrub_bad[piece] = ^piece_rdata[piece];
    end
    scrub_bad_row = '0;
    for (int piece = NumPieces - 1; piece >= 0; piece--) begin
      if (scrub_bad[piece]) begin
        scrub_bad_row = ErrRowW'(piece * BankRows) + ErrRowW'(scrub_row_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_check_q <= 1'b0;
      scrub_row_q   <= '0;
    end else begin
      scrub_check_q <= scrub_s0;
      if (scrub_s0) begin
        scrub_row_q <= intake_slot_s0.arg[BankRowW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_hold_q <= 1'b0;
      scrub_hold_row_q <= '0;
    end else if (intake_adv) begin
      scrub_hold_q <= 1'b0;
    end else if (scrub_check_q) begin
      scrub_hold_q <= |scrub_bad;
      scrub_hold_row_q <= scrub_bad_row;
    end
  end

  // The report is registered once more on its way out, a cycle after its
  // advance, so that the advance input does not reach the port.
  esn_err_rpt_t scrub_report;

  always_comb begin
    scrub_report = '0;
    if (intake_adv && scrub_check_q && (|scrub_bad)) begin
      scrub_report.valid = 1'b1;
      scrub_report.table_id = TblRule;
      scrub_report.row = scrub_bad_row;
    end else if (intake_adv && scrub_hold_q) begin
      scrub_report.valid = 1'b1;
      scrub_report.table_id = TblRule;
      scrub_report.row = scrub_hold_row_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtab_scrub_err <= '0;
    end else begin
      rtab_scrub_err <= scrub_report;
    end
  end

endmodule
