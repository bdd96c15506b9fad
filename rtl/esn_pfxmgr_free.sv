// Label free list of one prefix manager, lowest free label first.
module esn_pfxmgr_free
  import esn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 pfxmgr_free_take,        // takes free_pfxmgr_first
    input  logic                 pfxmgr_free_give,
    input  logic [   LabelW-1:0] pfxmgr_free_give_label,
    output logic [   LabelW-1:0] free_pfxmgr_first,
    output logic                 free_pfxmgr_any,
    output logic [NumLabels-1:0] free_pfxmgr_vector
);

  // FREE BITS
  // Label 0 is never free. The lowest free label is registered to keep the
  // 512-bit search off the command path. It is a cycle late, which is
  // harmless because no command takes two labels.
  logic [NumLabels-1:0] free_q;
  logic [LabelW-1:0] first_q;
  logic any_q;
  logic [LabelW-1:0] first;

  always_comb begin
    first = '0;
    for (int label = NumLabels - 1; label > 0; label--) begin
      if (free_q[label]) begin
        first = LabelW'(label);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q  <= {{(NumLabels - 1) {1'b1}}, 1'b0};
      first_q <= '0;
      any_q   <= 1'b0;
    end else begin
      first_q <= first;
      any_q   <= |free_q;
      if (pfxmgr_free_take) begin
        free_q[first_q] <= 1'b0;
      end
      if (pfxmgr_free_give) begin
        free_q[pfxmgr_free_give_label] <= 1'b1;
      end
    end
  end

  assign free_pfxmgr_first  = first_q;
  assign free_pfxmgr_any    = any_q;
  assign free_pfxmgr_vector = free_q;

endmodule
