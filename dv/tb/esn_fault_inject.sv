// Bit flips in the stride memories of the reduced build, for parity tests.
module esn_fault_inject;
  import esn_pkg::*;

  // TABLE PATHS
  // The reduced build has 256 columns, so each bank of a stride is one
  // 256x256 macro. Table numbers follow the error-log numbering.
  task automatic inject_flip(input int unsigned table_id, input int unsigned row,
                             input int unsigned column);
    int unsigned bank;
    int unsigned index;
    bank  = row / BankRows;
    index = row % BankRows;
    case (table_id)
      0: flip_full0(bank, index, column);
      3: flip_full3(bank, index, column);
      default: $fatal(1, "inject_flip: table %0d has no path here", table_id);
    endcase
  endtask

  task automatic flip_full0(input int unsigned bank, input int unsigned index,
                            input int unsigned column);
    if (bank == 0) begin
      tb_esn_acl.dut.u_bvmem.gen_full[0].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0]
          .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    end else begin
      tb_esn_acl.dut.u_bvmem.gen_full[0].u_stride.gen_bank[1].u_data.g_row.u_row.g_tile[0]
          .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    end
  endtask

  task automatic flip_full3(input int unsigned bank, input int unsigned index,
                            input int unsigned column);
    if (bank == 0) begin
      tb_esn_acl.dut.u_bvmem.gen_full[3].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0]
          .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    end else begin
      tb_esn_acl.dut.u_bvmem.gen_full[3].u_stride.gen_bank[1].u_data.g_row.u_row.g_tile[0]
          .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    end
  endtask

endmodule
