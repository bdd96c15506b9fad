// Bit flips in the tables of either build, for parity tests.

// STORAGE PATHS
// Copy 0 of a stride or range table keeps the path of the single-lane build
// and a further copy sits beside it in gen_copy. The dual-lane build moves
// every copy of a bucket table or the action store into g_copy.
`define ESN_FLT_FULL(stride, bank) tb_esn_acl.dut.u_bvmem.gen_full[stride].u_stride.gen_bank[bank]
`define ESN_FLT_MAC(stride, bank) tb_esn_acl.dut.u_bvmem.gen_mac[stride].u_stride.gen_bank[bank]
`define ESN_FLT_HIGH(port) tb_esn_acl.dut.u_range.gen_port[port].u_high.gen_bank[0]
`define ESN_FLT_LOW(port) tb_esn_acl.dut.u_range.gen_port[port].u_low.gen_bank[0]
`ifdef ESN_BUILD_DUAL
`define ESN_FLT_BUCKET(engine, table_index, copy) \
  tb_esn_acl.dut.g_engine[engine].u_pfx.g_table[table_index].g_copy[copy]
`define ESN_FLT_ACTION(piece, copy) tb_esn_acl.dut.u_action.g_piece[piece].g_copy[copy]
`else
`define ESN_FLT_BUCKET(engine, table_index, copy) \
  tb_esn_acl.dut.g_engine[engine].u_pfx.g_table[table_index]
`define ESN_FLT_ACTION(piece, copy) tb_esn_acl.dut.u_action.g_piece[piece]
`endif

module esn_fault_inject;
  import esn_pkg::*;
  import esn_pfx_pkg::*;

  // Tasks are called out of line and use the module state.
  // verilator lint_off IMPURE

  localparam int unsigned BucketTileW = 46;
  localparam int unsigned BucketTiles = BucketRowW / BucketTileW;
  localparam int unsigned MacroW = 256;  // stride and range rows are 256-bit macros
  localparam int unsigned StrideTiles = NumCols / MacroW;
  localparam int unsigned RangeLowTiles = NumCols * LowCodeW / MacroW;
  localparam int unsigned RangeHighTiles = NumCols * HighCodeW / MacroW;
  localparam int unsigned ActionRows = 256;  // action store pieces are 256x34 macros
  localparam int unsigned ActionPieces = NumCols / ActionRows;
  localparam int unsigned ActionEntryW = ActionW + 1;  // parity above the action
  localparam int unsigned NumFullStrides = 8;  // code, two label strides, five small strides
  localparam int unsigned TwoBankStrides = 5;  // strides with 512 rows

  typedef enum int {
    FlipStride,
    FlipRangeLow,
    FlipRangeHigh,
    FlipAction,
    FlipBucket,
    FlipMac,
    FlipParity,
    FlipVmap,
    FlipRefCount,
    FlipStash,
    FlipMeta,
    FlipStashStage3
  } flip_kind_e;

  // With +fault_off every flip is skipped, which shows that a test fails
  // without its fault.
  bit off;

  initial off = $test$plusargs("fault_off");

  // FLIP REQUEST
  // A task fills in the request and raises flip_event on a falling edge,
  // away from every RAM access. The one generate block that owns the macro
  // does the flip in the same time step. The tile count of a row depends on
  // the build, so the paths are generated rather than written out.
  event        flip_event;
  event        snap_event;
  flip_kind_e  flip_kind;
  int unsigned flip_table;
  int unsigned flip_unit;  // bank of a stride, port of a range table, engine of a bucket
  int unsigned flip_row;
  int unsigned flip_bit;
  int unsigned flip_copy;  // copy of a copied table, 0 in the single-lane build
  int unsigned flips_done;

  initial flips_done = 0;

  task automatic raise_flip(input flip_kind_e kind, input int unsigned table_id,
                            input int unsigned unit, input int unsigned row,
                            input int unsigned bit_index, input int unsigned copy = 0);
    /* verilator no_inline_task */
    int unsigned earlier;
    if (copy >= NumCopies)
      $fatal(1, "raise_flip: copy %0d of table %0d, the build has %0d", copy, table_id, NumCopies);
    @(negedge tb_esn_acl.clk);
    if (off) return;
    flip_kind  = kind;
    flip_table = table_id;
    flip_unit  = unit;
    flip_row   = row;
    flip_bit   = bit_index;
    flip_copy  = copy;
    earlier    = flips_done;
    ->flip_event;
    wait (flips_done != earlier);
  endtask

  // STRIDES
  // Table numbers follow the error-log numbering: 0 code stride, 1 and 2
  // label strides, 3 to 7 small strides.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy
    for (genvar stride = 0; stride < NumFullStrides; stride++) begin : gen_stride
      for (genvar bank = 0; bank < ((stride < TwoBankStrides) ? 2 : 1); bank++) begin : gen_bank
        for (genvar tile = 0; tile < StrideTiles; tile++) begin : gen_tile
          if (copy == 0) begin : gen_first
            always @(flip_event) begin
              if (flip_kind == FlipStride && flip_table == stride && flip_unit == bank &&
                  flip_copy == copy && flip_bit / MacroW == tile) begin
                `ESN_FLT_FULL(stride, bank).u_data.g_row.u_row.g_tile[tile].g_macro.u_tile
                    .g_256x256.u_macro.mem[flip_row][flip_bit%MacroW] ^= 1'b1;
                flips_done++;
              end
            end
          end else begin : gen_other
            always @(flip_event) begin
              if (flip_kind == FlipStride && flip_table == stride && flip_unit == bank &&
                  flip_copy == copy && flip_bit / MacroW == tile) begin
                `ESN_FLT_FULL(stride, bank).gen_copy[copy]
                    .u_data.g_row.u_row.g_tile[tile].g_macro.u_tile
                    .g_256x256.u_macro.mem[flip_row][flip_bit%MacroW] ^= 1'b1;
                flips_done++;
              end
            end
          end
        end
      end
    end
  end

  task automatic inject_flip(input int unsigned table_id, input int unsigned row,
                             input int unsigned column, input int unsigned copy = 0);
    /* verilator no_inline_task */
    int unsigned bank;
    bank = row / BankRows;
    if (table_id >= NumFullStrides || column >= NumCols ||
        bank >= ((table_id < TwoBankStrides) ? 2 : 1))
      $fatal(1, "inject_flip: table %0d row %0d column %0d has no path", table_id, row, column);
    raise_flip(FlipStride, table_id, bank, row % BankRows, column, copy);
  endtask

  // RANGE TABLES
  // Two bits per column in the low tables, so a part of 128 bits is exactly
  // one block of 64 columns. Three in the high tables.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_range_copy
    for (genvar port = 0; port < 2; port++) begin : gen_port
      for (genvar tile = 0; tile < RangeLowTiles; tile++) begin : gen_tile
        if (copy == 0) begin : gen_first
          always @(flip_event) begin
            if (flip_kind == FlipRangeLow && flip_unit == port && flip_copy == copy &&
                flip_bit / MacroW == tile) begin
              `ESN_FLT_LOW(port).u_data.g_row.u_row.g_tile[tile].g_macro.u_tile.g_256x256
                  .u_macro.mem[flip_row][flip_bit%MacroW] ^= 1'b1;
              flips_done++;
            end
          end
        end else begin : gen_other
          always @(flip_event) begin
            if (flip_kind == FlipRangeLow && flip_unit == port && flip_copy == copy &&
                flip_bit / MacroW == tile) begin
              `ESN_FLT_LOW(port).gen_copy[copy]
                  .u_data.g_row.u_row.g_tile[tile].g_macro.u_tile.g_256x256
                  .u_macro.mem[flip_row][flip_bit%MacroW] ^= 1'b1;
              flips_done++;
            end
          end
        end
      end

      for (genvar tile = 0; tile < RangeHighTiles; tile++) begin : gen_high_tile
        if (copy == 0) begin : gen_first
          always @(flip_event) begin
            if (flip_kind == FlipRangeHigh && flip_unit == port && flip_copy == copy &&
                flip_bit / MacroW == tile) begin
              `ESN_FLT_HIGH(port).u_data.g_row.u_row.g_tile[tile].g_macro.u_tile.g_256x256
                  .u_macro.mem[flip_row][flip_bit%MacroW] ^= 1'b1;
              flips_done++;
            end
          end
        end else begin : gen_other
          always @(flip_event) begin
            if (flip_kind == FlipRangeHigh && flip_unit == port && flip_copy == copy &&
                flip_bit / MacroW == tile) begin
              `ESN_FLT_HIGH(port).gen_copy[copy]
                  .u_data.g_row.u_row.g_tile[tile].g_macro.u_tile.g_256x256
                  .u_macro.mem[flip_row][flip_bit%MacroW] ^= 1'b1;
              flips_done++;
            end
          end
        end
      end
    end
  end

  task automatic inject_range_low(input int unsigned table_id, input int unsigned row,
                                  input int unsigned bit_index, input int unsigned copy = 0);
    /* verilator no_inline_task */
    if ((table_id != 20 && table_id != 22) || row >= BankRows || bit_index >= NumCols * LowCodeW)
      $fatal(1, "inject_range_low: table %0d row %0d bit %0d has no path", table_id, row,
             bit_index);
    raise_flip(FlipRangeLow, table_id, (table_id == 20) ? 0 : 1, row, bit_index, copy);
  endtask

  // Tables 19 to 22, bit_index counted in the row as in the part layout.
  task automatic inject_range(input int unsigned table_id, input int unsigned row,
                              input int unsigned bit_index, input int unsigned copy = 0);
    /* verilator no_inline_task */
    if (table_id == 20 || table_id == 22) begin
      inject_range_low(table_id, row, bit_index, copy);
      return;
    end
    if ((table_id != 19 && table_id != 21) || row >= BankRows || bit_index >= NumCols * HighCodeW)
      $fatal(1, "inject_range: table %0d row %0d bit %0d has no path", table_id, row, bit_index);
    raise_flip(FlipRangeHigh, table_id, (table_id == 19) ? 0 : 1, row, bit_index, copy);
  endtask

  // ACTION STORE
  // Bit ActionW of an entry is its parity.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_action_copy
    for (genvar piece = 0; piece < ActionPieces; piece++) begin : gen_piece
      always @(flip_event) begin
        if (flip_kind == FlipAction && flip_copy == copy && flip_row / ActionRows == piece) begin
          `ESN_FLT_ACTION(piece, copy).u_ram.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x34
              .u_macro.mem[flip_row%ActionRows][flip_bit] ^= 1'b1;
          flips_done++;
        end
      end
    end
  end

  task automatic inject_action(input int unsigned column, input int unsigned bit_index,
                               input int unsigned copy = 0);
    /* verilator no_inline_task */
    if (column >= NumCols || bit_index >= ActionEntryW)
      $fatal(1, "inject_action: column %0d bit %0d has no path", column, bit_index);
    raise_flip(FlipAction, 29, 0, column, bit_index, copy);
  endtask

  // VALUE MAPS
  function automatic bit vmap_in_use(input int unsigned table_id, input int unsigned entry);
    /* verilator no_inline_task */
    if (table_id == 27) return tb_esn_acl.dut.u_vmap.eth_entry_q[entry].valid;
    return tb_esn_acl.dut.u_vmap.proto_entry_q[entry].valid;
  endfunction

  // Flip on the falling edge, away from the stage 1 compare. At the rising
  // edge a key in stage 1 can take its code and its parity check from
  // different sides of the flip, and then misses with no error.
  task automatic inject_vmap(input int unsigned table_id, input int unsigned entry,
                             input int unsigned bit_index);
    /* verilator no_inline_task */
    if (table_id != 27 && table_id != 28)
      $fatal(1, "inject_vmap: table %0d is not a value map", table_id);
    raise_flip(FlipVmap, table_id, 0, entry, bit_index);
  endtask

  // STASH
  function automatic logic [LabelW-1:0] stash_label(input int unsigned engine,
                                                   input int unsigned entry);
    /* verilator no_inline_task */
    if (engine == 0) return tb_esn_acl.dut.g_engine[0].u_pfx.stash_q[entry].label;
    return tb_esn_acl.dut.g_engine[1].u_pfx.stash_q[entry].label;
  endfunction

  // Bit 0 of an entry is its parity, the label sits above it and the prefix
  // above that. The flip is made away from the rising edge, where stage 2
  // compares the stash.
  task automatic flip_stash_entry(input int unsigned engine, input int unsigned entry,
                                  input int unsigned entry_bit);
    /* verilator no_inline_task */
    raise_flip(FlipStash, 0, engine, entry, entry_bit);
  endtask

  task automatic inject_stash(input int unsigned engine, input int unsigned entry,
                              input int unsigned bit_index);
    /* verilator no_inline_task */
    flip_stash_entry(engine, entry, 1 + LabelW + bit_index);
  endtask

  // Bit of the rule index in the metadata entry of a column.
  task automatic flip_meta_rule(input int unsigned column, input int unsigned bit_index);
    /* verilator no_inline_task */
    raise_flip(FlipMeta, 0, 0, column, bit_index);
  endtask

  // FLOP TABLES
  // Flops that the design writes with non-blocking assignments take no
  // blocking write from a called task in Verilator, so their flips are made
  // here as well.
  always @(flip_event) begin
    case (flip_kind)
      FlipVmap: begin
        if (flip_table == 27) tb_esn_acl.dut.u_vmap.eth_entry_q[flip_row].value[flip_bit] ^= 1'b1;
        else tb_esn_acl.dut.u_vmap.proto_entry_q[flip_row].value[flip_bit] ^= 1'b1;
        flips_done++;
      end
      FlipStash: begin
        if (flip_unit == 0) begin
          if (flip_bit == 0) tb_esn_acl.dut.g_engine[0].u_pfx.stash_q[flip_row].parity ^= 1'b1;
          else if (flip_bit <= LabelW)
            tb_esn_acl.dut.g_engine[0].u_pfx.stash_q[flip_row].label[flip_bit-1] ^= 1'b1;
          else tb_esn_acl.dut.g_engine[0].u_pfx.stash_q[flip_row].prefix[flip_bit-LabelW-1] ^= 1'b1;
        end else begin
          if (flip_bit == 0) tb_esn_acl.dut.g_engine[1].u_pfx.stash_q[flip_row].parity ^= 1'b1;
          else if (flip_bit <= LabelW)
            tb_esn_acl.dut.g_engine[1].u_pfx.stash_q[flip_row].label[flip_bit-1] ^= 1'b1;
          else tb_esn_acl.dut.g_engine[1].u_pfx.stash_q[flip_row].prefix[flip_bit-LabelW-1] ^= 1'b1;
        end
        flips_done++;
      end
      FlipMeta: begin
        tb_esn_acl.dut.u_resolve.meta_q[flip_row].rule[flip_bit] ^= 1'b1;
        flips_done++;
      end
      default: ;
    endcase
  end

  // STAGE 3 STASH HITS
  // Power-up state for the stage 3 stash registers of an engine, which have
  // no reset: every entry hits in every lane with label 0, entry e in group
  // e modulo NumGroups. The registers hold it until the first advance.
  task automatic load_stash_stage3(input int unsigned engine);
    /* verilator no_inline_task */
    if (engine >= NumEngines) $fatal(1, "load_stash_stage3: engine %0d has no path", engine);
    raise_flip(FlipStashStage3, 0, engine, 0, 0);
  endtask

  function automatic bit stash_stage3_loaded(input int unsigned engine);
    /* verilator no_inline_task */
    if (engine == 0)
      return (tb_esn_acl.dut.g_engine[0].u_pfx.stash_hit_s3 == '1)
          && (tb_esn_acl.dut.g_engine[0].u_pfx.stash_label_s3 == '0);
    return (tb_esn_acl.dut.g_engine[1].u_pfx.stash_hit_s3 == '1)
        && (tb_esn_acl.dut.g_engine[1].u_pfx.stash_label_s3 == '0);
  endfunction

  always @(flip_event) begin
    if (flip_kind == FlipStashStage3) begin
      if (flip_unit == 0) begin
        tb_esn_acl.dut.g_engine[0].u_pfx.stash_hit_s3 = '1;
        tb_esn_acl.dut.g_engine[0].u_pfx.stash_label_s3 = '0;
        for (int entry = 0; entry < StashDepth; entry++)
          tb_esn_acl.dut.g_engine[0].u_pfx.stash_group_s3[entry] = GroupW'(entry % NumGroups);
      end else begin
        tb_esn_acl.dut.g_engine[1].u_pfx.stash_hit_s3 = '1;
        tb_esn_acl.dut.g_engine[1].u_pfx.stash_label_s3 = '0;
        for (int entry = 0; entry < StashDepth; entry++)
          tb_esn_acl.dut.g_engine[1].u_pfx.stash_group_s3[entry] = GroupW'(entry % NumGroups);
      end
      flips_done++;
    end
  end

  // BUCKETS
  // A bucket row is twelve 46-bit macros.
  // A snapshot fills bucket_image from copy 0 and bucket_copy_image from
  // every copy.
  logic [BucketRowW-1:0] bucket_image[NumEngines][NumTables][NumBuckets];
  logic [BucketRowW-1:0] bucket_copy_image[NumCopies][NumEngines][NumTables][NumBuckets];
  int unsigned           snaps_done;

  initial snaps_done = 0;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_bucket_copy
    for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_engine
      for (genvar table_index = 0; table_index < NumTables; table_index++) begin : gen_table
        for (genvar tile = 0; tile < BucketTiles; tile++) begin : gen_tile
          always @(snap_event) begin
            for (int bucket = 0; bucket < NumBuckets; bucket++) begin
              bucket_copy_image[copy][engine][table_index][bucket][tile*BucketTileW+:BucketTileW] =
                  `ESN_FLT_BUCKET(engine, table_index, copy).u_bucket_ram.g_row.u_row.g_tile[tile]
                  .g_macro.u_tile.g_32x46.u_macro.mem[bucket];
              if (copy == 0)
                bucket_image[engine][table_index][bucket][tile*BucketTileW+:BucketTileW] =
                    bucket_copy_image[copy][engine][table_index][bucket]
                    [tile*BucketTileW+:BucketTileW];
            end
            snaps_done++;
          end

          always @(flip_event) begin
            if (flip_kind == FlipBucket && flip_unit == engine && flip_table == table_index &&
                flip_copy == copy && flip_bit / BucketTileW == tile) begin
              `ESN_FLT_BUCKET(engine, table_index, copy).u_bucket_ram.g_row.u_row.g_tile[tile]
                  .g_macro.u_tile.g_32x46.u_macro.mem[flip_row][flip_bit%BucketTileW] ^= 1'b1;
              flips_done++;
            end
          end
        end
      end
    end
  end

  task automatic snap_buckets();
    /* verilator no_inline_task */
    int unsigned earlier;
    @(negedge tb_esn_acl.clk);
    earlier = snaps_done;
    ->snap_event;
    wait (snaps_done == earlier + NumCopies * NumEngines * NumTables * BucketTiles);
  endtask

  // Flips one bit of a slot: bit 0 is the parity, 9:1 the label and 137:10
  // the prefix.
  task automatic inject_bucket(input int unsigned engine, input int unsigned table_index,
                               input int unsigned bucket, input int unsigned slot,
                               input int unsigned slot_bit, input int unsigned copy = 0);
    /* verilator no_inline_task */
    if (engine >= NumEngines || table_index >= NumTables || bucket >= NumBuckets ||
        slot >= SlotsPerBucket)
      $fatal(1, "inject_bucket: engine %0d table %0d bucket %0d slot %0d has no path", engine,
             table_index, bucket, slot);
    raise_flip(FlipBucket, table_index, engine, bucket, slot * $bits(esn_pfx_slot_t) + slot_bit,
               copy);
  endtask

`ifdef ESN_BUILD_SMALL
  // MAC STRIDES
  // Reduced build: one 64-bit macro per bank, tables 8 to 15 in two banks of
  // 256 rows, tables 16 to 18 in one. The parity bits of a bank sit in flops
  // beside its data macros, one bit per part.
  localparam int unsigned NumMacStrides = 11;
  localparam int unsigned TwoBankMacStrides = 8;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_mac_copy
    for (genvar stride = 0; stride < NumMacStrides; stride++) begin : gen_mac
      for (genvar bank = 0; bank < ((stride < TwoBankMacStrides) ? 2 : 1); bank++) begin : gen_bank
        if (copy == 0) begin : gen_first
          always @(flip_event) begin
            if (flip_table == 8 + stride && flip_unit == bank && flip_copy == copy) begin
              if (flip_kind == FlipMac)
                `ESN_FLT_MAC(stride, bank).u_data.g_row.u_row.g_tile[0].g_macro.u_tile
                    .g_256x64.u_macro.mem[flip_row][flip_bit] ^= 1'b1;
              if (flip_kind == FlipParity)
                `ESN_FLT_MAC(stride, bank).u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit]
                    ^= 1'b1;
              if (flip_kind == FlipMac || flip_kind == FlipParity) flips_done++;
            end
          end
        end else begin : gen_other
          always @(flip_event) begin
            if (flip_table == 8 + stride && flip_unit == bank && flip_copy == copy) begin
              if (flip_kind == FlipMac)
                `ESN_FLT_MAC(stride, bank).gen_copy[copy]
                    .u_data.g_row.u_row.g_tile[0].g_macro.u_tile
                    .g_256x64.u_macro.mem[flip_row][flip_bit] ^= 1'b1;
              if (flip_kind == FlipParity)
                `ESN_FLT_MAC(stride, bank).gen_copy[copy]
                    .u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit]
                    ^= 1'b1;
              if (flip_kind == FlipMac || flip_kind == FlipParity) flips_done++;
            end
          end
        end
      end
    end
  end

  task automatic inject_mac(input int unsigned table_id, input int unsigned row,
                            input int unsigned column, input int unsigned copy = 0);
    /* verilator no_inline_task */
    if (table_id < 8 || table_id > 18 || column >= NumMacCols ||
        row >= ((table_id < 8 + TwoBankMacStrides) ? 2 : 1) * BankRows)
      $fatal(1, "inject_mac: table %0d row %0d column %0d has no path", table_id, row, column);
    raise_flip(FlipMac, table_id, row / BankRows, row % BankRows, column, copy);
  endtask

  // PART PARITY BITS
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_parity_copy
    for (genvar stride = 0; stride < NumFullStrides; stride++) begin : gen_full_parity
      for (genvar bank = 0; bank < ((stride < TwoBankStrides) ? 2 : 1); bank++) begin : gen_bank
        if (copy == 0) begin : gen_first
          always @(flip_event) begin
            if (flip_kind == FlipParity && flip_table == stride && flip_unit == bank &&
                flip_copy == copy) begin
              `ESN_FLT_FULL(stride, bank).u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit]
                  ^= 1'b1;
              flips_done++;
            end
          end
        end else begin : gen_other
          always @(flip_event) begin
            if (flip_kind == FlipParity && flip_table == stride && flip_unit == bank &&
                flip_copy == copy) begin
              `ESN_FLT_FULL(stride, bank).gen_copy[copy]
                  .u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit]
                  ^= 1'b1;
              flips_done++;
            end
          end
        end
      end
    end

    for (genvar port = 0; port < 2; port++) begin : gen_range_parity
      if (copy == 0) begin : gen_first
        always @(flip_event) begin
          if (flip_kind == FlipParity && flip_table == 19 + 2 * port && flip_copy == copy) begin
            `ESN_FLT_HIGH(port).u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit] ^= 1'b1;
            flips_done++;
          end
          if (flip_kind == FlipParity && flip_table == 20 + 2 * port && flip_copy == copy) begin
            `ESN_FLT_LOW(port).u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit] ^= 1'b1;
            flips_done++;
          end
        end
      end else begin : gen_other
        always @(flip_event) begin
          if (flip_kind == FlipParity && flip_table == 19 + 2 * port && flip_copy == copy) begin
            `ESN_FLT_HIGH(port).gen_copy[copy]
                .u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit] ^= 1'b1;
            flips_done++;
          end
          if (flip_kind == FlipParity && flip_table == 20 + 2 * port && flip_copy == copy) begin
            `ESN_FLT_LOW(port).gen_copy[copy]
                .u_parity.g_flops.u_flops.mem_q[flip_row][flip_bit] ^= 1'b1;
            flips_done++;
          end
        end
      end
    end
  end

  // Whether part 0 or 1 of a row of small stride 0 (table 3) fails its
  // parity, read from the macro and the parity flops. Both parts lie in the
  // first 256-bit tile in either build.
  function automatic bit small0_part_bad(input int unsigned row, input int unsigned part,
                                        input int unsigned copy = 0);
    /* verilator no_inline_task */
    logic [MacroW-1:0] data;
    logic              parity;
    if (part > 1 || row >= 2 * BankRows || copy >= NumCopies)
      $fatal(1, "small0_part_bad: row %0d part %0d copy %0d", row, part, copy);
    case ({copy[0], row >= BankRows})
      2'b00: begin
        data = `ESN_FLT_FULL(3, 0).u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256
            .u_macro.mem[row];
        parity = `ESN_FLT_FULL(3, 0).u_parity.g_flops.u_flops.mem_q[row][part];
      end
      2'b01: begin
        data = `ESN_FLT_FULL(3, 1).u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256
            .u_macro.mem[row-BankRows];
        parity = `ESN_FLT_FULL(3, 1).u_parity.g_flops.u_flops.mem_q[row-BankRows][part];
      end
`ifdef ESN_BUILD_DUAL
      2'b10: begin
        data = `ESN_FLT_FULL(3, 0).gen_copy[1].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256
            .u_macro.mem[row];
        parity = `ESN_FLT_FULL(3, 0).gen_copy[1].u_parity.g_flops.u_flops.mem_q[row][part];
      end
      default: begin
        data = `ESN_FLT_FULL(3, 1).gen_copy[1].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256
            .u_macro.mem[row-BankRows];
        parity = `ESN_FLT_FULL(3, 1).gen_copy[1].u_parity.g_flops.u_flops.mem_q[row-BankRows][part];
      end
`else
      default: begin
        data = '0;
        parity = 1'b0;
      end
`endif
    endcase
    return (^data[part*PartBits+:PartBits]) ^ parity;
  endfunction

  // Tables 0 to 22 in the error-log numbering.
  task automatic inject_parity(input int unsigned table_id, input int unsigned row,
                               input int unsigned part, input int unsigned copy = 0);
    /* verilator no_inline_task */
    int unsigned banks;
    banks = (table_id < TwoBankStrides || (table_id >= 8 && table_id < 8 + TwoBankMacStrides)) ? 2 : 1;
    if (table_id > 22 || row >= banks * BankRows)
      $fatal(1, "inject_parity: table %0d row %0d has no path", table_id, row);
    raise_flip(FlipParity, table_id, row / BankRows, row % BankRows, part, copy);
  endtask

  // ROW READ
  // One stored row of a stride or range table in one copy, data and part
  // parity bits as held, for the checks of a heal or a repair.
  localparam int unsigned RowMaxW = NumCols * HighCodeW;
  localparam int unsigned RowMaxParts = RowMaxW / PartBits;

  event                   peek_event;
  int unsigned            peek_table;
  int unsigned            peek_row;
  int unsigned            peek_copy;
  int unsigned            peeks_done;
  logic [RowMaxW-1:0]     peek_data;
  logic [RowMaxParts-1:0] peek_parity;

  initial peeks_done = 0;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_peek_copy
    for (genvar stride = 0; stride < NumFullStrides; stride++) begin : gen_full
      for (genvar bank = 0; bank < ((stride < TwoBankStrides) ? 2 : 1); bank++) begin : gen_bank
        for (genvar tile = 0; tile < StrideTiles; tile++) begin : gen_tile
          if (copy == 0) begin : gen_first
            always @(peek_event) begin
              if (peek_table == stride && peek_row / BankRows == bank && peek_copy == copy) begin
                peek_data[tile*MacroW+:MacroW] = `ESN_FLT_FULL(stride, bank).u_data.g_row
                    .u_row.g_tile[tile].g_macro.u_tile.g_256x256.u_macro.mem[peek_row%BankRows];
                peeks_done++;
              end
            end
          end else begin : gen_other
            always @(peek_event) begin
              if (peek_table == stride && peek_row / BankRows == bank && peek_copy == copy) begin
                peek_data[tile*MacroW+:MacroW] = `ESN_FLT_FULL(stride, bank).gen_copy[copy]
                    .u_data.g_row
                    .u_row.g_tile[tile].g_macro.u_tile.g_256x256.u_macro.mem[peek_row%BankRows];
                peeks_done++;
              end
            end
          end
        end

        if (copy == 0) begin : gen_first
          always @(peek_event) begin
            if (peek_table == stride && peek_row / BankRows == bank && peek_copy == copy) begin
              peek_parity[PartsPerRow-1:0] =
                  `ESN_FLT_FULL(stride, bank).u_parity.g_flops.u_flops.mem_q[peek_row%BankRows];
              peeks_done++;
            end
          end
        end else begin : gen_other
          always @(peek_event) begin
            if (peek_table == stride && peek_row / BankRows == bank && peek_copy == copy) begin
              peek_parity[PartsPerRow-1:0] =
                  `ESN_FLT_FULL(stride, bank).gen_copy[copy]
                      .u_parity.g_flops.u_flops.mem_q[peek_row%BankRows];
              peeks_done++;
            end
          end
        end
      end
    end

    for (genvar stride = 0; stride < NumMacStrides; stride++) begin : gen_mac
      for (genvar bank = 0; bank < ((stride < TwoBankMacStrides) ? 2 : 1); bank++) begin : gen_bank
        if (copy == 0) begin : gen_first
          always @(peek_event) begin
            if (peek_table == 8 + stride && peek_row / BankRows == bank && peek_copy == copy) begin
              peek_data[NumMacCols-1:0] = `ESN_FLT_MAC(stride, bank).u_data.g_row.u_row
                  .g_tile[0].g_macro.u_tile.g_256x64.u_macro.mem[peek_row%BankRows];
              peek_parity[0] =
                  `ESN_FLT_MAC(stride, bank).u_parity.g_flops.u_flops.mem_q[peek_row%BankRows];
              peeks_done++;
            end
          end
        end else begin : gen_other
          always @(peek_event) begin
            if (peek_table == 8 + stride && peek_row / BankRows == bank && peek_copy == copy) begin
              peek_data[NumMacCols-1:0] = `ESN_FLT_MAC(stride, bank).gen_copy[copy]
                  .u_data.g_row.u_row
                  .g_tile[0].g_macro.u_tile.g_256x64.u_macro.mem[peek_row%BankRows];
              peek_parity[0] =
                  `ESN_FLT_MAC(stride, bank).gen_copy[copy]
                      .u_parity.g_flops.u_flops.mem_q[peek_row%BankRows];
              peeks_done++;
            end
          end
        end
      end
    end

    for (genvar port = 0; port < 2; port++) begin : gen_port
      for (genvar tile = 0; tile < RangeHighTiles; tile++) begin : gen_high_tile
        if (copy == 0) begin : gen_first
          always @(peek_event) begin
            if (peek_table == 19 + 2 * port && peek_copy == copy) begin
              peek_data[tile*MacroW+:MacroW] = `ESN_FLT_HIGH(port).u_data.g_row.u_row
                  .g_tile[tile].g_macro.u_tile.g_256x256.u_macro.mem[peek_row];
              peeks_done++;
            end
          end
        end else begin : gen_other
          always @(peek_event) begin
            if (peek_table == 19 + 2 * port && peek_copy == copy) begin
              peek_data[tile*MacroW+:MacroW] = `ESN_FLT_HIGH(port).gen_copy[copy].u_data.g_row.u_row
                  .g_tile[tile].g_macro.u_tile.g_256x256.u_macro.mem[peek_row];
              peeks_done++;
            end
          end
        end
      end

      for (genvar tile = 0; tile < RangeLowTiles; tile++) begin : gen_low_tile
        if (copy == 0) begin : gen_first
          always @(peek_event) begin
            if (peek_table == 20 + 2 * port && peek_copy == copy) begin
              peek_data[tile*MacroW+:MacroW] = `ESN_FLT_LOW(port).u_data.g_row.u_row
                  .g_tile[tile].g_macro.u_tile.g_256x256.u_macro.mem[peek_row];
              peeks_done++;
            end
          end
        end else begin : gen_other
          always @(peek_event) begin
            if (peek_table == 20 + 2 * port && peek_copy == copy) begin
              peek_data[tile*MacroW+:MacroW] = `ESN_FLT_LOW(port).gen_copy[copy].u_data.g_row.u_row
                  .g_tile[tile].g_macro.u_tile.g_256x256.u_macro.mem[peek_row];
              peeks_done++;
            end
          end
        end
      end

      if (copy == 0) begin : gen_first
        always @(peek_event) begin
          if (peek_table == 19 + 2 * port && peek_copy == copy) begin
            peek_parity[RangeHighTiles*2-1:0] =
                `ESN_FLT_HIGH(port).u_parity.g_flops.u_flops.mem_q[peek_row];
            peeks_done++;
          end
          if (peek_table == 20 + 2 * port && peek_copy == copy) begin
            peek_parity[RangeLowTiles*2-1:0] =
                `ESN_FLT_LOW(port).u_parity.g_flops.u_flops.mem_q[peek_row];
            peeks_done++;
          end
        end
      end else begin : gen_other
        always @(peek_event) begin
          if (peek_table == 19 + 2 * port && peek_copy == copy) begin
            peek_parity[RangeHighTiles*2-1:0] =
                `ESN_FLT_HIGH(port).gen_copy[copy].u_parity.g_flops.u_flops.mem_q[peek_row];
            peeks_done++;
          end
          if (peek_table == 20 + 2 * port && peek_copy == copy) begin
            peek_parity[RangeLowTiles*2-1:0] =
                `ESN_FLT_LOW(port).gen_copy[copy].u_parity.g_flops.u_flops.mem_q[peek_row];
            peeks_done++;
          end
        end
      end
    end

    for (genvar piece = 0; piece < ActionPieces; piece++) begin : gen_piece
      always @(peek_event) begin
        if (peek_table == 29 && peek_copy == copy && peek_row / ActionRows == piece) begin
          peek_data[ActionEntryW-1:0] = `ESN_FLT_ACTION(piece, copy).u_ram.g_row.u_row.g_tile[0]
              .g_macro.u_tile.g_256x34.u_macro.mem[peek_row%ActionRows][ActionEntryW-1:0];
          peeks_done++;
        end
      end
    end
  end

  // Blocks that answer a read: the data tiles and the parity flops.
  function automatic int unsigned peek_blocks(input int unsigned table_id);
    /* verilator no_inline_task */
    if (table_id < NumFullStrides) return StrideTiles + 1;
    if (table_id == 19 || table_id == 21) return RangeHighTiles + 1;
    if (table_id == 20 || table_id == 22) return RangeLowTiles + 1;
    return 1;
  endfunction

  // Unused bits of data and parity read 0. An action entry (table 29) is
  // read by column into data, with its parity in bit ActionW.
  task automatic read_row(input int unsigned table_id, input int unsigned row,
                          input int unsigned copy, output logic [RowMaxW-1:0] data,
                          output logic [RowMaxParts-1:0] parity);
    /* verilator no_inline_task */
    int unsigned earlier;
    if ((table_id > 22 && table_id != 29) || copy >= NumCopies ||
        row >= ((table_id == 29) ? NumCols :
                (table_id < TwoBankStrides || (table_id >= 8 && table_id < 8 + TwoBankMacStrides)) ?
                2 * BankRows : BankRows))
      $fatal(1, "read_row: table %0d row %0d copy %0d has no path", table_id, row, copy);
    @(negedge tb_esn_acl.clk);
    peek_table  = table_id;
    peek_row    = row;
    peek_copy   = copy;
    peek_data   = '0;
    peek_parity = '0;
    earlier     = peeks_done;
    ->peek_event;
    wait (peeks_done == earlier + peek_blocks(table_id));
    data   = peek_data;
    parity = peek_parity;
  endtask

  // VALUE-MAP REFERENCE COUNTS
  // Each count is kept twice, each copy with its own parity bit. Bit
  // RefCountW flips that parity bit.
  task automatic inject_ref_count(input int unsigned table_id, input int unsigned entry,
                                  input bit copy, input int unsigned bit_index);
    /* verilator no_inline_task */
    raise_flip(FlipRefCount, table_id, copy, entry, bit_index);
  endtask

  always @(flip_event) begin
    if (flip_kind == FlipRefCount) begin
      case ({flip_table == 28, flip_unit == 1, flip_bit == RefCountW})
        3'b000: tb_esn_acl.dut.u_vmap.eth_entry_q[flip_row].count[flip_bit] ^= 1'b1;
        3'b001: tb_esn_acl.dut.u_vmap.eth_entry_q[flip_row].count_parity ^= 1'b1;
        3'b010: tb_esn_acl.dut.u_vmap.eth_entry_q[flip_row].count_copy[flip_bit] ^= 1'b1;
        3'b011: tb_esn_acl.dut.u_vmap.eth_entry_q[flip_row].copy_parity ^= 1'b1;
        3'b100: tb_esn_acl.dut.u_vmap.proto_entry_q[flip_row].count[flip_bit] ^= 1'b1;
        3'b101: tb_esn_acl.dut.u_vmap.proto_entry_q[flip_row].count_parity ^= 1'b1;
        3'b110: tb_esn_acl.dut.u_vmap.proto_entry_q[flip_row].count_copy[flip_bit] ^= 1'b1;
        default: tb_esn_acl.dut.u_vmap.proto_entry_q[flip_row].copy_parity ^= 1'b1;
      endcase
      flips_done++;
    end
  end

  // Both copies of a count with their parity bits, as {parity, count}.
  function automatic void ref_counts(input int unsigned table_id, input int unsigned entry,
                                     output logic [RefCountW:0] count,
                                     output logic [RefCountW:0] copy);
    /* verilator no_inline_task */
    if (table_id == 27) begin
      count = {tb_esn_acl.dut.u_vmap.eth_entry_q[entry].count_parity,
               tb_esn_acl.dut.u_vmap.eth_entry_q[entry].count};
      copy = {tb_esn_acl.dut.u_vmap.eth_entry_q[entry].copy_parity,
              tb_esn_acl.dut.u_vmap.eth_entry_q[entry].count_copy};
    end else begin
      count = {tb_esn_acl.dut.u_vmap.proto_entry_q[entry].count_parity,
               tb_esn_acl.dut.u_vmap.proto_entry_q[entry].count};
      copy = {tb_esn_acl.dut.u_vmap.proto_entry_q[entry].copy_parity,
              tb_esn_acl.dut.u_vmap.proto_entry_q[entry].count_copy};
    end
  endfunction

  function automatic bit vmap_zero(input int unsigned table_id, input int unsigned entry);
    /* verilator no_inline_task */
    if (table_id == 27) return tb_esn_acl.dut.u_vmap.eth_entry_q[entry] == '0;
    return tb_esn_acl.dut.u_vmap.proto_entry_q[entry] == '0;
  endfunction
`endif

  // A whole stash entry, group and parity included.
  function automatic bit stash_zero(input int unsigned engine, input int unsigned entry);
    /* verilator no_inline_task */
    if (engine == 0) return tb_esn_acl.dut.g_engine[0].u_pfx.stash_q[entry] == '0;
    return tb_esn_acl.dut.g_engine[1].u_pfx.stash_q[entry] == '0;
  endfunction

endmodule
