// Port range tables.
module esn_range
  import esn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake_adv,
    input esn_slot_t [NumStages-1:0] intake_slot,
    // verilator lint_off UNUSEDSIGNAL
    input esn_key_t [NumLanes-1:0] intake_key_s0,  // only the ports are used
    input esn_pass_t update_pass,  // only mode, columns and bounds are used
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumCols-1:0] resolve_valid,
    input logic [NumCols-1:0] update_written,
    input esn_target_t update_repair_target,
    input logic update_repair_clear,
    output logic range_update_repair_ok,
    output esn_heal_sts_t range_update_heal_sts,
    output logic [NumLanes-1:0][NumCols-1:0] range_resolve_match_s6,
    output logic [NumLanes-1:0] range_resolve_error_s6,
    output esn_err_rpt_t range_scrub_err
);

  localparam int unsigned NumPorts = 2;  // 0 source, 1 destination
  localparam int unsigned NumTables = 2 * NumPorts;
  localparam int unsigned ByteW = 8;

  // KEY PORTS, STAGES 1 TO 5
  logic [StageStrideRead:StageHash][NumLanes-1:0][NumPorts-1:0][L4PortW-1:0] key_port_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        key_port_q[StageHash][lane] <= {intake_key_s0[lane].dport, intake_key_s0[lane].sport};
      end
      for (int stage = StageHash + 1; stage <= StageStrideRead; stage++) begin
        key_port_q[stage] <= key_port_q[stage-1];
      end
    end
  end

  // SLOT DECODE, REPAIR REGISTERS AND REPORT
  // Range tables have one bank, so a pass reads row s/2 at even steps and
  // writes it back at the odd step after.
  logic                                    key_s5;
  logic [   NumLanes-1:0]                  key_lane_s5;
  logic                                    idle_s5;
  logic                                    init_s5;
  logic [  NumCopies-1:0]                  check_s5;
  logic [StrideAddrW-1:0]                  slot_row_s5;
  logic [StrideAddrW-1:0]                  init_row_s5;
  logic                                    pass_read_s5;
  logic                                    pass_write_s5;
  logic [StrideAddrW-1:0]                  pass_row_s5;
  // verilator lint_off UNUSEDSIGNAL
  logic                                    wide_read_s5;  // no two-bank tables here
  logic                                    wide_write_s5;
  logic [StrideAddrW-1:0]                  wide_read_row_s5;
  logic [StrideAddrW-1:0]                  wide_write_row_s5;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    target_read_s5;
  logic                                    target_load_s5;
  logic                                    target_write_s5;
  logic                                    rebuild_read_s5;
  logic [    NumCols-1:0]                  pass_target_s6;
  logic                                    pass_copy_s6;
  logic [  NumTables-1:0]                  target_s5;
  logic                                    target_here;
  logic [   PartBits-1:0]                  repair_mask;
  logic [   PartBits-1:0]                  repair_value;
  logic [   PartBits-1:0]                  repair_acc;
  logic [  NumTables-1:0][  NumCopies-1:0]                  error_s6;
  logic [  NumTables-1:0][  NumCopies-1:0]                  part_parity_s6;
  logic [  NumTables-1:0][  NumCopies-1:0][   PartBits-1:0] part_data_s6;
  logic [  NumTables-1:0][  NumCopies-1:0]                  heal_good_s5;
  logic [  NumTables-1:0][  NumCopies-1:0]                  report_s7;
  logic [  NumTables-1:0][  NumCopies-1:0][   ErrPartW-1:0] report_part_s7;
  logic [  NumTables-1:0][  NumCopies-1:0][StrideAddrW-1:0] report_row_s7;

  esn_stride_control #(
      .NumTables (NumTables),
      .FirstTable(TblSportHigh)
  ) u_control (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_adv         (intake_adv),
      .intake_slot        (intake_slot),
      .update_pass        (update_pass),
      .update_repair_clear(update_repair_clear),
      .repair_target      (target_s5),
      .repair_here        (target_here),
      .repair_mask        (repair_mask),
      .repair_value       (repair_value),
      .error_s6           (error_s6),
      .part_parity_s6     (part_parity_s6),
      .part_data_s6       (part_data_s6),
      .heal_good_s5       (heal_good_s5),
      .report_s7          (report_s7),
      .report_part_s7     (report_part_s7),
      .report_row_s7      (report_row_s7),
      .key_s5             (key_s5),
      .key_lane_s5        (key_lane_s5),
      .idle_s5            (idle_s5),
      .init_s5            (init_s5),
      .check_s5           (check_s5),
      .slot_row_s5        (slot_row_s5),
      .init_row_s5        (init_row_s5),
      .narrow_read_s5     (pass_read_s5),
      .narrow_write_s5    (pass_write_s5),
      .narrow_row_s5      (pass_row_s5),
      .wide_read_s5       (wide_read_s5),
      .wide_write_s5      (wide_write_s5),
      .wide_read_row_s5   (wide_read_row_s5),
      .wide_write_row_s5  (wide_write_row_s5),
      .target_read_s5     (target_read_s5),
      .target_load_s5     (target_load_s5),
      .target_write_s5    (target_write_s5),
      .rebuild_read_s5    (rebuild_read_s5),
      .pass_target_s6     (pass_target_s6),
      .pass_copy_s6       (pass_copy_s6),
      .repair_acc         (repair_acc),
      .repair_ok          (range_update_repair_ok),
      .heal_sts           (range_update_heal_sts),
      .resolve_error_s6   (range_resolve_error_s6),
      .scrub_err          (range_scrub_err)
  );

  // TABLE ACCESS
  // Repair and heal slots read or write the posted target row in the target
  // table only.
  logic [  NumCopies-1:0]                 read_en_s5;
  logic [StrideAddrW-1:0]                 read_row_s5;  // of every slot but a key
  logic                                   write_en_s5;
  logic [StrideAddrW-1:0]                 write_row_s5;
  logic [  NumTables-1:0]                 part_read_s5;
  logic [  NumTables-1:0]                 part_write_s5;
  logic [  NumTables-1:0][NumCopies-1:0] table_read_s5;
  logic [  NumTables-1:0]                 table_write_s5;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_read_en
    assign read_en_s5[copy] = key_lane_s5[copy] || idle_s5 || pass_read_s5;
  end

  assign read_row_s5  = ({StrideAddrW{pass_read_s5}} & pass_row_s5) |
      ({StrideAddrW{target_read_s5}} & update_repair_target.row[StrideAddrW-1:0]) |
      ({StrideAddrW{!(key_s5 || pass_read_s5 || target_read_s5)}} & slot_row_s5);
  assign write_en_s5  = init_s5 || pass_write_s5;
  assign write_row_s5 = init_s5 ? init_row_s5 : pass_row_s5;

  for (genvar index = 0; index < NumTables; index++) begin : gen_table
    assign target_s5[index] = update_repair_target.table_id == (TblSportHigh + 6'(index));
    assign part_read_s5[index] = target_s5[index] && target_load_s5;
    assign part_write_s5[index] = target_s5[index] && target_write_s5;
    assign table_read_s5[index] = read_en_s5 | {NumCopies{target_s5[index] && target_read_s5}};
    assign table_write_s5[index] = write_en_s5 || part_write_s5[index];
  end

  // TABLES
  logic [ NumPorts-1:0][    L4PortW-1:0]                pass_lo;
  logic [ NumPorts-1:0][    L4PortW-1:0]                pass_hi;
  logic [NumTables-1:0][StrideAddrW-1:0]                row_s6;
  logic [ NumPorts-1:0][  NumCopies-1:0][NumCols-1:0][HighCodeW-1:0] high_s6;
  logic [ NumPorts-1:0][  NumCopies-1:0][NumCols-1:0][ LowCodeW-1:0] low_s6;
  logic [ NumPorts-1:0][   NumLanes-1:0][NumCols-1:0]                port_match_s6;
  logic [ NumPorts-1:0][  HighCodeW-1:0]                high_value_s6;
  logic [ NumPorts-1:0][   LowCodeW-1:0]                low_value_s6;
  logic [NumTables-1:0][StrideAddrW-1:0]                table_row_s5;

  assign pass_lo = {update_pass.dport_lo, update_pass.sport_lo};
  assign pass_hi = {update_pass.dport_hi, update_pass.sport_hi};

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    localparam int unsigned HighTable = 2 * port;
    localparam int unsigned LowTable = 2 * port + 1;

    logic [      ByteW-1:0] lo_high;
    logic [      ByteW-1:0] lo_low;
    logic [      ByteW-1:0] hi_high;
    logic [      ByteW-1:0] hi_low;
    logic [      ByteW-1:0] high_row;
    logic [      ByteW-1:0] low_row;
    logic [  HighCodeW-1:0] high_value;
    logic [   LowCodeW-1:0] low_value;
    logic [  NumCopies-1:0][StrideAddrW-1:0] high_read_row_s5;
    logic [  NumCopies-1:0][StrideAddrW-1:0] low_read_row_s5;

    assign lo_high  = pass_lo[port][L4PortW-1-:ByteW];
    assign lo_low   = pass_lo[port][ByteW-1:0];
    assign hi_high  = pass_hi[port][L4PortW-1-:ByteW];
    assign hi_low   = pass_hi[port][ByteW-1:0];
    assign high_row = row_s6[HighTable][ByteW-1:0];
    assign low_row  = row_s6[LowTable][ByteW-1:0];

    // The key, pass and target reads are distinct slots, so the row is an
    // AND-OR of the candidates and no select waits for another. Lane k's key
    // reads copy k.
    for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy_row
      assign high_read_row_s5[copy] = read_row_s5 | ({StrideAddrW{key_s5}} &
          StrideAddrW'(key_port_q[StageStrideRead][copy][port][L4PortW-1-:ByteW]));
      assign low_read_row_s5[copy] = read_row_s5 | ({StrideAddrW{key_s5}} &
          StrideAddrW'(key_port_q[StageStrideRead][copy][port][ByteW-1:0]));
    end

    assign table_row_s5[HighTable] = part_write_s5[HighTable] ?
        update_repair_target.row[StrideAddrW-1:0] : write_row_s5;
    assign table_row_s5[LowTable] = part_write_s5[LowTable] ?
        update_repair_target.row[StrideAddrW-1:0] : write_row_s5;
    assign high_value_s6[port] = high_value;
    assign low_value_s6[port] = low_value;

    // High code of row v for bounds [lo, hi]
    always_comb begin
      high_value = HighOutside;
      if ((high_row > lo_high) && (high_row < hi_high)) begin
        high_value = HighInside;
      end else if ((high_row == hi_high) && (hi_high > lo_high)) begin
        high_value = HighAtUpper;
      end else if ((high_row == lo_high) && (lo_high < hi_high)) begin
        high_value = HighAtLower;
      end else if ((high_row == lo_high) && (lo_high == hi_high)) begin
        high_value = HighAtBoth;
      end
    end

    assign low_value = {low_row <= hi_low, low_row >= lo_low};

    esn_bvmem_stride #(
        .NumColumns(NumCols),
        .ColumnBits(HighCodeW),
        .NumBanks  (1)
    ) u_high (
        .clk             (clk),
        .rst_n           (rst_n),
        .intake_adv      (intake_adv),
        .read_en_s5      (table_read_s5[HighTable]),
        .read_row_s5     (high_read_row_s5),
        .read_check_s5   (check_s5),
        .read_load_s5    (pass_read_s5 || part_read_s5[HighTable]),
        .read_verbatim_s5(1'b0),
        .read_part_s5    (part_read_s5[HighTable]),
        .read_rebuild_s5 (target_s5[HighTable] && rebuild_read_s5),
        .write_en_s5     (table_write_s5[HighTable]),
        .write_row_s5    (table_row_s5[HighTable]),
        .write_init_s5   (init_s5),
        .write_copy_s5   (1'b0),
        .pass_keep_s6    (resolve_valid),
        .pass_target_s6  (pass_target_s6),
        .pass_value_s6   (high_value),
        .pass_copy_s6    (pass_copy_s6),
        .pass_source_s6  (update_pass.source),
        .pass_written_s6 (update_written),
        .repair_part     (update_repair_target.part),
        .repair_acc      (repair_acc),
        .rdata_s6        (high_s6[port]),
        .row_s6          (row_s6[HighTable]),
        .error_s6        (error_s6[HighTable]),
        .part_data_s6    (part_data_s6[HighTable]),
        .part_parity_s6  (part_parity_s6[HighTable]),
        .heal_good_s5    (heal_good_s5[HighTable]),
        .report_s7       (report_s7[HighTable]),
        .report_part_s7  (report_part_s7[HighTable]),
        .report_row_s7   (report_row_s7[HighTable])
    );

    esn_bvmem_stride #(
        .NumColumns(NumCols),
        .ColumnBits(LowCodeW),
        .NumBanks  (1)
    ) u_low (
        .clk             (clk),
        .rst_n           (rst_n),
        .intake_adv      (intake_adv),
        .read_en_s5      (table_read_s5[LowTable]),
        .read_row_s5     (low_read_row_s5),
        .read_check_s5   (check_s5),
        .read_load_s5    (pass_read_s5 || part_read_s5[LowTable]),
        .read_verbatim_s5(1'b0),
        .read_part_s5    (part_read_s5[LowTable]),
        .read_rebuild_s5 (target_s5[LowTable] && rebuild_read_s5),
        .write_en_s5     (table_write_s5[LowTable]),
        .write_row_s5    (table_row_s5[LowTable]),
        .write_init_s5   (init_s5),
        .write_copy_s5   (1'b0),
        .pass_keep_s6    (resolve_valid),
        .pass_target_s6  (pass_target_s6),
        .pass_value_s6   (low_value),
        .pass_copy_s6    (pass_copy_s6),
        .pass_source_s6  (update_pass.source),
        .pass_written_s6 (update_written),
        .repair_part     (update_repair_target.part),
        .repair_acc      (repair_acc),
        .rdata_s6        (low_s6[port]),
        .row_s6          (row_s6[LowTable]),
        .error_s6        (error_s6[LowTable]),
        .part_data_s6    (part_data_s6[LowTable]),
        .part_parity_s6  (part_parity_s6[LowTable]),
        .heal_good_s5    (heal_good_s5[LowTable]),
        .report_s7       (report_s7[LowTable]),
        .report_part_s7  (report_part_s7[LowTable]),
        .report_row_s7   (report_row_s7[LowTable])
    );

    // RANGE COMBINE
    // Low bit 1 is "at or below the upper low byte", bit 0 "at or above the
    // lower low byte". Lane k combines copy k.
    for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
      for (genvar column = 0; column < NumCols; column++) begin : gen_combine
        logic [HighCodeW-1:0] high;
        logic [ LowCodeW-1:0] low;

        assign high = high_s6[port][lane][column];
        assign low = low_s6[port][lane][column];

        assign port_match_s6[port][lane][column] = (high == HighInside) ||
            ((high == HighAtUpper) && low[1]) ||
            ((high == HighAtLower) && low[0]) ||
            ((high == HighAtBoth) && low[1] && low[0]);
      end
    end
  end

  // PART ACCUMULATOR
  // A repair builds its part one column at a time, from the same code logic
  // as a pass step at the logged row. A column's code bits that fall outside
  // the part are dropped, so a column straddling two parts is supplied to
  // each part's repair.
  localparam int unsigned OffsetW = ColW + 4;

  logic                              target_high;
  logic                              target_port;
  logic [HighCodeW-1:0]              target_value;
  logic [  OffsetW-1:0]              target_base;
  logic [HighCodeW-1:0][OffsetW-1:0] target_offset;  // from the first bit of the part

  assign target_here = (update_repair_target.table_id >= TblSportHigh) &&
      (update_repair_target.table_id <= TblDportLow);
  assign target_high = update_repair_target.table_id[0];  // 19 and 21
  assign target_port = update_repair_target.table_id >= TblDportHigh;
  assign target_value = target_high ? high_value_s6[target_port] :
      HighCodeW'(low_value_s6[target_port]);

  // row bit of code bit 0
  assign target_base = target_high ?
      (OffsetW'(update_pass.column) * OffsetW'(HighCodeW)) :
      (OffsetW'(update_pass.column) * OffsetW'(LowCodeW));

  for (genvar code_bit = 0; code_bit < HighCodeW; code_bit++) begin : gen_offset
    assign target_offset[code_bit] = target_base + OffsetW'(code_bit) -
        (OffsetW'(update_repair_target.part) << $clog2(PartBits));
  end

  always_comb begin
    repair_mask  = '0;
    repair_value = '0;
    for (int code_bit = 0; code_bit < HighCodeW; code_bit++) begin
      if ((target_high || (code_bit < LowCodeW)) &&
          (target_offset[code_bit] < OffsetW'(PartBits))) begin
        repair_mask[target_offset[code_bit][$clog2(PartBits)-1:0]]  = 1'b1;
        repair_value[target_offset[code_bit][$clog2(PartBits)-1:0]] = target_value[code_bit];
      end
    end
  end

  // MATCH
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_match
    assign range_resolve_match_s6[lane] = port_match_s6[0][lane] & port_match_s6[1][lane];
  end

endmodule
