// Prefix-length group table of one prefix manager.
module esn_pfxmgr_group
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pfxmgr_group_ipv6,
    input logic [PfxLenW-1:0] pfxmgr_group_length,
    input logic pfxmgr_group_open,  // configure the free group
    input logic [GroupW-1:0] pfxmgr_group_sel,
    input logic pfxmgr_group_add,
    input logic pfxmgr_group_remove,
    input logic [NumGroups-1:0] pfx_group_hit,
    input logic [NumGroups-1:0][LabelW-1:0] pfx_group_label,
    output esn_pfx_group_t [NumGroups-1:0] group_pfxmgr_cfg,
    output logic [GroupW-1:0] group_pfxmgr_found,
    output logic group_pfxmgr_found_any,
    output logic [GroupW-1:0] group_pfxmgr_free,
    output logic group_pfxmgr_free_any,
    output logic [LabelW-1:0] group_pfxmgr_ancestor,
    output logic group_pfxmgr_hit,  // the selected group's
    output logic [LabelW-1:0] group_pfxmgr_hit_label
);

  localparam int unsigned GroupIndexW = $clog2(NumGroups);

  esn_pfx_group_t [NumGroups-1:0] group_cfg_q;
  logic [NumGroups-1:0][GroupCountW-1:0] group_count_q;
  logic [GroupIndexW-1:0] sel_index;

  assign sel_index = pfxmgr_group_sel[GroupIndexW-1:0];

  // A reduced build has fewer groups than the group field can name.
  logic unused_sel_bits;

  assign unused_sel_bits = ^pfxmgr_group_sel;

  // PROBE HIT OF THE SELECTED GROUP
  // Read from the engine's response register, so the group compare and the
  // hit select fall in different cycles.
  assign group_pfxmgr_hit = pfx_group_hit[sel_index];
  assign group_pfxmgr_hit_label = pfx_group_label[sel_index];

  // LOOKUP
  always_comb begin
    group_pfxmgr_found = '0;
    group_pfxmgr_found_any = 1'b0;
    group_pfxmgr_free = '0;
    group_pfxmgr_free_any = 1'b0;
    for (int group = NumGroups - 1; group >= 0; group--) begin
      if (group_cfg_q[group].valid && (group_cfg_q[group].ipv6 == pfxmgr_group_ipv6)
          && (group_cfg_q[group].length == pfxmgr_group_length)) begin
        group_pfxmgr_found = GroupW'(group);
        group_pfxmgr_found_any = 1'b1;
      end
      if (!group_cfg_q[group].valid) begin
        group_pfxmgr_free = GroupW'(group);
        group_pfxmgr_free_any = 1'b1;
      end
    end
  end

  // CONFIGURATION AND COUNTS
  // A count changes in the cycle after its pulse, from a registered copy of
  // the group index, to keep the count adders off the widely used group
  // select. The next command starts later than that. A group is dropped when
  // its last prefix leaves.
  logic count_add_q, count_remove_q;
  logic [GroupIndexW-1:0] count_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_add_q <= 1'b0;
      count_remove_q <= 1'b0;
      count_index_q <= '0;
    end else begin
      count_add_q <= pfxmgr_group_add;
      count_remove_q <= pfxmgr_group_remove;
      if (pfxmgr_group_add || pfxmgr_group_remove) begin
        count_index_q <= sel_index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_cfg_q   <= '0;
      group_count_q <= '0;
    end else begin
      if (pfxmgr_group_open) begin
        group_cfg_q[group_pfxmgr_free[GroupIndexW-1:0]] <= '{
            valid: 1'b1,
            ipv6: pfxmgr_group_ipv6,
            length: pfxmgr_group_length
        };
      end
      if (count_add_q) begin
        group_count_q[count_index_q] <= group_count_q[count_index_q] + 1'b1;
      end else if (count_remove_q) begin
        group_count_q[count_index_q] <= group_count_q[count_index_q] - 1'b1;
        if (group_count_q[count_index_q] == GroupCountW'(1)) begin
          group_cfg_q[count_index_q].valid <= 1'b0;
        end
      end
    end
  end

  assign group_pfxmgr_cfg = group_cfg_q;

  // ANCESTOR
  // The longest hitting group that is shorter than the prefix. The hits and
  // labels come from the engine's response register, so the compare starts
  // from flops.
  logic [NumGroups-1:0] ancestor_hit, ancestor_win;

  always_comb begin
    group_pfxmgr_ancestor = '0;
    for (int group = 0; group < NumGroups; group++) begin
      ancestor_hit[group] = pfx_group_hit[group] && group_cfg_q[group].valid
          && (group_cfg_q[group].ipv6 == pfxmgr_group_ipv6)
          && (group_cfg_q[group].length < pfxmgr_group_length);
    end
    for (int group = 0; group < NumGroups; group++) begin
      ancestor_win[group] = ancestor_hit[group];
      for (int other = 0; other < NumGroups; other++) begin
        if ((other != group) && ancestor_hit[other]
            && (group_cfg_q[other].length > group_cfg_q[group].length)) begin
          ancestor_win[group] = 1'b0;
        end
      end
      group_pfxmgr_ancestor |= ancestor_win[group] ? pfx_group_label[group] : '0;
    end
  end

endmodule
