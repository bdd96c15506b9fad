// DUAL-LANE FAULTS, COPY HEAL AND REPAIR
// Lane k reads copy k of every table held in macros, so a bit flipped in
// one copy flags the keys of one lane only, and the copy heal rewrites the
// part from the copy that reads good. They run in the reduced build, whose
// fault helpers they share.
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
localparam int unsigned DflHealCycles = 200;  // report to healed part, both lanes at full load
localparam int unsigned DflRowW = NumCols * HighCodeW;
localparam int unsigned DflRowParts = DflRowW / PartBits;
localparam logic [11:0] DflRegBuild = 12'h00C;
localparam logic [11:0] DflRegErrOverflow = 12'h128;
localparam logic [NumLanes-1:0] DflNoLane = '0;
localparam logic [NumLanes-1:0] DflBothLanes = '1;

// WATCH OF BOTH LANES
// Keys and results as seen at the ports, one entry per key, lane 0 first
// within a beat. A key reads a watched place when it reads one of dfl_places,
// or any place at all while dfl_every_key is set.
typedef struct {
  esn_key_t        key;
  int unsigned     lane;
  longint unsigned accepted;
  logic            error;
} dfl_seen_t;

typedef struct {
  int unsigned table_id;
  int unsigned row;  // in the error-log numbering
  int unsigned length;  // prefix length of the group of a bucket row
} dfl_place_t;

dfl_seen_t  dfl_flight[$];
dfl_seen_t  dfl_seen[$];
dfl_place_t dfl_places[$];
bit         dfl_every_key;
bit         dfl_watch_on;

task automatic dfl_watch();
  /* verilator no_inline_task */
  dfl_seen_t seen;
  forever begin
    @(posedge clk);
    if (!rst_n || !dfl_watch_on) begin
      dfl_flight.delete();
      dfl_seen.delete();
      continue;
    end
    if (res_valid && res_ready) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!res_lanes[lane]) continue;
        if (dfl_flight.size() == 0) fail("dual fault watch: result with no key");
        seen = dfl_flight.pop_front();
        if (seen.lane != lane)
          fail($sformatf("dual fault watch: result in lane %0d for a key of lane %0d", lane,
                         seen.lane));
        seen.error = res_error_beat[lane];
        dfl_seen.push_back(seen);
      end
    end
    if (key_valid && key_ready) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!key_lanes[lane]) continue;
        seen.key = key_beat[lane];
        seen.lane = lane;
        seen.accepted = cycle;
        seen.error = 1'b0;
        dfl_flight.push_back(seen);
      end
    end
  end
endtask

