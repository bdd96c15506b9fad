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
  // the pick is an AND and two lowest-request picks, merged by one more level.
  // A source that stays bad therefore cannot hide another one.
  logic [NumSources-1:0] after_q;
  logic [NumSources-1:0] after_request;
  logic [NumSources-1:0] after_next;
  logic [NumSources-1:0] first_grant;
  logic [NumSources-1:0] after_grant;
  logic [NumSources-1:0] below_request;
  logic [NumSources-1:0] below_after;

  assign after_request = report_request & after_q;

  // REQUESTS BELOW EACH SOURCE
  // Prefix ORs in log2 levels, because synthesis builds a chain from the
  // plain reduction of each slice.
  if (NumSources == 1) begin : gen_one
    assign below_request = 1'b0;
    assign below_after   = 1'b0;
  end else begin : gen_prefix
    always_comb begin
      below_request = report_request << 1;
      below_after   = after_request << 1;
      for (int span = 1; span < NumSources; span = span * 2) begin
        below_request = below_request | (below_request << span);
        below_after   = below_after | (below_after << span);
      end
    end
  end

  // LOWEST REQUEST, ALL AND ABOVE THE LAST
  assign first_grant  = report_request & ~below_request;
  assign after_grant  = after_request & ~below_after;
  assign report_grant = (|after_request) ? after_grant : first_grant;

  // POINTER
  // The sources above the grant are those with a request below them, taken
  // straight from the requests so the pointer does not wait for the grant.
  assign after_next   = (|after_request) ? below_after : below_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_q <= '0;
    end else if (|report_request) begin
      after_q <= after_next;
    end
  end

endmodule
