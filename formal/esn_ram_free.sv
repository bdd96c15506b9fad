// Rule table macro with free read data, for the update engine harness.
module fakeram_256x64 (
    output logic [63:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  // Left undriven on purpose: the script makes it a free input of every
  // cycle, so a read may return any word.
  logic [63:0] any_word;

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= any_word;
  end

endmodule