// Bucket rows are {group, hash, bucket}. Only IPv4 keys are sent where a
// bucket is watched, and our own copy of the bucket hash tells which bucket
// of the group they read.
function automatic bit dfl_reads_place(input esn_key_t k, input dfl_place_t p);
  /* verilator no_inline_task */
  logic [AddrW-1:0] masked;
  if (p.table_id == 23) begin
    if (k.key_type) return 0;
    masked = {96'b0, k.sip[31:0]} & cuckoo_mask(0, p.length);
    return int'(cuckoo_hash(masked, (p.row >> 5) % 2)) == int'(p.row % NumBuckets);
  end
  return rep_reads_row(k, p.table_id, p.row);
endfunction

function automatic bit dfl_reads(input esn_key_t k);
  /* verilator no_inline_task */
  if (dfl_every_key) return 1;
  /* verilator unroll_disable */
  foreach (dfl_places[i]) if (dfl_reads_place(k, dfl_places[i])) return 1;
  return 0;
endfunction

function automatic string dfl_lanes_text(input logic [NumLanes-1:0] lanes);
  /* verilator no_inline_task */
  string text;
  text = "";
  for (int lane = 0; lane < NumLanes; lane++)
    if (lanes[lane]) text = {text, $sformatf(" %0d", lane)};
  return (text == "") ? " none" : text;
endfunction

// Checks the keys accepted in cycles from to upto - 1 once all of them are
// out, and forgets older results. A reader of a watched place must be
// flagged in a lane of bad_lanes, may be flagged or not in a lane of
// loose_lanes and must be clean in any other lane. A key that reads no
// watched place must be clean in every lane.
task automatic dfl_check(input longint unsigned from, input longint unsigned upto,
                         input logic [NumLanes-1:0] bad_lanes,
                         input logic [NumLanes-1:0] loose_lanes, input string what,
                         input bit need_flagged = 1, input bit need_clean = 1);
  /* verilator no_inline_task */
  int unsigned flagged[NumLanes];
  int unsigned clean_readers[NumLanes];
  int unsigned keys_seen[NumLanes];
  bit          reads;
  bit          wanted;
  dfl_seen_t   kept[$];
  longint unsigned start;
  start = cycle;
  while (dfl_flight.size() > 0 && dfl_flight[0].accepted < upto) begin
    if (cycle - start > DrainLimit) fail($sformatf("%s: keys without result", what));
    @(posedge clk);
  end
  for (int lane = 0; lane < NumLanes; lane++) begin
    flagged[lane] = 0;
    clean_readers[lane] = 0;
    keys_seen[lane] = 0;
  end
  /* verilator unroll_disable */
  foreach (dfl_seen[i]) begin
    if (dfl_seen[i].accepted >= upto) kept.push_back(dfl_seen[i]);
    if (dfl_seen[i].accepted < from || dfl_seen[i].accepted >= upto) continue;
    keys_seen[dfl_seen[i].lane]++;
    reads = dfl_reads(dfl_seen[i].key);
    if (dfl_seen[i].error) flagged[dfl_seen[i].lane]++;
    else if (reads) clean_readers[dfl_seen[i].lane]++;
    if (reads && loose_lanes[dfl_seen[i].lane]) continue;
    wanted = reads && bad_lanes[dfl_seen[i].lane];
    if (dfl_seen[i].error !== wanted)
      fail($sformatf({"%s: key of lane %0d accepted at cycle %0d %s a watched place, ",
                      "res_error %0b, expected %0b (bad copies%s)\n  key %s"}, what,
                     dfl_seen[i].lane, dfl_seen[i].accepted, reads ? "reads" : "does not read",
                     dfl_seen[i].error, wanted, dfl_lanes_text(bad_lanes),
                     key_text(dfl_seen[i].key)));
  end
  dfl_seen = kept;
  $display("%s: %s, cycles %0d to %0d", test_name, what, from, upto);
  for (int lane = 0; lane < NumLanes; lane++)
    $display("%s:   lane %0d: %0d keys, %0d flagged, %0d clean readers", test_name, lane,
             keys_seen[lane], flagged[lane], clean_readers[lane]);
  for (int lane = 0; lane < NumLanes; lane++) begin
    if (need_flagged && bad_lanes[lane])
      require(flagged[lane] > 0, $sformatf("%s: no key of lane %0d was flagged", what, lane));
    if (need_clean && !bad_lanes[lane] && !loose_lanes[lane] && dfl_places.size() > 0)
      require(clean_readers[lane] > 0,
              $sformatf("%s: no key of lane %0d read a watched place", what, lane));
  end
endtask

// ERROR LOG
// ERR_INFO of the dual build: 31 valid, 30 healed, 29:24
// table, 21 copy, 20:16 part, 11:0 row.
function automatic logic [31:0] dfl_err_word(input int unsigned table_id, input int unsigned row,
                                             input int unsigned part, input int unsigned copy,
                                             input bit healed);
  /* verilator no_inline_task */
  return {1'b1, healed, 6'(table_id), 2'b0, 1'(copy), 5'(part), 4'b0, 12'(row)};
endfunction

localparam logic [31:0] DflPlaceMask = 32'h3F1F_0FFF;  // table, part and row
localparam logic [31:0] DflCopyBit = 32'h0020_0000;
localparam logic [31:0] DflHealedBit = 32'h4000_0000;

function automatic string dfl_info_text(input logic [31:0] value);
  /* verilator no_inline_task */
  if (!value[31]) return $sformatf("0x%08h (empty)", value);
  return $sformatf("0x%08h (table %0d part %0d row %0d copy %0d healed %0b)", value,
                   value[29:24], value[20:16], value[11:0], value[21], value[30]);
endfunction

// The head of the log must name the part. The copy is checked unless copy
// is -1, the healed flag unless healed is -1.
task automatic dfl_expect_head(input int unsigned table_id, input int unsigned row,
                               input int unsigned part, input int copy, input int healed,
                               input string what, output logic [31:0] value);
  /* verilator no_inline_task */
  logic [31:0] wanted;
  logic [31:0] care;
  wanted = dfl_err_word(table_id, row, part, (copy < 0) ? 0 : copy, (healed > 0));
  care = 32'h8000_0000 | DflPlaceMask;
  if (copy >= 0) care |= DflCopyBit;
  if (healed >= 0) care |= DflHealedBit;
  host.read(RegErrInfo, value);
  if ((value & care) != (wanted & care))
    fail($sformatf("%s: ERR_INFO %s, expected table %0d part %0d row %0d%s%s", what,
                   dfl_info_text(value), table_id, part, row,
                   (copy >= 0) ? $sformatf(" copy %0d", copy) : "",
                   (healed >= 0) ? $sformatf(" healed %0d", healed) : ""));
endtask

// Pops every entry. Each must name the part, any copy, with the healed flag
// as given (-1 for either).
task automatic dfl_pop_part(input int unsigned table_id, input int unsigned row,
                            input int unsigned part, input int healed, input string what);
  /* verilator no_inline_task */
  logic [31:0] value;
  for (int i = 0; i < 4; i++) begin
    host.read(RegErrInfo, value);
    if (!value[31]) return;
    if ((value & DflPlaceMask) != (dfl_err_word(table_id, row, part, 0, 0) & DflPlaceMask) ||
        (healed >= 0 && value[30] != healed[0]))
      fail($sformatf("%s: ERR_INFO %s, expected table %0d part %0d row %0d%s", what,
                     dfl_info_text(value), table_id, part, row,
                     (healed >= 0) ? $sformatf(" healed %0d", healed) : ""));
    host.write(RegErrPop, 32'h1);
  end
  fail($sformatf("%s: the log never empties", what));
endtask

// Update reads are not said to report, so a log entry here only tells that
// a heal may have run before the update.
task automatic dfl_show_head(input string what);
  /* verilator no_inline_task */
  logic [31:0] value;
  host.read(RegErrInfo, value);
  $display("%s: %s, ERR_INFO %s", test_name, what, dfl_info_text(value));
endtask

// Pops every entry, each of which must carry the healed flag.
task automatic dfl_pop_healed(input string what);
  /* verilator no_inline_task */
  logic [31:0] value;
  for (int i = 0; i < 20; i++) begin
    host.read(RegErrInfo, value);
    if (!value[31]) return;
    require(value[30], $sformatf("%s: ERR_INFO %s after the heals", what, dfl_info_text(value)));
    host.write(RegErrPop, 32'h1);
  end
  fail($sformatf("%s: the log never empties", what));
endtask

task automatic dfl_expect_empty(input string what);
  /* verilator no_inline_task */
  logic [31:0] value;
  host.read(RegErrInfo, value);
  require(!value[31], $sformatf("%s: ERR_INFO %s, expected an empty log", what,
                                dfl_info_text(value)));
endtask

// STORED ROWS
function automatic bit dfl_part_good(input logic [DflRowW-1:0] data,
                                     input logic [DflRowParts-1:0] parity,
                                     input int unsigned part);
  /* verilator no_inline_task */
  return ((^data[part*PartBits+:PartBits]) ^ parity[part]) == 1'b0;
endfunction

// Both copies of a row must hold the same data and parity, the part must
// read good, and when image_valid is set the row must equal the image.
task automatic dfl_expect_copies(input int unsigned table_id, input int unsigned row,
                                 input int unsigned part, input bit image_valid,
                                 input logic [DflRowW-1:0] image_data,
                                 input logic [DflRowParts-1:0] image_parity, input string what);
  /* verilator no_inline_task */
  logic [DflRowW-1:0]     data[NumCopies];
  logic [DflRowParts-1:0] parity[NumCopies];
  for (int copy = 0; copy < NumCopies; copy++) begin
    fault.read_row(table_id, row, copy, data[copy], parity[copy]);
    if (!dfl_part_good(data[copy], parity[copy], part))
      fail($sformatf("%s: table %0d row %0d part %0d reads bad in copy %0d", what, table_id, row,
                     part, copy));
    if (image_valid && (data[copy] != image_data || parity[copy] != image_parity))
      fail($sformatf("%s: table %0d row %0d copy %0d differs from the row before the flips", what,
                     table_id, row, copy));
  end
  for (int copy = 1; copy < NumCopies; copy++)
    if (data[copy] != data[0] || parity[copy] != parity[0])
      fail($sformatf("%s: table %0d row %0d differs between copy 0 and copy %0d", what, table_id,
                     row, copy));
endtask

// SETUP
task automatic dfl_setup(input bit faults);
  /* verilator no_inline_task */
  logic [31:0] value;
  start_up();
  set_default_action({16'hDF10, seed[15:0]});
  gen.new_palette(NumGroups);
  host.read(DflRegBuild, value);
  require(value[3:0] == 4'(NumLanes), $sformatf("BUILD reads 0x%08h, expected %0d lanes", value,
                                                NumLanes));
  host.write(RegIrqStatus, 32'hF);
  host.write(RegIrqEnable, 32'h2);
  errors_allowed = faults;
  keys.gap_percent = 0;
  sink.ready_percent = 100;
  lane_percent = 100;
  dfl_places.delete();
  dfl_every_key = 0;
  rep_rows.delete();
  dfl_watch_on = 1;
  fork
    dfl_watch();
  join_none
endtask

// Keys of live rules or random ones, a share of them moved onto one row of
// small stride 0 (table 3) or of the low sport table (table 20), or kept off
// it.
function automatic esn_key_t dfl_row_key(input int unsigned table_id, input int unsigned row,
                                         input bit on_row);
  /* verilator no_inline_task */
  esn_key_t k;
  k = live_or_random_key();
  if (on_row) return (table_id == 3) ? with_small0(k, row) : with_sport_low(k, row);
  while (rep_reads_row(k, table_id, row)) k = live_or_random_key();
  return k;
endfunction

task automatic dfl_row_traffic(input int unsigned table_id, input int unsigned row,
                               input int unsigned on_percent);
  /* verilator no_inline_task */
  stop_traffic();
  key_list.delete();
  for (int i = 0; i < 4000; i++) key_list.push_back(dfl_row_key(table_id, row, chance(on_percent)));
  start_traffic(KeysList);
endtask

function automatic void dfl_free_columns(input int unsigned table_id, input int unsigned part,
                                         output int unsigned columns[$]);
  /* verilator no_inline_task */
  int unsigned all[$];
  columns.delete();
  part_columns(table_id, part, all);
  /* verilator unroll_disable */
  foreach (all[i]) if (!model.column_committed(all[i])) columns.push_back(all[i]);
endfunction

// A random part of the table with a column holding a rule when need_held
// is set and a free column when need_free is set.
function automatic int unsigned dfl_pick_part(input int unsigned table_id, input bit need_held,
                                              input bit need_free);
  /* verilator no_inline_task */
  int unsigned held[$];
  int unsigned free[$];
  int unsigned parts[$];
  for (int unsigned part = 0; part < table_parts(table_id); part++) begin
    rep_committed(table_id, part, held);
    dfl_free_columns(table_id, part, free);
    if ((!need_held || held.size() > 0) && (!need_free || free.size() > 0)) parts.push_back(part);
  end
  if (parts.size() == 0)
    fail($sformatf("table %0d has no part with%s%s", table_id, need_held ? " a rule" : "",
                   need_free ? " a free column" : ""));
  return parts[pick(parts.size())];
endfunction

// Flips one bit of a column of table 3 (one bit per column) or table 20
// (two bits per column) in one copy.
task automatic dfl_flip_column(input int unsigned table_id, input int unsigned row,
                               input int unsigned column, input int unsigned copy);
  /* verilator no_inline_task */
  if (table_id == 3) fault.inject_flip(3, row, column, copy);
  else fault.inject_range_low(table_id, row, 2 * column + $urandom_range(1, 0), copy);
endtask

// COPY FLIP
// A column of a stride or range row turns bad in one copy under keys of
// both lanes. Only the readers of that copy's lane are flagged, the log
// names the part and the copy, and the heal rewrites the part from the
// other copy with no command. A bad bit in a column that holds a rule can
// only be healed from the other copy, and in a column free since the last
// pass the clearing alone heals the copy. Either way the part ends good in
// both copies, which ERR_INFO bit 30 must show.
task automatic dfl_copy_flip_phase(input int unsigned table_id, input int unsigned copy,
                                   input bit held);
  /* verilator no_inline_task */
  int unsigned            row;
  int unsigned            part;
  int unsigned            columns[$];
  int unsigned            column;
  logic [DflRowW-1:0]     image_data;
  logic [DflRowParts-1:0] image_parity;
  longint unsigned        flipped_at;
  longint unsigned        logged_at;
  logic [31:0]            value;
  string                  what;

  row = $urandom_range((table_id == 3) ? 511 : 255, 0);
  part = dfl_pick_part(table_id, held, !held);
  if (held) rep_committed(table_id, part, columns);
  else dfl_free_columns(table_id, part, columns);
  column = columns[pick(columns.size())];
  what = $sformatf("table %0d row %0d %s column %0d copy %0d", table_id, row,
                   held ? "committed" : "free", column, copy);
  dfl_places = '{'{table_id, row, 0}};
  dfl_row_traffic(table_id, row, 40);
  run_cycles(300);
  dfl_check(0, cycle, DflNoLane, DflNoLane, {what, ", before the flip"});
  fault.read_row(table_id, row, 0, image_data, image_parity);
  dfl_expect_copies(table_id, row, part, 0, image_data, image_parity, {what, ", before the flip"});

  clear_logged_irq();
  dfl_flip_column(table_id, row, column, copy);
  flipped_at = cycle;
  wait_logged(2000, what, logged_at);
  dfl_expect_head(table_id, row, part, copy, -1, {what, ", first entry"}, value);
  run_cycles(DflHealCycles + 1000);
  dfl_check(flipped_at, logged_at, NumLanes'(1 << copy), DflNoLane, {what, ", before the log"}, 1,
            0);
  dfl_check(logged_at, logged_at + DflHealCycles, DflNoLane, NumLanes'(1 << copy),
            {what, ", heal"}, 0, 0);
  dfl_check(logged_at + DflHealCycles, cycle, DflNoLane, DflNoLane, {what, ", after the heal"});
  dfl_expect_head(table_id, row, part, copy, 1, {what, ", after the heal"}, value);
  dfl_expect_copies(table_id, row, part, 1, image_data, image_parity, {what, ", after the heal"});

  dfl_pop_part(table_id, row, part, 1, what);
  run_cycles(800);
  dfl_expect_empty({what, ", after the pop"});
  expect_no_overflow(what);
  $display("%s: %s logged %0d cycles after the flip", test_name, what, logged_at - flipped_at);
endtask

task automatic test_dual_copy_flip();
  /* verilator no_inline_task */
  int unsigned indices[$];
  dfl_setup(1);
  load_plain_rules(24, indices);
  sync_columns();
  dfl_copy_flip_phase(3, 1, 1);
  dfl_copy_flip_phase(20, 0, 1);
  dfl_copy_flip_phase(3, 0, 0);
  pass();
endtask

// HOT BUCKET SLOT AND ACTION ENTRY
// Every key hits one rule on a /16 source prefix. The bucket slot of that
// prefix and the rule's action entry turn bad in copy 0 under two keys per
// cycle. The log keeps its entries, and both heals must still run.
task automatic test_dual_hot_heal();
  /* verilator no_inline_task */
  esn_spec_t              specs[$];
  int unsigned            indices[$];
  logic [31:0]            address;
  int                     where_table;
  int                     where_bucket;
  int                     where_slot;
  int unsigned            bucket_row;
  int unsigned            hot_rule;
  int unsigned            column;
  esn_key_t               k;
  ref_result_t            r;
  logic [DflRowW-1:0]     action_data;
  logic [DflRowParts-1:0] action_parity;
  logic [31:0]            value;
  logic [31:0]            first;
  longint unsigned        flipped_at;
  longint unsigned        logged_at;

  dfl_setup(1);
  rep_load_slash16(address, specs, indices);
  sync_columns();
  find_source_slot({96'b0, address}, where_table, where_bucket, where_slot);
  require(where_table >= 0, "the /16 source prefix is in no bucket slot");
  bucket_row = (where_table / 2) << 6 | (where_table % 2) << 5 | where_bucket;

  // keys that all hit the hot rule
  k = gen.key_for_spec(specs[0]);
  r = model.classify(k);
  require(r.hit, "a key of the /16 rule hits nothing");
  hot_rule = r.rule;
  column = model.column_of(hot_rule);
  key_list.delete();
  while (key_list.size() < 4000) begin
    k = gen.key_for_spec(specs[0]);
    r = model.classify(k);
    if (r.hit && r.rule == hot_rule) key_list.push_back(k);
  end
  dfl_places = '{'{23, bucket_row, 16}, '{29, column, 0}};
  start_traffic(KeysList);
  run_cycles(300);
  dfl_check(0, cycle, DflNoLane, DflNoLane, "before the flips");
  fault.read_row(29, column, 0, action_data, action_parity);

  clear_logged_irq();
  fault.inject_bucket(0, where_table, where_bucket, where_slot, 10 + $urandom_range(15, 0) + 16, 0);
  fault.inject_action(column, $urandom_range(ActionW - 1, 0), 0);
  flipped_at = cycle;
  wait_logged(2000, "hot slot and action entry", logged_at);
  run_cycles(2 * DflHealCycles + 1500);
  dfl_check(flipped_at, logged_at, 2'b01, DflNoLane, "before the log", 1, 0);
  dfl_check(logged_at, logged_at + 2 * DflHealCycles, DflNoLane, 2'b01, "heals", 0, 0);
  dfl_check(logged_at + 2 * DflHealCycles, cycle, DflNoLane, DflNoLane, "after the heals");

  // the entries stayed in the log all along and are marked healed
  host.read(RegErrInfo, first);
  if (first[29:24] == 23) begin
    dfl_expect_head(23, bucket_row, where_slot, 0, 1, "bucket slot, after the heals", value);
    host.write(RegErrPop, 32'h1);
    dfl_expect_head(29, column, 0, 0, 1, "action entry, after the heals", value);
  end else begin
    dfl_expect_head(29, column, 0, 0, 1, "action entry, after the heals", value);
    host.write(RegErrPop, 32'h1);
    dfl_expect_head(23, bucket_row, where_slot, 0, 1, "bucket slot, after the heals", value);
  end
  host.write(RegErrPop, 32'h1);
  run_cycles(1000);
  dfl_expect_empty("after the pops");
  expect_no_overflow("hot heal");

  // both copies hold the good slot and entry
  fault.snap_buckets();
  for (int copy = 1; copy < NumCopies; copy++)
    require(fault.bucket_copy_image[copy][0][where_table][where_bucket] ==
            fault.bucket_copy_image[0][0][where_table][where_bucket],
            $sformatf("bucket %0d of table %0d differs between copy 0 and copy %0d after the heal",
                      where_bucket, where_table, copy));
  require(slot_good(CuckooSlotW'(slot_of(fault.bucket_copy_image[0][0][where_table][where_bucket],
                                         where_slot))),
          "the hot bucket slot reads bad after the heal");
  for (int copy = 0; copy < NumCopies; copy++) begin
    logic [DflRowW-1:0]     data;
    logic [DflRowParts-1:0] parity;
    fault.read_row(29, column, copy, data, parity);
    require(data == action_data,
            $sformatf("action entry %0d copy %0d is 0x%09h after the heal, 0x%09h before the flip",
                      column, copy, data[ActionW:0], action_data[ActionW:0]));
  end
  pass();
endtask

// FLIPS UNDER A COLUMN PASS AND A BUCKET MOVE
// No key reads the bad part before the update, so no heal runs first. The
// update reads the part from the good copy and writes every copy, and
// lane 1 never sees the bad bit.
task automatic dfl_pass_phase();
  /* verilator no_inline_task */
  int unsigned            row;
  int unsigned            part;
  int unsigned            held[$];
  int unsigned            column;
  logic [DflRowW-1:0]     image_data;
  logic [DflRowParts-1:0] image_parity;
  longint unsigned        from;
  esn_spec_t              s;
  int unsigned            rule;
  esn_status_e            code;

  row = $urandom_range(511, 0);
  part = dfl_pick_part(3, 1, 0);
  rep_committed(3, part, held);
  column = held[pick(held.size())];
  dfl_places = '{'{3, row, 0}};
  dfl_row_traffic(3, row, 0);
  run_cycles(300);
  fault.read_row(3, row, 0, image_data, image_parity);

  from = cycle;
  fault.inject_flip(3, row, column, 0);
  s = plain_spec();
  rule = unused_index();
  run_cmd(make_cmd(OpInsert, rule, PrioW'($urandom_range(65535, 2)), action_of(rule), s), code);
  require(code == StOk, $sformatf("insert under the flip returned %0d", code));
  sync_columns();
  dfl_expect_copies(3, row, part, 0, image_data, image_parity, "column pass over a flip in copy 0");
  dfl_show_head("column pass over a flip in copy 0");

  dfl_row_traffic(3, row, 40);
  run_cycles(1500);
  dfl_check(from, cycle, DflNoLane, DflNoLane, "column pass over a flip in copy 0");
endtask

task automatic dfl_move_phase();
  /* verilator no_inline_task */
  cuckoo_set_t    set;
  int unsigned    movable[$];
  cuckoo_place_t  places[$];
  cuckoo_place_t  damaged[$];
  cuckoo_prefix_t p;
  esn_status_e    code;
  esn_key_t       k;
  logic [AddrW-1:0] masked;
  longint unsigned from;
  longint unsigned moved_at;

  stop_traffic();
  cuckoo_live.delete();
  cuckoo_used.delete();
  cuckoo_next_rule = pick(NumRules);
  while (model.rules[cuckoo_next_rule].valid) cuckoo_next_rule = pick(NumRules);
  cuckoo_next_prio = 60000;
  set = cuckoo_new_set(0, 0, 24);
  cuckoo_fill_shared(set, 2, movable);
  require(movable.size() > 0, "no B or D entry sits in the shared buckets, so no path exists");
  cuckoo_fill_stash(set);

  // keys off the crowded buckets while the entries are damaged
  key_list.delete();
  while (key_list.size() < 3000) begin
    k = random_ipv4_key();
    masked = {96'b0, k.sip[31:0]} & cuckoo_mask(0, 24);
    if (cuckoo_hash(masked, 0) inside {set.a0, set.d0, set.z0} ||
        cuckoo_hash(masked, 1) inside {set.a1, set.c1, set.z1})
      continue;
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);

  from = cycle;
  cuckoo_snap();
  /* verilator unroll_disable */
  foreach (movable[m]) begin
    cuckoo_where(0, cuckoo_live[movable[m]].value, places);
    require(places.size() == 1, "a movable prefix is not stored exactly once");
    damaged.push_back(places[0]);
    fault.inject_bucket(0, places[0].table_index, places[0].bucket, places[0].slot,
                        10 + $urandom_range(15, 0), 0);
  end

  // every entry a path can move reads bad in copy 0 and good in copy 1
  p = cuckoo_fresh(set, "A");
  run_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)), code);
  require(code == StOk, $sformatf("A insert with its path entries bad in copy 0 only returned %0d",
                                  code));
  cuckoo_live.push_back(p);
  moved_at = cycle;
  dfl_show_head("bucket move over flips in copy 0");

  // copy 1 holds no bad slot anywhere in the group
  fault.snap_buckets();
  for (int t = 2 * (damaged[0].table_index / 2); t < 2 * (damaged[0].table_index / 2) + 2; t++)
    for (int b = 0; b < NumBuckets; b++)
      for (int s = 0; s < SlotsPerBucket; s++)
        if (!slot_good(CuckooSlotW'(slot_of(fault.bucket_copy_image[1][0][t][b], s))))
          fail($sformatf("copy 1 of table %0d bucket %0d slot %0d reads bad after the move", t, b,
                         s));

  // keys on every prefix of the crowd in both lanes
  dfl_places.delete();
  /* verilator unroll_disable */
  foreach (damaged[d])
    dfl_places.push_back('{23, (damaged[d].table_index / 2) << 6 |
                               (damaged[d].table_index % 2) << 5 | damaged[d].bucket, 24});
  stop_traffic();
  key_list.delete();
  repeat (6) foreach (cuckoo_live[i]) key_list.push_back(cuckoo_key(cuckoo_live[i]));
  repeat (300) key_list.push_back(random_ipv4_key());
  key_list.shuffle();
  start_traffic(KeysList);
  run_cycles(DflHealCycles + 1500);
  dfl_check(from, moved_at + 1, DflNoLane, 2'b01, "bucket move over flips in copy 0", 0, 0);
  dfl_check(moved_at + 1, moved_at + DflHealCycles + 600, DflNoLane, 2'b01,
            "bucket move, keys and heals", 0);
  dfl_check(moved_at + DflHealCycles + 600, cycle, DflNoLane, DflNoLane, "bucket move, healed");
  fault.snap_buckets();
  /* verilator unroll_disable */
  foreach (damaged[d])
    require(fault.bucket_copy_image[0][0][damaged[d].table_index][damaged[d].bucket] ==
            fault.bucket_copy_image[1][0][damaged[d].table_index][damaged[d].bucket],
            $sformatf("table %0d bucket %0d differs between the copies after the heal",
                      damaged[d].table_index, damaged[d].bucket));
  dfl_pop_healed("bucket move");
  run_cycles(800);
  dfl_expect_empty("bucket move, after the pops");
endtask

task automatic test_dual_pass_flip();
  /* verilator no_inline_task */
  int unsigned indices[$];
  dfl_setup(1);
  dfl_move_phase();
  load_plain_rules(24, indices);
  sync_columns();
  dfl_pass_phase();
  pass();
endtask

// UPDATES WITH NO KEY
// With no key waiting, pass slots come two advances apart. Plain rules fill
// the blocks without MAC strides and spill into the MAC block, MAC rules
// fill the rest of it, and after a few deletes elsewhere more MAC rules
// evict plain rules from the MAC block. Moves and modifies with new
// priorities then shift columns. Last, keys on every row of the strides and
// port tables, each key in both lanes of a beat.
task automatic test_dual_idle_pass();
  /* verilator no_inline_task */
  int unsigned      indices[$];
  esn_spec_t        specs[$];
  logic [PrioW-1:0] prios[$];
  int unsigned      live[$];
  int unsigned      plain_rules;
  esn_key_t         k;
  esn_cmd_t         c;
  int unsigned      rule;
  int unsigned      deleted;

  dfl_setup(0);
  plain_rules = NumCols - NumMacCols + 4;
  random_indices(plain_rules, indices);
  /* verilator unroll_disable */
  foreach (indices[i]) begin
    specs.push_back(plain_spec());
    prios.push_back(PrioW'($urandom_range(65535, 2)));
  end
  load_rules(indices, specs, prios);
  wait_commands();
  $display("%s: %0d plain rules loaded at cycle %0d", test_name, plain_rules, cycle);

  // MAC rules up to a full MAC block
  indices.delete();
  specs.delete();
  prios.delete();
  for (int i = 0; i < NumMacCols - 4; i++) begin
    rule = unused_index();
    while (rule inside {indices}) rule = unused_index();
    indices.push_back(rule);
    specs.push_back(flt_mac_spec());
    prios.push_back(PrioW'($urandom_range(65535, 2)));
  end
  load_rules(indices, specs, prios);
  wait_commands();
  sync_columns();

  // room outside the MAC block, then MAC rules that must evict
  deleted = 0;
  for (int column = NumMacCols; column < NumCols && deleted < 6; column += 29) begin
    if (!model.column_committed(column)) continue;
    push_when_room(make_cmd(OpDelete, model.column_rule[column], 0, 0, any_spec()));
    deleted++;
  end
  wait_commands();
  for (int i = 0; i < 8; i++) begin
    rule = unused_index();
    insert_rule(rule, PrioW'($urandom_range(65535, 2)), action_of(rule), flt_mac_spec());
    wait_commands();
  end

  // new priorities shift columns
  /* verilator unroll_disable */
  foreach (model.rules[i]) if (model.rules[i].valid) live.push_back(i);
  live.shuffle();
  for (int i = 0; i < 12 && i < live.size(); i++) begin
    if (i % 3 == 2)
      c = make_cmd(OpModify, live[i], PrioW'($urandom_range(65535, 2)), action_of(live[i]) ^ 32'h1,
                   model.rules[live[i]].spec);
    else c = make_cmd(OpMove, live[i], PrioW'($urandom_range(65535, 2)), 0, any_spec());
    push_when_room(c);
  end
  wait_commands();
  sync_columns();
  $display("%s: updates done at cycle %0d", test_name, cycle);

  key_list.delete();
  for (int row = 0; row < 512; row++) begin
    k = live_or_random_key();
    k = with_small0(k, row);
    k.sport = {8'((row * 13) % 256), 8'(row % 256)};
    k.dport = {8'(row % 256), 8'((row * 7) % 256)};
    k = flt_with_mac_row(k, row % 11, (row % 11 < 8) ? row : row % 256);
    key_list.push_back(k);
    key_list.push_back(k);
  end
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid) begin
      k = gen.key_for_spec(model.rules[i].spec);
      key_list.push_back(k);
      key_list.push_back(k);
    end
  start_traffic(KeysList, key_list.size() / 2);
  wait_keys_sent();
  pass();
endtask

// TWO FLIPS, ONE IN EACH COPY
// Copy 0 turns bad in a column that holds a rule, copy 1 in a free column
// of the same part. Only the heal of copy 1 reads good, and the heal
// writes it to both copies.
task automatic test_dual_two_flips();
  /* verilator no_inline_task */
  int unsigned            indices[$];
  int unsigned            row;
  int unsigned            part;
  int unsigned            held[$];
  int unsigned            free[$];
  int unsigned            held_column;
  int unsigned            free_column;
  logic [DflRowW-1:0]     image_data;
  logic [DflRowParts-1:0] image_parity;
  longint unsigned        flipped_at;
  longint unsigned        logged_at;
  logic [31:0]            value;

  dfl_setup(1);
  load_plain_rules(24, indices);
  sync_columns();
  row = $urandom_range(511, 0);
  part = dfl_pick_part(3, 1, 1);
  rep_committed(3, part, held);
  dfl_free_columns(3, part, free);
  held_column = held[pick(held.size())];
  free_column = free[pick(free.size())];
  dfl_places = '{'{3, row, 0}};
  dfl_row_traffic(3, row, 40);
  run_cycles(300);
  dfl_check(0, cycle, DflNoLane, DflNoLane, "before the flips");
  fault.read_row(3, row, 0, image_data, image_parity);

  clear_logged_irq();
  fault.inject_flip(3, row, held_column, 0);
  fault.inject_flip(3, row, free_column, 1);
  flipped_at = cycle;
  wait_logged(2000, "two flips", logged_at);
  run_cycles(DflHealCycles + 1000);
  dfl_check(flipped_at, logged_at, DflBothLanes, DflNoLane, "before the log", 0);
  dfl_check(logged_at, logged_at + DflHealCycles, DflNoLane, DflBothLanes, "heal", 0, 0);
  dfl_check(logged_at + DflHealCycles, cycle, DflNoLane, DflNoLane, "after the heal");
  dfl_expect_head(3, row, part, -1, 1, "after the heal", value);
  dfl_expect_copies(3, row, part, 1, image_data, image_parity, "after the heal");
  dfl_pop_part(3, row, part, 1, "two flips");
  run_cycles(800);
  dfl_expect_empty("after the pop");
  $display("%s: row %0d part %0d, copy 0 column %0d with a rule, copy 1 free column %0d",
           test_name, row, part, held_column, free_column);
  pass();
endtask

// REPAIR OF A PART BAD IN ONE COPY
// No key and no scrub slot reads the row while two keys go in every cycle,
// so the part is never reported and no heal runs. The repair finds copy 0
// one bit away and copy 1 equal, and writes both.
task automatic test_dual_repair_one_copy();
  /* verilator no_inline_task */
  int unsigned            indices[$];
  int unsigned            row;
  int unsigned            part;
  int unsigned            held[$];
  int unsigned            column;
  logic [DflRowW-1:0]     image_data;
  logic [DflRowParts-1:0] image_parity;
  logic [DflRowW-1:0]     data;
  logic [DflRowParts-1:0] parity;
  longint unsigned        from;
  esn_status_e            code;

  dfl_setup(1);
  rep_load_plain(24, 60, indices);
  sync_columns();
  row = $urandom_range(511, 0);
  part = dfl_pick_part(3, 1, 0);
  rep_committed(3, part, held);
  column = held[pick(held.size())];
  dfl_places = '{'{3, row, 0}};
  dfl_row_traffic(3, row, 0);
  run_cycles(300);
  fault.read_row(3, row, 0, image_data, image_parity);

  from = cycle;
  model.note_flip(3, row, column);
  fault.inject_flip(3, row, column, 0);
  run_cycles(300);
  fault.read_row(3, row, 0, data, parity);
  require(!dfl_part_good(data, parity, part),
          "the flipped part reads good in copy 0 before the repair");
  dfl_expect_empty("no key and no scrub slot read the flipped row, so no heal may run");
  repair_part(rep_target(3, part, row), code);
  require(code == StOk, $sformatf("repair of a part bad in copy 0 only returned %0d", code));
  dfl_expect_copies(3, row, part, 1, image_data, image_parity, "after the repair");

  dfl_row_traffic(3, row, 40);
  run_cycles(1500);
  dfl_check(from, cycle, DflNoLane, DflNoLane, "after the repair");
  dfl_expect_empty("after the repair");
  pass();
endtask

// SAME PART BAD IN BOTH COPIES
// The same bit of a column that holds a rule flips in both copies, so no
// copy is good and the heal writes nothing. Keys of both lanes stay flagged
// until the part is repaired.
task automatic test_dual_both_copies();
  /* verilator no_inline_task */
  int unsigned            indices[$];
  int unsigned            row;
  int unsigned            part;
  int unsigned            held[$];
  int unsigned            column;
  logic [DflRowW-1:0]     image_data;
  logic [DflRowParts-1:0] image_parity;
  longint unsigned        flipped_at;
  longint unsigned        logged_at;
  longint unsigned        repaired_at;
  logic [31:0]            value;
  esn_status_e            code;

  dfl_setup(1);
  rep_load_plain(24, 60, indices);
  sync_columns();
  row = $urandom_range(511, 0);
  part = dfl_pick_part(3, 1, 0);
  rep_committed(3, part, held);
  column = held[pick(held.size())];
  dfl_places = '{'{3, row, 0}};
  dfl_row_traffic(3, row, 40);
  run_cycles(300);
  dfl_check(0, cycle, DflNoLane, DflNoLane, "before the flips");
  fault.read_row(3, row, 0, image_data, image_parity);

  clear_logged_irq();
  model.note_flip(3, row, column);
  fault.inject_flip(3, row, column, 0);
  fault.inject_flip(3, row, column, 1);
  flipped_at = cycle;
  wait_logged(2000, "both copies", logged_at);
  run_cycles(3 * DflHealCycles + 1000);
  dfl_check(flipped_at, cycle, DflBothLanes, DflNoLane, "both copies bad");
  dfl_expect_head(3, row, part, -1, 0, "both copies bad, heals run", value);

  repair_part(rep_target(3, part, row), code);
  require(code == StOk, $sformatf("repair of a part bad in both copies returned %0d", code));
  repaired_at = cycle;
  dfl_expect_copies(3, row, part, 1, image_data, image_parity, "after the repair");
  run_cycles(1500);
  dfl_check(flipped_at, repaired_at, DflNoLane, DflBothLanes, "during the repair", 0, 0);
  dfl_check(repaired_at, cycle, DflNoLane, DflNoLane, "after the repair");
  dfl_pop_part(3, row, part, 0, "both copies");
  run_cycles(800);
  dfl_expect_empty("after the repair and the pops");
  pass();
endtask
`endif
`endif

// TEST DISPATCH
task automatic run_dual_fault_test(input string name, output bit found);
  found = 1;
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
  case (name)
    "dual_copy_flip": `ESN_RUN_TEST(test_dual_copy_flip)
    "dual_hot_heal": `ESN_RUN_TEST(test_dual_hot_heal)
    "dual_pass_flip": `ESN_RUN_TEST(test_dual_pass_flip)
    "dual_idle_pass": `ESN_RUN_TEST(test_dual_idle_pass)
    "dual_two_flips": `ESN_RUN_TEST(test_dual_two_flips)
    "dual_repair_one_copy": `ESN_RUN_TEST(test_dual_repair_one_copy)
    "dual_both_copies": `ESN_RUN_TEST(test_dual_both_copies)
    default: found = 0;
  endcase
`else
  found = 0;
`endif
`else
  found = 0;
`endif
endtask
