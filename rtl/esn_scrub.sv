// Background scrub and parity error log.
module esn_scrub
  import esn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             intake_adv,
    input  esn_slot_t    [    NumStages-1:0] intake_slot,
    input  esn_err_rpt_t [NumErrSources-1:0] units_scrub_err,
    output logic         [  StrideAddrW-1:0] scrub_intake_row,
    output esn_err_rpt_t                     scrub_host_log_head,
    input  logic                             host_scrub_log_pop,
    output logic         [ LogOverflowW-1:0] scrub_host_overflow,
    input  logic                             host_scrub_overflow_clear,
    output logic                             scrub_host_logged,
    output esn_err_rpt_t                     scrub_update_logged
);

  localparam int unsigned EntryW = $bits(esn_err_rpt_t) - 1;
  localparam int unsigned SourceW = $clog2(NumErrSources);
  localparam int unsigned DropW = $clog2(NumErrSources + 2);
  localparam logic [SourceW-1:0] SourceLast = SourceW'(NumErrSources - 1);

  // SCRUB ROW
  // The row moves on as soon as an idle slot is seen freshly loaded into stage
  // 0, so the next slot issued on the following advance already gets the next row.
  logic                   stage0_fresh_q;
  logic                   row_taken;
  logic [StrideAddrW-1:0] row_q;

  assign row_taken = stage0_fresh_q && (intake_slot[StageKey].kind == SlotIdle);
  assign scrub_intake_row = row_taken ? row_q + 1'b1 : row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage0_fresh_q <= 1'b0;
      row_q <= '0;
    end else begin
      stage0_fresh_q <= intake_adv;
      row_q <= scrub_intake_row;
    end
  end

  // REPORT REGISTERS
  // Reports are registered as they arrive, because a report comes straight
  // from a macro read through its parity and priority logic. The log and the
  // overflow count follow one cycle later.
  logic [NumErrSources-1:0]             report_valid_q;
  logic [NumErrSources-1:0][EntryW-1:0] report_entry_q;

  for (genvar source = 0; source < NumErrSources; source++) begin : g_report
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_valid_q[source] <= 1'b0;
      end else begin
        report_valid_q[source] <= units_scrub_err[source].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (units_scrub_err[source].valid) begin
        report_entry_q[source] <= units_scrub_err[source][EntryW-1:0];
      end
    end
  end

  // HOLDING REGISTERS
  // One report per source waits here for the arbiter. A new report that finds
  // its register still occupied by a different one is dropped and counted.
  logic [NumErrSources-1:0]             hold_valid_q;
  logic [NumErrSources-1:0][EntryW-1:0] hold_entry_q;
  logic [NumErrSources-1:0]             hold_grant;
  logic [NumErrSources-1:0]             hold_overrun;
  logic [      SourceW-1:0]             rr_next_q;
  logic                                 pick_valid;
  logic [      SourceW-1:0]             pick_source;

  // round-robin pick, the lowest waiting source at or above rr_next_q first
  logic [NumErrSources-1:0]             pick_upper;
  logic [NumErrSources-1:0]             pick_any;
  logic                                 upper_found;

  always_comb begin
    pick_upper  = '0;
    pick_any    = '0;
    upper_found = 1'b0;
    for (int source = NumErrSources - 1; source >= 0; source--) begin
      if (hold_valid_q[source]) begin
        pick_any = '0;
        pick_any[source] = 1'b1;
        if (SourceW'(source) >= rr_next_q) begin
          pick_upper = '0;
          pick_upper[source] = 1'b1;
          upper_found = 1'b1;
        end
      end
    end
  end

  assign hold_grant = upper_found ? pick_upper : pick_any;
  assign pick_valid = |hold_valid_q;

  always_comb begin
    pick_source = '0;
    for (int source = 0; source < NumErrSources; source++) begin
      if (hold_grant[source]) begin
        pick_source = SourceW'(source);
      end
    end
  end

  for (genvar source = 0; source < NumErrSources; source++) begin : g_hold
    logic [EntryW-1:0] incoming;
    logic              keep;

    assign incoming = report_entry_q[source];
    assign keep = hold_valid_q[source] && !hold_grant[source];
    assign hold_overrun[source] = report_valid_q[source] && keep &&
        (incoming != hold_entry_q[source]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[source] <= 1'b0;
      end else begin
        hold_valid_q[source] <= keep || report_valid_q[source];
      end
    end

    always_ff @(posedge clk) begin
      if (report_valid_q[source] && !keep) begin
        hold_entry_q[source] <= incoming;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next_q <= '0;
    end else if (pick_valid) begin
      rr_next_q <= (pick_source == SourceLast) ? '0 : pick_source + 1'b1;
    end
  end

  // CANDIDATE
  logic              cand_valid_q;
  logic [EntryW-1:0] cand_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= pick_valid;
    end
  end

  logic [EntryW-1:0] pick_entry;

  always_comb begin
    pick_entry = '0;
    for (int source = 0; source < NumErrSources; source++) begin
      pick_entry |= hold_grant[source] ? hold_entry_q[source] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      cand_entry_q <= pick_entry;
    end
  end

  // LOG
  logic                          last_valid_q;
  logic [            EntryW-1:0] last_entry_q;
  logic                          cand_repeat;
  logic                          log_push;
  logic                          log_full_drop;
  logic                          log_pop;
  logic [            EntryW-1:0] log_head;
  logic                          log_head_valid;
  logic                          log_full;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(LogDepth+1)-1:0] log_level;  // only full and empty are needed
  // verilator lint_on UNUSEDSIGNAL

  assign cand_repeat = last_valid_q && (cand_entry_q == last_entry_q);
  assign log_push = cand_valid_q && !cand_repeat && !log_full;
  assign log_full_drop = cand_valid_q && !cand_repeat && log_full;
  assign log_pop = host_scrub_log_pop && log_head_valid;

  esn_fifo #(
      .Depth(LogDepth),
      .Width(EntryW)
  ) u_log_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (log_push),
      .push_data (cand_entry_q),
      .pop       (log_pop),
      .head_data (log_head),
      .head_valid(log_head_valid),
      .full      (log_full),
      .level     (log_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      scrub_host_logged <= 1'b0;
    end else begin
      if (log_push) begin
        last_valid_q <= 1'b1;
      end
      scrub_host_logged <= log_push;
    end
  end

  always_ff @(posedge clk) begin
    if (log_push) begin
      last_entry_q <= cand_entry_q;
    end
  end

  assign scrub_host_log_head = log_head_valid ? {1'b1, log_head} : '0;
  assign scrub_update_logged = {log_push, cand_entry_q};

  // OVERFLOW COUNT
  // Drops in the same cycle as a clear are kept, so none is lost.
  logic [       DropW-1:0] drop_count;
  logic [  LogOverflowW:0] overflow_sum;
  logic [LogOverflowW-1:0] overflow_base;
  logic [LogOverflowW-1:0] overflow_q;

  always_comb begin
    drop_count = DropW'(log_full_drop);
    for (int source = 0; source < NumErrSources; source++) begin
      drop_count = drop_count + DropW'(hold_overrun[source]);
    end
  end

  assign overflow_base = host_scrub_overflow_clear ? '0 : overflow_q;
  assign overflow_sum  = {1'b0, overflow_base} + (LogOverflowW + 1)'(drop_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (host_scrub_overflow_clear || (drop_count != '0)) begin
      overflow_q <= overflow_sum[LogOverflowW] ? '1 : overflow_sum[LogOverflowW-1:0];
    end
  end

  assign scrub_host_overflow = overflow_q;

endmodule
