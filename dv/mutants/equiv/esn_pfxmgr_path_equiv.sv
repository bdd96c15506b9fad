// Equivalence harness for a mutant of esn_pfxmgr_path: same inputs, same outputs from reset on.
module esn_pfxmgr_path_equiv
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pfxmgr_path_root,
    input logic                            pfxmgr_path_start,
    input logic                            pfxmgr_path_load,
    input logic                            pfxmgr_path_back,
    input logic        [1:0][BucketW-1:0]  pfxmgr_path_bucket,
    input esn_pfx_row_t [1:0]              pfxmgr_path_row
);

  typedef struct packed {
    logic               read;
    logic               read_table;
    logic [BucketW-1:0] read_bucket;
    logic               done;
    logic               found;
    logic [SlotW-1:0]   free_slot;
    logic               node_table;
    logic [BucketW-1:0] node_bucket;
    logic [SlotW-1:0]   node_slot;
    logic               parent_table;
    logic [BucketW-1:0] parent_bucket;
    logic               parent_root;
  } path_outputs_t;

  path_outputs_t gold_out;
  path_outputs_t gate_out;

  esn_pfxmgr_path_gold u_gold (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pfxmgr_path_root          (pfxmgr_path_root),
      .pfxmgr_path_start         (pfxmgr_path_start),
      .pfxmgr_path_load          (pfxmgr_path_load),
      .pfxmgr_path_back          (pfxmgr_path_back),
      .pfxmgr_path_bucket        (pfxmgr_path_bucket),
      .pfxmgr_path_row           (pfxmgr_path_row),
      .path_pfxmgr_read          (gold_out.read),
      .path_pfxmgr_read_table    (gold_out.read_table),
      .path_pfxmgr_read_bucket   (gold_out.read_bucket),
      .path_pfxmgr_done          (gold_out.done),
      .path_pfxmgr_found         (gold_out.found),
      .path_pfxmgr_free_slot     (gold_out.free_slot),
      .path_pfxmgr_node_table    (gold_out.node_table),
      .path_pfxmgr_node_bucket   (gold_out.node_bucket),
      .path_pfxmgr_node_slot     (gold_out.node_slot),
      .path_pfxmgr_parent_table  (gold_out.parent_table),
      .path_pfxmgr_parent_bucket (gold_out.parent_bucket),
      .path_pfxmgr_parent_root   (gold_out.parent_root)
  );

  esn_pfxmgr_path_gate u_gate (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pfxmgr_path_root          (pfxmgr_path_root),
      .pfxmgr_path_start         (pfxmgr_path_start),
      .pfxmgr_path_load          (pfxmgr_path_load),
      .pfxmgr_path_back          (pfxmgr_path_back),
      .pfxmgr_path_bucket        (pfxmgr_path_bucket),
      .pfxmgr_path_row           (pfxmgr_path_row),
      .path_pfxmgr_read          (gate_out.read),
      .path_pfxmgr_read_table    (gate_out.read_table),
      .path_pfxmgr_read_bucket   (gate_out.read_bucket),
      .path_pfxmgr_done          (gate_out.done),
      .path_pfxmgr_found         (gate_out.found),
      .path_pfxmgr_free_slot     (gate_out.free_slot),
      .path_pfxmgr_node_table    (gate_out.node_table),
      .path_pfxmgr_node_bucket   (gate_out.node_bucket),
      .path_pfxmgr_node_slot     (gate_out.node_slot),
      .path_pfxmgr_parent_table  (gate_out.parent_table),
      .path_pfxmgr_parent_bucket (gate_out.parent_bucket),
      .path_pfxmgr_parent_root   (gate_out.parent_root)
  );

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // SAME OUTPUTS
  always_comb begin
    if (started_q) assert (gold_out == gate_out);
  end

  // SAME STATE
  localparam logic [2:0] PathIdle = 3'd0;  // first state of the search, by declaration order

  // Every register but the mutated one matches, and that one only differs
  // while the search is idle. These carry the induction.
  always_comb begin
    if (started_q) begin
      assert (u_gold.state_q == u_gate.state_q);
      assert (u_gold.entry_movable_q == u_gate.entry_movable_q);
      assert (u_gold.entry_other_q == u_gate.entry_other_q);
      assert (u_gold.entry_free_q == u_gate.entry_free_q);
      assert (u_gold.node_q == u_gate.node_q);
      assert (u_gold.count_q == u_gate.count_q);
      assert (u_gold.read_q == u_gate.read_q);
      assert (u_gold.base_q == u_gate.base_q);
      assert (u_gold.cursor_q == u_gate.cursor_q);
      assert (u_gold.walk_q == u_gate.walk_q);
      assert (u_gold.walk_last_q == u_gate.walk_last_q);
      assert (u_gold.found_q == u_gate.found_q);
      assert (u_gold.free_slot_q == u_gate.free_slot_q);
      assert ((u_gold.expand_table_q == u_gate.expand_table_q) || (u_gold.state_q == PathIdle));
    end
  end

endmodule
