// COPY HEAL OF WAITING REPORTS
// Parts of one copy turn bad a few cycles apart under two keys per cycle, in
// the rows that one hot key reads, its /16 bucket slot and its rule's action
// entry, so that four units report in every slot while the heals run one
// after the other. The host pops the log in bursts, so a popped part is
// reported again until its heal lands, and whatever a burst leaves in the
// log waits through the hold that follows.
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
localparam int unsigned HeldRounds = 12;
localparam int unsigned HeldRows = 22;  // stride and range rows, the bucket, the action entry
localparam int unsigned HeldBucket = 20;
localparam int unsigned HeldAction = 21;
localparam int unsigned HeldStormCycles = 3000;  // after the last flip
localparam int unsigned HeldCleanCycles = 1000;  // clean tail of a storm
localparam int unsigned HeldReadCycles = 24;  // from a key's acceptance to its report, at most
localparam int unsigned HeldHoldCycles = 80;  // between two bursts of pops

// A heal keeps the engine busy for at most 40 cycles at full key load and
// its status ends it, so the healed flag is set well within this long of the
// first key behind its write slot.
localparam int unsigned HeldNoticeCycles = 64;
localparam int unsigned HeldKeyTries = 200000;

typedef struct {
  int unsigned     row_index;  // into held_rows
  int unsigned     part;  // part, or slot of the bucket
  int unsigned     bit_index;  // row bit, slot bit or action bit
  bit              committed;  // the bit sits in a column that holds a rule, or in the /16 slot
  longint unsigned flipped_at;
  bit              good_seen;
  longint unsigned visible;  // first clean reader in the bad lane, accepted at
  bit              bad_seen;
  longint unsigned last_bad;  // last flagged reader of this part alone, accepted at
  int unsigned     entries;
  int unsigned     entries_healed;
  longint unsigned popped_at;  // read of its last entry before a pop
  bit              good_now;  // seen by the watch as the results come
  longint unsigned good_now_at;
} held_part_t;

typedef struct {
  logic [31:0]     value;
  longint unsigned read_at;
  bit              after_empty;  // the read before it found the log empty
  longint unsigned empty_at;
} held_entry_t;

dfl_place_t  held_rows[HeldRows];
held_part_t  held_parts[$];
held_entry_t held_entries[$];
bit          held_popping;
bit          held_pop_idle;
int          held_burst;  // cycles of each burst of pops, 0 while the storm runs unpopped
int unsigned held_copy;
int unsigned held_seen_next;  // first entry of dfl_seen that the watch has not looked at
int unsigned held_late;  // entries logged after their part read good
int unsigned held_late_healed;
int unsigned held_checked;

// KEYS
function automatic esn_key_t held_with_slice(input esn_key_t k, input int unsigned stride,
                                             input int unsigned row);
  /* verilator no_inline_task */
  logic [SmallW-1:0] fields;
  int unsigned       top;
  int unsigned       width;
  fields = {k.policy, k.key_type, k.in_port, k.vlan, k.pcp, k.dscp};
  top = (stride == 0) ? 41 : (stride == 1) ? 32 : 23 - 8 * (stride - 2);
  width = (stride < 2) ? 9 : 8;
  for (int unsigned i = 0; i < width; i++) fields[top-i] = row[width-1-i];
  {k.policy, k.key_type, k.in_port, k.vlan, k.pcp, k.dscp} = fields;
  return k;
endfunction

