// AXI4-Lite, queue and interrupt assertions for esn_host.
module esn_host_checker
  import esn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic                    s_axi_wvalid,
    input logic                    s_axi_wready,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [             1:0] s_axi_bresp,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_arready,
    input logic [    AxiAddrW-1:0] s_axi_araddr,
    input logic                    s_axi_rvalid,
    input logic                    s_axi_rready,
    input logic [            31:0] s_axi_rdata,
    input logic [             1:0] s_axi_rresp,
    input logic                    cmd_push,
    input logic                    cmd_full,
    input logic                    cmd_pop,
    input logic                    cmd_head_valid,
    input logic                    sts_push,
    input logic                    sts_full,
    input logic                    sts_pop,
    input logic                    sts_head_valid,
    input logic [LogOverflowW-1:0] overflow,
    input logic                    overflow_clear,
    input logic [             3:0] irq_status
);

  // OUTSTANDING REQUESTS
  logic aw_open_q;
  logic w_open_q;
  logic ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      if (s_axi_bvalid && s_axi_bready) begin
        aw_open_q <= 1'b0;
        w_open_q  <= 1'b0;
      end else begin
        if (s_axi_awvalid && s_axi_awready) aw_open_q <= 1'b1;
        if (s_axi_wvalid && s_axi_wready) w_open_q <= 1'b1;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        ar_open_q <= 1'b0;
      end else if (s_axi_arvalid && s_axi_arready) begin
        ar_open_q <= 1'b1;
      end
    end
  end

  // RESPONSE STABILITY
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));

  // ONE RESPONSE PER REQUEST
  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> aw_open_q && w_open_q);

  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> ar_open_q);

  a_aw_one :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awready |-> !aw_open_q);

  a_w_one :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> !w_open_q);

  a_ar_one :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arready |-> !ar_open_q);

  a_b_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_open_q && w_open_q && !s_axi_bvalid |=> s_axi_bvalid);

  a_r_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && s_axi_arready |=> s_axi_rvalid);

  // READ ADDRESS
  // The read decode runs from the address registered in the cycle before
  // ARREADY, so a handshake must follow a cycle of ARVALID with that address.
  a_ar_registered :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && s_axi_arready |-> $past(
      s_axi_arvalid
  ) && $stable(
      s_axi_araddr
  ));

  // QUEUES
  a_cmd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> !cmd_full);

  a_cmd_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> cmd_head_valid);

  a_sts_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) sts_push |-> !sts_full);

  a_sts_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) sts_pop |-> sts_head_valid);

  // OVERFLOW INTERRUPT
  // A count that is nonzero after a clear has moved away from the zero of the
  // clear, even when it equals the count before it.
  a_overflow_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
    (overflow != '0) && ((overflow != $past(overflow)) || $past(overflow_clear)) |=> irq_status[3]);

endmodule

bind esn_host esn_host_checker u_host_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awvalid (s_axi_awvalid),
    .s_axi_awready (s_axi_awready),
    .s_axi_wvalid  (s_axi_wvalid),
    .s_axi_wready  (s_axi_wready),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_bresp   (s_axi_bresp),
    .s_axi_arvalid (s_axi_arvalid),
    .s_axi_arready (s_axi_arready),
    .s_axi_araddr  (s_axi_araddr),
    .s_axi_rvalid  (s_axi_rvalid),
    .s_axi_rready  (s_axi_rready),
    .s_axi_rdata   (s_axi_rdata),
    .s_axi_rresp   (s_axi_rresp),
    .cmd_push      (cmd_push),
    .cmd_full      (cmd_full),
    .cmd_pop       (cmd_pop),
    .cmd_head_valid(cmd_head_valid),
    .sts_push      (sts_push),
    .sts_full      (sts_full),
    .sts_pop       (sts_pop),
    .sts_head_valid(sts_head_valid),
    .overflow      (scrub_host_overflow),
    .overflow_clear(host_scrub_overflow_clear),
    .irq_status    (irq_status_q)
);
