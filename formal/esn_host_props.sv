// Formal harness for the command and status queue paths of esn_host.
module esn_host_props
  import esn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_axi_awvalid,
    input logic       [    AxiAddrW-1:0] s_axi_awaddr,
    input logic       [             2:0] s_axi_awprot,
    input logic                          s_axi_wvalid,
    input logic       [    AxiDataW-1:0] s_axi_wdata,
    input logic       [  AxiDataW/8-1:0] s_axi_wstrb,
    input logic                          s_axi_bready,
    input logic                          s_axi_arvalid,
    input logic       [    AxiAddrW-1:0] s_axi_araddr,
    input logic       [             2:0] s_axi_arprot,
    input logic                          s_axi_rready,
    input logic                          intake_init_done,
    input logic                          update_host_cmd_ready,
    input esn_sts_t                      update_host_sts,
    input logic                          update_host_sts_valid,
    input logic                          update_host_busy,
    input esn_err_rpt_t                  scrub_host_log_head,
    input logic       [LogOverflowW-1:0] scrub_host_overflow,
    input logic                          scrub_host_logged,
    input logic                          scrub_host_log_healed,
    input esn_col_info_t                 resolve_host_column_info,
    input logic                          track_pick  // free choice of the status to follow
);

  localparam logic [AxiAddrW-1:0] AddrStsPop = 12'h118;
  localparam int unsigned StsLevelW = $clog2(StsQueueDepth + 1);
  localparam int unsigned CmdLevelW = $clog2(CmdQueueDepth + 1);

  logic s_axi_awready;
  logic s_axi_wready;
  logic s_axi_bvalid;
  logic [1:0] s_axi_bresp;
  logic s_axi_arready;
  logic s_axi_rvalid;
  logic [AxiDataW-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic irq;
  logic [ActionW-1:0] host_default_action;
  esn_cmd_t host_update_cmd;
  logic host_update_cmd_valid;
  logic host_update_sts_ready;
  logic host_scrub_log_pop;
  logic host_scrub_overflow_clear;
  logic [ColW-1:0] host_resolve_column;

  esn_host u_host (.*);

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // COMMAND ORDER
  // Sequence numbers are given at the push, so commands that leave with
  // consecutive numbers were neither lost, repeated nor reordered.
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
      cmd_count_q <= cmd_count_q + CmdLevelW'(u_host.cmd_push) - CmdLevelW'(cmd_take);
    end
  end

  // WRITE TRANSACTION
  logic aw_seen_q;
  logic w_seen_q;
  logic [AxiAddrW-1:0] aw_addr_q;
  logic [AxiDataW/8-1:0] w_strb_q;
  logic txn_pop_write;
  logic txn_ready;
  logic txn_started_q;  // both halves were in on an earlier cycle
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
      if (u_host.sts_pop && txn_pops_q != '1) txn_pops_q <= txn_pops_q + 1'b1;
    end
  end

  // TRACKED STATUS
  // A status taken from the engine sits in the host's input register for a
  // cycle before it enters the queue, so it counts as taken but not queued.
  logic sts_take;
  logic [StsLevelW-1:0] sts_count_q;
  logic [StsLevelW-1:0] sts_queued;
  logic tracking_q;
  esn_sts_t tracked_q;
  logic [StsLevelW-1:0] ahead_q;
  logic track_start;

  assign sts_take = update_host_sts_valid && host_update_sts_ready;
  assign sts_queued = sts_count_q - StsLevelW'(u_host.sts_in_valid_q);
  assign track_start = sts_take && track_pick
      && (!tracking_q || (u_host.sts_pop && ahead_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_count_q <= '0;
    end else begin
      sts_count_q <= sts_count_q + StsLevelW'(sts_take) - StsLevelW'(u_host.sts_pop);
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
      ahead_q    <= sts_count_q - StsLevelW'(u_host.sts_pop);
    end else if (tracking_q && u_host.sts_pop) begin
      tracking_q <= (ahead_q != '0);
      ahead_q    <= ahead_q - 1'b1;
    end
  end

  // COMMAND PROPERTIES
  a_cmd_seq : assert property (@(posedge clk)
      !rst_n || !host_update_cmd_valid || host_update_cmd.seq == cmd_expected_q);
  a_cmd_count : assert property (@(posedge clk) !rst_n || u_host.cmd_level == cmd_count_q);
  a_cmd_dequeued : assert property (@(posedge clk)
      !rst_n || u_host.cmd_dequeued_q == cmd_expected_q);

  // STATUS PROPERTIES
  a_sts_count : assert property (@(posedge clk) !rst_n || u_host.sts_level == sts_queued);
  a_sts_in_pushed : assert property (@(posedge clk)
      !rst_n || !u_host.sts_in_valid_q || (u_host.sts_push && !u_host.sts_full));
  a_sts_ready : assert property (@(posedge clk)
      !rst_n || host_update_sts_ready == (sts_count_q != StsLevelW'(StsQueueDepth)));
  a_sts_tracked_inside : assert property (@(posedge clk)
      !rst_n || !tracking_q || ahead_q < sts_count_q);
  a_sts_tracked_at_head : assert property (@(posedge clk)
      !rst_n || !tracking_q || ahead_q != '0 || !u_host.sts_head_valid
      || u_host.sts_head == tracked_q);
  a_pop_needs_write : assert property (@(posedge clk)
      !rst_n || !u_host.sts_pop || (txn_ready && !txn_started_q && txn_pop_write));
  a_pop_when_waiting : assert property (@(posedge clk)
      !rst_n || !(txn_ready && !txn_started_q && txn_pop_write && sts_queued != '0)
      || u_host.sts_pop);
  a_one_pop_per_write : assert property (@(posedge clk) !rst_n || txn_pops_q <= 2'd1);

  // INDUCTION INVARIANTS
  // Queued commands carry consecutive numbers from the next one to leave, and
  // the tracked status sits ahead_q entries behind the status queue head, or
  // in the input register when every queued entry is ahead of it.
  localparam int unsigned CmdPtrW = $clog2(CmdQueueDepth);
  localparam int unsigned StsPtrW = $clog2(StsQueueDepth);

  // The queues are read at fixed indices because a variable index into a
  // memory of another module does not elaborate in the formal front end.
  logic cmd_entries_ok;
  logic tracked_entry_ok;
  logic [CmdPtrW-1:0] cmd_offset;
  logic [StsPtrW-1:0] tracked_slot;

  always_comb begin
    cmd_entries_ok = 1'b1;
    for (int index = 0; index < CmdQueueDepth; index++) begin
      cmd_offset = CmdPtrW'(index) - u_host.u_cmd_fifo.read_ptr_q;
      if (CmdLevelW'(cmd_offset) < cmd_count_q) begin
        cmd_entries_ok &= esn_cmd_t'(u_host.u_cmd_fifo.entry_q[index]).seq
            == cmd_expected_q + SeqW'(cmd_offset);
      end
    end
    tracked_slot = u_host.u_sts_fifo.read_ptr_q + StsPtrW'(ahead_q);
    tracked_entry_ok = u_host.sts_in_valid_q && (ahead_q == sts_queued)
        && (u_host.sts_in_q == tracked_q);
    for (int index = 0; index < StsQueueDepth; index++) begin
      tracked_entry_ok |= (ahead_q < sts_queued) && (tracked_slot == StsPtrW'(index))
          && (esn_sts_t'(u_host.u_sts_fifo.entry_q[index]) == tracked_q);
    end
  end

  i_cmd_count_bound : assert property (@(posedge clk)
      !rst_n || cmd_count_q <= CmdLevelW'(CmdQueueDepth));
  i_sts_count_bound : assert property (@(posedge clk)
      !rst_n || sts_count_q <= StsLevelW'(StsQueueDepth));
  i_cmd_seq_next : assert property (@(posedge clk)
      !rst_n || u_host.cmd_seq_q == cmd_expected_q + SeqW'(cmd_count_q));
  i_cmd_entries : assert property (@(posedge clk) !rst_n || cmd_entries_ok);
  i_cmd_write_ptr : assert property (@(posedge clk) !rst_n
      || u_host.u_cmd_fifo.write_ptr_q == u_host.u_cmd_fifo.read_ptr_q + CmdPtrW'(cmd_count_q));
  i_sts_write_ptr : assert property (@(posedge clk) !rst_n
      || u_host.u_sts_fifo.write_ptr_q == u_host.u_sts_fifo.read_ptr_q + StsPtrW'(sts_queued));
  i_sts_tracked_entry : assert property (@(posedge clk) !rst_n || !tracking_q || tracked_entry_ok);
  i_aw_held : assert property (@(posedge clk) !rst_n || !u_host.aw_held_q
      || (aw_seen_q && !txn_started_q && u_host.aw_word_q == aw_addr_q[AxiAddrW-1:2]));
  i_w_held : assert property (@(posedge clk) !rst_n || !u_host.w_held_q
      || (w_seen_q && !txn_started_q && u_host.w_strb_q == w_strb_q));
  i_write_do : assert property (@(posedge clk)
      !rst_n || u_host.write_do == (txn_ready && !txn_started_q));
  i_write_open : assert property (@(posedge clk)
      !rst_n || (aw_seen_q || w_seen_q) == (u_host.aw_held_q || u_host.w_held_q || u_host.bvalid_q));
  i_pops_after_start : assert property (@(posedge clk) !rst_n || txn_started_q || txn_pops_q == '0);
  i_response : assert property (@(posedge clk)
      !rst_n || !u_host.bvalid_q || (txn_started_q && txn_ready));
  i_ready_closed : assert property (@(posedge clk) !rst_n
      || !(u_host.awready_q && (aw_seen_q || u_host.bvalid_q))
      && !(u_host.wready_q && (w_seen_q || u_host.bvalid_q)));

  // REACHABILITY
  c_pop_tracked : cover property (@(posedge clk)
      rst_n && tracking_q && ahead_q == '0 && u_host.sts_pop && sts_count_q == 3'd4);
  c_cmd_second : cover property (@(posedge clk)
      rst_n && host_update_cmd_valid && update_host_cmd_ready && cmd_expected_q == 16'd2);

endmodule
