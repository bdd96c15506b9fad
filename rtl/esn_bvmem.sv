// Bit-vector stride memories.
module esn_bvmem
  import esn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake_adv,
    input esn_slot_t [NumStages-1:0] intake_slot,
    input esn_key_t [NumLanes-1:0] intake_key_s0,
    input logic [NumLanes-1:0][EthCodeW-1:0] vmap_bvmem_eth_code_s2,
    input logic [NumLanes-1:0][ProtoCodeW-1:0] vmap_bvmem_proto_code_s2,
    input logic [NumLanes-1:0][LabelW-1:0] pfx_bvmem_sip_label_s5,
    input logic [NumLanes-1:0][LabelW-1:0] pfx_bvmem_dip_label_s5,
    // verilator lint_off UNUSEDSIGNAL
    input esn_pass_t update_pass,  // port bounds are for the range tables
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumLabels-1:0] pfxmgr_bvmem_sip_cover,
    input logic [NumLabels-1:0] pfxmgr_bvmem_dip_cover,
    input logic [NumCols-1:0] resolve_valid,
    input logic [NumCols-1:0] update_written,
    input esn_target_t update_repair_target,
    input logic update_repair_clear,
    output logic bvmem_update_repair_ok,
    output esn_heal_sts_t bvmem_update_heal_sts,
    output logic [NumLanes-1:0][NumCols-1:0] bvmem_resolve_match_s6,
    output logic [NumLanes-1:0] bvmem_resolve_error_s6,
    output esn_err_rpt_t bvmem_scrub_err
);

  localparam int unsigned NumTables = 3 + NumSmallStrides + NumMacStrides;
  localparam int unsigned TableCode = 32'(TblCode);
  localparam int unsigned TableSip = 32'(TblSipLabel);
  localparam int unsigned TableDip = 32'(TblDipLabel);
  localparam int unsigned TableSmall = 32'(TblSmall0);
  localparam int unsigned TableMac = 32'(TblMac0);

  // 512-row tables are two banks of 256 rows
  function automatic int unsigned table_bank_count(input int unsigned index);
    if (index < TableSmall) begin
      return 2;
    end else if (index < TableMac) begin
      return (small_stride_width(index - TableSmall) == StrideAddrW) ? 2 : 1;
    end
    return (mac_stride_width(index - TableMac) == StrideAddrW) ? 2 : 1;
  endfunction

  // KEY FIELDS, STAGES 1 TO 4
  logic [StageLongest:StageHash][NumLanes-1:0][SmallW-1:0] key_small_q;
  logic [StageLongest:StageHash][NumLanes-1:0][MacW-1:0] key_mac_q;
  logic [StageLongest:StageBucketCheck][NumLanes-1:0][EthCodeW-1:0] vmap_eth_code_q;
  logic [StageLongest:StageBucketCheck][NumLanes-1:0][ProtoCodeW-1:0] vmap_proto_code_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        key_small_q[StageHash][lane] <= small_bits(intake_key_s0[lane]);
        key_mac_q[StageHash][lane]   <= mac_bits(intake_key_s0[lane]);
      end
      for (int stage = StageHash + 1; stage <= StageLongest; stage++) begin
        key_small_q[stage] <= key_small_q[stage-1];
        key_mac_q[stage]   <= key_mac_q[stage-1];
      end
      vmap_eth_code_q[StageBucketCheck]   <= vmap_bvmem_eth_code_s2;
      vmap_proto_code_q[StageBucketCheck] <= vmap_bvmem_proto_code_s2;
      for (int stage = StageBucketCheck + 1; stage <= StageLongest; stage++) begin
        vmap_eth_code_q[stage]   <= vmap_eth_code_q[stage-1];
        vmap_proto_code_q[stage] <= vmap_proto_code_q[stage-1];
      end
    end
  end

  // SLOT DECODE, REPAIR REGISTERS AND REPORT
  // verilator lint_off UNUSEDSIGNAL
  logic                                    key_s5;  // rows and enables come from stage 4
  logic [   NumLanes-1:0]                  key_lane_s5;
  logic                                    idle_s5;
  logic                                    init_s5;
  logic [StrideAddrW-1:0]                  slot_row_s5;
  logic [StrideAddrW-1:0]                  init_row_s5;
  logic                                    narrow_write_s5;
  logic [StrideAddrW-1:0]                  narrow_row_s5;
  logic                                    wide_write_s5;
  logic [StrideAddrW-1:0]                  wide_read_row_s5;
  logic [StrideAddrW-1:0]                  wide_write_row_s5;
  logic                                    target_read_s5;
  logic                                    target_write_s5;
  // verilator lint_on UNUSEDSIGNAL
  logic [  NumCopies-1:0]                  check_s5;
  logic                                    narrow_read_s5;
  logic                                    wide_read_s5;
  logic                                    target_load_s5;
  logic                                    rebuild_read_s5;
  logic [    NumCols-1:0]                  pass_target_s6;
  logic                                    pass_copy_s6;
  logic [  NumTables-1:0]                  target_table_q;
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
      .FirstTable(TblCode)
  ) u_control (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_adv         (intake_adv),
      .intake_slot        (intake_slot),
      .update_pass        (update_pass),
      .update_repair_clear(update_repair_clear),
      .repair_target      (target_table_q),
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
      .narrow_read_s5     (narrow_read_s5),
      .narrow_write_s5    (narrow_write_s5),
      .narrow_row_s5      (narrow_row_s5),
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
      .repair_ok          (bvmem_update_repair_ok),
      .heal_sts           (bvmem_update_heal_sts),
      .resolve_error_s6   (bvmem_resolve_error_s6),
      .scrub_err          (bvmem_scrub_err)
  );

  // LABEL ROW COPY
  // verilator lint_off UNUSEDSIGNAL
  esn_slot_t                  slot_s5;  // kind, uop and engine only
  // verilator lint_on UNUSEDSIGNAL
  logic      [NumEngines-1:0] copy_read_s5;
  logic      [NumEngines-1:0] copy_write_s5;

  assign slot_s5 = intake_slot[StageStrideRead];

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_copy
    assign copy_read_s5[engine] = (slot_s5.kind == SlotUpdate) && (slot_s5.uop == UopRowRead) &&
        (slot_s5.engine == 1'(engine));
    assign copy_write_s5[engine] = (slot_s5.kind == SlotUpdate) && (slot_s5.uop == UopRowWrite) &&
        (slot_s5.engine == 1'(engine));
  end

  // REPAIR TARGET DECODE
  // The posted target is held from before its first slot is requested, so
  // the registered decode is current by the time that slot reaches stage 4.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_table_q <= '0;
    end else begin
      for (int index = 0; index < NumTables; index++) begin
        target_table_q[index] <= update_repair_target.table_id == 6'(index);
      end
    end
  end

  // STAGE 4 SLOT DECODE
  // The same decode as the stride control's, one stage earlier, for the
  // access registers below.
  localparam int unsigned StepW = $clog2(PassSteps);

  // verilator lint_off UNUSEDSIGNAL
  esn_slot_t                   slot_s4;  // kind, uop, engine, arg and lanes only
  // verilator lint_on UNUSEDSIGNAL
  logic                        key_s4;
  logic      [   NumLanes-1:0] key_lane_s4;
  logic                        idle_s4;
  logic                        init_s4;
  logic                        update_s4;
  logic                        pass_s4;
  logic      [      StepW-1:0] step_s4;
  logic      [StrideAddrW-1:0] step_prev_s4;
  logic      [StrideAddrW-1:0] slot_row_s4;
  logic      [StrideAddrW-1:0] init_row_s4;
  logic                        wide_read_s4;
  logic                        wide_write_s4;
  logic                        narrow_read_s4;
  logic                        narrow_write_s4;
  logic      [StrideAddrW-1:0] wide_read_row_s4;
  logic      [StrideAddrW-1:0] wide_write_row_s4;
  logic      [StrideAddrW-1:0] narrow_row_s4;
  logic                        target_read_s4;
  logic                        target_write_s4;  // heal write or rebuild write
  logic                        rebuild_write_s4;
  logic      [ NumEngines-1:0] copy_read_s4;
  logic      [ NumEngines-1:0] copy_write_s4;

  assign slot_s4        = intake_slot[StageLongest];
  assign key_s4         = slot_s4.kind == SlotKey;
  assign key_lane_s4[0] = key_s4;
  assign idle_s4        = slot_s4.kind == SlotIdle;
  assign init_s4        = slot_s4.kind == SlotInit;
  assign update_s4      = slot_s4.kind == SlotUpdate;
  assign pass_s4        = update_s4 && (slot_s4.uop == UopPass);
  assign step_s4        = slot_s4.arg[StepW-1:0];
  assign step_prev_s4   = step_s4[StrideAddrW-1:0] - StrideAddrW'(1);
  assign slot_row_s4    = slot_s4.arg[StrideAddrW-1:0];
  assign init_row_s4    = {1'b0, slot_s4.arg[BankRowW-1:0]};

  for (genvar lane = 1; lane < NumLanes; lane++) begin : gen_lane_s4
    assign key_lane_s4[lane] = key_s4 && slot_s4.lanes[lane];
  end

  assign wide_read_s4 = pass_s4 && (step_s4 < StepW'(PassSteps - 1));
  assign wide_write_s4 = pass_s4 && (step_s4 != '0) && (step_s4 <= StepW'(PassSteps - 1));
  assign narrow_read_s4 = wide_read_s4 && !step_s4[0];
  assign narrow_write_s4 = pass_s4 && step_s4[0] && !step_s4[StepW-1];
  assign wide_read_row_s4 = {step_s4[0], step_s4[BankRowW:1]};
  assign wide_write_row_s4 = {step_prev_s4[0], step_prev_s4[BankRowW:1]};
  assign narrow_row_s4 = {1'b0, step_s4[BankRowW:1]};

  assign target_read_s4 = update_s4 && ((slot_s4.uop == UopRepAcc) ||
      (((slot_s4.uop == UopRepWrite) || (slot_s4.uop == UopHeal)) && !slot_s4.arg[0]));
  assign target_write_s4 = update_s4 &&
      ((slot_s4.uop == UopRepWrite) || (slot_s4.uop == UopHeal)) && slot_s4.arg[0];
  assign rebuild_write_s4 = update_s4 && (slot_s4.uop == UopRepWrite) && slot_s4.arg[0];

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_copy_s4
    assign copy_read_s4[engine] = update_s4 && (slot_s4.uop == UopRowRead) &&
        (slot_s4.engine == 1'(engine));
    assign copy_write_s4[engine] = update_s4 && (slot_s4.uop == UopRowWrite) &&
        (slot_s4.engine == 1'(engine));
  end

  // TABLE ACCESS
  logic [NumTables-1:0][   NumLanes-1:0][StrideAddrW-1:0] key_row_s4;
  logic [NumTables-1:0][  NumCopies-1:0]                  read_en_s5;
  logic [NumTables-1:0][  NumCopies-1:0][StrideAddrW-1:0] read_row_s5;
  logic [NumTables-1:0]                                   read_load_s5;
  logic [NumTables-1:0]                                   read_verbatim_s5;
  logic [NumTables-1:0]                                   write_en_s5;
  logic [NumTables-1:0][StrideAddrW-1:0]                  write_row_s5;
  logic [NumTables-1:0]                                   write_init_s5;
  logic [NumTables-1:0]                                   write_copy_s5;
  logic [NumTables-1:0]                                   read_part_s5;
  logic [NumTables-1:0]                                   read_rebuild_s5;

  // Label tables take their key row in stage 5.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_row
    assign key_row_s4[TableCode][lane] = {
      vmap_eth_code_q[StageLongest][lane], vmap_proto_code_q[StageLongest][lane]
    };
    assign key_row_s4[TableSip][lane] = '0;
    assign key_row_s4[TableDip][lane] = '0;

    for (genvar stride = 0; stride < NumSmallStrides; stride++) begin : gen_small_row
      localparam int unsigned Lsb = small_stride_lsb(stride);
      localparam int unsigned Width = small_stride_width(stride);

      assign key_row_s4[TableSmall+stride][lane] =
          StrideAddrW'(key_small_q[StageLongest][lane][Lsb+:Width]);
    end

    for (genvar stride = 0; stride < NumMacStrides; stride++) begin : gen_mac_row
      localparam int unsigned Lsb = mac_stride_lsb(stride);
      localparam int unsigned Width = mac_stride_width(stride);

      assign key_row_s4[TableMac+stride][lane] =
          StrideAddrW'(key_mac_q[StageLongest][lane][Lsb+:Width]);
    end
  end

  for (genvar index = 0; index < NumTables; index++) begin : gen_access
    localparam bit Wide = table_bank_count(index) == 2;
    localparam bit Label = (index == TableSip) || (index == TableDip);
    localparam int unsigned Engine = (index == TableDip) ? 1 : 0;

    logic pass_read;
    logic copy_read;
    logic copy_write;
    logic target;
    logic part_read;

    assign pass_read               = Wide ? wide_read_s5 : narrow_read_s5;
    assign copy_read               = Label && copy_read_s5[Engine];
    assign copy_write              = Label && copy_write_s5[Engine];
    assign target                  = target_table_q[index];
    assign part_read               = target && target_load_s5;

    assign read_load_s5[index]     = pass_read || copy_read || part_read;
    assign read_verbatim_s5[index] = copy_read;
    assign read_part_s5[index]     = part_read;
    assign read_rebuild_s5[index]  = target && rebuild_read_s5;
    assign write_copy_s5[index]    = copy_write;

    // STAGE 5 ROWS AND ENABLES
    // The bank addresses are registered per table from the stage 4 slot, so
    // they start at local flops and not at the slot decode, which fans out to
    // every table and copy. A rebuild write still waits on the compare result,
    // which is only known in stage 5.
    logic                                    pass_read_s4;
    logic                                    pass_write_s4;
    logic                                    target_read;
    logic                                    target_write;
    logic [StrideAddrW-1:0]                  pass_read_row_s4;
    logic [StrideAddrW-1:0]                  pass_write_row_s4;
    logic [  NumCopies-1:0]                  read_en_q;
    logic [  NumCopies-1:0][StrideAddrW-1:0] read_row_q;
    logic                                    write_en_q;
    logic                                    rebuild_write_q;
    logic                                    write_init_q;
    logic [StrideAddrW-1:0]                  write_row_q;

    assign pass_read_s4      = Wide ? wide_read_s4 : narrow_read_s4;
    assign pass_write_s4     = Wide ? wide_write_s4 : narrow_write_s4;
    assign pass_read_row_s4  = Wide ? wide_read_row_s4 : narrow_row_s4;
    assign pass_write_row_s4 = Wide ? wide_write_row_s4 : narrow_row_s4;
    assign target_read       = target && target_read_s4;
    assign target_write      = target && target_write_s4;

    // Reset matches the init slot of row 0 that every stage holds out of reset.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_en_q       <= '0;
        read_row_q      <= '0;
        write_en_q      <= 1'b1;
        rebuild_write_q <= 1'b0;
        write_init_q    <= 1'b1;
        write_row_q     <= '0;
      end else if (intake_adv) begin
        write_en_q <= init_s4 || pass_write_s4 || (Label && copy_write_s4[Engine]) || target_write;
        rebuild_write_q <= target && rebuild_write_s4;
        write_init_q <= init_s4;

        // Lane k's key reads copy k; every other slot reads one row in every copy.
        for (int copy = 0; copy < NumCopies; copy++) begin
          read_en_q[copy] <= key_lane_s4[copy] || idle_s4 || pass_read_s4 ||
              (Label && copy_read_s4[Engine]) || target_read;
          read_row_q[copy] <= slot_row_s4;
          if (key_s4) begin
            read_row_q[copy] <= key_row_s4[index][copy];
          end else if (pass_read_s4) begin
            read_row_q[copy] <= pass_read_row_s4;
          end else if (target_read) begin
            read_row_q[copy] <= update_repair_target.row[StrideAddrW-1:0];
          end
        end

        write_row_q <= slot_row_s4;
        if (init_s4) begin
          write_row_q <= init_row_s4;
        end else if (pass_write_s4) begin
          write_row_q <= pass_write_row_s4;
        end else if (target_write) begin
          write_row_q <= update_repair_target.row[StrideAddrW-1:0];
        end
      end
    end

    if (Label) begin : gen_label
      logic                            key_q;
      logic [NumLanes-1:0][LabelW-1:0] label_s5;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          key_q <= 1'b0;
        end else if (intake_adv) begin
          key_q <= key_s4;
        end
      end

      assign label_s5 = (index == TableDip) ? pfx_bvmem_dip_label_s5 : pfx_bvmem_sip_label_s5;

      for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy
        assign read_row_s5[index][copy] = key_q ? StrideAddrW'(label_s5[copy]) : read_row_q[copy];
      end
    end else begin : gen_key
      assign read_row_s5[index] = read_row_q;
    end

    assign read_en_s5[index]    = read_en_q;
    assign write_en_s5[index]   = write_en_q && !(rebuild_write_q && !bvmem_update_repair_ok);
    assign write_row_s5[index]  = write_row_q;
    assign write_init_s5[index] = write_init_q;
  end

  // TABLES
  logic [NumTables-1:0][StrideAddrW-1:0]                row_s6;
  logic [NumTables-1:0]                                 value_s6;
  logic [NumTables-1:0][  NumCopies-1:0][  NumCols-1:0] rdata_s6;

  assign value_s6[TableCode] =
      (update_pass.eth_any || (row_s6[TableCode][StrideAddrW-1-:EthCodeW] == update_pass.eth_code)) &&
      (update_pass.proto_any || (row_s6[TableCode][ProtoCodeW-1:0] == update_pass.proto_code));
  assign value_s6[TableSip] = pfxmgr_bvmem_sip_cover[row_s6[TableSip]];
  assign value_s6[TableDip] = pfxmgr_bvmem_dip_cover[row_s6[TableDip]];

  for (genvar index = 0; index < TableMac; index++) begin : gen_full
    localparam int unsigned Banks = table_bank_count(index);

    esn_bvmem_stride #(
        .NumColumns(NumCols),
        .ColumnBits(1),
        .NumBanks  (Banks)
    ) u_stride (
        .clk             (clk),
        .rst_n           (rst_n),
        .intake_adv      (intake_adv),
        .read_en_s5      (read_en_s5[index]),
        .read_row_s5     (read_row_s5[index]),
        .read_check_s5   (check_s5),
        .read_load_s5    (read_load_s5[index]),
        .read_verbatim_s5(read_verbatim_s5[index]),
        .read_part_s5    (read_part_s5[index]),
        .read_rebuild_s5 (read_rebuild_s5[index]),
        .write_en_s5     (write_en_s5[index]),
        .write_row_s5    (write_row_s5[index]),
        .write_init_s5   (write_init_s5[index]),
        .write_copy_s5   (write_copy_s5[index]),
        .pass_keep_s6    (resolve_valid),
        .pass_target_s6  (pass_target_s6),
        .pass_value_s6   (value_s6[index]),
        .pass_copy_s6    (pass_copy_s6),
        .pass_source_s6  (update_pass.source),
        .pass_written_s6 (update_written),
        .repair_part     (update_repair_target.part),
        .repair_acc      (repair_acc),
        .rdata_s6        (rdata_s6[index]),
        .row_s6          (row_s6[index]),
        .error_s6        (error_s6[index]),
        .part_data_s6    (part_data_s6[index]),
        .part_parity_s6  (part_parity_s6[index]),
        .heal_good_s5    (heal_good_s5[index]),
        .report_s7       (report_s7[index]),
        .report_part_s7  (report_part_s7[index]),
        .report_row_s7   (report_row_s7[index])
    );
  end

  for (genvar stride = 0; stride < NumSmallStrides; stride++) begin : gen_small_value
    localparam int unsigned Lsb = small_stride_lsb(stride);
    localparam int unsigned Width = small_stride_width(stride);

    assign value_s6[TableSmall+stride] =
        ((row_s6[TableSmall+stride][Width-1:0] ^ update_pass.small_value[Lsb+:Width]) &
         update_pass.small_mask[Lsb+:Width]) == '0;
  end

  for (genvar stride = 0; stride < NumMacStrides; stride++) begin : gen_mac
    localparam int unsigned Lsb = mac_stride_lsb(stride);
    localparam int unsigned Width = mac_stride_width(stride);
    localparam int unsigned Banks = table_bank_count(TableMac + stride);

    logic [NumCopies-1:0][NumMacCols-1:0] mac_rdata_s6;

    assign value_s6[TableMac+stride] =
        ((row_s6[TableMac+stride][Width-1:0] ^ update_pass.mac_value[Lsb+:Width]) &
         update_pass.mac_mask[Lsb+:Width]) == '0;

    esn_bvmem_stride #(
        .NumColumns(NumMacCols),
        .ColumnBits(1),
        .NumBanks  (Banks)
    ) u_stride (
        .clk             (clk),
        .rst_n           (rst_n),
        .intake_adv      (intake_adv),
        .read_en_s5      (read_en_s5[TableMac+stride]),
        .read_row_s5     (read_row_s5[TableMac+stride]),
        .read_check_s5   (check_s5),
        .read_load_s5    (read_load_s5[TableMac+stride]),
        .read_verbatim_s5(read_verbatim_s5[TableMac+stride]),
        .read_part_s5    (read_part_s5[TableMac+stride]),
        .read_rebuild_s5 (read_rebuild_s5[TableMac+stride]),
        .write_en_s5     (write_en_s5[TableMac+stride]),
        .write_row_s5    (write_row_s5[TableMac+stride]),
        .write_init_s5   (write_init_s5[TableMac+stride]),
        .write_copy_s5   (write_copy_s5[TableMac+stride]),
        .pass_keep_s6    (resolve_valid[NumMacCols-1:0]),
        .pass_target_s6  (pass_target_s6[NumMacCols-1:0]),
        .pass_value_s6   (value_s6[TableMac+stride]),
        .pass_copy_s6    (pass_copy_s6),
        .pass_source_s6  (update_pass.source),
        .pass_written_s6 (update_written[NumMacCols-1:0]),
        .repair_part     (update_repair_target.part),
        .repair_acc      (repair_acc),
        .rdata_s6        (mac_rdata_s6),
        .row_s6          (row_s6[TableMac+stride]),
        .error_s6        (error_s6[TableMac+stride]),
        .part_data_s6    (part_data_s6[TableMac+stride]),
        .part_parity_s6  (part_parity_s6[TableMac+stride]),
        .heal_good_s5    (heal_good_s5[TableMac+stride]),
        .report_s7       (report_s7[TableMac+stride]),
        .report_part_s7  (report_part_s7[TableMac+stride]),
        .report_row_s7   (report_row_s7[TableMac+stride])
    );

    // blocks without MAC strides match any MAC
    for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy
      assign rdata_s6[TableMac+stride][copy][NumMacCols-1:0] = mac_rdata_s6[copy];

      if (NumMacCols < NumCols) begin : gen_no_mac
        assign rdata_s6[TableMac+stride][copy][NumCols-1:NumMacCols] = '1;
      end
    end
  end

  // PART ACCUMULATOR
  // A repair builds its part one column at a time, from the same descriptor
  // logic as a pass step at the logged row. The table select is one-hot, so
  // the target is picked by an AND-OR.
  logic target_value;

  assign target_here = update_repair_target.table_id < 6'(NumTables);

  always_comb begin
    target_value = 1'b0;
    for (int index = 0; index < NumTables; index++) begin
      target_value |= target_table_q[index] && value_s6[index];
    end
  end

  assign repair_mask  = PartBits'(1) << update_pass.column[BlockColW:0];
  assign repair_value = {PartBits{target_value}};

  // MATCH
  // Lane k ANDs copy k of every stride.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      bvmem_resolve_match_s6[lane] = '1;
      for (int index = 0; index < NumTables; index++) begin
        bvmem_resolve_match_s6[lane] &= rdata_s6[index][lane];
      end
    end
  end

endmodule
