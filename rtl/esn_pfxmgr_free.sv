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

  // LOWEST FREE LABEL
  // Written as a binary tree, nine select levels deep, because synthesis
  // maps a priority loop over the labels as one long chain.
  logic [NumLabels-1:0] node_any[LabelW+1];
  logic [LabelW-1:0] node_first[LabelW+1][NumLabels];

  always_comb begin
    node_any = '{default: '0};
    node_first = '{default: '{default: '0}};
    node_any[0] = {free_q[NumLabels-1:1], 1'b0};
    for (int level = 0; level < LabelW; level++) begin
      for (int node = 0; node < (NumLabels >> (level + 1)); node++) begin
        node_any[level+1][node] = node_any[level][2*node] || node_any[level][2*node+1];
        if (node_any[level][2*node]) begin
          node_first[level+1][node] = node_first[level][2*node];
        end else begin
          node_first[level+1][node] = node_first[level][2*node+1] | (LabelW'(1) << level);
        end
      end
    end
    first = node_any[LabelW][0] ? node_first[LabelW][0] : '0;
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
