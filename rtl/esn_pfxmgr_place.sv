// Placement write-back of a new prefix, after its row copy, in its bucket or the stash.
module esn_pfxmgr_place
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pfxmgr_place_start,
    input  logic                         pfxmgr_place_room,          // bucket slot, else the stash
    input  esn_pfx_row_t                 pfxmgr_place_row,
    input  logic           [BucketW-1:0] pfxmgr_place_bucket,
    input  logic           [  SlotW-1:0] pfxmgr_place_slot,
    input  logic           [ GroupW-1:0] pfxmgr_place_group,
    input  logic           [  AddrW-1:0] pfxmgr_place_prefix,
    input  logic           [ LabelW-1:0] pfxmgr_place_label,
    input  logic           [ LabelW-1:0] pfxmgr_place_ancestor,      // row copy source
    input  logic                         pfxmgr_place_row_write_s5,
    input  logic                         pfxmgr_place_write_s4,
    input  esn_pfx_rsp_t                 pfx_pfxmgr_rsp,
    input  logic                         update_pfxmgr_grant,
    input  logic                         label_pfxmgr_done,
    output esn_slot_req_t                place_pfxmgr_req,
    output logic                         place_pfxmgr_fill,          // row and stash entry load
    output esn_pfx_row_t                 place_pfxmgr_row,
    output esn_pfx_stash_t               place_pfxmgr_stash_data,
    output logic                         place_pfxmgr_own,
    output logic                         place_pfxmgr_done
);

  typedef enum logic [3:0] {
    PlIdle,
    PlRowReadReq,
    PlRowWriteReq,
    PlRowWait,
    PlOwnStart,
    PlOwnWait,
    PlEntryReq,
    PlEntryWait,
    PlDrain
  } esn_place_state_e;

  esn_place_state_e state_q;
  esn_pfx_stash_t stash_data_q;

  logic rsp_write;

  assign rsp_write = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxWrite);

  // NEW ENTRY
  always_comb begin
    place_pfxmgr_row = row_cleaned(pfxmgr_place_row);
    place_pfxmgr_row[pfxmgr_place_slot] = '{
        prefix: pfxmgr_place_prefix,
        label: pfxmgr_place_label,
        parity: slot_parity(pfxmgr_place_prefix, pfxmgr_place_label)
    };
  end

  assign place_pfxmgr_fill = (state_q == PlRowWait) && pfxmgr_place_row_write_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_data_q <= '0;
    end else if (place_pfxmgr_fill) begin
      stash_data_q <= '{
          group: pfxmgr_place_group,
          prefix: pfxmgr_place_prefix,
          label: pfxmgr_place_label,
          parity: stash_parity(pfxmgr_place_group, pfxmgr_place_prefix, pfxmgr_place_label)
      };
    end
  end

  // SEQUENCE
  // The entry is written only after the row copy has left stage 5, so no key
  // can find the new label before its row is in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PlIdle;
    end else begin
      unique case (state_q)
        PlIdle: begin
          if (pfxmgr_place_start) begin
            state_q <= PlRowReadReq;
          end
        end

        // ROW COPY
        PlRowReadReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= PlRowWriteReq;
          end
        end

        PlRowWriteReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= PlRowWait;
          end
        end

        PlRowWait: begin
          if (pfxmgr_place_row_write_s5) begin
            state_q <= pfxmgr_place_room ? PlOwnStart : PlEntryReq;
          end
        end

        // ENTRY WRITE
        PlOwnStart: begin
          state_q <= PlOwnWait;
        end

        PlOwnWait: begin
          if (label_pfxmgr_done) begin
            state_q <= PlEntryReq;
          end
        end

        PlEntryReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= PlEntryWait;
          end
        end

        PlEntryWait: begin
          if (rsp_write) begin
            state_q <= PlDrain;
          end
        end

        // The group table changes only once the write has left stage 4, so a
        // key that read the old entry still finds the group it was compared in.
        PlDrain: begin
          if (pfxmgr_place_write_s4) begin
            state_q <= PlIdle;
          end
        end

        default: begin
          state_q <= PlIdle;
        end
      endcase
    end
  end

  // SLOT REQUESTS
  always_comb begin
    unique case (state_q)
      PlRowReadReq: begin
        place_pfxmgr_req = slot_req(1'b1, UopRowRead, SlotArgW'(pfxmgr_place_ancestor));
      end
      PlRowWriteReq: begin
        place_pfxmgr_req = slot_req(1'b1, UopRowWrite, SlotArgW'(pfxmgr_place_label));
      end
      PlEntryReq: place_pfxmgr_req = slot_req(1'b1, UopPfxWrite, SlotArgW'(pfxmgr_place_bucket));
      default: place_pfxmgr_req = '0;
    endcase
  end

  // OUTPUTS
  assign place_pfxmgr_stash_data = stash_data_q;
  assign place_pfxmgr_own = (state_q == PlOwnStart);
  assign place_pfxmgr_done = (state_q == PlDrain) && pfxmgr_place_write_s4;

  // Only the write response is used.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^pfx_pfxmgr_rsp;

endmodule
