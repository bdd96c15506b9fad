// Background scrub and parity error log.
module esn_scrub
  import esn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             intake_adv,
    input  esn_slot_t    [    NumStages-1:0] intake_slot,
    input  esn_err_rpt_t [NumErrSources-1:0] units_scrub_err,
    input  logic         [   NumEngines-1:0] pfxmgr_scrub_drop,  // report lost in a manager
    output logic         [  StrideAddrW-1:0] scrub_intake_row,
    output esn_err_rpt_t                     scrub_host_log_head,
    input  logic                             host_scrub_log_pop,
    output logic         [ LogOverflowW-1:0] scrub_host_overflow,
    input  logic                             host_scrub_overflow_clear,
    output logic                             scrub_host_logged,
    output logic                             scrub_host_log_healed,
    output esn_err_rpt_t                     scrub_update_logged,
    output esn_err_rpt_t                     scrub_update_heal_req,
    output esn_err_rpt_t                     scrub_update_popped,
    // The copy field is not read, because a heal covers every copy.
    // verilator lint_off UNUSEDSIGNAL
    input  esn_err_rpt_t                     update_scrub_healed
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned EntryW = $bits(esn_err_rpt_t) - 1;
  localparam int unsigned SourceW = $clog2(NumErrSources);
  localparam int unsigned NumDrops = NumErrSources + 1 + NumEngines;
  localparam int unsigned DropW = $clog2(NumDrops + 1);
  localparam int unsigned LogPtrW = $clog2(LogDepth);
  localparam logic [LogPtrW-1:0] LogPtrLast = LogPtrW'(LogDepth - 1);
  localparam logic [SourceW-1:0] SourceLast = SourceW'(NumErrSources - 1);
  localparam int unsigned PartKeyW = $bits(esn_target_t);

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
  // Every unit sends its report from a register, and the report is registered
  // again here, so the repeat filter's compares start from flops beside it
  // and not from the wires that bring the reports in.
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

  // COPY HEAL REQUESTS
  // Every report of a table held in one copy per lane asks for a heal. The
  // request is taken ahead of the repeat filter and whatever room the log
  // has, so a part that is logged already, or that a full log drops, is still
  // healed. One report goes on per cycle, and the others come back on their
  // next read.
  if (NumLanes > 1) begin : g_heal_req
    localparam int unsigned NumHealSources = 5;
    localparam int unsigned HealSource[NumHealSources] = '{
        ErrSrcSipPfx,
        ErrSrcDipPfx,
        ErrSrcBvmem,
        ErrSrcRange,
        ErrSrcAction
    };

    logic         [NumHealSources-1:0] heal_request;
    logic         [NumHealSources-1:0] heal_grant;
    esn_err_rpt_t [NumHealSources-1:0] heal_report;
    esn_err_rpt_t                      heal_pick;
    esn_err_rpt_t                      heal_req_q;

    // strides, range tables, prefix buckets and the action store
    function automatic logic table_copied(input logic [5:0] table_id);
      return (table_id <= TblDipBucket) || (table_id == TblAction);
    endfunction

    always_comb begin
      heal_pick = '0;
      for (int index = 0; index < NumHealSources; index++) begin
        heal_report[index] = {1'b1, report_entry_q[HealSource[index]]};
        heal_request[index] = report_valid_q[HealSource[index]] &&
            table_copied(heal_report[index].table_id);
        heal_pick |= heal_grant[index] ? heal_report[index] : '0;
      end
    end

    esn_report_pick #(
        .NumSources(NumHealSources)
    ) u_heal_pick (
        .clk           (clk),
        .rst_n         (rst_n),
        .report_request(heal_request),
        .report_grant  (heal_grant)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        heal_req_q <= '0;
      end else begin
        heal_req_q <= (|heal_request) ? heal_pick : '0;
      end
    end

    assign scrub_update_heal_req = heal_req_q;
  end else begin : g_no_heal_req
    assign scrub_update_heal_req = '0;
  end

  // HOLDING REGISTERS
  // One report per source waits here for the arbiter. A report equal to an
  // entry already held, picked or logged is a repeat and is dropped without
  // being counted. Any other report that finds its register still occupied by
  // a different one loses arbitration and is dropped and counted.
  logic [NumErrSources-1:0]             hold_valid_q;
  logic [NumErrSources-1:0][EntryW-1:0] hold_entry_q;
  logic [NumErrSources-1:0]             hold_healed_q;
  logic [NumErrSources-1:0]             hold_grant;
  logic [NumErrSources-1:0]             hold_overrun;
  logic [NumErrSources-1:0]             report_repeat;
  logic [      SourceW-1:0]             rr_next_q;
  logic                                 pick_valid;
  logic [      SourceW-1:0]             pick_source;
  logic                                 cand_valid_q;
  logic [       EntryW-1:0]             cand_entry_q;
  logic                                 cand_healed_q;
  logic [     LogDepth-1:0]             log_valid_q;
  logic [     LogDepth-1:0][EntryW-1:0] log_entry_q;

  // REPEAT FILTER
  // A report is compared with every holding register, the candidate, every
  // log entry and the reports of lower sources in the same cycle, so two
  // copies of one entry never both go on.
  always_comb begin
    for (int source = 0; source < NumErrSources; source++) begin
      logic [EntryW-1:0] incoming;
      logic              seen;
      incoming = report_entry_q[source];
      seen = cand_valid_q && (cand_entry_q == incoming);
      for (int other = 0; other < NumErrSources; other++) begin
        if (hold_valid_q[other] && (hold_entry_q[other] == incoming)) begin
          seen = 1'b1;
        end
        if ((other < source) && report_valid_q[other] && (report_entry_q[other] == incoming)) begin
          seen = 1'b1;
        end
      end
      for (int entry = 0; entry < LogDepth; entry++) begin
        if (log_valid_q[entry] && (log_entry_q[entry] == incoming)) begin
          seen = 1'b1;
        end
      end
      report_repeat[source] = report_valid_q[source] && seen;
    end
  end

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

  // A healed notice marks a matching report as it enters its register and
  // while it waits there.
  logic [PartKeyW-1:0] healed_key;

  assign healed_key = update_scrub_healed[PartKeyW-1:0];

  for (genvar source = 0; source < NumErrSources; source++) begin : g_hold
    logic fresh;
    logic keep;
    logic fresh_healed;
    logic held_healed;

    assign fresh = report_valid_q[source] && !report_repeat[source];
    assign keep = hold_valid_q[source] && !hold_grant[source];
    assign hold_overrun[source] = fresh && keep;
    assign fresh_healed = update_scrub_healed.valid &&
        (report_entry_q[source][PartKeyW-1:0] == healed_key);
    assign held_healed = update_scrub_healed.valid &&
        (hold_entry_q[source][PartKeyW-1:0] == healed_key);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[source]  <= 1'b0;
        hold_healed_q[source] <= 1'b0;
      end else begin
        hold_valid_q[source] <= keep || fresh;
        hold_healed_q[source] <= keep ? (hold_healed_q[source] || held_healed) :
            (fresh && fresh_healed);
      end
    end

    always_ff @(posedge clk) begin
      if (fresh && !keep) begin
        hold_entry_q[source] <= report_entry_q[source];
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
  logic [EntryW-1:0] pick_entry;
  logic              pick_healed;

  always_comb begin
    pick_entry  = '0;
    pick_healed = 1'b0;
    for (int source = 0; source < NumErrSources; source++) begin
      pick_entry |= hold_grant[source] ? hold_entry_q[source] : '0;
      pick_healed |= hold_grant[source] && hold_healed_q[source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q  <= 1'b0;
      cand_healed_q <= 1'b0;
    end else begin
      cand_valid_q  <= pick_valid;
      cand_healed_q <= pick_valid && pick_healed;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      cand_entry_q <= pick_entry;
    end
  end

  // LOG
  // A ring of valid entries. The slot at the write pointer is free exactly
  // when the log is not full, and the slot at the read pointer holds the head.
  logic [LogPtrW-1:0] log_write_ptr_q;
  logic [LogPtrW-1:0] log_read_ptr_q;
  logic               log_push;
  logic               log_full_drop;
  logic               log_pop;
  logic               log_head_valid;
  logic               log_full;
  logic [LogDepth-1:0] log_healed_q;

  assign log_full = log_valid_q[log_write_ptr_q];
  assign log_head_valid = log_valid_q[log_read_ptr_q];
  assign log_push = cand_valid_q && !log_full;
  assign log_full_drop = cand_valid_q && log_full;
  assign log_pop = host_scrub_log_pop && log_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= '0;
      log_write_ptr_q <= '0;
      log_read_ptr_q <= '0;
    end else begin
      for (int entry = 0; entry < LogDepth; entry++) begin
        if (log_push && (log_write_ptr_q == LogPtrW'(entry))) begin
          log_valid_q[entry] <= 1'b1;
        end else if (log_pop && (log_read_ptr_q == LogPtrW'(entry))) begin
          log_valid_q[entry] <= 1'b0;
        end
      end
      if (log_push) begin
        log_write_ptr_q <= (log_write_ptr_q == LogPtrLast) ? '0 : log_write_ptr_q + 1'b1;
      end
      if (log_pop) begin
        log_read_ptr_q <= (log_read_ptr_q == LogPtrLast) ? '0 : log_read_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < LogDepth; entry++) begin
      if (log_push && (log_write_ptr_q == LogPtrW'(entry))) begin
        log_entry_q[entry] <= cand_entry_q;
      end
    end
  end

  assign scrub_host_log_head = log_head_valid ? {1'b1, log_entry_q[log_read_ptr_q]} : '0;

  // HEALED FLAGS
  // A heal names the part alone, so it flags the entries of every copy. The
  // entry pushed in the cycle of the notice is compared as the candidate. A
  // report picked from its register in the cycle of a notice is compared
  // with that notice a cycle later, as the candidate, so that no compare
  // feeds the pick.
  logic                cand_healed;
  logic [LogDepth-1:0] entry_healed;
  logic                healed_late_q;  // notice of the cycle before
  logic [PartKeyW-1:0] healed_late_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      healed_late_q <= 1'b0;
      healed_late_key_q <= '0;
    end else begin
      healed_late_q <= update_scrub_healed.valid;
      if (update_scrub_healed.valid) begin
        healed_late_key_q <= healed_key;
      end
    end
  end

  assign cand_healed = cand_healed_q ||
      (update_scrub_healed.valid && (cand_entry_q[PartKeyW-1:0] == healed_key)) ||
      (healed_late_q && (cand_entry_q[PartKeyW-1:0] == healed_late_key_q));

  always_comb begin
    for (int entry = 0; entry < LogDepth; entry++) begin
      entry_healed[entry] = update_scrub_healed.valid && log_valid_q[entry] &&
          (log_entry_q[entry][PartKeyW-1:0] == healed_key);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_healed_q <= '0;
    end else begin
      for (int entry = 0; entry < LogDepth; entry++) begin
        if (log_push && (log_write_ptr_q == LogPtrW'(entry))) begin
          log_healed_q[entry] <= cand_healed;
        end else if (entry_healed[entry]) begin
          log_healed_q[entry] <= 1'b1;
        end
      end
    end
  end

  assign scrub_host_log_healed = log_head_valid && log_healed_q[log_read_ptr_q];

  // NEW ENTRY NOTICE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_host_logged <= 1'b0;
      scrub_update_logged <= '0;
      scrub_update_popped <= '0;
    end else begin
      scrub_host_logged <= log_push;
      scrub_update_logged <= log_push ? {1'b1, cand_entry_q} : '0;
      scrub_update_popped <= log_pop ? {1'b1, log_entry_q[log_read_ptr_q]} : '0;
    end
  end

  // OVERFLOW COUNT
  // Drops are registered before they are summed, and a clear only selects
  // between the registered drops and the saturated sum, so the host write
  // that clears the count stays off the adder. Drops seen in the cycle of a
  // clear are counted after it.
  logic [NumDrops-1:0]     drop_q;  // one per source, the full log and each manager
  logic [       DropW-1:0] drop_count;
  logic [  LogOverflowW:0] overflow_sum;
  logic [LogOverflowW-1:0] overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= {pfxmgr_scrub_drop, log_full_drop, hold_overrun};
    end
  end

  always_comb begin
    drop_count = '0;
    for (int index = 0; index < NumDrops; index++) begin
      drop_count = drop_count + DropW'(drop_q[index]);
    end
  end

  assign overflow_sum = {1'b0, overflow_q} + (LogOverflowW + 1)'(drop_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (host_scrub_overflow_clear) begin
      overflow_q <= LogOverflowW'(drop_count);
    end else if (drop_count != '0) begin
      overflow_q <= overflow_sum[LogOverflowW] ? '1 : overflow_sum[LogOverflowW-1:0];
    end
  end

  assign scrub_host_overflow = overflow_q;

endmodule
