// Spec agreement checks, rule-entry rebuild and label count of the update engine.
module esn_update_rebuild
  import esn_pkg::*;
  import esn_update_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // COMMAND
    input  logic                                        verify,  // entry read, scans restart
    input  logic                [            RuleW-1:0] cmd_rule,
    input  logic                [           LabelW-1:0] cmd_label,
    input  rule_entry_t                                 old_entry,
    // verilator lint_off UNUSEDSIGNAL
    // Only the derived codes are taken from these, and the room flags of the maps are not needed.
    input  rule_entry_t                                 new_entry,
    input  esn_pass_t                                   check_pass,
    input  esn_vmap_eth_sts_t                           vmap_update_eth_sts,
    input  esn_vmap_proto_sts_t                         vmap_update_proto_sts,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                        check_mac,
    input  logic                                        probe_done,
    input  logic                                        probe_engine,
    input  logic                                        probe_skipped,
    input  logic                [           LabelW-1:0] probe_label,
    input  logic                                        repair_member,
    input  logic                                        meta_check,  // repair metadata state
    output logic                                        meta_done,
    output logic                                        meta_ok,
    output logic                                        spec_differ,
    output logic                                        labels_differ,
    output logic                [         EthCodeW-1:0] derived_eth_code,
    output logic                [       ProtoCodeW-1:0] derived_proto_code,
    // COLUMN METADATA
    input  logic                                        block_scan,
    output logic                [           BlockW-1:0] scan_block,
    output logic                                        scan_block_last,
    output logic                [           BlockW-1:0] found_block,
    input  logic                                        prio_fetch,  // found block selected
    input  esn_col_info_t       [        BlockCols-1:0] resolve_update_block_info,
    input  logic                [        BlockCols-1:0] resolve_update_block_bad,
    output rule_entry_t                                 rebuild_entry,
    output logic                                        rebuild_accept,
    output logic                                        rebuild_meta_bad,
    // RULE TABLE COUNT
    input  logic                                        label_scan,
    input  logic                                        label_engine,
    // verilator lint_off UNUSEDSIGNAL
    input  rule_entry_t                                 rtab_rdata,  // valid flag and labels
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                        rtab_error,
    output logic                                        scan_read,
    output logic                [            RuleW-1:0] scan_rule,
    output logic                                        scan_last,
    output logic                                        scan_error,
    output logic                [        RefCountW-1:0] label_count
);

  // PROBED LABELS
  logic [NumEngines-1:0][LabelW-1:0] probe_label_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_label_q <= '0;
    end else if (probe_done) begin
      probe_label_q[probe_engine] <= probe_skipped ? '0 : probe_label;
    end
  end

  // SPEC AGREEMENT
  // verilator lint_off UNUSEDSIGNAL
  esn_col_info_t meta_info;  // the priority is not checked
  // verilator lint_on UNUSEDSIGNAL

  assign meta_info = resolve_update_block_info[old_entry.column[BlockColW-1:0]];

  // The block address is registered by the engine and the compare is
  // registered here, so the answer is taken in the third cycle of the state.
  logic [1:0] meta_wait_q;
  logic       meta_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_wait_q <= '0;
      meta_ok_q   <= 1'b0;
    end else begin
      meta_ok_q <= repair_member && meta_info.valid && (meta_info.rule == cmd_rule);
      if (!meta_check) begin
        meta_wait_q <= '0;
      end else if (!meta_done) begin
        meta_wait_q <= meta_wait_q + 1'b1;
      end
    end
  end

  assign meta_done = meta_check && (meta_wait_q == 2'd2);
  assign meta_ok   = meta_ok_q;

  assign spec_differ = (check_pass.eth_any != old_entry.eth_any) ||
      (!check_pass.eth_any &&
       !(vmap_update_eth_sts.hit && (vmap_update_eth_sts.code == old_entry.eth_code))) ||
      (check_pass.proto_any != old_entry.proto_any) ||
      (!check_pass.proto_any &&
       !(vmap_update_proto_sts.hit && (vmap_update_proto_sts.code == old_entry.proto_code))) ||
      (check_mac != old_entry.mac);
  assign labels_differ = probe_label_q != old_entry.label;

  assign derived_eth_code = (check_pass.eth_any || !vmap_update_eth_sts.hit) ? '0 :
      vmap_update_eth_sts.code;
  assign derived_proto_code = (check_pass.proto_any || !vmap_update_proto_sts.hit) ? '0 :
      vmap_update_proto_sts.code;

  // RULE COLUMN SCAN
  // The rule's column is found by reading the column metadata one block per
  // cycle; the lowest committed column naming the rule is taken. A block is
  // compared in the cycle after its address is issued and searched in the
  // cycle after that. The priority of the column found is read afterwards,
  // while the engine selects that column's block.
  // The metadata parity of the column found is kept, and so is that of the
  // column the stored entry names, because a bad bit in a rule index can
  // hide the rule's column from the compare.
  function automatic logic [BlockColW-1:0] lowest_index(input logic [BlockCols-1:0] bits);
    logic [BlockCols-1:0]                found;
    logic [BlockCols-1:0][BlockColW-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < BlockColW; level++) begin
      for (int node = 0; node < (BlockCols >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] :
            (index[2*node+1] | (BlockColW'(1) << level));
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return index[0];
  endfunction

  logic                 old_error_q;
  logic [   BlockW-1:0] scan_block_q;
  logic                 check_valid_q;
  logic [   BlockW-1:0] check_block_q;
  logic                 hit_valid_q;
  logic [   BlockW-1:0] hit_block_q;
  logic [BlockCols-1:0] hit_q;
  logic [BlockCols-1:0] bad_q;
  logic                 found_q;
  logic                 found_bad_q;
  logic                 stored_bad_q;
  logic [   BlockW-1:0] stored_block;
  logic [BlockColW-1:0] hit_index;
  logic [     ColW-1:0] found_column_q;
  logic [    PrioW-1:0] found_prio_q;
  logic [BlockCols-1:0] column_hit;
  // verilator lint_off UNUSEDSIGNAL
  esn_col_info_t        found_info;  // only the priority is taken
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int column = 0; column < BlockCols; column++) begin
      column_hit[column] = resolve_update_block_info[column].valid &&
          (resolve_update_block_info[column].rule == cmd_rule);
    end
  end

  assign found_info = resolve_update_block_info[found_column_q[BlockColW-1:0]];
  assign hit_index = lowest_index(hit_q);
  assign stored_block = BlockW'(old_entry.column >> BlockColW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_error_q    <= 1'b0;
      scan_block_q   <= '0;
      check_valid_q  <= 1'b0;
      check_block_q  <= '0;
      hit_valid_q    <= 1'b0;
      hit_block_q    <= '0;
      hit_q          <= '0;
      bad_q          <= '0;
      found_q        <= 1'b0;
      found_bad_q    <= 1'b0;
      stored_bad_q   <= 1'b0;
      found_column_q <= '0;
      found_prio_q   <= '0;
    end else if (verify) begin
      old_error_q   <= rtab_error;
      scan_block_q  <= '0;
      check_valid_q <= 1'b0;
      hit_valid_q   <= 1'b0;
      found_q       <= 1'b0;
      found_bad_q   <= 1'b0;
      stored_bad_q  <= 1'b0;
    end else begin
      check_valid_q <= block_scan;
      hit_valid_q   <= check_valid_q;
      if (block_scan) begin
        scan_block_q  <= scan_block_q + 1'b1;
        check_block_q <= scan_block_q;
        hit_block_q   <= check_block_q;
        hit_q         <= column_hit;
        bad_q         <= resolve_update_block_bad;
      end
      if (block_scan && hit_valid_q && (|hit_q) && !found_q) begin
        found_q        <= 1'b1;
        found_bad_q    <= bad_q[hit_index];
        found_column_q <= ColW'({hit_block_q, hit_index});
      end
      if (block_scan && hit_valid_q && old_entry.valid && (hit_block_q == stored_block)) begin
        stored_bad_q <= bad_q[old_entry.column[BlockColW-1:0]];
      end
      if (prio_fetch) begin
        found_prio_q <= found_info.prio;
      end
    end
  end

  assign scan_block = scan_block_q;
  assign scan_block_last = hit_valid_q && (hit_block_q == BlockW'(NumBlocks - 1));
  assign found_block = BlockW'(found_column_q >> BlockColW);

  // REBUILT ENTRY
  logic [$bits(rule_entry_t)-1:0] rebuild_diff;

  always_comb begin
    rebuild_entry = '0;
    if (found_q) begin
      rebuild_entry.valid      = 1'b1;
      rebuild_entry.column     = found_column_q;
      rebuild_entry.label      = probe_label_q;
      rebuild_entry.eth_code   = new_entry.eth_code;
      rebuild_entry.eth_any    = new_entry.eth_any;
      rebuild_entry.proto_code = new_entry.proto_code;
      rebuild_entry.proto_any  = new_entry.proto_any;
      rebuild_entry.prio       = found_prio_q;
      rebuild_entry.mac        = check_mac;
    end
  end

  // The stored parity bit differs from fresh parity exactly when the entry
  // reads bad, so one differing bit in all means a bad read and at most one
  // differing data bit.
  assign rebuild_diff = rebuild_entry ^ old_entry;
  assign rebuild_meta_bad = found_bad_q || stored_bad_q;
  assign rebuild_accept = old_error_q && at_most_one(FlagTreeW'(rebuild_diff)) && !rebuild_meta_bad;

  // LABEL COUNT
  // The rule table is read one entry per cycle; each entry is checked in the
  // cycle after its read.
  logic [      RuleW:0] scan_index_q;
  logic                 scan_pending_q;
  logic                 scan_error_q;
  logic [RefCountW-1:0] label_count_q;

  assign scan_read = label_scan && (scan_index_q < (RuleW + 1)'(NumRules));
  assign scan_rule = scan_index_q[RuleW-1:0];
  assign scan_last = (scan_index_q == (RuleW + 1)'(NumRules)) && !scan_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index_q   <= '0;
      scan_pending_q <= 1'b0;
      scan_error_q   <= 1'b0;
      label_count_q  <= '0;
    end else if (verify) begin
      scan_index_q   <= '0;
      scan_pending_q <= 1'b0;
      scan_error_q   <= 1'b0;
      label_count_q  <= '0;
    end else if (label_scan) begin
      scan_pending_q <= scan_read;
      if (scan_read) begin
        scan_index_q <= scan_index_q + 1'b1;
      end
      if (scan_pending_q) begin
        if (rtab_error) begin
          scan_error_q <= 1'b1;
        end else if (rtab_rdata.valid && (rtab_rdata.label[label_engine] == cmd_label)) begin
          label_count_q <= label_count_q + 1'b1;
        end
      end
    end
  end

  assign scan_error  = scan_error_q;
  assign label_count = label_count_q;

endmodule
