// Top-level test of a synthesized netlist, started with every register unknown.
`timescale 1ns / 1ps

module tb_esn_gls;
  import esn_pkg::*;

  localparam realtime ClockHalf = 1.0415;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned InitLimit = 300;
  localparam int unsigned ResultLimit = 24;
  localparam int unsigned AxiLimit = 64;
  localparam int unsigned NumKeys = 8;

  // REGISTER MAP
  localparam logic [AxiAddrW-1:0] RegId = 'h000;
  localparam logic [AxiAddrW-1:0] RegVersion = 'h004;
  localparam logic [AxiAddrW-1:0] RegCaps = 'h008;
  localparam logic [AxiAddrW-1:0] RegDefaultAction = 'h01C;
  localparam logic [31:0] IdValue = 32'h4553_4E41;
  localparam logic [31:0] VersionValue = 32'h0001_0003;
  localparam logic [31:0] MissAction = 32'hDEF0_5A17;

  // PORTS
  logic                       clk;
  logic                       rst_n;
  logic                       key_valid;
  logic                       key_ready;
  logic        [    TagW-1:0] key_tag;
  esn_key_t                   key;
  logic                       res_valid;
  logic                       res_ready;
  logic        [    TagW-1:0] res_tag;
  logic                       res_hit;
  logic        [   RuleW-1:0] res_rule;
  logic        [ ActionW-1:0] res_action;
  logic                       res_error;
  logic                       awvalid;
  logic                       awready;
  logic        [AxiAddrW-1:0] awaddr;
  logic                       wvalid;
  logic                       wready;
  logic        [AxiDataW-1:0] wdata;
  logic                       bvalid;
  logic                       bready;
  logic        [         1:0] bresp;
  logic                       arvalid;
  logic                       arready;
  logic        [AxiAddrW-1:0] araddr;
  logic                       rvalid;
  logic                       rready;
  logic        [AxiDataW-1:0] rdata;
  logic        [         1:0] rresp;
  logic                       irq;

  int unsigned                error_count;
  logic                       in_reset;
  logic                       out_of_reset;

  esn_acl dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_valid    (key_valid),
      .key_ready    (key_ready),
      .key_tag      (key_tag),
      .key          (key),
      .res_valid    (res_valid),
      .res_ready    (res_ready),
      .res_tag      (res_tag),
      .res_hit      (res_hit),
      .res_rule     (res_rule),
      .res_action   (res_action),
      .res_error    (res_error),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awaddr (awaddr),
      .s_axi_awprot (3'b000),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  ('1),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_araddr (araddr),
      .s_axi_arprot (3'b000),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .irq          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  task automatic fail(input string message);
    error_count++;
    $error("%0t: %s", $realtime, message);
  endtask

  // CONTROL OUTPUTS
  // Checked on every falling edge from the first one with rst_n low: held low
  // in reset, known after it.
  always @(negedge clk) begin
    if (in_reset && {key_ready, res_valid, awready, wready, bvalid, arready, rvalid, irq} !== '0) begin
      fail($sformatf(
           "control output not low in reset: key_ready %b res_valid %b awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
           key_ready,
           res_valid,
           awready,
           wready,
           bvalid,
           arready,
           rvalid,
           irq
           ));
    end
    if (out_of_reset && $isunknown(
            {key_ready, res_valid, awready, wready, bvalid, arready, rvalid, irq}
        )) begin
      fail($sformatf(
           "control output unknown: key_ready %b res_valid %b awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
           key_ready,
           res_valid,
           awready,
           wready,
           bvalid,
           arready,
           rvalid,
           irq
           ));
    end
  end

  // AXI4-LITE
  task automatic axi_write(input logic [AxiAddrW-1:0] address, input logic [31:0] value);
    int unsigned cycles = 0;
    logic aw_done = 1'b0;
    logic w_done = 1'b0;
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= address;
    wvalid  <= 1'b1;
    wdata   <= value;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (++cycles > AxiLimit) begin
        fail($sformatf("write to 0x%03h not accepted", address));
        return;
      end
    end
    bready <= 1'b1;
    do begin
      @(posedge clk);
      if (++cycles > AxiLimit) begin
        fail($sformatf("no write response from 0x%03h", address));
        return;
      end
    end while (!bvalid);
    bready <= 1'b0;
    if (bresp !== 2'b00) fail($sformatf("write to 0x%03h answered %b", address, bresp));
  endtask

  task automatic axi_read(input logic [AxiAddrW-1:0] address, output logic [31:0] value);
    int unsigned cycles = 0;
    value = 'x;
    @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= address;
    do begin
      @(posedge clk);
      if (++cycles > AxiLimit) begin
        fail($sformatf("read of 0x%03h not accepted", address));
        return;
      end
    end while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do begin
      @(posedge clk);
      if (++cycles > AxiLimit) begin
        fail($sformatf("no read data from 0x%03h", address));
        return;
      end
    end while (!rvalid);
    rready <= 1'b0;
    value = rdata;
    if (rresp !== 2'b00) fail($sformatf("read of 0x%03h answered %b", address, rresp));
  endtask

  task automatic expect_register(input logic [AxiAddrW-1:0] address, input logic [31:0] expected);
    logic [31:0] value;
    axi_read(address, value);
    if (value !== expected) begin
      fail($sformatf("register 0x%03h reads 0x%08h, expected 0x%08h", address, value, expected));
    end
  endtask

  // KEYS
  // Each key is sent alone and its result awaited; with no rule loaded every
  // result is a miss with the default action.
  task automatic send_key(input logic [TagW-1:0] tag, input esn_key_t value);
    int unsigned cycles = 0;
    @(posedge clk);
    key_valid <= 1'b1;
    key_tag   <= tag;
    key       <= value;
    do begin
      @(posedge clk);
      if (++cycles > InitLimit) begin
        fail($sformatf("key %0d not accepted", tag));
        key_valid <= 1'b0;
        return;
      end
    end while (!key_ready);
    key_valid <= 1'b0;
    cycles = 0;
    do begin
      @(posedge clk);
      if (++cycles > ResultLimit + 1) begin
        fail($sformatf("no result for key %0d within %0d cycles", tag, ResultLimit));
        return;
      end
    end while (!res_valid);
    if (res_tag !== tag || res_hit !== 1'b0 || res_rule !== '0 || res_action !== MissAction ||
        res_error !== 1'b0) begin
      fail($sformatf(
           "key %0d: result tag %0d hit %b rule %0d action 0x%08h error %b",
           tag,
           res_tag,
           res_hit,
           res_rule,
           res_action,
           res_error
           ));
    end
  endtask

  // TEST
  initial begin
    logic [31:0] caps;
    int unsigned cycles;
    esn_key_t    value;

    error_count  = 0;
    in_reset     = 1'b0;
    out_of_reset = 1'b0;
    key_valid    = 1'b0;
    key_tag      = '0;
    key          = '0;
    res_ready    = 1'b1;
    awvalid      = 1'b0;
    awaddr       = '0;
    wvalid       = 1'b0;
    wdata        = '0;
    bready       = 1'b0;
    arvalid      = 1'b0;
    araddr       = '0;
    rready       = 1'b0;

    // RESET FROM UNKNOWN
    rst_n        = 1'bx;
    repeat (2) @(posedge clk);
    rst_n = 1'b0;
    #(ClockHalf / 2) in_reset = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #(ClockHalf / 2) rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (3) @(posedge clk);
    out_of_reset = 1'b1;

    cycles = 0;
    while (key_ready !== 1'b1) begin
      @(posedge clk);
      if (++cycles > InitLimit) begin
        fail($sformatf("key_ready not high %0d cycles after reset", InitLimit));
        break;
      end
    end

    // REGISTERS
    expect_register(RegId, IdValue);
    expect_register(RegVersion, VersionValue);
    axi_read(RegCaps, caps);
    if (caps !== {8'(NumMacCols / 64), 8'(NumGroups), 16'(NumRules)}) begin
      fail($sformatf("CAPS reads 0x%08h", caps));
    end
    expect_register(RegDefaultAction, 32'h0);
    axi_write(RegDefaultAction, MissAction);
    expect_register(RegDefaultAction, MissAction);

    // MISSES
    for (int index = 0; index < NumKeys; index++) begin
      value = '0;
      for (int word = 0; word < $bits(esn_key_t); word += 16) value[word+:16] = 16'($urandom());
      send_key(TagW'(index + 1), value);
    end

    repeat (10) @(posedge clk);
    if (error_count == 0) begin
      $display("gate-level test passed: %0d keys, registers, control outputs known", NumKeys);
    end
    $finish;
  end

endmodule
