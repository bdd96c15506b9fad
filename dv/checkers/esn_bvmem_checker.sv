// Pass buffer and bank access rules of one stride table.
module esn_bvmem_checker
  import esn_pkg::*;
#(
    parameter int unsigned NumBanks = 2,
    parameter int unsigned RowW = 1024,
    parameter int unsigned NumParts = 8,
    parameter int unsigned NumChunks = 4
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              intake_adv,
    input logic [NumCopies-1:0]                              read_en_s5,
    input logic [NumCopies-1:0][StrideAddrW-1:0]             read_row_s5,
    input logic                                              write_en_s5,
    input logic [StrideAddrW-1:0]                            write_row_s5,
    input logic                                              write_init_s5,
    input logic                                              write_copy_s5,
    input logic                                              load_s6,
    input logic [NumCopies-1:0]                              check_s6,
    input logic [NumCopies-1:0][NumBanks-1:0]                bank_check_s6,
    input logic [NumCopies-1:0][StrideAddrW-1:0]             copy_row_s6,
    input logic                                              part_s6,
    input logic                                              rebuild_s6,
    input logic [NumParts-1:0]                               part_sel_s6,
    input logic [ErrPartW-1:0]                               repair_part,
    input logic [PartBits-1:0]                               freed_part,
    input logic [PartBits-1:0]                               freed_part_q,
    input logic [NumCopies-1:0][RowW-1:0]                    rdata_s6,
    input logic [NumCopies-1:0][NumParts-1:0]                parity_s6,
    input logic [NumCopies-1:0][RowW-1:0]                    next_data,
    input logic [NumCopies-1:0][NumParts-1:0]                next_base,
    input logic [NumCopies-1:0][NumParts-1:0]                next_zero,
    input logic [NumCopies-1:0][NumParts-1:0][NumChunks-1:0] next_chunks,
    input logic [NumCopies-1:0][RowW-1:0]                    write_data,
    input logic [NumCopies-1:0][NumParts-1:0]                write_parity,
    input logic [NumCopies-1:0][RowW-1:0]                    buffer_data_q,
    input logic [NumCopies-1:0][NumParts-1:0]                copy_parity,
    input logic [NumCopies-1:0]                              heal_good_s5,
    input logic [NumCopies-1:0]                              report_s7
);

  // BUFFER STATE
  logic                   buffer_write;
  logic                   pass_write;
  logic                   loaded_q;
  logic                   heal_loaded_q;
  logic [StrideAddrW-1:0] loaded_row_q;
  logic [StrideAddrW-1:0] write_row;
  logic [StrideAddrW-1:0] row_s6;

  assign buffer_write = write_en_s5 && !write_init_s5;
  assign pass_write   = buffer_write && !write_copy_s5;
  assign write_row    = (NumBanks > 1) ? write_row_s5 : {1'b0, write_row_s5[BankRowW-1:0]};
  assign row_s6       = copy_row_s6[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q      <= 1'b0;
      heal_loaded_q <= 1'b0;
      loaded_row_q  <= '0;
    end else if (intake_adv) begin
      if (load_s6) begin
        loaded_q      <= 1'b1;
        heal_loaded_q <= part_s6 && !rebuild_s6;
        loaded_row_q  <= row_s6;
      end else if (buffer_write) begin
        loaded_q <= 1'b0;
      end
    end
  end

  // PASS WRITES
  pass_write_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv && pass_write |-> loaded_q && !load_s6)
  else $fatal(1, "pass write of row %0d without a loaded buffer", write_row);

  pass_write_same_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv && pass_write |-> write_row == loaded_row_q)
  else $fatal(1, "pass write of row %0d, buffer holds row %0d", write_row, loaded_row_q);

  copy_write_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv && buffer_write && write_copy_s5 |-> loaded_q && !load_s6)
  else $fatal(1, "row copy write without a loaded buffer");

  // UPDATE READS
  // An update slot reads one row in every copy.
  for (genvar copy = 1; copy < NumCopies; copy++) begin : gen_update_read
    same_update_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        intake_adv && load_s6 |-> check_s6 == '0 && copy_row_s6[copy] == row_s6)
    else $fatal(1, "update read of row %0d reads copy %0d at row %0d", row_s6, copy,
                copy_row_s6[copy]);
  end

  // COPIES WRITTEN ALIKE
  // Only a heal whose part reads bad in every copy writes each copy its own.
  for (genvar copy = 1; copy < NumCopies; copy++) begin : gen_alike
    always @(posedge clk) begin
      if (rst_n && intake_adv && buffer_write && !heal_loaded_q) begin
        copies_written_alike :
        assert ((write_data[copy] == write_data[0]) && (write_parity[copy] == write_parity[0]))
        else $fatal(1, "write of row %0d gives copy %0d other data than copy 0", write_row, copy);
      end
    end
  end

  // HEALED PART
  // The healed flag must match the repair part as the buffer holds it, data
  // and parity, read through the live part select when the heal writes.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_heal
    logic [PartBits-1:0] heal_data;
    logic                heal_good;

    always_comb begin
      heal_data = '0;
      for (int part = 0; part < NumParts; part++) begin
        for (int index = 0; index < PartBits; index++) begin
          if (part * PartBits + index < RowW) begin
            heal_data[index] |= part_sel_s6[part] && buffer_data_q[copy][part*PartBits+index];
          end
        end
      end
    end

    assign heal_good = !(|(part_sel_s6 & copy_parity[copy]) ^ (^heal_data));

    healed_part_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        intake_adv && buffer_write && heal_loaded_q |-> heal_good_s5[copy] == heal_good)
    else $fatal(1, "heal write of row %0d flags copy %0d healed %b, buffer reads %b", write_row,
                copy, heal_good_s5[copy], heal_good);
  end

  // HEAL AND REBUILD LOADS
  // Only the repair part changes; every other part goes to the buffer as read,
  // data and parity. The parts are compared at the load edge alone, where the
  // buffer registers take them, so the wide rows are not sampled every cycle.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy
    for (genvar part = 0; part < NumParts; part++) begin : gen_part
      localparam int unsigned PartLsb = part * PartBits;
      localparam int unsigned PartSize = (RowW - PartLsb < PartBits) ? RowW - PartLsb : PartBits;

      always @(posedge clk) begin
        if (rst_n && intake_adv && load_s6 && part_s6 && !part_sel_s6[part]) begin
          other_part_as_read :
          assert ((next_data[copy][PartLsb+:PartSize] == rdata_s6[copy][PartLsb+:PartSize])
              && (next_base[copy][part] == parity_s6[copy][part]) && !next_zero[copy][part]
              && (next_chunks[copy][part] == '0))
          else $fatal(1, "heal or rebuild load of row %0d changes part %0d of copy %0d", row_s6,
                      part, copy);
        end
      end
    end

    // ROW CHECK
    // The key and idle check picks the bank read, and only when the slot is checked.
    bank_check_of_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_check_s6[copy] ==
        (check_s6[copy] ? NumBanks'(1) << copy_row_s6[copy][StrideAddrW-1] : '0))
    else $fatal(1, "row check of row %0d picks banks %b", copy_row_s6[copy], bank_check_s6[copy]);

    // ERROR REPORT
    // A report belongs to the advance just before it, so a stall neither holds
    // nor repeats it.
    report_after_advance :
    assert property (@(posedge clk) disable iff (!rst_n) report_s7[copy] |-> $past(intake_adv))
    else $fatal(1, "error report without an advance before it");

    // BANK PORTS
    // A read and a write in one slot must use different banks of the single-port macros.
    if (NumBanks > 1) begin : gen_banks
      one_access_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_en_s5[copy] && write_en_s5 |-> !write_init_s5 &&
          (read_row_s5[copy][StrideAddrW-1] != write_row_s5[StrideAddrW-1]))
      else $fatal(1, "read and write of one bank in a slot");
    end else begin : gen_bank
      one_access :
      assert property (@(posedge clk) disable iff (!rst_n) !(read_en_s5[copy] && write_en_s5))
      else $fatal(1, "read and write in one slot");
    end
  end

  // The part select and freed mask are registered copies of held operands,
  // so they must equal the live ones whenever a heal or rebuild reads.
  held_part_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv && part_s6 |->
      (part_sel_s6 == NumParts'(((NumParts + 1)'(1)) << repair_part)) && (freed_part_q == freed_part))
  else $fatal(1, "heal or rebuild of row %0d reads with a stale part select or freed mask", row_s6);

  one_repair_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv && load_s6 && part_s6 |-> $onehot0(part_sel_s6))
  else $fatal(1, "heal or rebuild load selects several parts");

