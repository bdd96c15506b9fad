// Label-table count, entry write and rebuild steps of one prefix manager.
module esn_pfxmgr_count
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           pfxmgr_count_add,       // one more reference
    input  logic                           pfxmgr_count_place,     // new entry, one reference
    input  logic                           pfxmgr_count_rebuild,   // located entry if one bit apart
    input  logic           [RefCountW-1:0] pfxmgr_count_value,     // references of a rebuild
    input  logic                           pfxmgr_count_found,     // the probe found the label
    input  logic                           pfxmgr_count_in_stash,  // location of the entry
    input  logic           [   GroupW-1:0] pfxmgr_count_group,
    input  logic                           pfxmgr_count_table,
    input  logic           [  BucketW-1:0] pfxmgr_count_bucket,
    input  logic           [    SlotW-1:0] pfxmgr_count_slot,
    input  logic           [   StashW-1:0] pfxmgr_count_entry,
    input  esn_pfx_label_t                 label_pfxmgr_rdata,
    output logic                           count_pfxmgr_ce,
    output logic                           count_pfxmgr_we,
    output esn_pfx_label_t                 count_pfxmgr_wdata,
    output logic                           count_pfxmgr_read,      // entry read, status names label
    output logic                           count_pfxmgr_bad,       // added reference read bad entry
    output logic                           count_pfxmgr_done,
    output esn_status_e                    count_pfxmgr_status
);

  typedef enum logic [2:0] {
    CtIdle,
    CtAddRead,
    CtAddCheck,
    CtRebuildRead,
    CtRebuildCheck,
    CtWrite
  } esn_count_state_e;

  esn_count_state_e state_q;
  esn_pfx_label_t   wdata_q;

  // ENTRIES
  // A placement writes its location with one reference. A rebuild writes the
  // location the probe found with the supplied count, and only over a stored
  // entry one bit away, so a stale count or a wrong prefix is never sealed.
  esn_pfx_label_t located, added;
  logic rdata_bad, rebuild_ok;

  assign located = label_entry(
      pfxmgr_count_place ? RefCountW'(1) : pfxmgr_count_value,
      pfxmgr_count_in_stash,
      pfxmgr_count_group,
      pfxmgr_count_table,
      pfxmgr_count_bucket,
      pfxmgr_count_slot,
      pfxmgr_count_entry
  );
  assign added = label_entry(
      label_pfxmgr_rdata.count + 1'b1,
      label_pfxmgr_rdata.in_stash,
      label_pfxmgr_rdata.group,
      label_pfxmgr_rdata.table_sel,
      label_pfxmgr_rdata.bucket,
      label_pfxmgr_rdata.slot,
      label_pfxmgr_rdata.entry
  );
  assign rdata_bad = ^label_pfxmgr_rdata;
  assign rebuild_ok = pfxmgr_count_found && one_bit_apart(located, label_pfxmgr_rdata);

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CtIdle;
      wdata_q <= '0;
    end else begin
      unique case (state_q)
        CtIdle: begin
          if (pfxmgr_count_add) begin
            state_q <= CtAddRead;
          end else if (pfxmgr_count_place) begin
            wdata_q <= located;
            state_q <= CtWrite;
          end else if (pfxmgr_count_rebuild) begin
            state_q <= CtRebuildRead;
          end
        end

        CtAddRead: begin
          state_q <= CtAddCheck;
        end

        CtAddCheck: begin
          state_q <= CtIdle;
          if (!rdata_bad) begin
            wdata_q <= added;
            state_q <= CtWrite;
          end
        end

        CtRebuildRead: begin
          state_q <= CtRebuildCheck;
        end

        CtRebuildCheck: begin
          wdata_q <= located;
          state_q <= rebuild_ok ? CtWrite : CtIdle;
        end

        CtWrite: begin
          state_q <= CtIdle;
        end

        default: begin
          state_q <= CtIdle;
        end
      endcase
    end
  end

  // OUTPUTS
  logic add_bad, rebuild_refused;

  assign add_bad = (state_q == CtAddCheck) && rdata_bad;
  assign rebuild_refused = (state_q == CtRebuildCheck) && !rebuild_ok;

  assign count_pfxmgr_ce = (state_q == CtAddRead) || (state_q == CtRebuildRead)
      || (state_q == CtWrite);
  assign count_pfxmgr_we = (state_q == CtWrite);
  assign count_pfxmgr_wdata = wdata_q;
  assign count_pfxmgr_read = (state_q == CtAddCheck) || (state_q == CtRebuildCheck)
      || (state_q == CtWrite);
  assign count_pfxmgr_bad = add_bad;
  assign count_pfxmgr_done = (state_q == CtWrite) || add_bad || rebuild_refused;
  assign count_pfxmgr_status = add_bad ? StTableError : rebuild_refused ? StMismatch : StOk;

endmodule
