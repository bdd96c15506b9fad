// Slot decode, part repair registers and error report of a stride unit.
module esn_stride_control
  import esn_pkg::*;
#(
    parameter int unsigned NumTables  = 4,
    parameter esn_table_e  FirstTable = TblCode  // table number of table 0 in reports
) (
    input logic clk,
    input logic rst_n,
    input logic intake_adv,
    input esn_slot_t [NumStages-1:0] intake_slot,
    // verilator lint_off UNUSEDSIGNAL
    input esn_pass_t update_pass,  // only mode and column are used
    // verilator lint_on UNUSEDSIGNAL
    input logic update_repair_clear,
    input logic [NumTables-1:0] repair_target,
    input logic repair_here,
    input logic [PartBits-1:0] repair_mask,
    input logic [PartBits-1:0] repair_value,
    input logic [NumTables-1:0][NumCopies-1:0] error_s6,
    input logic [NumTables-1:0][NumCopies-1:0] part_parity_s6,
    input logic [NumTables-1:0][NumCopies-1:0][PartBits-1:0] part_data_s6,
    input logic [NumTables-1:0][NumCopies-1:0] heal_good_s5,
    input logic [NumTables-1:0][NumCopies-1:0] report_s7,
    input logic [NumTables-1:0][NumCopies-1:0][ErrPartW-1:0] report_part_s7,
    input logic [NumTables-1:0][NumCopies-1:0][StrideAddrW-1:0] report_row_s7,
    output logic key_s5,
    output logic [NumLanes-1:0] key_lane_s5,  // lane k holds a key, lane 0 in every key slot
    output logic idle_s5,
    output logic init_s5,
    output logic [NumCopies-1:0] check_s5,
    output logic [StrideAddrW-1:0] slot_row_s5,
    output logic [StrideAddrW-1:0] init_row_s5,
    output logic narrow_read_s5,
    output logic narrow_write_s5,
    output logic [StrideAddrW-1:0] narrow_row_s5,
    output logic wide_read_s5,
    output logic wide_write_s5,
    output logic [StrideAddrW-1:0] wide_read_row_s5,
    output logic [StrideAddrW-1:0] wide_write_row_s5,
    output logic target_read_s5,
    output logic target_load_s5,
    output logic target_write_s5,
    output logic rebuild_read_s5,
    output logic [NumCols-1:0] pass_target_s6,
    output logic pass_copy_s6,
    output logic [PartBits-1:0] repair_acc,
    output logic repair_ok,
    output esn_heal_sts_t heal_sts,
    output logic [NumLanes-1:0] resolve_error_s6,
    output esn_err_rpt_t scrub_err
);

  localparam int unsigned StepW = $clog2(PassSteps);

  // STAGE 5 SLOT DECODE
  // verilator lint_off UNUSEDSIGNAL
  esn_slot_t                   slot_s5;  // parity, engine and tags are not needed here
  // verilator lint_on UNUSEDSIGNAL
  logic                        update_s5;
  logic                        pass_s5;
  logic      [      StepW-1:0] step_s5;
  logic      [StrideAddrW-1:0] step_prev_s5;

  assign slot_s5           = intake_slot[StageStrideRead];
  assign key_s5            = slot_s5.kind == SlotKey;
  assign key_lane_s5[0]    = key_s5;
  assign idle_s5           = slot_s5.kind == SlotIdle;
  assign init_s5           = slot_s5.kind == SlotInit;
  assign update_s5         = slot_s5.kind == SlotUpdate;
  assign pass_s5           = update_s5 && (slot_s5.uop == UopPass);
  assign step_s5           = slot_s5.arg[StepW-1:0];
  assign step_prev_s5      = step_s5[StrideAddrW-1:0] - StrideAddrW'(1);
  assign slot_row_s5       = slot_s5.arg[StrideAddrW-1:0];
  assign init_row_s5       = {1'b0, slot_s5.arg[BankRowW-1:0]};

  for (genvar lane = 1; lane < NumLanes; lane++) begin : gen_lane
    assign key_lane_s5[lane] = key_s5 && slot_s5.lanes[lane];
  end

  // PASS SCHEDULE
  // Two-bank tables read one bank and write the row of the step before in the
  // other; one-bank tables read at even steps and write at odd ones.
  assign wide_read_s5      = pass_s5 && (step_s5 < StepW'(PassSteps - 1));
  assign wide_write_s5     = pass_s5 && (step_s5 != '0) && (step_s5 <= StepW'(PassSteps - 1));
  assign narrow_read_s5    = wide_read_s5 && !step_s5[0];
  assign narrow_write_s5   = pass_s5 && step_s5[0] && !step_s5[StepW-1];
  assign wide_read_row_s5  = {step_s5[0], step_s5[BankRowW:1]};
  assign wide_write_row_s5 = {step_prev_s5[0], step_prev_s5[BankRowW:1]};
  assign narrow_row_s5     = {1'b0, step_s5[BankRowW:1]};

  // REPAIR AND HEAL SLOTS
  // Each is a read or a write of the posted target row in the target table
  // only; arg bit 0 tells the write of a rebuild or heal from its read.
  logic repair_acc_s5;
  logic repair_write_s5;
  logic heal_read_s5;
  logic heal_write_s5;
  logic repair_ok_q;

  assign repair_acc_s5   = update_s5 && (slot_s5.uop == UopRepAcc);
  assign rebuild_read_s5 = update_s5 && (slot_s5.uop == UopRepWrite) && !slot_s5.arg[0];
  assign repair_write_s5 = update_s5 && (slot_s5.uop == UopRepWrite) && slot_s5.arg[0];
  assign heal_read_s5    = update_s5 && (slot_s5.uop == UopHeal) && !slot_s5.arg[0];
  assign heal_write_s5   = update_s5 && (slot_s5.uop == UopHeal) && slot_s5.arg[0];
  assign target_read_s5  = repair_acc_s5 || rebuild_read_s5 || heal_read_s5;
  assign target_load_s5  = rebuild_read_s5 || heal_read_s5;
  assign target_write_s5 = heal_write_s5 || (repair_write_s5 && repair_ok_q);

  // CHECK ENABLE
  // Slots already in the pipeline at reset read rows the init slots have not
  // cleared yet, so rows are checked only after the last init slot has passed.
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (intake_adv && init_s5 && (slot_s5.arg[BankRowW-1:0] == BankRowW'(InitSteps - 1))) begin
      init_done_q <= 1'b1;
    end
  end

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_check
    assign check_s5[copy] = init_done_q && (key_lane_s5[copy] || idle_s5);
  end

  // PASS TARGET DECODE
  // A heal clears free columns and writes no target.
  // verilator lint_off UNUSEDSIGNAL
  esn_slot_t slot_s6;  // kind, uop and arg bit 0 only
  // verilator lint_on UNUSEDSIGNAL
  logic      heal_s6;

  assign slot_s6 = intake_slot[StageStrideCheck];
  assign heal_s6 = (slot_s6.kind == SlotUpdate) && (slot_s6.uop == UopHeal);

  for (genvar column = 0; column < NumCols; column++) begin : gen_target
    assign pass_target_s6[column] = !heal_s6 && (update_pass.column == ColW'(column));
  end

  assign pass_copy_s6 = update_pass.mode == PassCopy;

  // PART ACCUMULATOR
  logic                                 repair_acc_s6;
  logic                                 rebuild_read_s6;
  logic [ PartBits-1:0]                 repair_acc_q;
  logic [NumCopies-1:0][  PartBits:0]   repair_diff_q;
  logic [NumCopies-1:0][PartBits-1:0]   target_part;
  logic [NumCopies-1:0]                 target_parity;
  logic [NumCopies-1:0]                 copy_equal;
  logic [NumCopies-1:0]                 copy_one_off;

  assign repair_acc_s6 = (slot_s6.kind == SlotUpdate) && (slot_s6.uop == UopRepAcc);
  assign rebuild_read_s6 = (slot_s6.kind == SlotUpdate) && (slot_s6.uop == UopRepWrite) &&
      !slot_s6.arg[0];

  // The target select is one-hot, so the part is picked by an AND-OR.
  always_comb begin
    target_part   = '0;
    target_parity = '0;
    for (int index = 0; index < NumTables; index++) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        target_part[copy] |= part_data_s6[index][copy] & {PartBits{repair_target[index]}};
        target_parity[copy] |= repair_target[index] && part_parity_s6[index][copy];
      end
    end
  end

  // A rebuild writes when every copy either equals it or is one bit from it,
  // and at least one copy is one bit off.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_diff
    assign copy_equal[copy]   = repair_diff_q[copy] == '0;
    assign copy_one_off[copy] = exactly_one(FlagTreeW'(repair_diff_q[copy]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_acc_q  <= '0;
      repair_diff_q <= '0;
      repair_ok_q   <= 1'b0;
    end else begin
      if (update_repair_clear) begin
        repair_acc_q <= '0;
      end else if (intake_adv && repair_acc_s6 && repair_here) begin
        repair_acc_q <= (repair_acc_q & ~repair_mask) | (repair_value & repair_mask);
      end
      if (intake_adv && rebuild_read_s6 && repair_here) begin
        for (int copy = 0; copy < NumCopies; copy++) begin
          repair_diff_q[copy] <= {
            target_parity[copy] ^ (^repair_acc_q), target_part[copy] ^ repair_acc_q
          };
        end
      end
      repair_ok_q <= (&(copy_equal | copy_one_off)) && (|copy_one_off);
    end
  end

  assign repair_acc = repair_acc_q;
  assign repair_ok  = repair_ok_q;

  // HEAL STATUS
  // Registered from the advance that moves the heal write slot out of stage
  // 5, so that no path runs from the posted target to the update engine in
  // one cycle. With copies the part is healed when some copy's healed part
  // reads good, which is then written to every copy, whether its free
  // columns or the other copy made it good. The single-lane heal never
  // reports healed.
  logic [NumCopies-1:0] heal_good;

  always_comb begin
    heal_good = '0;
    for (int index = 0; index < NumTables; index++) begin
      heal_good |= heal_good_s5[index] & {NumCopies{repair_target[index]}};
    end
  end

  esn_heal_sts_t heal_sts_s5;

  always_comb begin
    heal_sts_s5 = '0;
    if (intake_adv && heal_write_s5 && repair_here) begin
      heal_sts_s5.valid    = 1'b1;
      heal_sts_s5.healed   = (NumCopies > 1) && (|heal_good);
      heal_sts_s5.unhealed = !(|heal_good);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_sts <= '0;
    end else begin
      heal_sts <= heal_sts_s5;
    end
  end

  // KEY ERROR
  // The key flags of stage 6 are kept here, so the slot input does not run
  // through to the error output.
  logic [NumLanes-1:0] key_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s6 <= '0;
    end else if (intake_adv) begin
      key_s6 <= key_lane_s5;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      resolve_error_s6[lane] = 1'b0;
      for (int index = 0; index < NumTables; index++) begin
        resolve_error_s6[lane] |= key_s6[lane] && error_s6[index][lane];
      end
    end
  end

  // REPORT PICK
  // Each table registers its own report per copy, so only the pick lies
  // between those registers and the port. Of two copies that report in one
  // cycle, one is sent and the other is found again by a later read.
  localparam int unsigned NumSources = NumTables * NumCopies;

  logic [NumSources-1:0] report_request_s7;
  logic [NumSources-1:0] report_grant_s7;

  assign report_request_s7 = report_s7;

  esn_report_pick #(
      .NumSources(NumSources)
  ) u_report_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .report_request(report_request_s7),
      .report_grant  (report_grant_s7)
  );

  always_comb begin
    scrub_err = '0;
    for (int index = 0; index < NumTables; index++) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        if (report_grant_s7[index*NumCopies+copy]) begin
          scrub_err.copy |= CopyW'(copy);
          scrub_err.table_id |= FirstTable + 6'(index);
          scrub_err.part |= report_part_s7[index][copy];
          scrub_err.row |= ErrRowW'(report_row_s7[index][copy]);
        end
      end
    end
    scrub_err.valid = |report_request_s7;
  end

endmodule