endmodule

bind esn_bvmem_stride esn_bvmem_checker #(
    .NumBanks (NumBanks),
    .RowW     (RowW),
    .NumParts (NumParts),
    .NumChunks(NumChunks)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .intake_adv   (intake_adv),
    .read_en_s5   (read_en_s5),
    .read_row_s5  (read_row_s5),
    .write_en_s5  (write_en_s5),
    .write_row_s5 (write_row_s5),
    .write_init_s5(write_init_s5),
    .write_copy_s5(write_copy_s5),
    .load_s6      (load_s6),
    .check_s6     (check_s6),
    .bank_check_s6(bank_check_s6),
    .copy_row_s6  (copy_row_s6),
    .part_s6      (part_s6),
    .rebuild_s6   (rebuild_s6),
    .part_sel_s6  (part_sel_s6),
    .repair_part  (repair_part),
    .freed_part   (freed_part),
    .freed_part_q (freed_part_q),
    .rdata_s6     (rdata_s6),
    .parity_s6    (parity_s6),
    .next_data    (next_data),
    .next_base    (next_base),
    .next_zero    (next_zero),
    .next_chunks  (next_chunks),
    .write_data   (write_data),
    .write_parity (write_parity),
    .buffer_data_q(buffer_data_q),
    .copy_parity  (copy_parity),
    .heal_good_s5 (heal_good_s5),
    .report_s7    (report_s7)
);