// Stride 0 keeps the key type, so that an IPv4 key stays one.
function automatic esn_key_t held_off_row(input esn_key_t k, input int unsigned table_id,
                                          input int unsigned row);
  /* verilator no_inline_task */
  int unsigned moved;
  case (table_id)
    3: begin
      moved = row ^ (1 << pick(8));
      if (moved[4] != row[4]) moved = row ^ 9'h100;
      return held_with_slice(k, 0, moved);
    end
    4: return held_with_slice(k, 1, (row + 1 + pick(511)) % 512);
    5, 6, 7: return held_with_slice(k, table_id - 3, (row + 1 + pick(255)) % 256);
    8, 9, 10, 11, 12, 13, 14, 15:
    return flt_with_mac_row(k, table_id - 8, (row + 1 + pick(511)) % 512);
    16, 17, 18: return flt_with_mac_row(k, table_id - 8, (row + 1 + pick(255)) % 256);
    19: k.sport[15:8] = 8'(row) ^ 8'(1 + pick(255));
    20: k.sport[7:0] = 8'(row) ^ 8'(1 + pick(255));
    21: k.dport[15:8] = 8'(row) ^ 8'(1 + pick(255));
    22: k.dport[7:0] = 8'(row) ^ 8'(1 + pick(255));
    default: fail($sformatf("no row of table %0d to move a key off", table_id));
  endcase
  return k;
endfunction

function automatic bit held_reads_row(input esn_key_t k, input dfl_place_t place);
  /* verilator no_inline_task */
  if (place.table_id >= 8 && place.table_id <= 18)
    return int'(flt_mac_row(k, place.table_id - 8)) == int'(place.row);
  return dfl_reads_place(k, place);
endfunction

function automatic int unsigned held_reads(input esn_key_t k);
  /* verilator no_inline_task */
  int unsigned rows;
  rows = 0;
  for (int i = 0; i < HeldRows; i++) if (held_reads_row(k, held_rows[i])) rows |= 1 << i;
  return rows;
endfunction

// A key that reads exactly the rows of wanted. The hot key reads all of
// them, and the others are moved off the rows and the /16 they must not
// read.
function automatic esn_key_t held_key_for(input esn_key_t hot, input int unsigned wanted);
  /* verilator no_inline_task */
  esn_key_t k;
  for (int try_count = 0; try_count < HeldKeyTries; try_count++) begin
    k = hot;
    for (int i = 0; i < HeldBucket; i++)
      if (!wanted[i]) k = held_off_row(k, held_rows[i].table_id, held_rows[i].row);
    if (!wanted[HeldBucket]) k.sip[31:16] = k.sip[31:16] ^ 16'(1 + pick(65535));
    if (held_reads(k) == wanted) return k;
  end
  fail($sformatf("no key reads exactly the rows 0x%03h", wanted));
  return hot;
endfunction

// PARTS
// A bit of a column that holds a rule when committed is set and the part
// has one, else of a free column.
task automatic held_add_part(input int unsigned row_index, input int unsigned part,
                             input bit committed);
  /* verilator no_inline_task */
  held_part_t  p;
  int unsigned columns[$];
  int unsigned bits[$];
  int unsigned column;
  int unsigned width;
  int unsigned table_id;
  table_id = held_rows[row_index].table_id;
  rep_committed(table_id, part, columns);
  if (!committed || columns.size() == 0) dfl_free_columns(table_id, part, columns);
  if (columns.size() == 0) rep_committed(table_id, part, columns);
  column = columns[pick(columns.size())];
  width = (table_id < 19) ? 1 : (table_id == 19 || table_id == 21) ? HighCodeW : LowCodeW;
  for (int unsigned j = 0; j < width; j++)
    if ((width * column + j) / PartBits == part) bits.push_back(width * column + j);
  p = '{default: 0};
  p.flipped_at = '1;
  p.row_index = row_index;
  p.part = part;
  p.bit_index = bits[pick(bits.size())];
  p.committed = model.column_committed(column);
  held_parts.push_back(p);
endtask

// The /16 slot and the action entry hold the hot rule's prefix and action.
function automatic held_part_t held_entry_part(input int unsigned row_index,
                                               input int unsigned part,
                                               input int unsigned bit_index);
  /* verilator no_inline_task */
  held_part_t p;
  p = '{default: 0};
  p.flipped_at = '1;
  p.row_index = row_index;
  p.part = part;
  p.bit_index = bit_index;
  p.committed = 1;
  return p;
