// Round-robin pick of one error report among several sources.
module esn_report_pick #(
    parameter int unsigned NumSources = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [NumSources-1:0] report_request,
    output logic [NumSources-1:0] report_grant
);

  // The sources above the one granted last are kept as a registered mask, so
  // the pick is an AND and two priority encoders, merged by one more level.
  // A source that stays bad therefore cannot hide another one.
  logic [NumSources-1:0] after_q;
  logic [NumSources-1:0] after_request;
  logic [NumSources-1:0] after_next;
  logic [NumSources-1:0] first_grant;
  logic [NumSources-1:0] after_grant;

  assign after_request = report_request & after_q;

  // LOWEST REQUEST, ALL AND ABOVE THE LAST
  always_comb begin
    first_grant = '0;
    after_grant = '0;
    for (int index = NumSources - 1; index >= 0; index--) begin
      if (report_request[index]) begin
        first_grant = NumSources'(1) << index;
      end
      if (after_request[index]) begin
        after_grant = NumSources'(1) << index;
      end
    end
  end

  assign report_grant = (|after_request) ? after_grant : first_grant;

  // POINTER
  // The sources above the grant are those with a request below them, taken
  // straight from the requests so the pointer does not wait for the grant.
  logic [NumSources-1:0] below_request;
  logic [NumSources-1:0] below_after;

  assign below_request[0] = 1'b0;
  assign below_after[0]   = 1'b0;

  for (genvar index = 1; index < NumSources; index++) begin : gen_after
    assign below_request[index] = |report_request[index-1:0];
    assign below_after[index]   = |after_request[index-1:0];
  end

  assign after_next = (|after_request) ? below_after : below_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_q <= '0;
    end else if (|report_request) begin
      after_q <= after_next;
    end
  end

endmodule
