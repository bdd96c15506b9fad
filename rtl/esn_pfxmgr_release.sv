// Release sequence of one prefix manager.
module esn_pfxmgr_release
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pfxmgr_release_start,
    input logic pfxmgr_release_check,  // label check only
    input esn_pfx_row_t pfxmgr_release_row,
    input logic [GroupW-1:0] pfxmgr_release_group,
    input logic [StashDepth-1:0] pfxmgr_release_stash_used,
    input logic pfxmgr_release_write_s4,
    input esn_pfx_rsp_t pfx_pfxmgr_rsp,
    input logic update_pfxmgr_grant,
    input logic [1:0][SlotsPerBucket-1:0] probe_pfxmgr_free,
    input esn_pfx_label_t label_pfxmgr_rdata,
    input logic label_pfxmgr_done,
    output logic release_pfxmgr_done,
    output esn_status_e release_pfxmgr_status,
    output esn_slot_req_t release_pfxmgr_req,
    output logic release_pfxmgr_group_load,  // group of the label's location
    output logic release_pfxmgr_table,
    output logic [BucketW-1:0] release_pfxmgr_bucket,
    output logic [SlotW-1:0] release_pfxmgr_slot,
    output logic release_pfxmgr_stash,  // write goes to the stash
    output logic [StashW-1:0] release_pfxmgr_entry,
    output logic release_pfxmgr_row_load,
    output esn_pfx_row_t release_pfxmgr_row,
    output logic release_pfxmgr_label_ce,
    output logic release_pfxmgr_label_we,
    output esn_pfx_label_t release_pfxmgr_label_wdata,
    output logic release_pfxmgr_own,
    output logic release_pfxmgr_move,
    output logic [LabelW-1:0] release_pfxmgr_moved,
    output logic release_pfxmgr_stash_free,
    output logic release_pfxmgr_give  // label and group
);

  typedef enum logic [3:0] {
    RlIdle,
    RlLabelRead,
    RlLabelCheck,
    RlLabelWrite,
    RlBucketReq,
    RlBucketWait,
    RlStashPick,
    RlOwnStart,
    RlOwnWait,
    RlEntryReq,
    RlEntryWait,
    RlDrain,
    RlRelocStart,
    RlRelocWait,
    RlClearReq,
    RlClearWait
  } esn_release_state_e;

  esn_release_state_e state_q;
  logic table_q;
  logic [BucketW-1:0] bucket_q;
  logic [SlotW-1:0] slot_q;
  logic in_stash_q;
  logic [StashW-1:0] entry_q;
  logic reloc_q;
  logic [LabelW-1:0] moved_q;
  logic [StashDepth-1:0] movable_q;
  esn_pfx_label_t wdata_q;
  esn_status_e status_q;
  logic done_q;

  logic rsp_read, rsp_write;

  assign rsp_read  = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxRead);
  assign rsp_write = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxWrite);

  // STASH RE-PLACEMENT
  // A used stash entry of the group with good parity whose bucket in the
  // freed slot's table is the freed slot's bucket can move back. The flags
  // are registered while the bucket read is out, and the lowest flagged entry
  // is picked from the register, so the hash and the pick fall in different
  // cycles.
  logic [StashDepth-1:0] movable;
  logic [StashDepth-1:0] pick;
  esn_pfx_stash_t pick_entry;
  logic [StashW-1:0] pick_index;

  always_comb begin
    for (int entry = 0; entry < StashDepth; entry++) begin
      movable[entry] = pfxmgr_release_stash_used[entry]
          && (pfx_pfxmgr_rsp.stash[entry].group == pfxmgr_release_group)
          && (pfx_pfxmgr_rsp.stash[entry].label != '0) && !(^pfx_pfxmgr_rsp.stash[entry])
          && (pfx_hash(pfx_pfxmgr_rsp.stash[entry].prefix, table_q) == bucket_q);
    end
  end

  always_comb begin
    logic movable_below;
    movable_below = 1'b0;
    pick_entry = '0;
    pick_index = '0;
    for (int entry = 0; entry < StashDepth; entry++) begin
      pick[entry]   = movable_q[entry] && !movable_below;
      movable_below = movable_below || movable_q[entry];
      if (pick[entry]) begin
        pick_entry = pick_entry | pfx_pfxmgr_rsp.stash[entry];
        pick_index = pick_index | StashW'(entry);
      end
    end
  end

  // COUNT DOWN
  // The parity bit flips by the parity of the bits the write changes, as in a
  // location update, so an entry that read bad stays bad for a rebuild.
  localparam int unsigned EntryW = $bits(esn_pfx_label_t);

  logic rdata_bad;
  esn_pfx_label_t counted;

  assign rdata_bad = ^label_pfxmgr_rdata;

  always_comb begin
    counted = label_entry(
        label_pfxmgr_rdata.count - 1'b1,
        label_pfxmgr_rdata.in_stash,
        label_pfxmgr_rdata.group,
        label_pfxmgr_rdata.table_sel,
        label_pfxmgr_rdata.bucket,
        label_pfxmgr_rdata.slot,
        label_pfxmgr_rdata.entry
    );
    counted.parity = label_pfxmgr_rdata.parity
        ^ (^(label_pfxmgr_rdata[EntryW-1:1] ^ counted[EntryW-1:1]));
  end

  // ROW UPDATES
  // The released slot is zeroed whatever it reads, because its own label
  // points at it. Other slots go through the owner check, whose clears the
  // manager applies.
  always_comb begin
    release_pfxmgr_row = pfxmgr_release_row;
    release_pfxmgr_row_load = 1'b0;
    unique case (state_q)
      RlBucketWait: begin
        release_pfxmgr_row_load = rsp_read;
        for (int slot = 0; slot < SlotsPerBucket; slot++) begin
          release_pfxmgr_row[slot] = probe_pfxmgr_free[table_q][slot] ? '0
              : pfx_pfxmgr_rsp.row[table_q][slot];
        end
        release_pfxmgr_row[slot_q] = '0;
      end
      RlStashPick: begin
        release_pfxmgr_row_load = |movable_q;
        release_pfxmgr_row[slot_q] = slot_of_stash(pick_entry);
      end
      default: begin
      end
    endcase
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RlIdle;
      table_q <= 1'b0;
      bucket_q <= '0;
      slot_q <= '0;
      in_stash_q <= 1'b0;
      entry_q <= '0;
      reloc_q <= 1'b0;
      moved_q <= '0;
      movable_q <= '0;
      wdata_q <= '0;
      status_q <= StOk;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        RlIdle: begin
          reloc_q <= 1'b0;
          if (pfxmgr_release_start) begin
            status_q <= StOk;
            state_q  <= RlLabelRead;
          end
        end

        // LABEL TABLE
        RlLabelRead: begin
          state_q <= RlLabelCheck;
        end

        // A release after a commit cannot be refused. One that reads its entry
        // bad still counts down, but never frees the label, because the count
        // and the location it read may be wrong.
        RlLabelCheck: begin
          if (rdata_bad) begin
            status_q <= StTableError;
          end
          if (pfxmgr_release_check || (label_pfxmgr_rdata.count == '0)) begin
            done_q  <= 1'b1;
            state_q <= RlIdle;
          end else if (rdata_bad || (label_pfxmgr_rdata.count > RefCountW'(1))) begin
            wdata_q <= counted;
            state_q <= RlLabelWrite;
          end else begin
            table_q <= label_pfxmgr_rdata.table_sel;
            bucket_q <= label_pfxmgr_rdata.bucket;
            slot_q <= label_pfxmgr_rdata.slot;
            in_stash_q <= label_pfxmgr_rdata.in_stash;
            entry_q <= label_pfxmgr_rdata.entry;
            state_q <= label_pfxmgr_rdata.in_stash ? RlEntryReq : RlBucketReq;
          end
        end

        RlLabelWrite: begin
          if (reloc_q) begin
            state_q <= RlRelocStart;
          end else begin
            done_q  <= 1'b1;
            state_q <= RlIdle;
          end
        end

        // BUCKET READ-MODIFY-WRITE
        RlBucketReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= RlBucketWait;
          end
        end

        RlBucketWait: begin
          movable_q <= movable;
          if (rsp_read) begin
            state_q <= RlStashPick;
          end
        end

        RlStashPick: begin
          if (|movable_q) begin
            reloc_q <= 1'b1;
            moved_q <= pick_entry.label;
            entry_q <= pick_index;
          end
          state_q <= RlOwnStart;
        end

        RlOwnStart: begin
          state_q <= RlOwnWait;
        end

        RlOwnWait: begin
          if (label_pfxmgr_done) begin
            state_q <= RlEntryReq;
          end
        end

        RlEntryReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= RlEntryWait;
          end
        end

        RlEntryWait: begin
          if (rsp_write) begin
            state_q <= RlDrain;
          end
        end

        // The group count and the free list change only once the write has
        // left stage 4, so a key that read the old entry still finds its group.
        RlDrain: begin
          if (pfxmgr_release_write_s4) begin
            wdata_q <= '0;
            state_q <= RlLabelWrite;
          end
        end

        // STASH ENTRY MOVED BACK
        // The stash copy is cleared only after the bucket copy is written and
        // its label points at it.
        RlRelocStart: begin
          state_q <= RlRelocWait;
        end

        RlRelocWait: begin
          if (label_pfxmgr_done) begin
            in_stash_q <= 1'b1;
            state_q <= RlClearReq;
          end
        end

        RlClearReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= RlClearWait;
          end
        end

        RlClearWait: begin
          if (rsp_write) begin
            done_q  <= 1'b1;
            state_q <= RlIdle;
          end
        end

        default: begin
          state_q <= RlIdle;
        end
      endcase
    end
  end

  // SLOT REQUESTS
  always_comb begin
    unique case (state_q)
      RlBucketReq: release_pfxmgr_req = slot_req(1'b1, UopPfxRead, SlotArgW'(bucket_q));
      RlEntryReq, RlClearReq: release_pfxmgr_req = slot_req(1'b1, UopPfxWrite, SlotArgW'(bucket_q));
      default: release_pfxmgr_req = '0;
    endcase
  end

  // OUTPUTS
  assign release_pfxmgr_done = done_q;
  assign release_pfxmgr_status = status_q;
  assign release_pfxmgr_group_load = (state_q == RlLabelCheck) && !rdata_bad
      && !pfxmgr_release_check && (label_pfxmgr_rdata.count == RefCountW'(1));
  assign release_pfxmgr_table = table_q;
  assign release_pfxmgr_bucket = bucket_q;
  assign release_pfxmgr_slot = slot_q;
  assign release_pfxmgr_stash = in_stash_q;
  assign release_pfxmgr_entry = entry_q;
  assign release_pfxmgr_label_ce = (state_q == RlLabelRead) || (state_q == RlLabelWrite);
  assign release_pfxmgr_label_we = (state_q == RlLabelWrite);
  assign release_pfxmgr_label_wdata = wdata_q;
  assign release_pfxmgr_own = (state_q == RlOwnStart);
  assign release_pfxmgr_move = (state_q == RlRelocStart);
  assign release_pfxmgr_moved = moved_q;
  assign release_pfxmgr_stash_free = ((state_q == RlDrain) && pfxmgr_release_write_s4 && in_stash_q)
      || ((state_q == RlClearWait) && rsp_write);
  assign release_pfxmgr_give = (state_q == RlDrain) && pfxmgr_release_write_s4;

  // Only the read and write responses and the stash are used.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^pfx_pfxmgr_rsp;

endmodule