endfunction

task automatic held_flip(input int unsigned index);
  /* verilator no_inline_task */
  held_part_t p;
  dfl_place_t place;
  p = held_parts[index];
  place = held_rows[p.row_index];
  case (place.table_id)
    3, 4, 5, 6, 7: fault.inject_flip(place.table_id, place.row, p.bit_index, held_copy);
    8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18:
    fault.inject_mac(place.table_id, place.row, p.bit_index, held_copy);
    19, 20, 21, 22: fault.inject_range(place.table_id, place.row, p.bit_index, held_copy);
    23: fault.inject_bucket(0, place.row >> 5, place.row % NumBuckets, p.part, p.bit_index,
                            held_copy);
    default: fault.inject_action(place.row, p.bit_index, held_copy);
  endcase
  held_parts[index].flipped_at = cycle;
endtask

function automatic string held_part_text(input int unsigned index);
  /* verilator no_inline_task */
  held_part_t p;
  p = held_parts[index];
  return $sformatf("table %0d row %0d part %0d bit %0d%s", held_rows[p.row_index].table_id,
                   held_rows[p.row_index].row, p.part, p.bit_index,
                   p.committed ? " (held)" : " (free)");
endfunction

function automatic int held_find_part(input logic [31:0] value);
  /* verilator no_inline_task */
  dfl_place_t place;
  /* verilator unroll_disable */
  foreach (held_parts[i]) begin
    place = held_rows[held_parts[i].row_index];
    if ((value & DflPlaceMask) ==
        (dfl_err_word(place.table_id, place.row, held_parts[i].part, 0, 0) & DflPlaceMask))
      return i;
  end
  return -1;
endfunction

// First clean reader of each bad part in its lane, as the results come.
task automatic held_watch();
  /* verilator no_inline_task */
  dfl_seen_t   seen;
  int unsigned rows;
  forever begin
    @(posedge clk);
    while (held_seen_next < dfl_seen.size()) begin
      seen = dfl_seen[held_seen_next];
      held_seen_next++;
      if (seen.lane != held_copy || seen.error) continue;
      rows = held_reads(seen.key);
      /* verilator unroll_disable */
      foreach (held_parts[i])
        if (rows[held_parts[i].row_index] && !held_parts[i].good_now &&
            seen.accepted > held_parts[i].flipped_at) begin
          held_parts[i].good_now = 1;
          held_parts[i].good_now_at = seen.accepted;
        end
    end
  end
endtask

