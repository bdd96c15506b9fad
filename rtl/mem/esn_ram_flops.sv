// Flop array with the read behaviour of a single-port macro.
module esn_ram_flops #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 16,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // STORAGE
  // Contents and read data are not reset, as in a macro.
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk) begin
    if (ce && we) begin
      mem_q[addr] <= wdata;
    end
  end

  // READ PORT
  always_ff @(posedge clk) begin
    if (ce && !we) begin
      rdata <= mem_q[addr];
    end
  end

endmodule
