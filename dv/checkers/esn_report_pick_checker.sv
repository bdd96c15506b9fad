// Assertions on the round-robin report pick.
module esn_report_pick_checker #(
    parameter int unsigned NumSources = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumSources-1:0] report_request,
    input logic [NumSources-1:0] report_grant
);

  localparam int unsigned IndexW = (NumSources > 1) ? $clog2(NumSources) : 1;

  // GRANT
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(report_grant))
  else $fatal(1, "report pick: more than one grant");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (report_grant & ~report_request) == '0)
  else $fatal(1, "report pick: grant without its request");

  a_grant_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) (|report_request) |-> (|report_grant))
  else $fatal(1, "report pick: request without a grant");

  // ORDER
  // The grant is the first request after the source granted last, wrapping
  // to the lowest. After reset the order starts at source 0.
  logic                     granted_q;
  logic        [IndexW-1:0] last_q;
  int unsigned              grant_index;
  logic                     skipped;

  always_comb begin
    grant_index = 0;
    for (int source = 0; source < NumSources; source++) begin
      if (report_grant[source]) grant_index = source;
    end
    skipped = 1'b0;
    for (int source = 0; source < NumSources; source++) begin
      logic ahead;
      if (!granted_q) begin
        ahead = source < grant_index;
      end else if (int'(last_q) < grant_index) begin
        ahead = (source > int'(last_q)) && (source < grant_index);
      end else begin
        ahead = (source > int'(last_q)) || (source < grant_index);
      end
      skipped |= report_request[source] && ahead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
      last_q <= '0;
    end else if (|report_grant) begin
      granted_q <= 1'b1;
      last_q <= IndexW'(grant_index);
    end
  end

  a_grant_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) (|report_grant) |-> !skipped)
  else $fatal(1, "report pick: grant skips a request after the last grant");

  // REACHABILITY
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    granted_q && (|report_grant) && (grant_index < int'(last_q)));

endmodule

bind esn_report_pick esn_report_pick_checker #(.NumSources(NumSources)) u_report_pick_checker (.*);
