// One platform macro, chosen by depth and width.
module esn_ram_tile #(
    parameter  int unsigned MacroDepth = 256,
    parameter  int unsigned MacroWidth = 256,
    localparam int unsigned MacroAddrW = $clog2(MacroDepth)
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [MacroAddrW-1:0] addr,
    input  logic [MacroWidth-1:0] wdata,
    output logic [MacroWidth-1:0] rdata
);

  // MACRO SELECT
  if (MacroDepth == 32 && MacroWidth == 46) begin : g_32x46
    fakeram_32x46 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 64 && MacroWidth == 20) begin : g_64x20
    fakeram_64x20 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 64 && MacroWidth == 21) begin : g_64x21
    fakeram7_64x21 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 64 && MacroWidth == 22) begin : g_64x22
    fakeram_64x22 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 64 && MacroWidth == 25) begin : g_64x25
    fakeram7_64x25 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 64 && MacroWidth == 28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 64 && MacroWidth == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 256 && MacroWidth == 34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 256 && MacroWidth == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 256 && MacroWidth == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 256 && MacroWidth == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 512 && MacroWidth == 8) begin : g_512x8
    fakeram_512x8 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (MacroDepth == 2048 && MacroWidth == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else begin : g_unsupported
    $error("esn_ram_tile: no macro of this depth and width");
  end

endmodule
