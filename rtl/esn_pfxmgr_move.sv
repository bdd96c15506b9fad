// Moves of a cuckoo path, from its free end back to the home bucket.
module esn_pfxmgr_move
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        pfxmgr_move_start,
    input  esn_pfx_row_t                pfxmgr_move_row,          // destination row
    input  logic          [BucketW-1:0] pfxmgr_move_bucket,       // destination bucket
    input  logic          [  SlotW-1:0] pfxmgr_move_slot,
    input  logic                        path_move_parent_table,
    input  logic          [BucketW-1:0] path_move_parent_bucket,
    input  logic          [  SlotW-1:0] path_move_node_slot,
    input  logic                        path_move_parent_root,
    input  esn_pfx_rsp_t                pfx_pfxmgr_rsp,
    input  logic                        update_pfxmgr_grant,
    input  logic                        label_pfxmgr_done,
    output esn_slot_req_t               move_pfxmgr_req,
    output logic                        move_pfxmgr_source_load,  // every cycle of the source read
    output logic                        move_pfxmgr_row_load,
    output esn_pfx_row_t                move_pfxmgr_row,
    output logic                        move_pfxmgr_own,
    output logic                        move_pfxmgr_reloc,
    output logic          [ LabelW-1:0] move_pfxmgr_moved,
    output logic                        move_pfxmgr_next,         // cursor to the parent
    output logic                        move_pfxmgr_done          // without next, path refused
);

  typedef enum logic [3:0] {
    MvIdle,
    MvReadReq,
    MvReadWait,
    MvOwnStart,
    MvOwnWait,
    MvWriteReq,
    MvWriteWait,
    MvRelocStart,
    MvRelocWait,
    MvNext,
    MvClear,
    MvRefuse
  } esn_move_state_e;

  esn_move_state_e state_q;
  logic [LabelW-1:0] moved_q;
  logic first_q;  // destination is the free end
  logic bad_q;    // moving entry read with bad parity

  logic rsp_read, rsp_write, read_load;
  esn_pfx_slot_t moving;

  assign rsp_read = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxRead);
  assign rsp_write = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxWrite);
  assign read_load = (state_q == MvReadWait) && rsp_read;
  assign moving = pfx_pfxmgr_rsp.row[path_move_parent_table][path_move_node_slot];

  // DESTINATION ROW
  // The moving entry goes in as stored, parity included. A refused move
  // zeroes the slot instead.
  always_comb begin
    move_pfxmgr_row = row_cleaned(pfxmgr_move_row);
    move_pfxmgr_row[pfxmgr_move_slot] = (state_q == MvClear) ? '0 : moving;
  end

  assign move_pfxmgr_row_load = read_load || (state_q == MvClear);

  // PARITY CHECK
  // Taken from the row register in the cycle after the read, so the parity
  // tree stays off the response path. The owner check that starts in that
  // cycle takes longer than one cycle, so the check costs no time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
    end else if (state_q == MvOwnStart) begin
      bad_q <= ^pfxmgr_move_row[pfxmgr_move_slot];
    end
  end

  // FIRST MOVE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else if (pfxmgr_move_start || (state_q == MvNext)) begin
      first_q <= pfxmgr_move_start;
    end
  end

  // SEQUENCE
  // Each move reads the source bucket, writes the destination with the entry
  // as stored, then points the label at it. The source slot keeps its copy
  // until the next move, or the new prefix, overwrites it.
  //
  // A moving entry that reads bad ends the path there, without a location
  // update. The destination slot still holds the copy that the move before
  // left, whose label now points one bucket further, so it is written back
  // as zeros. At the free end there is no such copy and nothing is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MvIdle;
    end else begin
      unique case (state_q)
        MvIdle: begin
          if (pfxmgr_move_start) begin
            state_q <= MvReadReq;
          end
        end

        MvReadReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MvReadWait;
          end
        end

        MvReadWait: begin
          if (rsp_read) begin
            state_q <= MvOwnStart;
          end
        end

        MvOwnStart: begin
          state_q <= MvOwnWait;
        end

        MvOwnWait: begin
          if (label_pfxmgr_done) begin
            if (!bad_q) begin
              state_q <= MvWriteReq;
            end else begin
              state_q <= first_q ? MvRefuse : MvClear;
            end
          end
        end

        MvClear: begin
          state_q <= MvWriteReq;
        end

        MvWriteReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MvWriteWait;
          end
        end

        MvWriteWait: begin
          if (rsp_write) begin
            state_q <= bad_q ? MvRefuse : MvRelocStart;
          end
        end

        MvRelocStart: begin
          state_q <= MvRelocWait;
        end

        MvRelocWait: begin
          if (label_pfxmgr_done) begin
            state_q <= MvNext;
          end
        end

        MvNext: begin
          state_q <= path_move_parent_root ? MvIdle : MvReadReq;
        end

        MvRefuse: begin
          state_q <= MvIdle;
        end

        default: begin
          state_q <= MvIdle;
        end
      endcase
    end
  end

  // MOVED LABEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= '0;
    end else if (read_load) begin
      moved_q <= moving.label;
    end
  end

  // SLOT REQUESTS
  always_comb begin
    unique case (state_q)
      MvReadReq: move_pfxmgr_req = slot_req(1'b1, UopPfxRead, SlotArgW'(path_move_parent_bucket));
      MvWriteReq: move_pfxmgr_req = slot_req(1'b1, UopPfxWrite, SlotArgW'(pfxmgr_move_bucket));
      default: move_pfxmgr_req = '0;
    endcase
  end

  // OUTPUTS
  assign move_pfxmgr_source_load = (state_q == MvReadWait);
  assign move_pfxmgr_own = (state_q == MvOwnStart);
  assign move_pfxmgr_reloc = (state_q == MvRelocStart);
  assign move_pfxmgr_moved = moved_q;
  assign move_pfxmgr_next = (state_q == MvNext);
  assign move_pfxmgr_done = ((state_q == MvNext) && path_move_parent_root)
      || (state_q == MvRefuse);

  // Only the read and write responses are used.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^pfx_pfxmgr_rsp;

endmodule
