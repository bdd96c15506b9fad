// Single-port RAM wrapper with synchronous read.
module esn_ram_sp #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk,
  input  logic             ce,
  input  logic             we,
  input  logic [AddrW-1:0] addr,
  input  logic [Width-1:0] wdata,
  output logic [Width-1:0] rdata
);

  // BEHAVIOURAL ARRAY
  // Read data holds while the RAM is not enabled and on writes.
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem_q[addr] <= wdata;
      end else begin
        rdata <= mem_q[addr];
      end
    end
  end

endmodule
