// Error log and scrub row assertions for esn_scrub.
module esn_scrub_checker
  import esn_pkg::*;
#(
    localparam int unsigned EntryW   = $bits(esn_err_rpt_t) - 1,
    localparam int unsigned PartKeyW = $bits(esn_target_t),
    localparam int unsigned LogPtrW  = $clog2(LogDepth)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         log_push,
    input logic                                         log_pop,
    input logic                                         log_full,
    input logic                                         log_head_valid,
    input logic         [     LogDepth-1:0]             log_valid,
    input logic         [     LogDepth-1:0][EntryW-1:0] log_entry,
    input logic                                         cand_valid,
    input logic         [       EntryW-1:0]             cand_entry,
    input logic         [NumErrSources-1:0]             hold_valid,
    input logic         [NumErrSources-1:0][EntryW-1:0] hold_entry,
    input logic         [NumErrSources-1:0]             hold_grant,
    input logic         [      LogPtrW-1:0]             log_write_ptr,
    input logic         [     LogDepth-1:0]             log_healed,
    input esn_err_rpt_t                                 healed,
    input logic                                         logged,
    input esn_err_rpt_t                                 update_logged,
    input logic                                         overflow_clear,
    input logic         [ LogOverflowW-1:0]             overflow,
    input logic         [  StrideAddrW-1:0]             row
);

  // LOG CONTENTS
  // No entry is held twice, and a candidate is never already in the log.
  logic log_twin;
  logic cand_in_log;

  always_comb begin
    log_twin = 1'b0;
    cand_in_log = 1'b0;
    for (int first = 0; first < LogDepth; first++) begin
      for (int second = first + 1; second < LogDepth; second++) begin
        if (log_valid[first] && log_valid[second] && (log_entry[first] == log_entry[second])) begin
          log_twin = 1'b1;
        end
      end
      if (cand_valid && log_valid[first] && (log_entry[first] == cand_entry)) begin
        cand_in_log = 1'b1;
      end
    end
  end

  a_log_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !log_twin);

  a_cand_not_logged :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_in_log);

  // LOG QUEUE
  a_log_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_push |-> !log_full);

  a_log_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> log_head_valid);

  a_logged_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) logged |-> log_head_valid);

  // NEW ENTRY NOTICE
  a_update_logged_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) update_logged.valid == logged);

  a_update_logged_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_push |=> update_logged == {1'b1, $past(
      cand_entry
  )});

  // HEALED NOTICE
  // A report that waits in its holding register when the notice of its part
  // comes is followed to the candidate, and from there to its log entry.
  logic [NumErrSources-1:0] held_match;
  logic [NumErrSources-1:0] held_marked_q;
  logic                     cand_marked_q;

  for (genvar source = 0; source < NumErrSources; source++) begin : g_held
    assign held_match[source] = healed.valid && hold_valid[source] &&
        (hold_entry[source][PartKeyW-1:0] == healed[PartKeyW-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_marked_q <= '0;
      cand_marked_q <= 1'b0;
    end else begin
      held_marked_q <= hold_valid & ~hold_grant & (held_marked_q | held_match);
      cand_marked_q <= |(hold_grant & (held_marked_q | held_match));
    end
  end

  a_held_healed_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (log_push && cand_marked_q) |=> log_healed[$past(
      log_write_ptr
  )])
  else $fatal(1, "held report %h logged without its healed flag", $past(cand_entry));

  if (NumLanes > 1) begin : g_notice_cover
    c_notice_meets_held :
    cover property (@(posedge clk) disable iff (!rst_n) |held_match);
  end

  // OVERFLOW COUNT
  a_overflow_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow_clear |=> overflow >= $past(
      overflow
  ));

  // SCRUB ROW
  a_row_steps :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (row == $past(
      row
  )) || (row == $past(
      row
  ) + 1'b1));

endmodule

bind esn_scrub esn_scrub_checker u_scrub_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .log_push      (log_push),
    .log_pop       (log_pop),
    .log_full      (log_full),
    .log_head_valid(log_head_valid),
    .log_valid     (log_valid_q),
    .log_entry     (log_entry_q),
    .cand_valid    (cand_valid_q),
    .cand_entry    (cand_entry_q),
    .hold_valid    (hold_valid_q),
    .hold_entry    (hold_entry_q),
    .hold_grant    (hold_grant),
    .log_write_ptr (log_write_ptr_q),
    .log_healed    (log_healed_q),
    .healed        (update_scrub_healed),
    .logged        (scrub_host_logged),
    .update_logged (scrub_update_logged),
    .overflow_clear(host_scrub_overflow_clear),
    .overflow      (scrub_host_overflow),
    .row           (scrub_intake_row)
);
