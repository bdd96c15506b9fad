// Bit flips in the tables of the reduced build, for parity tests.
module esn_fault_inject;
  import esn_pkg::*;
  import esn_pfx_pkg::*;

  localparam int unsigned BucketTileW = 46;
  localparam int unsigned BucketTiles = BucketRowW / BucketTileW;
  localparam int unsigned RangeTileW = 256;

  // With +fault_off every flip is skipped, which shows that a test fails
  // without its fault.
  bit off;

  initial off = $test$plusargs("fault_off");

  // TABLE PATHS
  // The reduced build has 256 columns, so each bank of a stride is one
  // 256x256 macro. Table numbers follow the error-log numbering.
  task automatic inject_flip(input int unsigned table_id, input int unsigned row,
                             input int unsigned column);
    int unsigned bank;
    int unsigned index;
    bank  = row / BankRows;
    index = row % BankRows;
    if (off) return;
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

  // LOW RANGE TABLES
  // Two bits per column, so a 512-bit row spans two macros and a part of
  // 128 bits is exactly one block of 64 columns.
  task automatic inject_range_low(input int unsigned table_id, input int unsigned row,
                                  input int unsigned bit_index);
    int unsigned tile;
    int unsigned offset;
    tile   = bit_index / RangeTileW;
    offset = bit_index % RangeTileW;
    if (off) return;
    case ({table_id[7:0], tile[0]})
      {8'd20, 1'b0}:
      tb_esn_acl.dut.u_range.gen_port[0].u_low.gen_bank[0].u_data.g_row.u_row.g_tile[0]
          .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
      {8'd20, 1'b1}:
      tb_esn_acl.dut.u_range.gen_port[0].u_low.gen_bank[0].u_data.g_row.u_row.g_tile[1]
          .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
      {8'd22, 1'b0}:
      tb_esn_acl.dut.u_range.gen_port[1].u_low.gen_bank[0].u_data.g_row.u_row.g_tile[0]
          .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
      {8'd22, 1'b1}:
      tb_esn_acl.dut.u_range.gen_port[1].u_low.gen_bank[0].u_data.g_row.u_row.g_tile[1]
          .g_macro.u_tile.g_256x256.u_macro.mem[row][offset] ^= 1'b1;
      default: $fatal(1, "inject_range_low: table %0d is not a low range table", table_id);
    endcase
  endtask

  // VALUE MAPS
  function automatic bit vmap_in_use(input int unsigned table_id, input int unsigned entry);
    if (table_id == 27) return tb_esn_acl.dut.u_vmap.eth_entry_q[entry].valid;
    return tb_esn_acl.dut.u_vmap.proto_entry_q[entry].valid;
  endfunction

  // Flip on the falling edge, away from the stage 1 compare. At the rising
  // edge a key in stage 1 can take its code and its parity check from
  // different sides of the flip, and then misses with no error.
  task automatic inject_vmap(input int unsigned table_id, input int unsigned entry,
                             input int unsigned bit_index);
    @(negedge tb_esn_acl.clk);
    if (off) return;
    case (table_id)
      27: tb_esn_acl.dut.u_vmap.eth_entry_q[entry].value[bit_index] ^= 1'b1;
      28: tb_esn_acl.dut.u_vmap.proto_entry_q[entry].value[bit_index] ^= 1'b1;
      default: $fatal(1, "inject_vmap: table %0d is not a value map", table_id);
    endcase
  endtask

  // STASH
  function automatic logic [LabelW-1:0] stash_label(input int unsigned engine,
                                                   input int unsigned entry);
    if (engine == 0) return tb_esn_acl.dut.g_engine[0].u_pfx.stash_q[entry].label;
    return tb_esn_acl.dut.g_engine[1].u_pfx.stash_q[entry].label;
  endfunction

  task automatic inject_stash(input int unsigned engine, input int unsigned entry,
                              input int unsigned bit_index);
    // flip away from the rising edge, where stage 2 compares the stash
    @(negedge tb_esn_acl.clk);
    if (off) return;
    if (engine == 0) tb_esn_acl.dut.g_engine[0].u_pfx.stash_q[entry].prefix[bit_index] ^= 1'b1;
    else tb_esn_acl.dut.g_engine[1].u_pfx.stash_q[entry].prefix[bit_index] ^= 1'b1;
  endtask

  // BUCKETS
  // A bucket row is twelve 46-bit macros. The macros are reached from
  // generate blocks, which act on the falling edge, away from every RAM
  // access, while a request is up.
  logic [BucketRowW-1:0] bucket_image[NumEngines][NumTables][NumBuckets];
  bit           bucket_snap;
  bit           bucket_flip;
  int unsigned  flip_engine;
  int unsigned  flip_table;
  int unsigned  flip_bucket;
  int unsigned  flip_bit;

  initial begin
    bucket_snap = 0;
    bucket_flip = 0;
  end

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_engine
    for (genvar table_index = 0; table_index < NumTables; table_index++) begin : gen_table
      for (genvar tile = 0; tile < BucketTiles; tile++) begin : gen_tile
        always @(negedge tb_esn_acl.clk) begin
          if (bucket_snap) begin
            for (int bucket = 0; bucket < NumBuckets; bucket++) begin
              bucket_image[engine][table_index][bucket][tile*BucketTileW+:BucketTileW] =
                  tb_esn_acl.dut.g_engine[engine].u_pfx.g_table[table_index].u_bucket_ram.g_row
                  .u_row.g_tile[tile].g_macro.u_tile.g_32x46.u_macro.mem[bucket];
            end
          end
          if (bucket_flip && flip_engine == engine && flip_table == table_index &&
              flip_bit / BucketTileW == tile) begin
            tb_esn_acl.dut.g_engine[engine].u_pfx.g_table[table_index].u_bucket_ram.g_row.u_row
                .g_tile[tile].g_macro.u_tile.g_32x46.u_macro.mem[flip_bucket][flip_bit%BucketTileW]
                ^= 1'b1;
          end
        end
      end
    end
  end

  task automatic snap_buckets();
    bucket_snap = 1;
    @(negedge tb_esn_acl.clk);
    @(posedge tb_esn_acl.clk);
    bucket_snap = 0;
  endtask

  // Flips one bit of a slot: bit 0 is the parity, 9:1 the label and 137:10
  // the prefix.
  task automatic inject_bucket(input int unsigned engine, input int unsigned table_index,
                               input int unsigned bucket, input int unsigned slot,
                               input int unsigned slot_bit);
    flip_engine = engine;
    flip_table  = table_index;
    flip_bucket = bucket;
    flip_bit    = slot * $bits(esn_pfx_slot_t) + slot_bit;
    bucket_flip = !off;
    @(negedge tb_esn_acl.clk);
    @(posedge tb_esn_acl.clk);
    bucket_flip = 0;
  endtask

endmodule
