// Unit testbench of the register file, queues, interrupt and error log.
module tb_esn_host;
  import esn_pkg::*;

  localparam int unsigned WatchdogCycles = 800000;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
`ifdef ESN_BUILD_DUAL
  localparam logic [31:0] BuildLanes = 32'd2;
`else
  localparam logic [31:0] BuildLanes = 32'd1;
`endif

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCaps = 12'h008;
  localparam logic [11:0] RegBuild = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegIrqEnable = 12'h018;
  localparam logic [11:0] RegDefaultAction = 12'h01C;
  localparam logic [11:0] RegCmdDequeued = 12'h020;
  localparam logic [11:0] RegCmdOp = 12'h040;
  localparam logic [11:0] RegCmdPriority = 12'h044;
  localparam logic [11:0] RegCmdAction = 12'h048;
  localparam logic [11:0] RegCmdPush = 12'h04C;
  localparam logic [11:0] RegSpecPolicy = 12'h050;
  localparam logic [11:0] RegSpecLast = 12'h0D0;
  localparam logic [11:0] RegCmdTarget = 12'h0D4;
  localparam logic [11:0] RegStsInfo = 12'h100;
  localparam logic [11:0] RegStsSeq = 12'h104;
  localparam logic [11:0] RegStsPacketsLo = 12'h108;
  localparam logic [11:0] RegStsPacketsHi = 12'h10C;
  localparam logic [11:0] RegStsBytesLo = 12'h110;
  localparam logic [11:0] RegStsBytesHi = 12'h114;
  localparam logic [11:0] RegStsPop = 12'h118;
  localparam logic [11:0] RegStsColumn = 12'h11C;
  localparam logic [11:0] RegErrInfo = 12'h120;
  localparam logic [11:0] RegErrPop = 12'h124;
  localparam logic [11:0] RegErrOverflow = 12'h128;
  localparam logic [11:0] RegStsPasses = 12'h12C;
  localparam logic [11:0] RegColumnSelect = 12'h130;
  localparam logic [11:0] RegColumnInfo = 12'h134;

  typedef enum int {
    AccRo,
    AccRw,
    AccWo,
    AccRw1c
  } access_e;

  // DUT
  logic                              clk;
  logic                              rst_n;
  logic                              s_axi_awvalid;
  logic                              s_axi_awready;
  logic          [     AxiAddrW-1:0] s_axi_awaddr;
  logic          [              2:0] s_axi_awprot;
  logic                              s_axi_wvalid;
  logic                              s_axi_wready;
  logic          [     AxiDataW-1:0] s_axi_wdata;
  logic          [   AxiDataW/8-1:0] s_axi_wstrb;
  logic                              s_axi_bvalid;
  logic                              s_axi_bready;
  logic          [              1:0] s_axi_bresp;
  logic                              s_axi_arvalid;
  logic                              s_axi_arready;
  logic          [     AxiAddrW-1:0] s_axi_araddr;
  logic          [              2:0] s_axi_arprot;
  logic                              s_axi_rvalid;
  logic                              s_axi_rready;
  logic          [     AxiDataW-1:0] s_axi_rdata;
  logic          [              1:0] s_axi_rresp;
  logic                              irq;
  logic                              intake_init_done;
  logic          [      ActionW-1:0] host_default_action;
  esn_cmd_t                          host_update_cmd;
  logic                              host_update_cmd_valid;
  logic                              update_host_cmd_ready;
  esn_sts_t                          update_host_sts;
  logic                              update_host_sts_valid;
  logic                              host_update_sts_ready;
  logic                              update_host_busy;
  esn_err_rpt_t                      scrub_host_log_head;
  logic                              host_scrub_log_pop;
  logic          [ LogOverflowW-1:0] scrub_host_overflow;
  logic                              host_scrub_overflow_clear;
  logic                              scrub_host_logged;
  logic                              scrub_host_log_healed;
  logic          [         ColW-1:0] host_resolve_column;
  esn_col_info_t                     resolve_host_column_info;
  logic                              intake_adv;
  esn_slot_t     [    NumStages-1:0] intake_slot;
  esn_err_rpt_t  [NumErrSources-1:0] units_scrub_err;
  logic          [  StrideAddrW-1:0] scrub_intake_row;

  esn_host u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axi_awvalid            (s_axi_awvalid),
      .s_axi_awready            (s_axi_awready),
      .s_axi_awaddr             (s_axi_awaddr),
      .s_axi_awprot             (s_axi_awprot),
      .s_axi_wvalid             (s_axi_wvalid),
      .s_axi_wready             (s_axi_wready),
      .s_axi_wdata              (s_axi_wdata),
      .s_axi_wstrb              (s_axi_wstrb),
      .s_axi_bvalid             (s_axi_bvalid),
      .s_axi_bready             (s_axi_bready),
      .s_axi_bresp              (s_axi_bresp),
      .s_axi_arvalid            (s_axi_arvalid),
      .s_axi_arready            (s_axi_arready),
      .s_axi_araddr             (s_axi_araddr),
      .s_axi_arprot             (s_axi_arprot),
      .s_axi_rvalid             (s_axi_rvalid),
      .s_axi_rready             (s_axi_rready),
      .s_axi_rdata              (s_axi_rdata),
      .s_axi_rresp              (s_axi_rresp),
      .irq                      (irq),
      .intake_init_done         (intake_init_done),
      .host_default_action      (host_default_action),
      .host_update_cmd          (host_update_cmd),
      .host_update_cmd_valid    (host_update_cmd_valid),
      .update_host_cmd_ready    (update_host_cmd_ready),
      .update_host_sts          (update_host_sts),
      .update_host_sts_valid    (update_host_sts_valid),
      .host_update_sts_ready    (host_update_sts_ready),
      .update_host_busy         (update_host_busy),
      .scrub_host_log_head      (scrub_host_log_head),
      .host_scrub_log_pop       (host_scrub_log_pop),
      .scrub_host_overflow      (scrub_host_overflow),
      .host_scrub_overflow_clear(host_scrub_overflow_clear),
      .scrub_host_logged        (scrub_host_logged),
      .scrub_host_log_healed    (scrub_host_log_healed),
      .host_resolve_column      (host_resolve_column),
      .resolve_host_column_info (resolve_host_column_info)
  );

  // The healed flag of the host port is driven by the test, so the scrubber's
  // own flag is left open and no heal is ever reported to it.
  esn_scrub u_scrub (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .intake_adv               (intake_adv),
      .intake_slot              (intake_slot),
      .units_scrub_err          (units_scrub_err),
      .pfxmgr_scrub_drop        ('0),
      .scrub_intake_row         (scrub_intake_row),
      .scrub_host_log_head      (scrub_host_log_head),
      .host_scrub_log_pop       (host_scrub_log_pop),
      .scrub_host_overflow      (scrub_host_overflow),
      .host_scrub_overflow_clear(host_scrub_overflow_clear),
      .scrub_host_logged        (scrub_host_logged),
      .scrub_host_log_healed    (),
      .scrub_update_logged      (),
      .scrub_update_heal_req    (),
      .scrub_update_popped      (),
      .update_scrub_healed      ('0)
  );

  // CLOCK AND WATCHDOG
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end
  end

  function automatic void fail(input string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endfunction

  // COLUMN INFO STUB
  // Registered, as the resolve unit answers a cycle after the column.
  always @(posedge clk) begin
    resolve_host_column_info.valid <= host_resolve_column[0];
    resolve_host_column_info.prio  <= {host_resolve_column[5:0], host_resolve_column};
    resolve_host_column_info.rule  <= {host_resolve_column[4:0], host_resolve_column[9:5]};
  end

  // INTAKE STUB AND SCRUB ROW CHECK
  // Idle slots take the scrub row as they enter stage 0, and each must get the
  // row after the previous idle slot's.
  logic        [StrideAddrW-1:0] last_idle_row;
  bit                            idle_seen;
  int unsigned                   idle_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_adv  <= 1'b0;
      intake_slot <= '0;
      idle_seen  = 0;
      idle_count = 0;
    end else begin
      if (intake_adv) begin
        esn_slot_t entering;
        entering = '0;
        entering.parity = ~intake_slot[0].parity;
        if ($urandom_range(2) == 0) begin
          entering.kind = SlotKey;
        end else begin
          entering.kind = SlotIdle;
          entering.arg  = SlotArgW'(scrub_intake_row);
          if (idle_seen && scrub_intake_row !== last_idle_row + 1'b1) begin
            fail($sformatf("scrub row %0d after %0d", scrub_intake_row, last_idle_row));
          end
          last_idle_row = scrub_intake_row;
          idle_seen = 1;
          idle_count++;
        end
        intake_slot <= {intake_slot[NumStages-2:0], entering};
      end
      intake_adv <= ($urandom_range(3) != 0);
    end
  end

  // value of DEFAULT_ACTION in the cycle each read is accepted
  logic [ActionW-1:0] default_at_read;

  always @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready) begin
      default_at_read <= host_default_action;
    end
  end

  // AXI BFM
  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int aw_delay, input int w_delay, input int b_delay,
                           output logic [1:0] resp);
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        s_axi_awvalid <= 1'b1;
        s_axi_awaddr  <= addr;
        s_axi_awprot  <= 3'($urandom);
        do @(posedge clk); while (!s_axi_awready);
        s_axi_awvalid <= 1'b0;
        s_axi_awaddr  <= 12'($urandom);
      end
      begin
        repeat (w_delay) @(posedge clk);
        s_axi_wvalid <= 1'b1;
        s_axi_wdata  <= data;
        s_axi_wstrb  <= strb;
        do @(posedge clk); while (!s_axi_wready);
        s_axi_wvalid <= 1'b0;
        s_axi_wdata  <= $urandom;
      end
    join
    repeat (b_delay) @(posedge clk);
    s_axi_bready <= 1'b1;
    do @(posedge clk); while (!s_axi_bvalid);
    resp = s_axi_bresp;
    s_axi_bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [11:0] addr, input int ar_delay, input int r_delay,
                          output logic [31:0] data, output logic [1:0] resp);
    repeat (ar_delay) @(posedge clk);
    s_axi_arvalid <= 1'b1;
    s_axi_araddr  <= addr;
    s_axi_arprot  <= 3'($urandom);
    do @(posedge clk); while (!s_axi_arready);
    s_axi_arvalid <= 1'b0;
    s_axi_araddr  <= 12'($urandom);
    repeat (r_delay) @(posedge clk);
    s_axi_rready <= 1'b1;
    do @(posedge clk); while (!s_axi_rvalid);
    data = s_axi_rdata;
    resp = s_axi_rresp;
    s_axi_rready <= 1'b0;
  endtask

  // random channel order and delays
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] expect_resp = Okay);
    logic [1:0] resp;
    axi_write(addr, data, strb, $urandom_range(3), $urandom_range(3), $urandom_range(2), resp);
    if (resp !== expect_resp) begin
      fail($sformatf("write 0x%03h response %0d, expected %0d", addr, resp, expect_resp));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = Okay);
    logic [1:0] resp;
    axi_read(addr, $urandom_range(2), $urandom_range(2), data, resp);
    if (resp !== expect_resp) begin
      fail($sformatf("read 0x%03h response %0d, expected %0d", addr, resp, expect_resp));
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== expected) begin
      fail($sformatf("0x%03h %s reads %h, expected %h", addr, what, data, expected));
    end
  endtask

  // REGISTER TABLE
  // Access type, reset value and writable bits of every mapped word.
  function automatic bit reg_info(input logic [11:0] addr, output access_e access,
                                  output logic [31:0] reset_value, output logic [31:0] writable);
    reset_value = '0;
    writable = '0;
    access = AccRo;
    case (addr)
      RegId: reset_value = 32'h4553_4E41;
      RegVersion: reset_value = 32'h0001_0003;
      RegCaps: reset_value = {8'(NumMacBlocks), 8'(NumGroups), 16'(NumRules)};
      RegBuild: reset_value = BuildLanes;
      RegStatus: ;
      RegIrqStatus: begin
        access   = AccRw1c;
        writable = 32'hF;
      end
      RegIrqEnable: begin
        access   = AccRw;
        writable = 32'hF;
      end
      RegDefaultAction, RegCmdAction, RegSpecPolicy + 12'h008, RegSpecPolicy + 12'h014,
      RegSpecPolicy + 12'h01C, RegSpecPolicy + 12'h020, RegSpecPolicy + 12'h024,
      RegSpecPolicy + 12'h02C, RegSpecPolicy + 12'h034, RegSpecPolicy + 12'h03C: begin
        access   = AccRw;
        writable = 32'hFFFF_FFFF;
      end
      RegCmdOp: begin
        access   = AccRw;
        writable = 32'h03FF_010F;
      end
      RegCmdPriority, RegSpecPolicy + 12'h018: begin
        access   = AccRw;
        writable = 32'h0000_FFFF;
      end
      RegCmdPush, RegStsPop, RegErrPop: access = AccWo;
      RegSpecPolicy: begin
        access   = AccRw;
        writable = 32'h000F_000F;
      end
      RegSpecPolicy + 12'h004: begin
        access   = AccRw;
        writable = 32'h0001_0001;
      end
      RegSpecPolicy + 12'h00C: begin
        access   = AccRw;
        writable = 32'h0FFF_0FFF;
      end
      RegSpecPolicy + 12'h010: begin
        access   = AccRw;
        writable = 32'h3F3F_0077;
      end
      RegSpecPolicy + 12'h028, RegSpecPolicy + 12'h030, RegSpecPolicy + 12'h038,
      RegSpecPolicy + 12'h040: begin
        access   = AccRw;
        writable = 32'h0000_FFFF;
      end
      RegStsInfo, RegStsSeq, RegStsPacketsLo, RegStsPacketsHi, RegStsBytesLo, RegStsBytesHi,
      RegStsColumn, RegStsPasses, RegErrInfo, RegColumnInfo, RegCmdDequeued:
      ;
      RegCmdTarget: begin
        access   = AccRw;
        writable = 32'h3F1F_0FFF;
      end
      RegErrOverflow: access = AccRw1c;
      RegColumnSelect: begin
        access   = AccRw;
        writable = 32'h0000_03FF;
      end
      default: begin
        if (addr >= 12'h094 && addr <= RegSpecLast && addr[1:0] == 2'b00) begin
          access   = AccRw;
          writable = 32'hFFFF_FFFF;
          return 1;
        end
        return 0;
      end
    endcase
    return 1;
  endfunction

  // UPDATE ENGINE STUB
  esn_cmd_t popped_cmd[$];

  always @(posedge clk) begin
    if (host_update_cmd_valid && update_host_cmd_ready) begin
      popped_cmd.push_back(host_update_cmd);
    end
  end

  // DEQUEUE COUNT MONITOR
  // A read of CMD_DEQUEUED must return the number of commands taken on the
  // edges before the edge that accepts the read. Reads complete in order.
  int unsigned dequeued_total;
  int          read_expect    [$];  // -1 for reads of other registers
  int unsigned dequeued_reads;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeued_total = 0;
      read_expect.delete();
      dequeued_reads = 0;
    end else begin
      if (s_axi_rvalid && s_axi_rready) begin
        int expected;
        if (read_expect.size() == 0) fail("read data without an accepted read");
        expected = read_expect.pop_front();
        if (expected >= 0) begin
          if (s_axi_rdata !== 32'(expected % 65536)) begin
            fail($sformatf("CMD_DEQUEUED reads %0d, expected %0d", s_axi_rdata, expected % 65536));
          end
          dequeued_reads++;
        end
      end
      if (s_axi_arvalid && s_axi_arready) begin
        read_expect.push_back(
            (s_axi_araddr[11:2] == RegCmdDequeued[11:2]) ? int'(dequeued_total) : -1);
      end
      if (host_update_cmd_valid && update_host_cmd_ready) begin
        dequeued_total++;
      end
    end
  end

  // NEW LOG ENTRY MONITOR
  esn_err_rpt_t update_logged_seen[$];

  always @(posedge clk) begin
    if (rst_n && u_scrub.scrub_update_logged.valid) begin
      update_logged_seen.push_back(u_scrub.scrub_update_logged);
    end
  end

  // Valid stays high across back-to-back entries.
  task automatic post_statuses(input esn_sts_t entries[$]);
    foreach (entries[index]) begin
      update_host_sts <= entries[index];
      update_host_sts_valid <= 1'b1;
      do @(posedge clk); while (!host_update_sts_ready);
    end
    update_host_sts_valid <= 1'b0;
    update_host_sts <= esn_sts_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  // reference assembly of the staged command from the register words
  logic [31:0] staged[logic [11:0]];

  function automatic esn_cmd_t expected_cmd(input logic [15:0] seq);
    esn_cmd_t cmd;
    cmd = '0;
    cmd.seq = seq;
    cmd.opcode = staged[RegCmdOp][3:0];
    cmd.clear = staged[RegCmdOp][8];
    cmd.rule = staged[RegCmdOp][25:16];
    cmd.prio = staged[RegCmdPriority][15:0];
    cmd.action = staged[RegCmdAction];
    cmd.spec.policy_value = staged[12'h050][3:0];
    cmd.spec.policy_mask = staged[12'h050][19:16];
    cmd.spec.key_type_value = staged[12'h054][0];
    cmd.spec.key_type_mask = staged[12'h054][16];
    cmd.spec.in_port_value = staged[12'h058][15:0];
    cmd.spec.in_port_mask = staged[12'h058][31:16];
    cmd.spec.vlan_value = staged[12'h05C][11:0];
    cmd.spec.vlan_mask = staged[12'h05C][27:16];
    cmd.spec.pcp_value = staged[12'h060][2:0];
    cmd.spec.pcp_mask = staged[12'h060][6:4];
    cmd.spec.dscp_value = staged[12'h060][21:16];
    cmd.spec.dscp_mask = staged[12'h060][29:24];
    cmd.spec.ethertype_value = staged[12'h064][15:0];
    cmd.spec.ethertype_mask = staged[12'h064][31:16];
    cmd.spec.proto_value = staged[12'h068][7:0];
    cmd.spec.proto_mask = staged[12'h068][15:8];
    cmd.spec.sport_lo = staged[12'h06C][15:0];
    cmd.spec.sport_hi = staged[12'h06C][31:16];
    cmd.spec.dport_lo = staged[12'h070][15:0];
    cmd.spec.dport_hi = staged[12'h070][31:16];
    cmd.spec.dmac_value = {staged[12'h078][15:0], staged[12'h074]};
    cmd.spec.dmac_mask = {staged[12'h080][15:0], staged[12'h07C]};
    cmd.spec.smac_value = {staged[12'h088][15:0], staged[12'h084]};
    cmd.spec.smac_mask = {staged[12'h090][15:0], staged[12'h08C]};
    for (int word = 0; word < 4; word++) begin
      cmd.spec.sip_value[32*word+:32] = staged[12'h094+12'(4*word)];
      cmd.spec.sip_mask[32*word+:32]  = staged[12'h0A4+12'(4*word)];
      cmd.spec.dip_value[32*word+:32] = staged[12'h0B4+12'(4*word)];
      cmd.spec.dip_mask[32*word+:32]  = staged[12'h0C4+12'(4*word)];
    end
    cmd.target.table_id = staged[RegCmdTarget][29:24];
    cmd.target.part = staged[RegCmdTarget][20:16];
    cmd.target.row = staged[RegCmdTarget][11:0];
    return cmd;
  endfunction

  task automatic stage_random();
    for (logic [11:0] addr = RegCmdOp; addr <= RegCmdTarget; addr += 12'h4) begin
      access_e        access;
      logic    [31:0] reset_value;
      logic    [31:0] writable;
      logic    [31:0] value;
      void'(reg_info(addr, access, reset_value, writable));
      if (access == AccRw) begin
        value = $urandom;
        write_reg(addr, value);
        staged[addr] = value & writable;
      end
    end
  endtask

  // ERROR REPORTS
  function automatic esn_err_rpt_t make_report(input int unsigned table_id, input int unsigned part,
                                               input int unsigned row);
    esn_err_rpt_t report;
    report.valid = 1'b1;
    report.copy = '0;
    report.table_id = 6'(table_id);
    report.part = ErrPartW'(part);
    report.row = ErrRowW'(row);
    return report;
  endfunction

  function automatic logic [31:0] err_info_word(input esn_err_rpt_t report,
                                                input logic healed = 1'b0);
    return {1'b1, healed, report.table_id, 2'b0, report.copy, report.part, 4'b0, report.row};
  endfunction

  task automatic report_one(input int unsigned source, input esn_err_rpt_t report);
    units_scrub_err[source] <= report;
    @(posedge clk);
    units_scrub_err[source] <= '0;
    repeat (5) @(posedge clk);
  endtask

  // OVERFLOW CLEAR AGAINST A DROP
  // A clear of ERR_OVERFLOW is raced against one drop at several offsets. A drop
  // that lands after the clear leaves a nonzero count, which is a change to a
  // nonzero value, so IRQ_STATUS bit 3 must then be set.
  task automatic overflow_clear_race();
    logic [31:0] count;
    logic [31:0] status;
    logic [1:0] write_resp;
    int unsigned next_row;
    int unsigned raced;

    next_row = 0;
    raced = 0;
    write_reg(RegIrqEnable, 32'h8);
    for (int index = 0; index < LogDepth; index++) begin
      report_one(0, make_report(TblAction, 3, index));
    end
    expect_reg(RegErrOverflow, 32'h0, "log filled without a drop");

    for (int lead = 0; lead < 8; lead++) begin
      // one drop, so the count is 1 and bit 3 was raised, then bit 3 cleared
      write_reg(RegErrOverflow, 32'h1);
      report_one(1, make_report(TblRule, 0, next_row++));
      repeat (10) @(posedge clk);
      expect_reg(RegErrOverflow, 32'h1, "count after one drop");
      read_reg(RegIrqStatus, status);
      if (!status[3]) fail("IRQ_STATUS bit 3 not set by the first drop");
      write_reg(RegIrqStatus, 32'hF);
      expect_reg(RegIrqStatus, 32'h0, "flags cleared");

      // a second drop and the clear, the clear write started lead cycles
      // after the report
      fork
        begin
          repeat (lead) @(posedge clk);
          axi_write(RegErrOverflow, 32'h1, 4'hF, 0, 0, 0, write_resp);
        end
        begin
          units_scrub_err[1] <= make_report(TblRule, 0, next_row++);
          @(posedge clk);
          units_scrub_err[1] <= '0;
        end
      join
      repeat (10) @(posedge clk);
      read_reg(RegErrOverflow, count);
      read_reg(RegIrqStatus, status);
      $display(
          "tb_esn_host: clear write %0d cycles after the report, ERR_OVERFLOW %0d, IRQ_STATUS %h",
          lead, count, status);
      if (count != 0) begin
        raced++;
        if (!status[3]) begin
          fail($sformatf(
               {
                 "ERR_OVERFLOW reads %0d after its clear, but IRQ_STATUS bit 3 is ",
                 "clear and irq is low (clear write %0d cycles after the report)"
               },
               count,
               lead
               ));
        end
      end
      write_reg(RegIrqStatus, 32'hF);
    end
    if (raced == 0) fail("no drop landed after a clear");
  endtask

  // TEST SEQUENCE
  int unsigned seed;
  logic [31:0] data;
  logic [1:0] resp;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_esn_host: seed %0d", seed);
    s_axi_awvalid = 1'b0;
    s_axi_awaddr = '0;
    s_axi_awprot = '0;
    s_axi_wvalid = 1'b0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_bready = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_araddr = '0;
    s_axi_arprot = '0;
    s_axi_rready = 1'b0;
    intake_init_done = 1'b0;
    update_host_cmd_ready = 1'b0;
    update_host_sts = '0;
    update_host_sts_valid = 1'b0;
    update_host_busy = 1'b0;
    units_scrub_err = '0;
    scrub_host_log_healed = 1'b0;

    // RESET
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid || irq) begin
      fail("AXI outputs not low in reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    if (!s_axi_awready || !s_axi_wready) begin
      fail("AXI write channels not ready in the first cycle after reset");
    end
    if (s_axi_arready) begin
      fail("ARREADY high before any ARVALID");
    end

    if ($test$plusargs("overflow_clear_race")) begin
      overflow_clear_race();
      $display("TEST PASSED");
      $finish;
    end

    // RESET VALUES AND ACCESS TYPES
    for (int word = 0; word < 1024; word++) begin
      logic    [11:0] addr;
      access_e        access;
      logic    [31:0] reset_value;
      logic    [31:0] writable;
      logic    [31:0] pattern;
      addr = 12'(4 * word);
      if (!reg_info(addr, access, reset_value, writable)) begin
        if (word < 96 || $urandom_range(7) == 0) begin
          read_reg(addr, data, Slverr);
          if (data !== '0) fail($sformatf("unmapped 0x%03h reads %h", addr, data));
          write_reg(addr, $urandom, 4'hF, Slverr);
        end
        continue;
      end
      expect_reg(addr, reset_value, "reset value");
      pattern = $urandom;
      case (access)
        AccRw: begin
          write_reg(addr, pattern);
          expect_reg(addr, pattern & writable, "after write");
          write_reg(addr, ~pattern);
          expect_reg(addr, ~pattern & writable, "after write");
          write_reg(addr, reset_value);
        end
        AccRo: begin
          write_reg(addr, pattern);
          expect_reg(addr, reset_value, "read-only after write");
        end
        AccWo: expect_reg(addr, '0, "write-only");
        AccRw1c: begin
          write_reg(addr, pattern);
          expect_reg(addr, reset_value, "after clear");
        end
      endcase
    end
    // the unmapped writes above must not have touched any register
    expect_reg(RegDefaultAction, '0, "after unmapped writes");
    expect_reg(RegStatus, '0, "after unmapped writes");
    $display("tb_esn_host: register map done");

    // CHANNEL ORDER
    for (int trial = 0; trial < 30; trial++) begin
      logic [31:0] value;
      int aw_delay;
      int w_delay;
      value = $urandom;
      case (trial % 3)
        0: begin
          aw_delay = 0;
          w_delay  = 1 + $urandom_range(4);
        end
        1: begin
          aw_delay = 1 + $urandom_range(4);
          w_delay  = 0;
        end
        default: begin
          aw_delay = 0;
          w_delay  = 0;
        end
      endcase
      axi_write(RegDefaultAction, value, 4'hF, aw_delay, w_delay, $urandom_range(3), resp);
      if (resp !== Okay) fail("write response not OKAY");
      expect_reg(RegDefaultAction, value, "after ordered write");
      if (host_default_action !== value) fail("default action port does not follow the register");
    end

    // SIMULTANEOUS READ AND WRITE
    for (int trial = 0; trial < 20; trial++) begin
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] read_value;
      logic [ 1:0] read_resp;
      logic [ 1:0] write_resp;
      read_reg(RegDefaultAction, old_value);
      new_value = $urandom;
      @(posedge clk);
      fork
        axi_write(RegDefaultAction, new_value, 4'hF, 0, 0, 0, write_resp);
        axi_read(RegDefaultAction, trial % 3, 0, read_value, read_resp);
      join
      if (write_resp !== Okay || read_resp !== Okay) fail("simultaneous access responses");
      if (read_value !== default_at_read) begin
        fail(
            $sformatf(
            "read gave %h, register held %h when the read was accepted", read_value, default_at_read
            ));
      end
      if ((trial % 3) == 0 && read_value !== old_value) begin
        fail($sformatf(
             "read accepted with the write gave %h, expected old %h", read_value, old_value));
      end
      expect_reg(RegDefaultAction, new_value, "after simultaneous write");
      // independent read and write streams overlapping at random
      fork
        for (int index = 0; index < 4; index++) begin
          write_reg(RegCmdAction, $urandom);
        end
        for (int index = 0; index < 4; index++) begin
          expect_reg(RegId, 32'h4553_4E41, "during writes");
        end
      join
    end

    // WSTRB
    write_reg(RegDefaultAction, 32'h0);
    begin
      logic [31:0] model;
      model = '0;
      for (int trial = 0; trial < 40; trial++) begin
        logic [31:0] value;
        logic [ 3:0] strb;
        value = $urandom;
        strb  = 4'($urandom);
        write_reg(RegDefaultAction, value, strb);
        for (int lane = 0; lane < 4; lane++) begin
          if (strb[lane]) model[8*lane+:8] = value[8*lane+:8];
        end
        expect_reg(RegDefaultAction, model, "after strobed write");
      end
      write_reg(RegSpecPolicy + 12'h010, 32'hFFFF_FFFF, 4'b0101);
      expect_reg(RegSpecPolicy + 12'h010, 32'h003F_0077, "SPEC_PCP_DSCP strobed");
      write_reg(RegSpecPolicy + 12'h010, 32'h0);
    end

    // COMMAND QUEUE
    intake_init_done = 1'b1;
    expect_reg(RegStatus, 32'h1, "init done");
    staged.delete();
    for (logic [11:0] addr = RegCmdOp; addr <= RegCmdTarget; addr += 12'h4) staged[addr] = '0;
    begin
      esn_cmd_t expected[$];
      logic [15:0] seq;
      seq = 0;
      for (int round = 0; round < 6; round++) begin
        update_host_cmd_ready = 1'b0;
        stage_random();
        expected.push_back(expected_cmd(seq));
        write_reg(RegCmdPush, $urandom);
        seq++;
        // a push with no byte strobe does nothing
        write_reg(RegCmdPush, $urandom, 4'h0);
        expect_reg(RegStatus, 32'h0000_0101, "one command queued");
        stage_random();
        expected.push_back(expected_cmd(seq));
        write_reg(RegCmdPush, 32'h0);
        seq++;
        expect_reg(RegStatus, 32'h0000_0205, "queue full");
        expect_reg(RegIrqStatus, 32'h0, "before the drop");
        write_reg(RegCmdPush, 32'h1);
        expect_reg(RegIrqStatus, 32'h4, "after the drop");
        expect_reg(RegStatus, 32'h0000_0205, "queue still full");
        write_reg(RegIrqStatus, 32'h4);
        expect_reg(RegIrqStatus, 32'h0, "drop flag cleared");
        update_host_cmd_ready = 1'b1;
        repeat (3) @(posedge clk);
        update_host_cmd_ready = 1'b0;
        expect_reg(RegStatus, 32'h1, "queue drained");
        if (host_update_cmd_valid) fail("command valid while the queue is empty");
      end
      if (popped_cmd.size() != expected.size()) begin
        fail($sformatf("%0d commands popped, expected %0d", popped_cmd.size(), expected.size()));
      end
      foreach (expected[index]) begin
        if (popped_cmd[index] !== expected[index]) begin
          fail($sformatf("command %0d: %h, expected %h", index, popped_cmd[index], expected[index]
               ));
        end
      end
    end
    update_host_busy = 1'b1;
    expect_reg(RegStatus, 32'h3, "busy");
    update_host_busy = 1'b0;
    $display("tb_esn_host: command queue done");

    // STATUS QUEUE AND INTERRUPT
    write_reg(RegIrqEnable, 32'h1);
    begin
      esn_sts_t posted[$];
      for (int round = 0; round < 3; round++) begin
        for (int index = 0; index < StsQueueDepth + 2; index++) begin
          esn_sts_t sts;
          sts = esn_sts_t'({$urandom, $urandom, $urandom, $urandom});
          posted.push_back(sts);
        end
        fork
          post_statuses(posted);
          begin
            repeat (12) @(posedge clk);
            expect_reg(RegStatus, 32'h0000_4009, "status queue full");
            if (!irq) fail("irq low with status posted and enabled");
            for (int index = 0; index < StsQueueDepth + 2; index++) begin
              esn_sts_t sts;
              sts = posted[index];
              expect_reg(RegStsInfo, {1'b1, 11'b0, sts.opcode, 8'b0, sts.code}, "STS_INFO");
              expect_reg(RegStsSeq, {6'b0, sts.rule, sts.seq}, "STS_SEQ");
              expect_reg(RegStsPacketsLo, sts.packets[31:0], "STS_PACKETS_LO");
              expect_reg(RegStsPacketsHi, {28'b0, sts.packets[35:32]}, "STS_PACKETS_HI");
              expect_reg(RegStsBytesLo, sts.bytes[31:0], "STS_BYTES_LO");
              expect_reg(RegStsBytesHi, {16'b0, sts.bytes[47:32]}, "STS_BYTES_HI");
              expect_reg(RegStsPasses, {15'b0, sts.evicted, 16'(sts.passes)}, "STS_PASSES");
              write_reg(RegStsPop, 32'h0);
            end
          end
        join
        posted.delete();
        expect_reg(RegStatus, 32'h1, "status queue empty");
        expect_reg(RegStsInfo, 32'h0, "empty status head");
        write_reg(RegStsPop, 32'h1);
        expect_reg(RegIrqStatus, 32'h1, "status posted flag");
        write_reg(RegIrqStatus, 32'h1);
        repeat (2) @(posedge clk);
        if (irq) fail("irq high after the flag was cleared");
      end
    end
    $display("tb_esn_host: status queue done");

    // INTERRUPT ENABLE
    write_reg(RegIrqEnable, 32'h0);
    write_reg(RegCmdPush, 32'h1);
    write_reg(RegCmdPush, 32'h1);
    write_reg(RegCmdPush, 32'h1);
    expect_reg(RegIrqStatus, 32'h4, "drop flag");
    repeat (2) @(posedge clk);
    if (irq) fail("irq high with the bit disabled");
    write_reg(RegIrqEnable, 32'h4);
    repeat (2) @(posedge clk);
    if (!irq) fail("irq low with the bit enabled");
    write_reg(RegIrqStatus, 32'h4);
    repeat (2) @(posedge clk);
    if (irq) fail("irq high after clear");
    update_host_cmd_ready = 1'b1;
    repeat (3) @(posedge clk);
    update_host_cmd_ready = 1'b0;

    // ERROR LOG
    write_reg(RegIrqEnable, 32'hA);
    begin
      esn_err_rpt_t logged [$];
      esn_err_rpt_t report;
      // one at a time, in order, repeats of the last entry dropped
      for (int index = 0; index < 6; index++) begin
        report = make_report($urandom_range(32), $urandom_range(31), $urandom_range(4095));
        report_one($urandom_range(NumErrSources - 1), report);
        report_one($urandom_range(NumErrSources - 1), report);
        logged.push_back(report);
      end
      // a report equal to any entry still in the log is a repeat
      report_one(0, logged[0]);
      report_one($urandom_range(NumErrSources - 1), logged[3]);
      expect_reg(RegErrOverflow, 32'h0, "repeats are not counted");
      if (!irq) fail("irq low after an error was logged");
      expect_reg(RegIrqStatus, 32'h2, "error logged flag");
      expect_reg(RegStatus, 32'h11, "error log not empty");
      foreach (logged[index]) begin
        expect_reg(RegErrInfo, err_info_word(logged[index]), "ERR_INFO");
        write_reg(RegErrPop, 32'h1);
      end
      expect_reg(RegErrInfo, 32'h0, "empty log");
      expect_reg(RegStatus, 32'h1, "error log empty");
      // once popped, the same report is logged again
      report_one(0, logged[0]);
      expect_reg(RegErrInfo, err_info_word(logged[0]), "report logged again after its pop");
      write_reg(RegErrPop, 32'h1);
      expect_reg(RegErrInfo, 32'h0, "empty log");
      write_reg(RegIrqStatus, 32'hF);

      // every source in the same cycle, all kept
      logged.delete();
      for (int source = 0; source < NumErrSources; source++) begin
        report = make_report(source, source + 1, 100 + source);
        units_scrub_err[source] <= report;
        logged.push_back(report);
      end
      @(posedge clk);
      units_scrub_err <= '0;
      repeat (20) @(posedge clk);
      for (int index = 0; index < NumErrSources; index++) begin
        int found;
        read_reg(RegErrInfo, data);
        found = -1;
        foreach (logged[entry]) begin
          if (err_info_word(logged[entry]) === data) found = entry;
        end
        if (found < 0) fail($sformatf("ERR_INFO %h was not reported", data));
        logged.delete(found);
        write_reg(RegErrPop, 32'h1);
      end
      expect_reg(RegErrInfo, 32'h0, "log drained");
      expect_reg(RegErrOverflow, 32'h0, "no overflow yet");

      // a second report from every source in the next cycle finds all but one
      // holding register still full, so all but one are dropped and counted
      logged.delete();
      for (int source = 0; source < NumErrSources; source++) begin
        report = make_report(TblRule, 1, 200 + source);
        units_scrub_err[source] <= report;
        logged.push_back(report);
      end
      @(posedge clk);
      for (int source = 0; source < NumErrSources; source++) begin
        units_scrub_err[source] <= make_report(TblRule, 2, 300 + source);
      end
      @(posedge clk);
      units_scrub_err <= '0;
      repeat (20) @(posedge clk);
      expect_reg(RegErrOverflow, 32'(NumErrSources - 1), "holding registers overrun");
      for (int index = 0; index <= NumErrSources; index++) begin
        int found;
        read_reg(RegErrInfo, data);
        found = -1;
        foreach (logged[entry]) begin
          if (err_info_word(logged[entry]) === data) found = entry;
        end
        if (found >= 0) begin
          logged.delete(found);
        end else if (data[31:16] !== 16'h9E02 || data[11:0] < 300
                     || data[11:0] >= 300 + NumErrSources) begin
          fail($sformatf("ERR_INFO %h was not reported", data));
        end
        write_reg(RegErrPop, 32'h1);
      end
      if (logged.size() != 0) fail("first reports missing from the log");
      expect_reg(RegErrInfo, 32'h0, "log drained after overrun");
      write_reg(RegErrOverflow, 32'h1);
      write_reg(RegIrqStatus, 32'hF);

      // fill the log, then count what it drops
      for (int index = 0; index < LogDepth + 5; index++) begin
        report_one(index % NumErrSources, make_report(TblAction, 0, index));
      end
      expect_reg(RegErrOverflow, 32'd5, "overflow count");
      expect_reg(RegIrqStatus, 32'hA, "logged and overflow flags");
      for (int source = 0; source < NumErrSources; source++) begin
        units_scrub_err[source] <= make_report(TblRule, 0, 500 + source);
      end
      @(posedge clk);
      units_scrub_err <= '0;
      repeat (20) @(posedge clk);
      expect_reg(RegErrOverflow, 32'(5 + NumErrSources), "overflow count after a burst");
      write_reg(RegErrOverflow, 32'hFFFF_FFFE);
      expect_reg(RegErrOverflow, 32'(5 + NumErrSources), "overflow kept without bit 0");
      write_reg(RegErrOverflow, 32'h1);
      expect_reg(RegErrOverflow, 32'd0, "overflow cleared");
      for (int index = 0; index < LogDepth; index++) begin
        expect_reg(RegErrInfo, err_info_word(make_report(TblAction, 0, index)), "full log");
        write_reg(RegErrPop, 32'h1);
      end
      expect_reg(RegErrInfo, 32'h0, "log emptied");

      // one report from the last source while source 0 sends a new one every
      // cycle; round-robin takes the waiting report within two grants, and the
      // report of source 0 that arrives while it waits is dropped and counted
      units_scrub_err[NumErrSources-1] <= make_report(TblRule, 3, 600);
      for (int index = 0; index < 10; index++) begin
        units_scrub_err[0] <= make_report(TblAction, 1, 700 + index);
        @(posedge clk);
        units_scrub_err[NumErrSources-1] <= '0;
      end
      units_scrub_err <= '0;
      repeat (20) @(posedge clk);
      begin
        int position;
        position = -1;
        for (int index = 0; index < 10; index++) begin
          read_reg(RegErrInfo, data);
          if (data === err_info_word(make_report(TblRule, 3, 600))) begin
            position = index;
          end else if (data[31:16] !== 16'h9D01 || data[11:0] < 700 || data[11:0] >= 710) begin
            fail($sformatf("ERR_INFO %h was not reported", data));
          end
          write_reg(RegErrPop, 32'h1);
        end
        if (position < 0 || position > 1) begin
          fail($sformatf("waiting report logged at position %0d, expected 0 or 1", position));
        end
      end
      expect_reg(RegErrInfo, 32'h0, "log emptied after the stream");
      expect_reg(RegErrOverflow, 32'd1, "one report of the stream overruns");
      write_reg(RegErrOverflow, 32'h1);
      write_reg(RegIrqStatus, 32'hF);
      repeat (2) @(posedge clk);
      if (irq) fail("irq high after clearing the error flags");

      // HOT AND COLD ROWS
      // Seven sources each report a hot entry in nearly every cycle and, now
      // and then, a cold entry instead. Each distinct entry must be logged
      // exactly once, in the order of the new-entry notices, and nothing is
      // dropped because the log never fills.
      begin
        esn_err_rpt_t expected [$];
        esn_err_rpt_t read_back[$];
        int unsigned  cold_sent[7];
        update_logged_seen.delete();
        for (int source = 0; source < 7; source++) cold_sent[source] = 0;
        for (int step = 0; step < 3000; step++) begin
          for (int source = 0; source < 7; source++) begin
            if ((step % (41 + 6 * source)) == 40) begin
              units_scrub_err[source] <= make_report(TblSmall0 + source, 1, 800 + source);
              cold_sent[source]++;
            end else begin
              units_scrub_err[source] <= make_report(TblSmall0 + source, 0, 900 + source);
            end
          end
          @(posedge clk);
        end
        units_scrub_err <= '0;
        repeat (20) @(posedge clk);
        for (int source = 0; source < 7; source++) begin
          if (cold_sent[source] == 0) fail("cold entry never sent");
          expected.push_back(make_report(TblSmall0 + source, 0, 900 + source));
          expected.push_back(make_report(TblSmall0 + source, 1, 800 + source));
        end
        expect_reg(RegErrOverflow, 32'h0, "hot rows drop nothing");
        for (int index = 0; index < 16; index++) begin
          read_reg(RegErrInfo, data);
          if (data[31] !== 1'b1) break;
          read_back.push_back(make_report(data[29:24], data[20:16], data[11:0]));
          write_reg(RegErrPop, 32'h1);
        end
        expect_reg(RegErrInfo, 32'h0, "log drained after hot and cold rows");
        if (read_back.size() != expected.size()) begin
          fail($sformatf(
               "%0d entries logged for %0d distinct reports", read_back.size(), expected.size()));
        end
        foreach (expected[index]) begin
          int found;
          found = 0;
          foreach (read_back[entry]) begin
            if (read_back[entry] === expected[index]) found++;
          end
          if (found != 1) begin
            fail($sformatf("entry %h logged %0d times", expected[index], found));
          end
        end
        if (update_logged_seen.size() != read_back.size()) begin
          fail($sformatf(
               "%0d new-entry notices for %0d entries", update_logged_seen.size(), read_back.size()
               ));
        end
        foreach (read_back[index]) begin
          if (update_logged_seen[index] !== read_back[index]) begin
            fail($sformatf(
                 "new-entry notice %0d is %h, log entry %h",
                 index,
                 update_logged_seen[index],
                 read_back[index]
                 ));
          end
        end
        write_reg(RegIrqStatus, 32'hF);
      end

      // ONE ENTRY FROM SEVERAL SOURCES
      // Two sources report the same entry in one cycle and a third while the
      // first copy waits in its holding register: one copy is logged and
      // nothing is counted.
      update_logged_seen.delete();
      units_scrub_err[2] <= make_report(TblRule, 4, 1000);
      units_scrub_err[6] <= make_report(TblRule, 4, 1000);
      @(posedge clk);
      units_scrub_err[2] <= '0;
      units_scrub_err[6] <= '0;
      units_scrub_err[5] <= make_report(TblRule, 4, 1000);
      @(posedge clk);
      units_scrub_err <= '0;
      repeat (20) @(posedge clk);
      expect_reg(RegErrInfo, err_info_word(make_report(TblRule, 4, 1000)), "shared entry");
      write_reg(RegErrPop, 32'h1);
      expect_reg(RegErrInfo, 32'h0, "shared entry logged once");
      expect_reg(RegErrOverflow, 32'h0, "shared entry not counted");
      if (update_logged_seen.size() != 1) fail("shared entry announced more than once");
      write_reg(RegIrqStatus, 32'hF);

      // OVERFLOW SATURATION
      // One new report per cycle against a full log drops one report a cycle,
      // so 70,000 cycles pass the 16-bit count.
      for (int index = 0; index < LogDepth; index++) begin
        report_one(0, make_report(TblAction, 2, index));
      end
      for (int index = 0; index < 70000; index++) begin
        units_scrub_err[0] <= make_report(TblRule, 0, index % 4096);
        @(posedge clk);
      end
      units_scrub_err <= '0;
      repeat (20) @(posedge clk);
      expect_reg(RegErrOverflow, 32'h0000_FFFF, "overflow count saturated");
      report_one(0, make_report(TblRule, 1, 1));
      expect_reg(RegErrOverflow, 32'h0000_FFFF, "saturated count kept");
      expect_reg(RegIrqStatus, 32'hA, "logged and overflow flags after saturation");
      write_reg(RegErrOverflow, 32'h1);
      expect_reg(RegErrOverflow, 32'd0, "saturated count cleared");
      for (int index = 0; index < LogDepth; index++) begin
        expect_reg(RegErrInfo, err_info_word(make_report(TblAction, 2, index)), "log kept");
        write_reg(RegErrPop, 32'h1);
      end
      expect_reg(RegErrInfo, 32'h0, "log emptied after saturation");
      write_reg(RegIrqStatus, 32'hF);
    end
    $display("tb_esn_host: error log done");

    // BUILD AND COPY FIELDS
    // The healed flag comes from the scrubber beside the head entry, so it is
    // driven here directly. It shows only while the log holds an entry.
    expect_reg(RegBuild, BuildLanes, "lane count");
    scrub_host_log_healed = 1'b1;
    expect_reg(RegErrInfo, 32'h0, "healed flag with the log empty");
    for (int trial = 0; trial < 4; trial++) begin
      esn_err_rpt_t report;
      logic healed;
      report = make_report(TblSmall0 + trial, trial, 1100 + trial);
      report.copy = CopyW'(trial % 2);
      healed = (trial >= 2);
      scrub_host_log_healed = healed;
      report_one(trial, report);
      read_reg(RegErrInfo, data);
      if (data !== err_info_word(
              report, healed
          ) || data[21] !== report.copy[0] || data[30] !== healed) begin
        fail($sformatf("ERR_INFO %h, expected copy %0d and healed %0d", data, report.copy, healed));
      end
      // CMD_TARGET takes the ERR_INFO word and drops the healed and copy bits
      write_reg(RegCmdTarget, data);
      expect_reg(RegCmdTarget, data & 32'h3F1F_0FFF, "CMD_TARGET from ERR_INFO");
      write_reg(RegErrPop, 32'h1);
    end
    scrub_host_log_healed = 1'b0;
    expect_reg(RegErrInfo, 32'h0, "log emptied after the copy fields");
    write_reg(RegCmdTarget, 32'h0);
    write_reg(RegIrqStatus, 32'hF);
    $display("tb_esn_host: build and copy fields done");

    // COLUMN SELECT AND INFO
    for (int trial = 0; trial < 10; trial++) begin
      logic [ColW-1:0] column;
      column = ColW'($urandom);
      write_reg(RegColumnSelect, 32'(column));
      expect_reg(RegColumnInfo, {column[0], 5'b0, column[4:0], column[9:5], column[5:0], column},
                 "COLUMN_INFO");
    end

    // COLUMN INFO AROUND A SELECT WRITE
    // A read of COLUMN_SELECT raced against a write of it shows which column
    // the register holds when a read is accepted. The same race with a read
    // of COLUMN_INFO must answer for that column.
    for (int ar_delay = 0; ar_delay < 5; ar_delay++) begin
      logic [ColW-1:0] old_column;
      logic [ColW-1:0] new_column;
      logic [31:0] seen_select;
      logic [31:0] seen_info;
      logic [1:0] write_resp;
      logic [1:0] read_resp;
      old_column = ColW'($urandom);
      new_column = ~old_column;
      write_reg(RegColumnSelect, 32'(old_column));
      @(posedge clk);
      fork
        axi_write(RegColumnSelect, 32'(new_column), 4'hF, 0, 0, 0, write_resp);
        axi_read(RegColumnSelect, ar_delay, 0, seen_select, read_resp);
      join
      write_reg(RegColumnSelect, 32'(old_column));
      @(posedge clk);
      fork
        axi_write(RegColumnSelect, 32'(new_column), 4'hF, 0, 0, 0, write_resp);
        axi_read(RegColumnInfo, ar_delay, 0, seen_info, read_resp);
      join
      if (seen_select[ColW-1:0] !== old_column && seen_select[ColW-1:0] !== new_column) begin
        fail($sformatf(
             "COLUMN_SELECT read %h during a write of %h over %h",
             seen_select,
             new_column,
             old_column
             ));
      end
      if (seen_info !== {seen_select[0], 5'b0, seen_select[4:0], seen_select[9:5],
                         seen_select[5:0], seen_select[9:0]}) begin
        fail($sformatf(
             "COLUMN_INFO read %h with the read %0d cycles after the write, column %h",
             seen_info,
             ar_delay,
             seen_select[ColW-1:0]
             ));
      end
    end

    // DEQUEUE COUNT
    // Reads race random dequeues, then the count is taken past its wrap.
    fork
      begin
        for (int round = 0; round < 200; round++) begin
          write_reg(RegCmdPush, 32'h1);
        end
      end
      begin
        for (int round = 0; round < 400; round++) begin
          read_reg(RegCmdDequeued, data);
        end
      end
      begin
        for (int round = 0; round < 1600; round++) begin
          update_host_cmd_ready <= ($urandom_range(2) == 0);
          @(posedge clk);
        end
      end
    join
    update_host_cmd_ready <= 1'b1;
    while (65536 + 20 > dequeued_total) begin
      write_reg(RegCmdPush, 32'h1);
      if ((dequeued_total % 4096) < 2) read_reg(RegCmdDequeued, data);
    end
    repeat (4) @(posedge clk);
    read_reg(RegCmdDequeued, data);
    if (dequeued_reads < 400) fail("too few dequeue count reads checked");
    $display("tb_esn_host: %0d dequeue count reads, %0d commands", dequeued_reads, dequeued_total);

    if (idle_count < 100) fail("too few idle slots to check the scrub row");
    $display("tb_esn_host: %0d idle slots checked", idle_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
