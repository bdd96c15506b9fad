// One row of macros of one depth, tiled across the data width.
module esn_ram_row #(
    parameter int unsigned MacroDepth = 256,
    parameter int unsigned Width = 256,
    localparam int unsigned MacroAddrW = $clog2(MacroDepth)
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [MacroAddrW-1:0] addr,
    input  logic [     Width-1:0] wdata,
    output logic [     Width-1:0] rdata
);

  // TILING POLICY
  // 32, 512 and 2048 rows use one macro width. 64 and 256 rows use 256-bit
  // macros and a narrower one for the rest; a 256-deep rest of at most 16 bits
  // (4,096 bits) is left in flops. A tile width of 0 means flops.
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned NarrowMax = 28;  // widest narrow 64-deep macro

  function automatic int unsigned full_width();
    case (MacroDepth)
      32: return 46;
      512: return 8;
      2048: return 39;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned narrow_64(input int unsigned bits);
    if (bits <= 20) return 20;
    if (bits <= 21) return 21;
    if (bits <= 22) return 22;
    if (bits <= 25) return 25;
    return NarrowMax;
  endfunction

  function automatic int unsigned rest_256(input int unsigned bits);
    if (bits * 256 <= FlopMaxBits) return 0;
    if (bits <= 32) return 32;
    if (bits <= 34) return 34;
    if (bits <= 64) return 64;
    if (bits <= 128) return 128;
    return 256;
  endfunction

  localparam int unsigned FullW = full_width();
  localparam bit Split = (MacroDepth == 64) || (MacroDepth == 256);
  localparam int unsigned NumFull = Split ? Width / FullW : (Width + FullW - 1) / FullW;
  localparam int unsigned RestW = Split ? Width % FullW : 0;
  localparam int unsigned NumRest =
      (RestW == 0) ? 0 : (MacroDepth == 64) ? (RestW + NarrowMax - 1) / NarrowMax : 1;
  localparam int unsigned NumTiles = NumFull + NumRest;

  // macro width of a tile, 0 for flops
  function automatic int unsigned tile_width(input int tile);
    int unsigned left;
    if (tile < int'(NumFull)) return FullW;
    left = RestW - (tile - NumFull) * NarrowMax;
    if (MacroDepth == 64) return narrow_64(left);
    return rest_256(RestW);
  endfunction

  function automatic int unsigned tile_lsb(input int tile);
    return (tile < int'(NumFull)) ? tile * FullW : NumFull * FullW + (tile - NumFull) * NarrowMax;
  endfunction

  function automatic int unsigned tile_bits(input int tile);
    int unsigned left;
    left = Width - tile_lsb(tile);
    if (tile_width(tile) == 0 || left < tile_width(tile)) return left;
    return tile_width(tile);
  endfunction

  // TILES
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
    localparam int unsigned Lsb = tile_lsb(tile);
    localparam int unsigned Bits = tile_bits(tile);
    localparam int unsigned TileW = tile_width(tile);

    if (TileW == 0) begin : g_flops
      esn_ram_flops #(
          .Depth(MacroDepth),
          .Width(Bits)
      ) u_flops (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata[Lsb+:Bits]),
          .rdata(rdata[Lsb+:Bits])
      );
    end else begin : g_macro
      logic [TileW-1:0] tile_wdata;
      // Bits above the data width of a last, partly used tile are left open.
      // verilator lint_off UNUSEDSIGNAL
      logic [TileW-1:0] tile_rdata;
      // verilator lint_on UNUSEDSIGNAL

      always_comb begin
        tile_wdata = '0;
        tile_wdata[Bits-1:0] = wdata[Lsb+:Bits];
      end

      esn_ram_tile #(
          .MacroDepth(MacroDepth),
          .MacroWidth(TileW)
      ) u_tile (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(tile_wdata),
          .rdata(tile_rdata)
      );

      assign rdata[Lsb+:Bits] = tile_rdata[Bits-1:0];
    end
  end

endmodule
