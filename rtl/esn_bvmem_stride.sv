// One stride or range table with its banks, row parity and pass buffer.
module esn_bvmem_stride
  import esn_pkg::*;
#(
    parameter int unsigned NumColumns = NumCols,
    parameter int unsigned ColumnBits = 1,
    parameter int unsigned NumBanks = 2,
    localparam int unsigned RowW = NumColumns * ColumnBits,
    localparam int unsigned NumParts = (RowW + PartBits - 1) / PartBits,
    localparam int unsigned SourceW = (NumColumns > 1) ? $clog2(NumColumns) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic intake_adv,
    // STAGE 5 ACCESS
    input logic [NumCopies-1:0] read_en_s5,  // copy k reads lane k's key row
    input logic [NumCopies-1:0][StrideAddrW-1:0] read_row_s5,
    input logic [NumCopies-1:0] read_check_s5,  // key lane or idle slot
    input logic read_load_s5,  // row goes to the pass buffer
    input logic read_verbatim_s5,  // row copy, no modification
    input logic read_part_s5,  // heal or rebuild: only the repair part changes
    input logic read_rebuild_s5,  // the repair part takes the accumulator
    input logic write_en_s5,
    input logic [StrideAddrW-1:0] write_row_s5,
    input logic write_init_s5,  // zeros to every bank
    /* verilator lint_off UNUSEDSIGNAL */
    input logic write_copy_s5,  // only the bound checker tells row copies from passes
    /* verilator lint_on UNUSEDSIGNAL */
    // STAGE 6 PASS OPERANDS
    input logic [NumColumns-1:0] pass_keep_s6,
    input logic [NumColumns-1:0] pass_target_s6,
    input logic [ColumnBits-1:0] pass_value_s6,
    input logic pass_copy_s6,
    input logic [ColW-1:0] pass_source_s6,
    input logic [NumColumns-1:0] pass_written_s6,  // columns that may hold data
    // REPAIR OPERANDS
    input logic [ErrPartW-1:0] repair_part,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PartBits-1:0] repair_acc,  // a narrow table uses the low bits only
    /* verilator lint_on UNUSEDSIGNAL */
    // STAGE 6 RESULT
    output logic [NumCopies-1:0][RowW-1:0] rdata_s6,
    output logic [StrideAddrW-1:0] row_s6,  // of copy 0, which every update slot reads
    output logic [NumCopies-1:0] error_s6,
    output logic [NumCopies-1:0][PartBits-1:0] part_data_s6,  // repair part as read, freed columns masked
    output logic [NumCopies-1:0] part_parity_s6,  // its parity bit with the freed columns folded in
    // STAGE 5 HEAL RESULT
    output logic [NumCopies-1:0] heal_good_s5,  // healed repair part in the buffer reads good
    // STAGE 7 ERROR REPORT
    output logic [NumCopies-1:0] report_s7,  // one cycle, after the advance out of stage 6
    output logic [NumCopies-1:0][ErrPartW-1:0] report_part_s7,
    output logic [NumCopies-1:0][StrideAddrW-1:0] report_row_s7
);

  localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned ChunkBits = 32;  // parity is summed over chunks of a part
  localparam int unsigned NumChunks = PartBits / ChunkBits;

  // BANK ACCESS
  // Update, idle and init slots give every copy the same row. Writes go to
  // every copy, and only a key slot reads different rows.
  logic [NumCopies-1:0][NumBanks-1:0]               bank_ce;
  logic [ NumBanks-1:0]                             bank_we;
  logic [NumCopies-1:0][NumBanks-1:0][BankRowW-1:0] bank_addr;
  logic [NumCopies-1:0][NumBanks-1:0][    RowW-1:0] bank_rdata;
  logic [NumCopies-1:0][NumBanks-1:0][NumParts-1:0] bank_rparity;
  logic [NumCopies-1:0][    RowW-1:0]               write_data;
  logic [NumCopies-1:0][NumParts-1:0]               write_parity;
  logic [NumCopies-1:0][    RowW-1:0]               buffer_data_q;
  logic [NumCopies-1:0][    RowW-1:0]               buffer_write_data;
  logic [NumCopies-1:0][NumParts-1:0]               buffer_parity;
  logic [NumCopies-1:0][   BankW-1:0]               read_bank;
  logic [   BankW-1:0]                              write_bank;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_read_bank
    assign read_bank[copy] = (NumBanks > 1) ? BankW'(read_row_s5[copy][StrideAddrW-1]) : '0;
    assign write_data[copy] = write_init_s5 ? '0 : buffer_write_data[copy];
    assign write_parity[copy] = write_init_s5 ? '0 : buffer_parity[copy];
  end

  assign write_bank = (NumBanks > 1) ? BankW'(write_row_s5[StrideAddrW-1]) : '0;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic bank_write;

    assign bank_write = write_en_s5 && (write_init_s5 || (write_bank == BankW'(bank)));
    assign bank_we[bank] = bank_write;

    for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_port
      logic bank_read;

      assign bank_read = read_en_s5[copy] && (read_bank[copy] == BankW'(bank));
      assign bank_ce[copy][bank] = intake_adv && (bank_read || bank_write);
      assign bank_addr[copy][bank] = bank_write ? write_row_s5[BankRowW-1:0] :
          read_row_s5[copy][BankRowW-1:0];
    end

    // Copy 0 keeps the instance names of the single-lane build.
    esn_ram_sp #(
        .Depth(BankRows),
        .Width(RowW)
    ) u_data (
        .clk  (clk),
        .ce   (bank_ce[0][bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[0][bank]),
        .wdata(write_data[0]),
        .rdata(bank_rdata[0][bank])
    );

    esn_ram_sp #(
        .Depth(BankRows),
        .Width(NumParts)
    ) u_parity (
        .clk  (clk),
        .ce   (bank_ce[0][bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[0][bank]),
        .wdata(write_parity[0]),
        .rdata(bank_rparity[0][bank])
    );

    for (genvar copy = 1; copy < NumCopies; copy++) begin : gen_copy
      esn_ram_sp #(
          .Depth(BankRows),
          .Width(RowW)
      ) u_data (
          .clk  (clk),
          .ce   (bank_ce[copy][bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr[copy][bank]),
          .wdata(write_data[copy]),
          .rdata(bank_rdata[copy][bank])
      );

      esn_ram_sp #(
          .Depth(BankRows),
          .Width(NumParts)
      ) u_parity (
          .clk  (clk),
          .ce   (bank_ce[copy][bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr[copy][bank]),
          .wdata(write_parity[copy]),
          .rdata(bank_rparity[copy][bank])
      );
    end
  end

  // STAGE 6 CONTROL
  logic [NumCopies-1:0]                  check_s6;
  logic [NumCopies-1:0][StrideAddrW-1:0] copy_row_s6;
  logic                                  load_s6;
  logic                                  verbatim_s6;
  logic                                  part_s6;
  logic                                  rebuild_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s6    <= '0;
      load_s6     <= 1'b0;
      verbatim_s6 <= 1'b0;
      part_s6     <= 1'b0;
      rebuild_s6  <= 1'b0;
      copy_row_s6 <= '0;
    end else if (intake_adv) begin
      load_s6     <= read_en_s5[0] && read_load_s5;
      verbatim_s6 <= read_verbatim_s5;
      part_s6     <= read_part_s5;
      rebuild_s6  <= read_rebuild_s5;
      for (int copy = 0; copy < NumCopies; copy++) begin
        check_s6[copy] <= read_en_s5[copy] && read_check_s5[copy];
        if (read_en_s5[copy]) begin
          copy_row_s6[copy] <= (NumBanks > 1) ? read_row_s5[copy] :
              {1'b0, read_row_s5[copy][BankRowW-1:0]};
        end
      end
    end
  end

  assign row_s6 = copy_row_s6[0];

  // ROW OF THE BANK READ
  // The bank is the top row bit, and a one-bank table is read without an index.
  logic [NumCopies-1:0][NumParts-1:0] parity_s6;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_row
    if (NumBanks > 1) begin : gen_banks
      assign rdata_s6[copy]  = bank_rdata[copy][copy_row_s6[copy][StrideAddrW-1]];
      assign parity_s6[copy] = bank_rparity[copy][copy_row_s6[copy][StrideAddrW-1]];
    end else begin : gen_one_bank
      assign rdata_s6[copy]  = bank_rdata[copy][0];
      assign parity_s6[copy] = bank_rparity[copy][0];
    end
  end

  // ROW PARITY
  // Each bank's syndromes are formed on its own read data and the bank is
  // picked after the parity trees, for the error output by a flag per bank
  // set in stage 5. This keeps the bank select, which fans out to every data
  // bit, off the error path. The bank not read holds an older row, whose
  // syndromes are never picked.
  logic [NumCopies-1:0][NumBanks-1:0][NumParts-1:0] bank_syndrome;
  logic [NumCopies-1:0][NumBanks-1:0]               bank_check_s6;
  logic [NumCopies-1:0][NumParts-1:0]               syndrome_s6;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_syndrome_copy
    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_syndrome
      for (genvar part = 0; part < NumParts; part++) begin : gen_part
        localparam int unsigned PartLsb = part * PartBits;
        localparam int unsigned PartSize = (RowW - PartLsb < PartBits) ? RowW - PartLsb : PartBits;

        assign bank_syndrome[copy][bank][part] = bank_rparity[copy][bank][part] ^
            (^bank_rdata[copy][bank][PartLsb+:PartSize]);
      end
    end

    if (NumBanks > 1) begin : gen_bank_pick
      assign syndrome_s6[copy] = bank_syndrome[copy][copy_row_s6[copy][StrideAddrW-1]];
    end else begin : gen_one_bank
      assign syndrome_s6[copy] = bank_syndrome[copy][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_check_s6 <= '0;
    end else if (intake_adv) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          bank_check_s6[copy][bank] <= read_en_s5[copy] && read_check_s5[copy] &&
              (read_bank[copy] == BankW'(bank));
        end
      end
    end
  end

  // PASS MODIFICATION
  // The target column wins over its own valid bit, so a pass on a valid
  // column rewrites it.
  logic [NumColumns-1:0][ColumnBits-1:0] touched_columns;
  logic [      RowW-1:0]                 touched_bits;

  // Local copies of the copy operands keep the fan-out of the posted
  // operand register out of the source select. The operand is held from
  // before the first slot is requested, so the copy is current by the time a
  // slot reaches stage 6.
  logic [ColW-1:0] source_q;
  logic            copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= '0;
      copy_q   <= 1'b0;
    end else begin
      source_q <= pass_source_s6;
      copy_q   <= pass_copy_s6;
    end
  end

  // Columns past the table, as in MAC strides of non-MAC blocks, match anything.
  logic source_inside;

  if (NumColumns < (1 << ColW)) begin : gen_source_check
    assign source_inside = source_q < ColW'(NumColumns);
  end else begin : gen_source_all
    assign source_inside = 1'b1;
  end

  for (genvar column = 0; column < NumColumns; column++) begin : gen_column
    assign touched_columns[column] = {ColumnBits{pass_target_s6[column] || pass_keep_s6[column]}};
  end

  logic [NumColumns-1:0][ColumnBits-1:0] keep_columns;
  logic [NumColumns-1:0][ColumnBits-1:0] target_columns;
  logic [      RowW-1:0]                 keep_bits;
  logic [      RowW-1:0]                 target_bits;

  for (genvar column = 0; column < NumColumns; column++) begin : gen_masks
    assign keep_columns[column]   = {ColumnBits{pass_keep_s6[column]}};
    assign target_columns[column] = {ColumnBits{pass_target_s6[column]}};
  end

  assign touched_bits = touched_columns;
  assign keep_bits    = keep_columns;
  assign target_bits  = target_columns;

  // FREED COLUMNS
  // A column freed since the last pass may still hold its rule's bits, so a
  // heal clears it with a parity flip per cleared bit. A free column outside
  // the written set holds zeros unless a bit flipped, so clearing it takes no
  // parity flip, which heals that bit.
  logic [NumColumns-1:0][ColumnBits-1:0] freed_columns;
  logic [      RowW-1:0]                 freed_bits;

  for (genvar column = 0; column < NumColumns; column++) begin : gen_freed
    assign freed_columns[column] = {ColumnBits{pass_written_s6[column] && !pass_keep_s6[column]}};
  end

  assign freed_bits = freed_columns;

  // PARTS
  // The parity of a loaded part is kept as a base bit and one partial sum per
  // chunk of changed bits, and summed when the buffer is written. This takes
  // the wide parity trees out of the cycle that sees the macro read.
  logic [ NumParts-1:0]                                target_parts;
  logic [ NumParts-1:0]                                part_sel_s6;
  logic [NumCopies-1:0][ColumnBits-1:0]                target_value;
  logic [NumCopies-1:0][  NumParts-1:0]                next_base;
  logic [NumCopies-1:0][  NumParts-1:0]                next_zero;
  logic [NumCopies-1:0][  NumParts-1:0][NumChunks-1:0] next_chunks;
  logic [NumCopies-1:0][      RowW-1:0]                next_data;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_modify
    logic [NumColumns-1:0][ColumnBits-1:0] row_columns;
    logic [ColumnBits-1:0]                 source_value;
    logic [NumColumns-1:0][ColumnBits-1:0] pass_columns;
    logic [      RowW-1:0]                 pass_data;

    assign row_columns = rdata_s6[copy];
    assign source_value = source_inside ? row_columns[source_q[SourceW-1:0]] : '1;
    assign target_value[copy] = copy_q ? source_value : pass_value_s6;

    for (genvar column = 0; column < NumColumns; column++) begin : gen_column
      assign pass_columns[column] = pass_target_s6[column] ? target_value[copy] :
          (pass_keep_s6[column] ? row_columns[column] : '0);
    end

    assign pass_data = pass_columns;

    for (genvar part = 0; part < NumParts; part++) begin : gen_part
      localparam int unsigned PartLsb = part * PartBits;
      localparam int unsigned PartSize = (RowW - PartLsb < PartBits) ? RowW - PartLsb : PartBits;

      logic [PartSize-1:0]  read_bits;
      logic [PartSize-1:0]  counted_mask;
      logic [PartSize-1:0]  read_mask;
      logic [PartSize-1:0]  value_mask;
      logic [NumChunks-1:0] read_chunks;
      logic [NumChunks-1:0] value_chunks;
      logic                 untouched;
      logic                 keep_read;
      logic [PartSize-1:0]  data;
      logic                 base;
      logic                 zero;
      logic [NumChunks-1:0] chunks;
      logic                 acc_parity;

      assign read_bits = rdata_s6[copy][PartLsb+:PartSize];

      // CHANGED BITS
      // A bit outside the target column changes when it is cleared, and a
      // target bit when it differs from the written value. The parity of the
      // changed bits is therefore the parity of the read bits under a mask
      // that does not depend on the data, plus the target value bits that
      // fall in the chunk, so the copied value only meets the last gate of
      // each chunk.
      assign counted_mask = part_s6 ? freed_bits[PartLsb+:PartSize] : '1;
      assign read_mask = (~keep_bits[PartLsb+:PartSize] | target_bits[PartLsb+:PartSize]) &
          counted_mask;
      assign value_mask = target_bits[PartLsb+:PartSize] & counted_mask;

      always_comb begin
        read_chunks  = '0;
        value_chunks = '0;
        for (int chunk = 0; chunk < NumChunks; chunk++) begin
          logic [ColumnBits-1:0] value_sel;
          value_sel = '0;
          for (int index = chunk * ChunkBits; index < (chunk + 1) * ChunkBits; index++) begin
            if (index < PartSize) begin
              read_chunks[chunk] ^= read_bits[index] && read_mask[index];
              value_sel[(PartLsb+index)%ColumnBits] |= value_mask[index];
            end
          end
          value_chunks[chunk] = ^(value_sel & target_value[copy]);
        end
      end
      assign untouched  = ~|touched_bits[PartLsb+:PartSize];
      assign acc_parity = ^repair_acc[PartSize-1:0];

      // Row copies and the other parts of a heal or rebuild keep the row as read.
      assign keep_read  = verbatim_s6 || (part_s6 && !part_sel_s6[part]);

      // An untouched part is written as zeros with parity 0, which heals it.
      // Elsewhere the parity flips once per changed bit, so an older error stays.
      always_comb begin
        data   = pass_data[PartLsb+:PartSize];
        base   = parity_s6[copy][part];
        zero   = untouched;
        chunks = '0;
        if (keep_read) begin
          data = read_bits;
          zero = 1'b0;
        end else if (part_s6 && rebuild_s6) begin
          data = repair_acc[PartSize-1:0];
          base = acc_parity;
          zero = 1'b0;
        end else begin
          chunks = read_chunks ^ value_chunks;
        end
      end

      assign next_data[copy][PartLsb+:PartSize] = data;
      assign next_base[copy][part] = base;
      assign next_zero[copy][part] = zero;
      assign next_chunks[copy][part] = chunks;
    end
  end

  // REPAIR PART AS READ
  // The repair part and the freed columns are held from before a heal or
  // rebuild slot is requested, so they are registered here and are current
  // by the time the slot reaches stage 6. This keeps the part select and the
  // freed mask off the path from the unit's inputs to the part outputs.
  logic [NumParts-1:0] part_sel_q;
  logic [PartBits-1:0] freed_part_q;
  logic [PartBits-1:0] freed_part;

  always_comb begin
    freed_part = '0;
    for (int part = 0; part < NumParts; part++) begin
      for (int index = 0; index < PartBits; index++) begin
        if (part * PartBits + index < RowW) begin
          freed_part[index] |= (repair_part == ErrPartW'(part)) &&
              freed_bits[part*PartBits+index];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_sel_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        part_sel_q[part] <= repair_part == ErrPartW'(part);
      end
    end
  end

  always_ff @(posedge clk) begin
    freed_part_q <= freed_part;
  end

  assign part_sel_s6 = part_sel_q;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_part_read
    logic [PartBits-1:0] part_read;
    logic                part_parity;

    always_comb begin
      part_read   = '0;
      part_parity = |(part_sel_s6 & parity_s6[copy]);
      for (int part = 0; part < NumParts; part++) begin
        for (int index = 0; index < PartBits; index++) begin
          if (part * PartBits + index < RowW) begin
            part_read[index] |= part_sel_s6[part] && rdata_s6[copy][part*PartBits+index];
          end
        end
      end
    end

    assign part_data_s6[copy]   = part_read & ~freed_part_q;
    assign part_parity_s6[copy] = part_parity ^ (^(part_read & freed_part_q));
  end

  // COPY SOURCE CHECK
  // A copy out of a bad source part may carry a wrong bit, so a target part
  // that still reads good is written with inverted parity. The syndromes and
  // target parts are kept with the buffer and the decision is made at the write.
  logic [NumCopies-1:0][  NumParts-1:0] syndrome_q;
  logic [ NumParts-1:0]                 target_parts_q;
  logic [NumCopies-1:0]                 source_bad;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_source_bad
    logic [NumColumns-1:0] column_bad;

    for (genvar column = 0; column < NumColumns; column++) begin : gen_column_bad
      localparam int unsigned FirstPart = (column * ColumnBits) / PartBits;
      localparam int unsigned LastPart = (column * ColumnBits + ColumnBits - 1) / PartBits;

      assign column_bad[column] = |syndrome_q[copy][LastPart:FirstPart];
    end

    assign source_bad[copy] = copy_q && source_inside && column_bad[source_q[SourceW-1:0]];
  end

  for (genvar part = 0; part < NumParts; part++) begin : gen_target_part
    localparam int unsigned FirstColumn = (part * PartBits) / ColumnBits;
    localparam int unsigned LastColumn =
        (((part + 1) * PartBits - 1) / ColumnBits < NumColumns - 1) ?
        ((part + 1) * PartBits - 1) / ColumnBits : NumColumns - 1;

    assign target_parts[part] = |pass_target_s6[LastColumn:FirstColumn];
  end

  // PASS BUFFER
  // Every copy's row is kept, and the copy written is picked at the write.
  logic [NumCopies-1:0][NumParts-1:0]                base_q;
  logic [NumCopies-1:0][NumParts-1:0]                zero_q;
  logic [NumCopies-1:0][NumParts-1:0][NumChunks-1:0] chunks_q;
  logic [NumCopies-1:0][NumParts-1:0]                copy_parity;

  always_ff @(posedge clk) begin
    if (intake_adv && load_s6) begin
      buffer_data_q  <= next_data;
      base_q         <= next_base;
      zero_q         <= next_zero;
      chunks_q       <= next_chunks;
      syndrome_q     <= syndrome_s6;
      target_parts_q <= (verbatim_s6 || part_s6) ? '0 : target_parts;
    end
  end

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy_parity
    for (genvar part = 0; part < NumParts; part++) begin : gen_part
      assign copy_parity[copy][part] = !zero_q[copy][part] &&
          (base_q[copy][part] ^ (^chunks_q[copy][part]));
    end
  end

  if (NumCopies == 1) begin : gen_one_copy
    // HEALED PART
    // The repair part as the buffer will write it, data and parity, read
    // through the part select. It only means something after a heal read.
    for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_heal_good
      logic [PartBits-1:0] heal_data;

      always_comb begin
        heal_data = '0;
        for (int part = 0; part < NumParts; part++) begin
          for (int index = 0; index < PartBits; index++) begin
            if (part * PartBits + index < RowW) begin
              heal_data[index] |= part_sel_q[part] && buffer_data_q[copy][part*PartBits+index];
            end
          end
        end
      end

      assign heal_good_s5[copy] = !(|(part_sel_q & copy_parity[copy]) ^ (^heal_data));
    end

    for (genvar part = 0; part < NumParts; part++) begin : gen_buffer_parity
      logic poison;

      assign poison = source_bad[0] && target_parts_q[part] && !syndrome_q[0][part];
      assign buffer_parity[0][part] = !zero_q[0][part] &&
          (base_q[0][part] ^ poison ^ (^chunks_q[0][part]));
    end

    assign buffer_write_data = buffer_data_q;

  end else begin : gen_copies
    // COPY PICK
    // A heal read is judged on its healed repair part, every other part on
    // its syndromes as read, which the pass modification keeps.
    logic [NumCopies-1:0][NumParts-1:0]   part_bad;
    logic [NumCopies-1:0][ColumnBits-1:0] target_value_q;
    logic [ NumParts-1:0][ColumnBits-1:0] target_code_bits;
    logic [ NumParts-1:0][ColumnBits-1:0] target_code_q;
    logic                                 heal_load_q;

    // code bits of the target column that fall into each part
    always_comb begin
      target_code_bits = '0;
      for (int part = 0; part < NumParts; part++) begin
        for (int index = 0; index < PartBits; index++) begin
          if (part * PartBits + index < RowW) begin
            target_code_bits[part][(part*PartBits+index)%ColumnBits] |=
                target_bits[part*PartBits+index];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (intake_adv && load_s6) begin
        target_value_q <= target_value;
        target_code_q  <= (verbatim_s6 || part_s6) ? '0 : target_code_bits;
        heal_load_q    <= part_s6 && !rebuild_s6;
      end
    end

    // HEALED PARTS
    // A heal writes the repair part as read under the valid columns. The
    // parity of those bits is summed per chunk as the row is loaded, so each
    // part has its own healed flag and the part select only picks among the
    // flags. The select is taken with the buffer, because the posted target
    // is held from before the heal read until its write has passed.
    logic [NumCopies-1:0][NumParts-1:0][NumChunks-1:0] kept_chunks;
    logic [NumCopies-1:0][NumParts-1:0][NumChunks-1:0] kept_chunks_q;
    logic [NumCopies-1:0][NumParts-1:0]                heal_bad;
    logic [ NumParts-1:0]                              heal_sel_q;

    for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_heal_copy
      for (genvar part = 0; part < NumParts; part++) begin : gen_part
        localparam int unsigned PartLsb = part * PartBits;
        localparam int unsigned PartSize = (RowW - PartLsb < PartBits) ? RowW - PartLsb : PartBits;

        logic [NumChunks-1:0] chunks;

        always_comb begin
          chunks = '0;
          for (int chunk = 0; chunk < NumChunks; chunk++) begin
            for (int index = chunk * ChunkBits; index < (chunk + 1) * ChunkBits; index++) begin
              if (index < PartSize) begin
                chunks[chunk] ^= rdata_s6[copy][PartLsb+index] && keep_bits[PartLsb+index];
              end
            end
          end
        end

        assign kept_chunks[copy][part] = chunks;
        assign heal_bad[copy][part] = copy_parity[copy][part] ^ (^kept_chunks_q[copy][part]);
      end

      assign heal_good_s5[copy] = !(|(heal_sel_q & heal_bad[copy]));
    end

    always_ff @(posedge clk) begin
      if (intake_adv && load_s6) begin
        kept_chunks_q <= kept_chunks;
        heal_sel_q    <= part_sel_q;
      end
    end

    for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_part_bad
      for (genvar part = 0; part < NumParts; part++) begin : gen_part
        assign part_bad[copy][part] = (heal_load_q && heal_sel_q[part]) ?
            heal_bad[copy][part] : syndrome_q[copy][part];
      end
    end

    esn_bvmem_pick #(
        .NumColumns(NumColumns),
        .ColumnBits(ColumnBits)
    ) u_pick (
        .buffer_data  (buffer_data_q),
        .buffer_parity(copy_parity),
        .part_bad     (part_bad),
        .keep_own     (heal_load_q),
        .source_bad   (source_bad),
        .target_value (target_value_q),
        .target_bits  (target_bits),
        .target_code  (target_code_q),
        .target_parts (target_parts_q),
        .write_data   (buffer_write_data),
        .write_parity (buffer_parity)
    );
  end

  // ERROR
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_error
    logic [ErrPartW-1:0] error_part_s6;
    logic [NumParts-1:0] part_after;
    logic [NumParts-1:0] syndrome_after;

    always_comb begin
      error_s6[copy] = 1'b0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        error_s6[copy] |= bank_check_s6[copy][bank] && (|bank_syndrome[copy][bank]);
      end
    end

    // The pick starts after the part reported last, so a part that stays bad
    // cannot hide another bad part of the same row. The mask comes from the
    // report register and is ready long before the syndromes.
    assign part_after[0] = 1'b0;

    for (genvar part = 1; part < NumParts; part++) begin : gen_part_after
      assign part_after[part] = ErrPartW'(part) > report_part_s7[copy];
    end

    assign syndrome_after = syndrome_s6[copy] & part_after;

    always_comb begin
      error_part_s6 = '0;
      for (int part = NumParts - 1; part >= 0; part--) begin
        if (syndrome_s6[copy][part]) begin
          error_part_s6 = ErrPartW'(part);
        end
      end
      for (int part = NumParts - 1; part >= 0; part--) begin
        if (syndrome_after[part]) begin
          error_part_s6 = ErrPartW'(part);
        end
      end
    end

    // ERROR REPORT
    // The report is registered on the advance that moves the slot out of
    // stage 6, so the macro read and the parity trees end here and not on the
    // unit's report port. The unit sees it in the cycle after that advance.
    // The part register loads only with a report and so keeps the last part
    // reported. Its reset value starts the first pick at part 0.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_s7[copy]      <= 1'b0;
        report_part_s7[copy] <= '1;
      end else begin
        report_s7[copy] <= intake_adv && error_s6[copy];
        if (intake_adv && error_s6[copy]) begin
          report_part_s7[copy] <= error_part_s6;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (intake_adv && check_s6[copy]) begin
        report_row_s7[copy] <= copy_row_s6[copy];
      end
    end
  end

endmodule
