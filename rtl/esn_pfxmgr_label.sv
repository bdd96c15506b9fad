// Label table of one prefix manager, with its owner check and location update.
module esn_pfxmgr_label
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           pfxmgr_label_ce,      // direct access while idle
    input  logic                           pfxmgr_label_we,
    input  logic           [   LabelW-1:0] pfxmgr_label_addr,
    input  esn_pfx_label_t                 pfxmgr_label_wdata,
    input  logic                           pfxmgr_label_own,     // start an owner check of row
    input  logic                           pfxmgr_label_move,    // start a location update of moved
    input  esn_pfx_row_t                   pfxmgr_label_row,
    input  logic           [   LabelW-1:0] pfxmgr_label_moved,
    input  logic           [   LabelW-1:0] pfxmgr_label_skip,    // the command's own label
    input  logic           [NumLabels-1:0] pfxmgr_label_free,
    input  logic           [   GroupW-1:0] pfxmgr_label_group,   // row or new location
    input  logic                           pfxmgr_label_table,
    input  logic           [  BucketW-1:0] pfxmgr_label_bucket,
    input  logic           [    SlotW-1:0] pfxmgr_label_slot,
    input  logic                           pfxmgr_label_scrub,   // scrub read of addr
    output esn_pfx_label_t                 label_pfxmgr_rdata,
    output logic                           label_pfxmgr_done,    // end of a check or an update
    output logic      [SlotsPerBucket-1:0] label_pfxmgr_clear,   // slots found without owner
    output logic                           label_pfxmgr_error,   // scrub read of label was bad
    output logic           [   LabelW-1:0] label_pfxmgr_label
);

  localparam int unsigned EntryW = $bits(esn_pfx_label_t);
  localparam int unsigned OwnCands = LabelW + 1;  // the stored label and its one-bit neighbours
  localparam int unsigned OwnCandW = $clog2(OwnCands + 1);

  typedef enum logic [2:0] {
    LtIdle,
    LtOwnSlot,
    LtOwnCand,
    LtOwnCheck,
    LtMoveRead,
    LtMoveCheck,
    LtMoveWrite
  } esn_label_state_e;

  esn_label_state_e state_q;
  logic [SlotW-1:0] own_slot_q;
  logic [LabelW-1:0] own_stored_q;  // label of the slot under check
  logic [OwnCandW-1:0] own_cand_q;
  logic own_hit_q;
  logic [SlotsPerBucket-1:0] clear_q;
  logic done_q;
  esn_pfx_label_t wdata_q;

  // OWNER CANDIDATES
  // Before a bucket write, each slot of the row that reads bad is checked.
  // Under one flipped bit its owner is the stored label or one of its
  // one-bit neighbours, so each of those in use is read. A slot that none of
  // them points at is cleared; a slot whose candidate entry reads bad is
  // kept. The command's own label has no location yet, or is the one being
  // released, so it is skipped.
  logic [LabelW-1:0] own_label;
  logic own_bad, own_done, own_last_slot, own_read;
  esn_pfx_label_t rdata;

  // The stored label is taken into a register as the check of its slot
  // starts, so the slot select stays off the candidate count. The row does
  // not change while a check runs.
  assign own_label = (own_cand_q == OwnCandW'(LabelW)) ? own_stored_q
      : own_stored_q ^ (LabelW'(1) << own_cand_q);
  assign own_bad = ^pfxmgr_label_row[own_slot_q];
  assign own_done = own_hit_q || (own_cand_q == OwnCandW'(OwnCands));
  assign own_last_slot = (own_slot_q == SlotW'(SlotsPerBucket - 1));
  assign own_read = (state_q == LtOwnCand) && !own_done && (own_label != '0)
      && (own_label != pfxmgr_label_skip) && !pfxmgr_label_free[own_label];

  // RAM
  logic ram_ce, ram_we, move_state;
  logic [LabelW-1:0] ram_addr;
  esn_pfx_label_t ram_wdata;
  logic [EntryW-1:0] ram_rdata;

  assign move_state = (state_q == LtMoveRead) || (state_q == LtMoveWrite);
  // The manager asks for a scrub read only in a cycle in which neither it
  // nor a check or update uses the table.
  assign ram_ce = (state_q == LtIdle) ? (pfxmgr_label_ce || pfxmgr_label_scrub)
      : (own_read || move_state);
  assign ram_we = (state_q == LtIdle) ? pfxmgr_label_we : (state_q == LtMoveWrite);
  assign ram_addr = (state_q == LtIdle) ? pfxmgr_label_addr
      : move_state ? pfxmgr_label_moved : own_label;
  assign ram_wdata = (state_q == LtIdle) ? pfxmgr_label_wdata : wdata_q;
  assign rdata = esn_pfx_label_t'(ram_rdata);

  esn_ram_sp #(
      .Depth(NumLabels),
      .Width(EntryW)
  ) u_label_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // SCRUB CHECK
  // The parity of a scrub read is registered with its row in the cycle after
  // the read data arrives.
  logic scrub_read_q, scrub_bad_q;
  logic [LabelW-1:0] scrub_read_row_q, scrub_bad_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_q <= 1'b0;
      scrub_bad_q <= 1'b0;
      scrub_read_row_q <= '0;
      scrub_bad_row_q <= '0;
    end else begin
      scrub_read_q <= pfxmgr_label_scrub && (state_q == LtIdle);
      scrub_bad_q  <= scrub_read_q && (^rdata);
      if (pfxmgr_label_scrub) begin
        scrub_read_row_q <= pfxmgr_label_addr;
      end
      if (scrub_read_q) begin
        scrub_bad_row_q <= scrub_read_row_q;
      end
    end
  end

  // SEQUENCES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LtIdle;
      own_slot_q <= '0;
      own_stored_q <= '0;
      own_cand_q <= '0;
      own_hit_q <= 1'b0;
      clear_q <= '0;
      done_q <= 1'b0;
      wdata_q <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        LtIdle: begin
          own_slot_q <= '0;
          if (pfxmgr_label_own) begin
            clear_q <= '0;
            state_q <= LtOwnSlot;
          end else if (pfxmgr_label_move) begin
            state_q <= LtMoveRead;
          end
        end

        // OWNER CHECK
        LtOwnSlot: begin
          own_cand_q <= '0;
          own_hit_q  <= 1'b0;
          if (own_bad) begin
            own_stored_q <= pfxmgr_label_row[own_slot_q].label;
            state_q <= LtOwnCand;
          end else if (own_last_slot) begin
            done_q  <= 1'b1;
            state_q <= LtIdle;
          end else begin
            own_slot_q <= own_slot_q + 1'b1;
          end
        end

        LtOwnCand: begin
          if (own_done) begin
            clear_q[own_slot_q] <= !own_hit_q;
            if (own_last_slot) begin
              done_q  <= 1'b1;
              state_q <= LtIdle;
            end else begin
              own_slot_q <= own_slot_q + 1'b1;
              state_q <= LtOwnSlot;
            end
          end else if (own_read) begin
            state_q <= LtOwnCheck;
          end else begin
            own_cand_q <= own_cand_q + 1'b1;
          end
        end

        LtOwnCheck: begin
          if ((^rdata) || (!rdata.in_stash && (rdata.group == pfxmgr_label_group)
              && (rdata.table_sel == pfxmgr_label_table) && (rdata.bucket == pfxmgr_label_bucket)
              && (rdata.slot == own_slot_q))) begin
            own_hit_q <= 1'b1;
          end
          own_cand_q <= own_cand_q + 1'b1;
          state_q <= LtOwnCand;
        end

        // LOCATION UPDATE
        // The parity bit flips by the parity of the bits the new location
        // changes, so an entry that read bad stays bad for a later rebuild.
        LtMoveRead: begin
          state_q <= LtMoveCheck;
        end

        LtMoveCheck: begin
          wdata_q <= label_moved(
              rdata, pfxmgr_label_group, pfxmgr_label_table, pfxmgr_label_bucket, pfxmgr_label_slot
          );
          state_q <= LtMoveWrite;
        end

        LtMoveWrite: begin
          done_q  <= 1'b1;
          state_q <= LtIdle;
        end

        default: begin
          state_q <= LtIdle;
        end
      endcase
    end
  end

  assign label_pfxmgr_done = done_q;
  assign label_pfxmgr_rdata = rdata;
  assign label_pfxmgr_clear = clear_q;
  assign label_pfxmgr_error = scrub_bad_q;
  assign label_pfxmgr_label = scrub_bad_row_q;

endmodule
