// Label-table scrub reads and error reports of one prefix manager.
module esn_pfxmgr_report
  import esn_pkg::*;
  import esn_pfx_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input logic clk,
    input logic rst_n,
    input logic intake_adv,
    input logic pfxmgr_report_slot,  // idle slot in stage 0, manager idle
    input logic [LabelW-1:0] pfxmgr_report_row,  // its scrub row
    input logic [NumLabels-1:0] pfxmgr_report_free,
    input logic pfxmgr_report_command,  // a command read its label's entry bad
    input logic [LabelW-1:0] pfxmgr_report_label,
    input logic label_pfxmgr_error,  // a scrub read was bad
    input logic [LabelW-1:0] label_pfxmgr_label,
    output logic report_pfxmgr_scrub,  // read the row for the scrub
    output logic [LabelW-1:0] report_pfxmgr_row,
    output esn_err_rpt_t report_pfxmgr_err,
    output logic report_pfxmgr_drop
);

  localparam esn_table_e LabelTable = (Engine == 0) ? TblSipLabelTab : TblDipLabelTab;

  // SCRUB READ
  // The entry of an idle slot's scrub row is read in the next cycle if the
  // manager had no command, because no command uses the label table in its
  // first cycle. Only labels in use are read, because a label that was never
  // taken has an unknown entry after reset.
  logic scrub_q;
  logic [LabelW-1:0] scrub_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= 1'b0;
      scrub_row_q <= '0;
    end else begin
      scrub_q <= intake_adv && pfxmgr_report_slot && (pfxmgr_report_row != '0)
          && !pfxmgr_report_free[pfxmgr_report_row];
      if (intake_adv) begin
        scrub_row_q <= pfxmgr_report_row;
      end
    end
  end

  assign report_pfxmgr_scrub = scrub_q;
  assign report_pfxmgr_row   = scrub_row_q;

  // REPORT REGISTER
  // One report waits here for an advance, so a stalled pipeline does not lose
  // it. A command's report replaces a waiting one, and a scrub report is
  // dropped while one waits or a command reports. Such a drop is counted
  // unless the two reports are equal. The next pass reads the row again.
  esn_err_rpt_t report_q, command_report, scrub_report;
  logic report_waits, drop, drop_q;

  assign command_report = '{
          valid: 1'b1,
          copy: '0,
          table_id: LabelTable,
          part: '0,
          row: ErrRowW'(pfxmgr_report_label)
      };
  assign scrub_report = '{
          valid: 1'b1,
          copy: '0,
          table_id: LabelTable,
          part: '0,
          row: ErrRowW'(label_pfxmgr_label)
      };
  assign report_waits = report_q.valid && !intake_adv;
  assign drop = (pfxmgr_report_command && report_waits && (report_q != command_report))
      || (label_pfxmgr_error && (pfxmgr_report_command ? (scrub_report != command_report)
      : (report_waits && (scrub_report != report_q))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
      drop_q   <= 1'b0;
    end else begin
      drop_q <= drop;
      if (pfxmgr_report_command) begin
        report_q <= command_report;
      end else if (label_pfxmgr_error && !report_waits) begin
        report_q <= scrub_report;
      end else if (intake_adv) begin
        report_q.valid <= 1'b0;
      end
    end
  end

  always_comb begin
    report_pfxmgr_err = report_q;
    report_pfxmgr_err.valid = report_q.valid && intake_adv;
  end

  assign report_pfxmgr_drop = drop_q;

endmodule