// LOG AT THE PORTS
// Every entry is timed by the AR handshake of the read that showed it. An
// entry without the healed flag whose part already reads good is left at the
// head and read again once its flag is due, so that no such entry is popped
// unjudged.
task automatic held_pop_loop();
  /* verilator no_inline_task */
  logic [31:0]     value;
  logic [1:0]      resp;
  longint unsigned read_at;
  longint unsigned empty_at;
  bit              was_empty;
  int              found;
  was_empty = 0;
  empty_at = 0;
  forever begin
    if (!held_popping) begin
      held_pop_idle = 1;
      was_empty = 0;
      @(posedge clk);
      continue;
    end
    held_pop_idle = 0;
    if (held_burst == 0 || cycle % (held_burst + HeldHoldCycles) >= held_burst) begin
      was_empty = 0;
      @(posedge clk);
      continue;
    end
    host.read_timed(RegErrInfo, value, resp, read_at);
    if (!value[31]) begin
      was_empty = 1;
      empty_at = read_at;
      continue;
    end
    found = held_find_part(value);
    if (found >= 0 && !value[30] && held_parts[found].good_now &&
        read_at <= held_parts[found].good_now_at + HeldNoticeCycles) begin
      repeat (8) @(posedge clk);
      continue;
    end
    held_entries.push_back('{value, read_at, was_empty, empty_at});
    host.write(RegErrPop, 32'h1);
    was_empty = 0;
  end
endtask

task automatic held_stop_popping();
  /* verilator no_inline_task */
  held_popping = 0;
  @(posedge clk);
  while (!held_pop_idle) @(posedge clk);
endtask

task automatic held_drain_log();
  /* verilator no_inline_task */
  logic [31:0]     value;
  logic [1:0]      resp;
  longint unsigned read_at;
  for (int i = 0; i < 40; i++) begin
    host.read_timed(RegErrInfo, value, resp, read_at);
    if (!value[31]) return;
    held_entries.push_back('{value, read_at, 0, 0});
    host.write(RegErrPop, 32'h1);
  end
  fail("the log never empties");
endtask

// KEY CHECK
// A reader in the bad copy's lane may be flagged from just before a flip of
// a row it reads until the first clean reader of that row, and never after.
// The other lane is never flagged.
task automatic held_judge_keys(input longint unsigned from, input longint unsigned upto,
                               input string what);
  /* verilator no_inline_task */
  longint unsigned start;
  int unsigned     rows;
  int unsigned     flagged;
  int unsigned     keys_seen;
  int unsigned     row_index;
  bit              pending;
  dfl_seen_t       kept[$];
  int unsigned     removed;

  start = cycle;
  while (dfl_flight.size() > 0 && dfl_flight[0].accepted < upto) begin
    if (cycle - start > DrainLimit) fail($sformatf("%s: keys without result", what));
    @(posedge clk);
  end

  // first clean and last flagged reader of each part
  /* verilator unroll_disable */
  foreach (dfl_seen[s]) begin
    if (dfl_seen[s].accepted < from || dfl_seen[s].accepted >= upto) continue;
    if (dfl_seen[s].lane != held_copy) continue;
    rows = held_reads(dfl_seen[s].key);
    /* verilator unroll_disable */
    foreach (held_parts[i]) begin
      row_index = held_parts[i].row_index;
      if (!rows[row_index] || dfl_seen[s].accepted <= held_parts[i].flipped_at) continue;
      if (!dfl_seen[s].error && !held_parts[i].good_seen) begin
        held_parts[i].good_seen = 1;
        held_parts[i].visible = dfl_seen[s].accepted;
      end
      if (dfl_seen[s].error && rows == (1 << row_index)) begin
        held_parts[i].bad_seen = 1;
        held_parts[i].last_bad = dfl_seen[s].accepted;
      end
    end
  end
  /* verilator unroll_disable */
  foreach (held_parts[i]) begin
    if (!held_parts[i].good_seen)
      fail($sformatf("%s: %s never read good in lane %0d", what, held_part_text(i), held_copy));
    if (held_parts[i].visible + HeldCleanCycles > upto)
      fail($sformatf("%s: %s read good first %0d cycles before the end of the storm", what,
                     held_part_text(i), upto - held_parts[i].visible));
  end

  flagged = 0;
  keys_seen = 0;
  /* verilator unroll_disable */
  foreach (dfl_seen[s]) begin
    if (dfl_seen[s].accepted >= upto) kept.push_back(dfl_seen[s]);
    if (dfl_seen[s].accepted < from || dfl_seen[s].accepted >= upto) continue;
    keys_seen++;
    if (!dfl_seen[s].error) continue;
    flagged++;
    rows = held_reads(dfl_seen[s].key);
    pending = 0;
    if (dfl_seen[s].lane == held_copy)
      /* verilator unroll_disable */
      foreach (held_parts[i])
        if (rows[held_parts[i].row_index] &&
            dfl_seen[s].accepted + HeldReadCycles > held_parts[i].flipped_at &&
            dfl_seen[s].accepted < held_parts[i].visible)
          pending = 1;
    if (!pending)
      fail($sformatf({"%s: key of lane %0d accepted at cycle %0d flagged, rows read 0x%03h, ",
                      "bad copy %0d\n  key %s"}, what, dfl_seen[s].lane, dfl_seen[s].accepted,
                     rows, held_copy, key_text(dfl_seen[s].key)));
  end
  removed = dfl_seen.size() - kept.size();
  held_seen_next = (held_seen_next > removed) ? held_seen_next - removed : 0;
  dfl_seen = kept;
  $display("%s: %s, %0d keys, %0d flagged, cycles %0d to %0d", test_name, what, keys_seen, flagged,
           from, upto);
endtask

// LOG CHECK
// An entry must name a bad part and the bad copy. It must carry the healed
// flag when it is read HeldNoticeCycles after the first clean reader of its
// part, and must not carry it before the last flagged reader of that part
// alone.
task automatic held_judge_log(input string what);
  /* verilator no_inline_task */
  held_entry_t entry;
  int          found;
  string       failure;

  failure = "";
  /* verilator unroll_disable */
  foreach (held_entries[e]) begin
    entry = held_entries[e];
    found = held_find_part(entry.value);
    if (found < 0)
      fail($sformatf("%s: ERR_INFO %s read at cycle %0d names no bad part", what,
                     dfl_info_text(entry.value), entry.read_at));
    if (entry.value[21] != held_copy[0])
      fail($sformatf("%s: ERR_INFO %s read at cycle %0d, the bad copy is %0d", what,
                     dfl_info_text(entry.value), entry.read_at, held_copy));
    held_parts[found].entries++;
    if (entry.value[30]) held_parts[found].entries_healed++;
    held_checked++;

    // the log held no entry of the part from less than a report's time
    // before the first clean reader, so this report waited through the heal
    if (entry.after_empty && entry.empty_at + HeldReadCycles > held_parts[found].visible ||
        held_parts[found].entries > 1 &&
            held_parts[found].popped_at + HeldReadCycles > held_parts[found].visible) begin
      held_late++;
      if (entry.value[30]) held_late_healed++;
    end
    held_parts[found].popped_at = entry.read_at;
    if (failure == "" && !entry.value[30] &&
        entry.read_at > held_parts[found].visible + HeldNoticeCycles)
      failure = $sformatf({"ERR_INFO %s read at cycle %0d%s, but copy %0d of %s, ",
                           "flipped at cycle %0d, read good in lane %0d from cycle %0d on"},
                          dfl_info_text(entry.value), entry.read_at,
                          entry.after_empty ?
                              $sformatf(" (log empty at cycle %0d)", entry.empty_at) : "",
                          held_copy, held_part_text(found), held_parts[found].flipped_at,
                          held_copy, held_parts[found].visible);
    if (failure == "" && entry.value[30] && held_parts[found].bad_seen &&
        entry.read_at < held_parts[found].last_bad)
      failure = $sformatf("ERR_INFO %s read at cycle %0d, but a key accepted at cycle %0d %s",
                          dfl_info_text(entry.value), entry.read_at,
                          held_parts[found].last_bad, {"read ", held_part_text(found), " bad"});
  end
  /* verilator unroll_disable */
  foreach (held_parts[i])
    $display("%s:   %s, flipped at %0d, good from %0d, %0d entries, %0d healed", test_name,
             held_part_text(i), held_parts[i].flipped_at, held_parts[i].visible,
             held_parts[i].entries, held_parts[i].entries_healed);
  if (failure != "") begin
    /* verilator unroll_disable */
    foreach (held_entries[e])
      $display("%s:   ERR_INFO %s read at cycle %0d%s", test_name,
               dfl_info_text(held_entries[e].value), held_entries[e].read_at,
               held_entries[e].after_empty ?
                   $sformatf(", log empty at cycle %0d", held_entries[e].empty_at) : "");
    fail({what, ": ", failure});
  end
  held_entries.delete();
endtask

// COPIES AFTER THE HEALS
task automatic held_expect_copies(input logic [DflRowW-1:0] images[HeldRows],
                                  input logic [DflRowParts-1:0] parities[HeldRows],
                                  input string what);
  /* verilator no_inline_task */
  logic [DflRowW-1:0]     data;
  logic [DflRowParts-1:0] parity;
  dfl_place_t             place;
  int unsigned            table_index;
  int unsigned            bucket;

  fault.snap_buckets();
  /* verilator unroll_disable */
  foreach (held_parts[i]) begin
    place = held_rows[held_parts[i].row_index];
    case (held_parts[i].row_index)
      HeldBucket: begin
        table_index = place.row >> 5;
        bucket = place.row % NumBuckets;
        for (int copy = 1; copy < NumCopies; copy++)
          require(fault.bucket_copy_image[copy][0][table_index][bucket] ==
                  fault.bucket_copy_image[0][0][table_index][bucket],
                  $sformatf("%s: bucket %0d of table %0d differs between the copies", what, bucket,
                            table_index));
        require(slot_good(CuckooSlotW'(slot_of(fault.bucket_copy_image[0][0][table_index][bucket],
                                               held_parts[i].part))),
                $sformatf("%s: %s reads bad after the heal", what, held_part_text(i)));
      end
      HeldAction:
        for (int copy = 0; copy < NumCopies; copy++) begin
          fault.read_row(29, place.row, copy, data, parity);
          require(data == images[HeldAction],
                  $sformatf("%s: action entry %0d copy %0d is 0x%09h, 0x%09h before the flip",
                            what, place.row, copy, data[ActionW:0],
                            images[HeldAction][ActionW:0]));
        end
      default:
        dfl_expect_copies(place.table_id, place.row, held_parts[i].part, 1,
                          images[held_parts[i].row_index], parities[held_parts[i].row_index],
                          what);
    endcase
  end
endtask

// ROUND
// About parts_wanted parts turn bad, gap cycles apart in a random order.
// burst is the length of each burst of pops during the storm, or 0 for a
// log that is popped only once the storm is over.
task automatic held_round(input int unsigned round, input esn_spec_t hot_spec,
                          input int unsigned hot_rules[$], input int where_table,
                          input int where_bucket, input int where_slot,
                          input int unsigned parts_wanted, input int unsigned gap,
                          input int unsigned burst);
  /* verilator no_inline_task */
  esn_key_t               hot;
  esn_key_t               k;
  ref_result_t            r;
  int unsigned            order[$];
  int unsigned            rows[$];
  logic [DflRowW-1:0]     images[HeldRows];
  logic [DflRowParts-1:0] parities[HeldRows];
  longint unsigned        from;
  longint unsigned        storm_end;
  string                  what;

  held_copy = $urandom_range(NumCopies - 1, 0);

  // hot key on a /16 rule
  do begin
    hot = gen.key_for_spec(hot_spec);
    r = model.classify(hot);
  end while (!r.hit || !(int'(r.rule) inside {hot_rules}));
  for (int i = 0; i < 5; i++) held_rows[i] = '{3 + i, int'(rep_key_slice(hot, i)), 0};
  for (int i = 0; i < 11; i++) held_rows[5 + i] = '{8 + i, int'(flt_mac_row(hot, i)), 0};
  held_rows[16] = '{19, hot.sport[15:8], 0};
  held_rows[17] = '{20, hot.sport[7:0], 0};
  held_rows[18] = '{21, hot.dport[15:8], 0};
  held_rows[19] = '{22, hot.dport[7:0], 0};
  held_rows[HeldBucket] = '{23, (where_table / 2) << 6 | (where_table % 2) << 5 | where_bucket,
                            16};
  held_rows[HeldAction] = '{29, model.column_of(r.rule), 0};

  // The /16 slot, the action entry and one part of some stride and range
  // rows. A heal writes every part of its row or bucket from the good copy,
  // so a second bad part there would turn good before its own heal.
  held_parts.delete();
  held_parts.push_back(held_entry_part(HeldBucket, where_slot, 26 + $urandom_range(15, 0)));
  held_parts.push_back(held_entry_part(HeldAction, 0, $urandom_range(ActionW, 0)));
  for (int i = 0; i < HeldBucket; i++) rows.push_back(i);
  rows.shuffle();
  while (rows.size() > parts_wanted - 2) void'(rows.pop_back());
  /* verilator unroll_disable */
  foreach (rows[i])
    held_add_part(rows[i], pick(table_parts(held_rows[rows[i]].table_id)), chance(75));
  what = $sformatf("round %0d copy %0d, %0d parts %0d cycles apart, pop bursts of %0d cycles",
                   round, held_copy, held_parts.size(), gap, burst);

  // hot keys, keys of one bad row and keys of the bucket and action alone
  stop_traffic();
  key_list.delete();
  require(held_reads(hot) == (1 << HeldRows) - 1, "the hot key misses a row");
  while (key_list.size() < 4000) begin
    case ($urandom_range(99, 0)) inside
      [0 : 39]: k = hot;
      [40 : 84]: k = held_key_for(hot, 1 << rows[pick(rows.size())]);
      default: k = held_key_for(hot, (1 << HeldBucket) | (1 << HeldAction));
    endcase
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  for (int i = 0; i < HeldRows; i++)
    if (i != HeldBucket)
      fault.read_row(held_rows[i].table_id, held_rows[i].row, 1 - held_copy, images[i],
                     parities[i]);
  dfl_expect_empty({what, ", before the flips"});

  // flips under full load
  from = cycle;
  held_burst = burst;
  held_popping = 1;
  foreach (held_parts[i]) order.push_back(i);
  order.shuffle();
  /* verilator unroll_disable */
  foreach (order[i]) begin
    held_flip(order[i]);
    run_cycles(gap);
  end
  run_cycles(HeldStormCycles);
  storm_end = cycle;
  held_stop_popping();
  held_drain_log();

  held_judge_keys(from, storm_end, what);
  held_judge_log(what);
  held_expect_copies(images, parities, what);
  run_cycles(800);
  dfl_expect_empty({what, ", after the pops"});
endtask

task automatic test_dual_heal_held();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  int unsigned hot_rules[$];
  logic [31:0] address;
  int          where_table;
  int          where_bucket;
  int          where_slot;
  int unsigned gaps[$];
  int unsigned bursts[$];
  int unsigned part_counts[$];

  dfl_setup(1);
  rep_load_slash16(address, specs, indices);
  sync_columns();
  find_source_slot({96'b0, address}, where_table, where_bucket, where_slot);
  require(where_table >= 0, "the /16 source prefix is in no bucket slot");
  hot_rules = '{indices[0], indices[1]};

  held_popping = 0;
  held_pop_idle = 1;
  held_seen_next = 0;
  held_late = 0;
  held_late_healed = 0;
  held_checked = 0;
  fork
    held_pop_loop();
    held_watch();
  join_none

  // the first round pops only after the storm
  part_counts = '{4, 5, 6, 8, 11, 16, 22};
  gaps = '{0, 1, 2, 3, 5, 8, 13, 21, 34};
  bursts = '{0, 30, 30, 60, 60, 100};
  held_round(0, specs[0], hot_rules, where_table, where_bucket, where_slot, 12, 0, 0);
  for (int round = 1; round < HeldRounds; round++)
    held_round(round, specs[0], hot_rules, where_table, where_bucket, where_slot,
               part_counts[pick(part_counts.size())], gaps[pick(gaps.size())],
               bursts[pick(bursts.size())]);

  $display("%s: %0d entries checked, %0d logged after their part read good, %0d of them healed",
           test_name, held_checked, held_late, held_late_healed);
  require(held_late_healed > 0, "no entry logged after its part read good was seen healed");
  pass();
endtask
`endif
`endif

// TEST DISPATCH
task automatic run_dual_heal_test(input string name, output bit found);
  found = 1;
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
  case (name)
    "dual_heal_held": `ESN_RUN_TEST(test_dual_heal_held)
    default: found = 0;
  endcase
`else
  found = 0;
`endif
`else
  found = 0;
`endif
endtask
