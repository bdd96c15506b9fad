// Simulation model of the fakeram_64x20 single-port macro.
module fakeram_64x20 (
    output reg [19:0] rd_out,
    input [5:0] addr_in,
    input we_in,
    input [19:0] wd_in,
    input clk,
    input ce_in
);

  // Contents start unknown. The output only changes on a read, so it holds
  // while the macro is disabled and during writes.
  reg [19:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
