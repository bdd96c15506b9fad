// Simulation copy of the formal properties of the esn_host queue paths.
module esn_host_mirror_checker
  import esn_pkg::*;
#(
    localparam int unsigned CmdLevelW = $clog2(CmdQueueDepth + 1),
    localparam int unsigned StsLevelW = $clog2(StsQueueDepth + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_axi_awvalid,
    input logic                          s_axi_awready,
    input logic       [    AxiAddrW-1:0] s_axi_awaddr,
    input logic                          s_axi_wvalid,
    input logic                          s_axi_wready,
    input logic       [  AxiDataW/8-1:0] s_axi_wstrb,
    input logic                          s_axi_bvalid,
    input logic                          s_axi_bready,
    input esn_cmd_t                      host_update_cmd,
    input logic                          host_update_cmd_valid,
    input logic                          update_host_cmd_ready,
    input esn_sts_t                      update_host_sts,
    input logic                          update_host_sts_valid,
    input logic                          host_update_sts_ready,
    input logic                          cmd_push,
    input logic       [   CmdLevelW-1:0] cmd_level,
    input logic       [        SeqW-1:0] cmd_dequeued_q,
    input logic                          sts_in_valid_q,
    input logic                          sts_push,
    input logic                          sts_full,
    input logic                          sts_pop,
    input logic       [   StsLevelW-1:0] sts_level,
    input logic                          sts_head_valid,
    input esn_sts_t                      sts_head
);

  localparam logic [AxiAddrW-1:0] AddrStsPop = 12'h118;

  // COMMAND ORDER
  logic cmd_take;
  logic [SeqW-1:0] cmd_expected_q;
  logic [CmdLevelW-1:0] cmd_count_q;

  assign cmd_take = host_update_cmd_valid && update_host_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_expected_q <= '0;
      cmd_count_q <= '0;
    end else begin
      if (cmd_take) cmd_expected_q <= cmd_expected_q + 1'b1;
      cmd_count_q <= cmd_count_q + CmdLevelW'(cmd_push) - CmdLevelW'(cmd_take);
    end
  end

  // WRITE TRANSACTION
  logic aw_seen_q;
  logic w_seen_q;
  logic [AxiAddrW-1:0] aw_addr_q;
  logic [AxiDataW/8-1:0] w_strb_q;
  logic txn_pop_write;
  logic txn_ready;
  logic txn_started_q;
  logic [1:0] txn_pops_q;

  assign txn_pop_write = (aw_addr_q[AxiAddrW-1:2] == AddrStsPop[AxiAddrW-1:2]) && (w_strb_q != '0);
  assign txn_ready = aw_seen_q && w_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen_q     <= 1'b0;
      w_seen_q      <= 1'b0;
      aw_addr_q     <= '0;
      w_strb_q      <= '0;
      txn_started_q <= 1'b0;
      txn_pops_q    <= '0;
    end else if (s_axi_bvalid && s_axi_bready) begin
      aw_seen_q     <= 1'b0;
      w_seen_q      <= 1'b0;
      txn_started_q <= 1'b0;
      txn_pops_q    <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_seen_q <= 1'b1;
        aw_addr_q <= s_axi_awaddr;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_seen_q <= 1'b1;
        w_strb_q <= s_axi_wstrb;
      end
      txn_started_q <= txn_ready;
      if (sts_pop && txn_pops_q != '1) txn_pops_q <= txn_pops_q + 1'b1;
    end
  end

  // TRACKED STATUS
  // A status taken from the engine sits in the host's input register for a
  // cycle before it enters the queue, so it counts as taken but not queued.
  logic track_pick;
  logic sts_take;
  logic [StsLevelW-1:0] sts_count_q;
  logic [StsLevelW-1:0] sts_queued;
  logic tracking_q;
  esn_sts_t tracked_q;
  logic [StsLevelW-1:0] ahead_q;
  logic track_start;

  always_ff @(posedge clk) track_pick <= 1'($urandom);

  assign sts_take = update_host_sts_valid && host_update_sts_ready;
  assign sts_queued = sts_count_q - StsLevelW'(sts_in_valid_q);
  assign track_start = sts_take && track_pick && (!tracking_q || (sts_pop && ahead_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_count_q <= '0;
    end else begin
      sts_count_q <= sts_count_q + StsLevelW'(sts_take) - StsLevelW'(sts_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      tracked_q  <= update_host_sts;
      ahead_q    <= sts_count_q - StsLevelW'(sts_pop);
    end else if (tracking_q && sts_pop) begin
      tracking_q <= (ahead_q != '0);
      ahead_q    <= ahead_q - 1'b1;
    end
  end

  // COMMAND PROPERTIES
  // Reset is still unknown in the first cycles of a four-state run, so the
  // checks are off until it is a clean high.
  a_cmd_seq :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    host_update_cmd_valid |-> host_update_cmd.seq == cmd_expected_q);

  a_cmd_dequeued :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) cmd_dequeued_q == cmd_expected_q);

  a_cmd_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) cmd_level == cmd_count_q);

  // STATUS PROPERTIES
  a_sts_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sts_level == sts_queued);

  a_sts_in_pushed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    sts_in_valid_q |-> sts_push && !sts_full);

  a_sts_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    host_update_sts_ready == (sts_count_q != StsLevelW'(StsQueueDepth)));

  a_sts_tracked_inside :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tracking_q |-> ahead_q < sts_count_q);

  a_sts_tracked_at_head :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && ahead_q == '0 && sts_head_valid |-> sts_head == tracked_q);

  a_pop_needs_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    sts_pop |-> txn_ready && !txn_started_q && txn_pop_write);

  a_pop_when_waiting :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    txn_ready && !txn_started_q && txn_pop_write && sts_queued != '0 |-> sts_pop);

  a_one_pop_per_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) txn_pops_q <= 2'd1);

  // REACHABILITY
  c_pop_tracked :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && ahead_q == '0 && sts_pop);

  c_pop_write_when_empty :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    txn_ready && !txn_started_q && txn_pop_write && sts_queued == '0);

endmodule

bind esn_host esn_host_mirror_checker u_host_mirror_checker (.*);
