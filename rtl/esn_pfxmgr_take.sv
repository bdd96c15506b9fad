// Row register of one prefix manager, with the path search, moves and placement that fill it.
module esn_pfxmgr_take
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pfxmgr_take_search,  // search start
    input logic pfxmgr_take_load,  // search read response in
    input logic pfxmgr_take_move,  // move start
    input logic pfxmgr_take_place,  // placement start
    input logic pfxmgr_take_probe_wait,
    input logic pfxmgr_take_rebuild,  // probe for a rebuild
    input logic pfxmgr_take_decide_row,  // home row of table 1
    input logic pfxmgr_take_room,
    input logic [BucketW-1:0] pfxmgr_take_bucket,
    input logic [SlotW-1:0] pfxmgr_take_slot,
    input logic [GroupW-1:0] pfxmgr_take_group,
    input logic [AddrW-1:0] pfxmgr_take_prefix,
    input logic [LabelW-1:0] pfxmgr_take_label,
    input logic [LabelW-1:0] pfxmgr_take_ancestor,
    input logic pfxmgr_take_row_write_s5,
    input logic pfxmgr_take_write_s4,
    input esn_pfx_rsp_t pfx_pfxmgr_rsp,
    input logic update_pfxmgr_grant,
    input logic label_pfxmgr_own,
    input logic label_pfxmgr_done,
    input logic [SlotsPerBucket-1:0] label_pfxmgr_clear,
    input logic release_take_row_load,
    input esn_pfx_row_t release_take_row,
    output esn_pfx_row_t take_pfxmgr_row,
    output esn_slot_req_t take_pfxmgr_req,
    output logic take_pfxmgr_search_done,
    output logic take_pfxmgr_found,
    output logic take_pfxmgr_table,  // next destination
    output logic [BucketW-1:0] take_pfxmgr_bucket,
    output logic [SlotW-1:0] take_pfxmgr_slot,
    output logic take_pfxmgr_fill,
    output esn_pfx_stash_t take_pfxmgr_stash_data,
    output logic take_pfxmgr_own,
    output logic take_pfxmgr_reloc,
    output logic [LabelW-1:0] take_pfxmgr_moved,
    output logic take_pfxmgr_next,
    output logic take_pfxmgr_move_done,
    output logic take_pfxmgr_place_done
);

  // PROBE RESPONSE
  logic probe_root, probe_row;

  assign probe_root = pfxmgr_take_probe_wait && pfx_pfxmgr_rsp.valid
      && (pfx_pfxmgr_rsp.uop == UopPfxProbe);
  assign probe_row = probe_root && !pfxmgr_take_rebuild;

  // PATH SEARCH
  logic path_read, path_read_table;
  logic [BucketW-1:0] path_read_bucket;
  logic [  SlotW-1:0] path_free_slot;
  logic path_node_table, path_parent_table, path_parent_root;
  logic [BucketW-1:0] path_node_bucket, path_parent_bucket;
  logic [SlotW-1:0] path_node_slot;

  esn_pfxmgr_path u_path (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pfxmgr_path_root         (probe_root),
      .pfxmgr_path_start        (pfxmgr_take_search),
      .pfxmgr_path_load         (pfxmgr_take_load),
      .pfxmgr_path_back         (take_pfxmgr_next),
      .pfxmgr_path_bucket       (pfx_pfxmgr_rsp.bucket),
      .pfxmgr_path_row          (pfx_pfxmgr_rsp.row),
      .path_pfxmgr_read         (path_read),
      .path_pfxmgr_read_table   (path_read_table),
      .path_pfxmgr_read_bucket  (path_read_bucket),
      .path_pfxmgr_done         (take_pfxmgr_search_done),
      .path_pfxmgr_found        (take_pfxmgr_found),
      .path_pfxmgr_free_slot    (path_free_slot),
      .path_pfxmgr_node_table   (path_node_table),
      .path_pfxmgr_node_bucket  (path_node_bucket),
      .path_pfxmgr_node_slot    (path_node_slot),
      .path_pfxmgr_parent_table (path_parent_table),
      .path_pfxmgr_parent_bucket(path_parent_bucket),
      .path_pfxmgr_parent_root  (path_parent_root)
  );

  // The free end of the path first, then the parent of each move.
  assign take_pfxmgr_table  = take_pfxmgr_next ? path_parent_table : path_node_table;
  assign take_pfxmgr_bucket = take_pfxmgr_next ? path_parent_bucket : path_node_bucket;
  assign take_pfxmgr_slot   = take_pfxmgr_next ? path_node_slot : path_free_slot;

  // PATH MOVES
  logic move_source_load, move_row_load, move_own;
  esn_slot_req_t move_req;
  esn_pfx_row_t  move_row;

  esn_pfxmgr_move u_move (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pfxmgr_move_start      (pfxmgr_take_move),
      .pfxmgr_move_row        (take_pfxmgr_row),
      .pfxmgr_move_bucket     (pfxmgr_take_bucket),
      .pfxmgr_move_slot       (pfxmgr_take_slot),
      .path_move_parent_table (path_parent_table),
      .path_move_parent_bucket(path_parent_bucket),
      .path_move_node_slot    (path_node_slot),
      .path_move_parent_root  (path_parent_root),
      .pfx_pfxmgr_rsp         (pfx_pfxmgr_rsp),
      .update_pfxmgr_grant    (update_pfxmgr_grant),
      .label_pfxmgr_done      (label_pfxmgr_done),
      .move_pfxmgr_req        (move_req),
      .move_pfxmgr_source_load(move_source_load),
      .move_pfxmgr_row_load   (move_row_load),
      .move_pfxmgr_row        (move_row),
      .move_pfxmgr_own        (move_own),
      .move_pfxmgr_reloc      (take_pfxmgr_reloc),
      .move_pfxmgr_moved      (take_pfxmgr_moved),
      .move_pfxmgr_next       (take_pfxmgr_next),
      .move_pfxmgr_done       (take_pfxmgr_move_done)
  );

  // PLACEMENT WRITE-BACK
  logic place_own;
  esn_slot_req_t place_req;
  esn_pfx_row_t place_row;

  esn_pfxmgr_place u_place (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pfxmgr_place_start       (pfxmgr_take_place),
      .pfxmgr_place_room        (pfxmgr_take_room),
      .pfxmgr_place_row         (take_pfxmgr_row),
      .pfxmgr_place_bucket      (pfxmgr_take_bucket),
      .pfxmgr_place_slot        (pfxmgr_take_slot),
      .pfxmgr_place_group       (pfxmgr_take_group),
      .pfxmgr_place_prefix      (pfxmgr_take_prefix),
      .pfxmgr_place_label       (pfxmgr_take_label),
      .pfxmgr_place_ancestor    (pfxmgr_take_ancestor),
      .pfxmgr_place_row_write_s5(pfxmgr_take_row_write_s5),
      .pfxmgr_place_write_s4    (pfxmgr_take_write_s4),
      .pfx_pfxmgr_rsp           (pfx_pfxmgr_rsp),
      .update_pfxmgr_grant      (update_pfxmgr_grant),
      .label_pfxmgr_done        (label_pfxmgr_done),
      .place_pfxmgr_req         (place_req),
      .place_pfxmgr_fill        (take_pfxmgr_fill),
      .place_pfxmgr_row         (place_row),
      .place_pfxmgr_stash_data  (take_pfxmgr_stash_data),
      .place_pfxmgr_own         (place_own),
      .place_pfxmgr_done        (take_pfxmgr_place_done)
  );

  // Only one of the three sequences runs at a time, and an idle one asks for
  // nothing. The manager takes the search request only while it waits for it.
  assign take_pfxmgr_req = (path_read ? slot_req(
      1'b1, UopPfxRead, SlotArgW'(path_read_bucket)
  ) : '0) | move_req | place_req;
  assign take_pfxmgr_own = move_own || place_own;

  // SOURCE ROW
  // Loaded in every cycle of the two waits, not only with the response, so
  // the response decode stays off the load enable of these 552 flops. Nothing
  // reads the register during the waits.
  esn_pfx_row_t source_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_row_q <= '0;
    end else if (pfxmgr_take_probe_wait) begin
      source_row_q <= pfx_pfxmgr_rsp.row[1];
    end else if (move_source_load) begin
      source_row_q <= pfx_pfxmgr_rsp.row[path_parent_table];
    end
  end

  // ROW REGISTER
  // Each sequence offers its next row with its own load, and the owner
  // check's clears apply to whichever sequence started it.
  logic own_busy_q, own_clear, row_load;
  esn_pfx_row_t own_row, row_next, row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_busy_q <= 1'b0;
    end else if (label_pfxmgr_own || label_pfxmgr_done) begin
      own_busy_q <= label_pfxmgr_own;
    end
  end

  assign own_clear = own_busy_q && label_pfxmgr_done;
  assign row_load = probe_row || pfxmgr_take_decide_row || pfxmgr_take_load
      || move_row_load || take_pfxmgr_next || take_pfxmgr_fill || release_take_row_load
      || own_clear;

  always_comb begin
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      own_row[slot] = label_pfxmgr_clear[slot] ? '0 : row_q[slot];
    end
  end

  always_comb begin
    row_next = probe_row ? pfx_pfxmgr_rsp.row[0] : '0;
    row_next |= (pfxmgr_take_decide_row || take_pfxmgr_next) ? source_row_q : '0;
    row_next |= pfxmgr_take_load ? pfx_pfxmgr_rsp.row[path_read_table] : '0;
    row_next |= move_row_load ? move_row : '0;
    row_next |= take_pfxmgr_fill ? place_row : '0;
    row_next |= release_take_row_load ? release_take_row : '0;
    row_next |= own_clear ? own_row : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (row_load) begin
      row_q <= row_next;
    end
  end

  assign take_pfxmgr_row = row_q;

endmodule
