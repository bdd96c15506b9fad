// REPAIR FAULT INJECTION
// Bit flips for the repair and rebuild tests, on the reduced build. Every
// flip is made on the falling edge, away from the macro and flop updates,
// and is skipped with +fault_off.
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
localparam int unsigned RepTileW = 256;

function automatic bit rep_faults_off();
  /* verilator no_inline_task */
  return fault.off;
endfunction

// One data bit of a stride row. The 512-row tables are two banks of 256
// rows selected by the top row bit, and the reduced row of 256 columns is
// one macro wide.
task automatic rep_flip_stride(input int unsigned table_id, input int unsigned row,
                               input int unsigned column);
  /* verilator no_inline_task */
  int unsigned bank;
  int unsigned index;
  bank  = row / BankRows;
  index = row % BankRows;
  @(negedge clk);
  if (rep_faults_off()) return;
  case ({table_id[3:0], bank[0]})
    {4'd0, 1'b0}: dut.u_bvmem.gen_full[0].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    {4'd0, 1'b1}: dut.u_bvmem.gen_full[0].u_stride.gen_bank[1].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    {4'd1, 1'b0}: dut.u_bvmem.gen_full[1].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    {4'd1, 1'b1}: dut.u_bvmem.gen_full[1].u_stride.gen_bank[1].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    {4'd2, 1'b0}: dut.u_bvmem.gen_full[2].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    {4'd2, 1'b1}: dut.u_bvmem.gen_full[2].u_stride.gen_bank[1].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    {4'd3, 1'b0}: dut.u_bvmem.gen_full[3].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    {4'd3, 1'b1}: dut.u_bvmem.gen_full[3].u_stride.gen_bank[1].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[index][column] ^= 1'b1;
    default: $fatal(1, "rep_flip_stride: table %0d bank %0d has no path here", table_id, bank);
  endcase
endtask

// One bit of a port range row: three bits per column in the high tables,
// two in the low ones, so a high row spans three macros and a low row two.
task automatic rep_flip_range(input int unsigned table_id, input int unsigned row,
                              input int unsigned bit_index);
  /* verilator no_inline_task */
  int unsigned tile;
  int unsigned offset;
  tile   = bit_index / RepTileW;
  offset = bit_index % RepTileW;
  @(negedge clk);
  if (rep_faults_off()) return;
  case ({table_id[7:0], tile[1:0]})
    {8'd19, 2'd0}: dut.u_range.gen_port[0].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    {8'd19, 2'd1}: dut.u_range.gen_port[0].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[1]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    {8'd19, 2'd2}: dut.u_range.gen_port[0].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[2]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    {8'd20, 2'd0}: dut.u_range.gen_port[0].u_low.gen_bank[0].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    {8'd20, 2'd1}: dut.u_range.gen_port[0].u_low.gen_bank[0].u_data.g_row.u_row.g_tile[1]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    {8'd21, 2'd0}: dut.u_range.gen_port[1].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[0]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    {8'd21, 2'd1}: dut.u_range.gen_port[1].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[1]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    {8'd21, 2'd2}: dut.u_range.gen_port[1].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[2]
        .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
    default: $fatal(1, "rep_flip_range: table %0d bit %0d has no path here", table_id, bit_index);
  endcase
endtask

// One rule-table entry: a 58-bit word in a 256x64 macro.
task automatic rep_flip_rule_entry(input int unsigned rule, input int unsigned bit_index);
  /* verilator no_inline_task */
  @(negedge clk);
  if (rep_faults_off()) return;
  dut.u_update.u_rtab.g_piece[0].u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x64.u_macro
      .mem[rule][bit_index] ^= 1'b1;
endtask

// One label-table entry: a 28-bit word over four 512x8 macros.
task automatic rep_flip_label_entry(input int unsigned engine, input int unsigned label,
                                    input int unsigned bit_index);
  /* verilator no_inline_task */
  @(negedge clk);
  if (rep_faults_off()) return;
  case ({engine[0], 2'(bit_index / 8)})
    {1'b0, 2'd0}: dut.g_engine[0].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[0].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
    {1'b0, 2'd1}: dut.g_engine[0].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[1].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
    {1'b0, 2'd2}: dut.g_engine[0].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[2].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
    {1'b0, 2'd3}: dut.g_engine[0].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[3].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
    {1'b1, 2'd0}: dut.g_engine[1].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[0].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
    {1'b1, 2'd1}: dut.g_engine[1].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[1].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
    {1'b1, 2'd2}: dut.g_engine[1].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[2].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
    default: dut.g_engine[1].u_pfxmgr.u_label.u_label_ram.g_row.u_row.g_tile[3].g_macro.u_tile
        .g_512x8.u_macro.mem[label][bit_index%8] ^= 1'b1;
  endcase
endtask

// One action-store entry: 32 action bits and parity in a 256x34 macro.
task automatic rep_flip_action(input int unsigned column, input int unsigned bit_index);
  /* verilator no_inline_task */
  @(negedge clk);
  if (rep_faults_off()) return;
  `ESN_FLT_ACTION(0, 0).u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34.u_macro
      .mem[column][bit_index] ^= 1'b1;
endtask

// One bit of the rule index in a column's metadata entry, in flops.
task automatic rep_flip_meta_rule(input int unsigned column, input int unsigned bit_index);
  /* verilator no_inline_task */
  fault.flip_meta_rule(column, bit_index);
  if (rep_faults_off()) return;
  model.meta_bad[column] = 1;
endtask

// The value-map entry that holds a value, or -1.
function automatic int rep_vmap_entry(input int unsigned table_id, input int unsigned value);
  /* verilator no_inline_task */
  if (table_id == 27) begin
    for (int i = 0; i < NumEthEntries; i++)
      if (dut.u_vmap.eth_entry_q[i].valid && dut.u_vmap.eth_entry_q[i].value == 16'(value)) return i;
  end else begin
    for (int i = 0; i < NumProtoEntries; i++)
      if (dut.u_vmap.proto_entry_q[i].valid && dut.u_vmap.proto_entry_q[i].value == 8'(value))
        return i;
  end
  return -1;
endfunction

function automatic logic [AddrW-1:0] rep_stash_prefix(input int unsigned engine,
                                                      input int unsigned entry);
  /* verilator no_inline_task */
  if (engine == 0) return dut.g_engine[0].u_pfx.stash_q[entry].prefix;
  return dut.g_engine[1].u_pfx.stash_q[entry].prefix;
endfunction

`else
task automatic rep_flip_meta_rule(input int unsigned column, input int unsigned bit_index);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
endtask

function automatic logic [AddrW-1:0] rep_stash_prefix(input int unsigned engine,
                                                      input int unsigned entry);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
  return '0;
endfunction

function automatic int rep_vmap_entry(input int unsigned table_id, input int unsigned value);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
  return -1;
endfunction

task automatic rep_flip_stride(input int unsigned table_id, input int unsigned row,
                               input int unsigned column);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
endtask

task automatic rep_flip_range(input int unsigned table_id, input int unsigned row,
                              input int unsigned bit_index);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
endtask

task automatic rep_flip_rule_entry(input int unsigned rule, input int unsigned bit_index);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
endtask

task automatic rep_flip_label_entry(input int unsigned engine, input int unsigned label,
                                    input int unsigned bit_index);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
endtask

task automatic rep_flip_action(input int unsigned column, input int unsigned bit_index);
  /* verilator no_inline_task */
  $fatal(1, "repair fault injection is built for the reduced build only");
endtask
`endif
`endif
