// Single-port RAM wrapper with synchronous read.
module esn_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // MAPPING
  // Read data holds while the RAM is not enabled and on writes. Arrays of at
  // most 4,096 bits are flops. Larger ones take the next supported macro
  // depth, and 1,024 rows are four rows of 256-deep macros.
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned QuarterDepth = 256;
  localparam int unsigned QuarterAddrW = 8;

  function automatic int unsigned macro_depth();
    if (Depth <= 32) return 32;
    if (Depth <= 64) return 64;
    if (Depth <= 256) return 256;
    if (Depth <= 512) return 512;
    if (Depth <= 1024) return 1024;
    return 2048;
  endfunction

  localparam bit UseFlops = (Depth * Width) <= FlopMaxBits;
  localparam int unsigned MacroDepth = macro_depth();
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

  if (UseFlops) begin : g_flops
    esn_ram_flops #(
        .Depth(Depth),
        .Width(Width)
    ) u_flops (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

  end else if (Depth > 2048) begin : g_unsupported
    $error("esn_ram_sp: depth above 2048 has no macro mapping");

  end else if (MacroDepth == 1024) begin : g_quarters
    // QUARTER ROWS
    localparam int unsigned NumQuarters = (Depth + QuarterDepth - 1) / QuarterDepth;
    localparam int unsigned QuarterW = $clog2(NumQuarters);

    logic [QuarterW-1:0] addr_quarter;
    logic [QuarterW-1:0] read_quarter_q;  // quarter of the last read
    logic [NumQuarters-1:0][Width-1:0] quarter_rdata;

    assign addr_quarter = addr[AddrW-1-:QuarterW];

    for (genvar quarter = 0; quarter < NumQuarters; quarter++) begin : g_quarter
      esn_ram_row #(
          .MacroDepth(QuarterDepth),
          .Width     (Width)
      ) u_row (
          .clk  (clk),
          .ce   (ce && (addr_quarter == QuarterW'(quarter))),
          .we   (we),
          .addr (addr[QuarterAddrW-1:0]),
          .wdata(wdata),
          .rdata(quarter_rdata[quarter])
      );
    end

    // OUTPUT SELECT
    // The select follows reads only, so the data of the last read holds
    // across writes and idle cycles like a single macro. It has no reset
    // because the wrapper has none and read data is undefined before the
    // first read anyway.
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        read_quarter_q <= addr_quarter;
      end
    end

    assign rdata = quarter_rdata[read_quarter_q];

  end else begin : g_row
    logic [MacroAddrW-1:0] row_addr;

    always_comb begin
      row_addr = '0;
      row_addr[AddrW-1:0] = addr;
    end

    esn_ram_row #(
        .MacroDepth(MacroDepth),
        .Width     (Width)
    ) u_row (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (row_addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

endmodule
