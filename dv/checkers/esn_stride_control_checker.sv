// Target select and slot decode rules of the stride unit control.
module esn_stride_control_checker
  import esn_pkg::*;
#(
    parameter int unsigned NumTables = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NumTables-1:0] repair_target,
    input logic                 key_s5,
    input logic                 idle_s5,
    input logic                 init_s5,
    input logic                 wide_read_s5,
    input logic                 wide_write_s5,
    input logic                 target_read_s5,
    input logic                 target_write_s5,
    input logic [NumTables*NumCopies-1:0] report_s7,
    input logic [NumTables*NumCopies-1:0] report_grant_s7,
    input esn_heal_sts_t heal_sts
);

  // TARGET SELECT
  // The target part and parity are picked by an AND-OR, which needs at most
  // one target table.
  target_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(repair_target))
  else $fatal(1, "repair target select %b is not one-hot", repair_target);

  // SLOT DECODE
  one_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({key_s5, idle_s5, init_s5, wide_read_s5 || wide_write_s5, target_read_s5,
                target_write_s5}))
  else $fatal(1, "stage 5 slot decodes as two kinds of access");

  // REPORT PICK
  one_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|report_s7) |-> $onehot(report_grant_s7 & report_s7))
  else $fatal(1, "reports %b picked as %b", report_s7, report_grant_s7);

  // HEAL STATUS
  heal_status_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(heal_sts.healed && heal_sts.unhealed) &&
      (heal_sts.valid || !(heal_sts.healed || heal_sts.unhealed)))
  else $fatal(1, "heal status %b is healed and unhealed, or not valid", heal_sts);

  if (NumCopies == 1) begin : gen_one_copy
    heal_single_never_healed :
    assert property (@(posedge clk) disable iff (!rst_n) !heal_sts.healed)
    else $fatal(1, "single-copy heal reports a heal from another copy");
  end

endmodule

bind esn_stride_control esn_stride_control_checker #(
    .NumTables(NumTables)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .repair_target  (repair_target),
    .key_s5         (key_s5),
    .idle_s5        (idle_s5),
    .init_s5        (init_s5),
    .wide_read_s5   (wide_read_s5),
    .wide_write_s5  (wide_write_s5),
    .target_read_s5 (target_read_s5),
    .target_write_s5(target_write_s5),
    .report_s7      (report_request_s7),
    .report_grant_s7(report_grant_s7),
    .heal_sts       (heal_sts)
);
