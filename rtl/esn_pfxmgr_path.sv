// Breadth-first search for a cuckoo path in the buckets of one group.
module esn_pfxmgr_path
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             pfxmgr_path_root,        // probe response in row
    input  logic                             pfxmgr_path_start,
    input  logic                             pfxmgr_path_load,        // read response in row
    input  logic                             pfxmgr_path_back,        // cursor to its parent
    input  logic         [1:0][BucketW-1:0]  pfxmgr_path_bucket,      // probe buckets
    input  esn_pfx_row_t [1:0]               pfxmgr_path_row,
    output logic                             path_pfxmgr_read,        // node read wanted
    output logic                             path_pfxmgr_read_table,
    output logic         [BucketW-1:0]       path_pfxmgr_read_bucket,
    output logic                             path_pfxmgr_done,
    output logic                             path_pfxmgr_found,
    output logic         [  SlotW-1:0]       path_pfxmgr_free_slot,
    output logic                             path_pfxmgr_node_table,  // node at the cursor
    output logic         [BucketW-1:0]       path_pfxmgr_node_bucket,
    output logic         [  SlotW-1:0]       path_pfxmgr_node_slot,   // its entry's slot in the parent
    output logic                             path_pfxmgr_parent_table,
    output logic         [BucketW-1:0]       path_pfxmgr_parent_bucket,
    output logic                             path_pfxmgr_parent_root
);

  // Nodes 0 and 1 are the two home buckets, which the probe has read. Every
  // other node costs one bucket read, so the tree is capped at the read
  // bound plus two.
  localparam int unsigned MaxReads = 16;
  localparam int unsigned MaxNodes = MaxReads + 2;
  localparam int unsigned NodeW = $clog2(MaxNodes + 1);
  localparam int unsigned RootEntries = 2 * SlotsPerBucket;
  localparam int unsigned WalkW = $clog2(RootEntries);

  typedef enum logic [2:0] {
    PaIdle,
    PaExpand,
    PaRead,
    PaJudge,
    PaDone
  } esn_path_state_e;

  typedef struct packed {
    logic               table_sel;
    logic [BucketW-1:0] bucket;
    logic [NodeW-1:0]   parent;
    logic [SlotW-1:0]   slot;     // slot of the moving entry in the parent
  } esn_path_node_t;

  esn_path_state_e state_q;

  // A node index has spare codes above the last node, which read as node 0.
  function automatic esn_path_node_t node_at(input esn_path_node_t [MaxNodes-1:0] nodes,
                                             input logic [NodeW-1:0] index);
    esn_path_node_t result;
    result = '0;
    for (int node = 0; node < MaxNodes; node++) begin
      if (index == NodeW'(node)) begin
        result = nodes[node];
      end
    end
    return result;
  endfunction

  // ENTRY SUMMARY
  // An entry moves only with a nonzero label and good parity, and a slot is
  // free only with label 0 and good parity. Each entry's other bucket is
  // hashed as the row arrives, so the walk below only compares.
  logic [RootEntries-1:0] entry_movable_q;
  logic [RootEntries-1:0][BucketW-1:0] entry_other_q;
  logic [SlotsPerBucket-1:0] entry_free_q;
  logic [RootEntries-1:0] root_movable, load_movable_wide;
  logic [RootEntries-1:0][BucketW-1:0] root_other, load_other_wide;
  logic [SlotsPerBucket-1:0] load_free;
  esn_pfx_row_t load_row;

  esn_path_node_t [MaxNodes-1:0] node_q;
  logic [NodeW-1:0] count_q, read_q, base_q, cursor_q;
  logic [WalkW-1:0] walk_q, walk_last_q;
  logic found_q;
  logic expand_table_q;  // table of the entries being walked, entries 4 to 7 of the roots in table 1
  logic [SlotW-1:0] free_slot_q;

  always_comb begin
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        esn_pfx_slot_t entry;
        entry = pfxmgr_path_row[table_sel][slot];
        root_movable[table_sel*SlotsPerBucket+slot] = (entry.label != '0) && !(^entry);
        root_other[table_sel*SlotsPerBucket+slot] = pfx_hash(entry.prefix, !1'(table_sel));
      end
    end
  end

  // The read pointer reaches MaxNodes only when the queue is empty.
  logic read_table;
  logic [BucketW-1:0] read_bucket;

  assign read_table  = node_at(node_q, read_q).table_sel;
  assign read_bucket = node_at(node_q, read_q).bucket;
  assign load_row = pfxmgr_path_row[read_table];

  always_comb begin
    load_movable_wide = '0;
    load_other_wide = '0;
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      load_free[slot] = (load_row[slot].label == '0) && !(^load_row[slot]);
      load_movable_wide[slot] = (load_row[slot].label != '0) && !(^load_row[slot]);
      load_other_wide[slot] = pfx_hash(load_row[slot].prefix, !read_table);
    end
  end

  // WALK CANDIDATE
  logic [NodeW-1:0] walk_parent;
  esn_path_node_t walk_node;
  logic walk_seen, walk_add;

  assign walk_parent = base_q + NodeW'(walk_q >> SlotW);

  always_comb begin
    walk_node = '{
        table_sel: !(expand_table_q ^ walk_q[SlotW]),
        bucket: entry_other_q[walk_q],
        parent: walk_parent,
        slot: walk_q[SlotW-1:0]
    };
    walk_seen = 1'b0;
    for (int node = 0; node < MaxNodes; node++) begin
      if ((NodeW'(node) < count_q) && (node_q[node].table_sel == walk_node.table_sel)
          && (node_q[node].bucket == walk_node.bucket)) begin
        walk_seen = 1'b1;
      end
    end
    walk_add = entry_movable_q[walk_q] && !walk_seen && (count_q < NodeW'(MaxNodes));
  end

  // FIRST FREE SLOT
  logic [SlotW-1:0] first_free;

  always_comb begin
    first_free = '0;
    for (int slot = SlotsPerBucket - 1; slot >= 0; slot--) begin
      if (entry_free_q[slot]) begin
        first_free = SlotW'(slot);
      end
    end
  end

  // CURSOR
  esn_path_node_t cursor_node;
  logic parent_table;
  logic [BucketW-1:0] parent_bucket;

  assign cursor_node   = node_at(node_q, cursor_q);
  assign parent_table  = node_at(node_q, cursor_node.parent).table_sel;
  assign parent_bucket = node_at(node_q, cursor_node.parent).bucket;

  // SEARCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PaIdle;
      entry_movable_q <= '0;
      entry_other_q <= '0;
      entry_free_q <= '0;
      node_q <= '0;
      count_q <= '0;
      read_q <= '0;
      base_q <= '0;
      cursor_q <= '0;
      walk_q <= '0;
      walk_last_q <= '0;
      found_q <= 1'b0;
      expand_table_q <= 1'b0;
      free_slot_q <= '0;
    end else begin
      if (pfxmgr_path_root) begin
        entry_movable_q <= root_movable;
        entry_other_q <= root_other;
        node_q[0] <= '{table_sel: 1'b0, bucket: pfxmgr_path_bucket[0], parent: '0, slot: '0};
        node_q[1] <= '{table_sel: 1'b1, bucket: pfxmgr_path_bucket[1], parent: '0, slot: '0};
      end

      unique case (state_q)
        PaIdle, PaDone: begin
          if (pfxmgr_path_start) begin
            count_q <= NodeW'(2);
            read_q <= NodeW'(2);
            base_q <= '0;
            walk_q <= '0;
            walk_last_q <= WalkW'(RootEntries - 1);
            expand_table_q <= 1'b0;
            found_q <= 1'b0;
            state_q <= PaExpand;
          end else if (pfxmgr_path_back) begin
            cursor_q <= cursor_node.parent;
          end
        end

        PaExpand: begin
          if (walk_add) begin
            node_q[count_q[NodeW-1:0]] <= walk_node;
            count_q <= count_q + 1'b1;
          end
          walk_q <= walk_q + 1'b1;
          if (walk_q == walk_last_q) begin
            state_q <= PaRead;
          end
        end

        PaRead: begin
          if (read_q == count_q) begin
            state_q <= PaDone;
          end else if (pfxmgr_path_load) begin
            entry_movable_q <= load_movable_wide;
            entry_other_q <= load_other_wide;
            entry_free_q <= load_free;
            state_q <= PaJudge;
          end
        end

        PaJudge: begin
          if (|entry_free_q) begin
            found_q <= 1'b1;
            free_slot_q <= first_free;
            cursor_q <= read_q;
            state_q <= PaDone;
          end else begin
            base_q <= read_q;
            expand_table_q <= read_table;
            read_q <= read_q + 1'b1;
            walk_q <= '0;
            walk_last_q <= WalkW'(SlotsPerBucket - 1);
            state_q <= PaExpand;
          end
        end

        default: begin
          state_q <= PaIdle;
        end
      endcase
    end
  end

  // OUTPUTS

  assign path_pfxmgr_read = (state_q == PaRead) && (read_q != count_q);
  assign path_pfxmgr_read_table = read_table;
  assign path_pfxmgr_read_bucket = read_bucket;
  assign path_pfxmgr_done = (state_q == PaDone);
  assign path_pfxmgr_found = found_q;
  assign path_pfxmgr_free_slot = free_slot_q;
  assign path_pfxmgr_node_table = cursor_node.table_sel;
  assign path_pfxmgr_node_bucket = cursor_node.bucket;
  assign path_pfxmgr_node_slot = cursor_node.slot;
  assign path_pfxmgr_parent_table = parent_table;
  assign path_pfxmgr_parent_bucket = parent_bucket;
  assign path_pfxmgr_parent_root = (cursor_node.parent < NodeW'(2));

endmodule
