// Simulation model of the fakeram7_2048x39 single-port macro.
module fakeram7_2048x39 (
    output reg [38:0] rd_out,
    input [10:0] addr_in,
    input we_in,
    input [38:0] wd_in,
    input clk,
    input ce_in
);

  // Contents start unknown. The output only changes on a read, so it holds
  // while the macro is disabled and during writes.
  reg [38:0] mem[0:2047];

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
