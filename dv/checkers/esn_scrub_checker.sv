// Error log and scrub row assertions for esn_scrub.
module esn_scrub_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        log_push,
    input logic        log_pop,
    input logic        log_full,
    input logic        log_head_valid,
    input logic        logged,
    input logic        overflow_clear,
    input logic [15:0] overflow,
    input logic [ 8:0] row
);

  // LOG QUEUE
  a_log_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_push |-> !log_full);

  a_log_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> log_head_valid);

  a_logged_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) logged |-> log_head_valid);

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
  ) + 9'd1));

endmodule

bind esn_scrub esn_scrub_checker u_scrub_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .log_push      (log_push),
    .log_pop       (log_pop),
    .log_full      (log_full),
    .log_head_valid(log_head_valid),
    .logged        (scrub_host_logged),
    .overflow_clear(host_scrub_overflow_clear),
    .overflow      (scrub_host_overflow),
    .row           (scrub_intake_row)
);
