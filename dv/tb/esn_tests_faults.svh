// REPAIR OF MORE TABLES, PARITY BITS, HEAL QUEUE, COUNTS AND ZEROING
// The flips reach the reduced build's memories only.
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
localparam int unsigned FltHealSettle = 400;  // four heals run and are written

// KEYS THAT READ A ROW
// Results are kept by the protection watch and judged here once the model
// state of their window is known. Label rows are predicted from the DIP
// prefixes that the test found in the buckets, with their labels.
typedef struct {
  bit               ipv6;
  logic [AddrW-1:0] mask;
  logic [AddrW-1:0] value;
  int unsigned      label;
} flt_label_t;

rep_row_t   flt_rows[$];
flt_label_t flt_labels[$];
int         flt_bucket_engine = -1;  // a watched bucket: engine, group family and length
bit         flt_bucket_ipv6;
int unsigned flt_bucket_length;
int unsigned flt_bucket_table;
int unsigned flt_bucket;
bit         flt_bucket_bad;
bit         flt_stash_watched;  // every key reads the watched stash entry
bit         flt_stash_bad;

function automatic logic [8:0] flt_mac_row(input esn_key_t k, input int unsigned stride);
  /* verilator no_inline_task */
  esn_spec_t  s;
  logic [8:0] value;
  logic [8:0] mask;
  s = '0;
  s.dmac_value = k.dmac;
  s.smac_value = k.smac;
  mac_slice(s, stride, value, mask);
  return value;
endfunction

function automatic esn_key_t flt_with_mac_row(input esn_key_t k, input int unsigned stride,
                                              input int unsigned row);
  /* verilator no_inline_task */
  logic [MacW-1:0] all;
  int unsigned     top;
  int unsigned     width;
  all = {k.dmac, k.smac};
  top = (stride < 8) ? 95 - 9 * stride : 23 - 8 * (stride - 8);
  width = (stride < 8) ? 9 : 8;
  for (int unsigned i = 0; i < width; i++) all[top-i] = row[width-1-i];
  {k.dmac, k.smac} = all;
  return k;
endfunction

// Label of the longest DIP prefix the key hits, 0 for none.
function automatic int unsigned flt_dip_label(input esn_key_t k);
  /* verilator no_inline_task */
  logic [AddrW-1:0] address;
  int unsigned      best_length;
  int unsigned      label;
  address = k.key_type ? k.dip : {96'b0, k.dip[31:0]};
  best_length = 0;
  label = 0;
  /* verilator unroll_disable */
  foreach (flt_labels[i])
    if (flt_labels[i].ipv6 == k.key_type && (address & flt_labels[i].mask) == flt_labels[i].value &&
        prefix_length(flt_labels[i].mask) > best_length) begin
      best_length = prefix_length(flt_labels[i].mask);
      label = flt_labels[i].label;
    end
  return label;
endfunction

function automatic bit flt_reads_row(input esn_key_t k, input int unsigned table_id,
                                     input int unsigned row);
  /* verilator no_inline_task */
  if (table_id >= 8 && table_id <= 18) return int'(flt_mac_row(k, table_id - 8)) == row;
  if (table_id == 2) return flt_dip_label(k) == row;
  return rep_reads_row(k, table_id, row);
endfunction

// A key reads the bucket its address selects under the group's family and
// length, whatever its own family; an IPv4 key carries zeros above bit 31.
function automatic bit flt_reads_bucket(input esn_key_t k);
  /* verilator no_inline_task */
  logic [AddrW-1:0] address;
  if (flt_bucket_engine < 0) return 0;
  address = (flt_bucket_engine == 0) ? k.sip : k.dip;
  if (!k.key_type) address = {96'b0, address[31:0]};
  address &= flt_bucket_ipv6 ? ipv6_mask(flt_bucket_length) : ipv4_mask(flt_bucket_length);
  return int'(cuckoo_hash(address, flt_bucket_table % 2)) == flt_bucket;
endfunction

// The key reads a watched entry that the model holds bad.
function automatic bit flt_reads_bad(input esn_key_t k, output bit reads);
  /* verilator no_inline_task */
  bit bad;
  reads = 0;
  bad = 0;
  /* verilator unroll_disable */
  foreach (flt_rows[i])
    if (flt_reads_row(k, flt_rows[i].table_id, flt_rows[i].row)) begin
      reads = 1;
      if (model.row_bad(flt_rows[i].table_id, flt_rows[i].row)) bad = 1;
    end
  if (flt_reads_bucket(k)) begin
    reads = 1;
    if (flt_bucket_bad) bad = 1;
  end
  if (flt_stash_watched) begin
    reads = 1;
    if (flt_stash_bad) bad = 1;
  end
  return bad;
endfunction

// Judges the keys accepted in cycles from to upto - 1: res_error exactly when
// the key reads a watched entry that is bad. Unless need_some is clear, the
// window must hold a flagged key when an entry is bad and a clean reader
// when one is good.
task automatic flt_check(input longint unsigned from, input longint unsigned upto,
                         input string what, input bit need_some = 1);
  /* verilator no_inline_task */
  int unsigned flagged;
  int unsigned clean_readers;
  bit          reads;
  bit          bad;
  bit          any_bad;
  prot_seen_t  kept[$];
  while (prot_key_cycle.size() > 0 && prot_key_cycle[0] < upto) @(posedge clk);
  flagged = 0;
  clean_readers = 0;
  /* verilator unroll_disable */
  foreach (prot_seen[i]) begin
    if (prot_seen[i].accepted >= upto) kept.push_back(prot_seen[i]);
    if (prot_seen[i].accepted < from || prot_seen[i].accepted >= upto) continue;
    bad = flt_reads_bad(prot_seen[i].key, reads);
    if (prot_seen[i].error) flagged++;
    else if (reads) clean_readers++;
    if (prot_seen[i].error != bad)
      fail($sformatf("%s: key accepted at cycle %0d %s a bad entry but res_error is %0b\n  key %s",
                     what, prot_seen[i].accepted, bad ? "reads" : "does not read",
                     prot_seen[i].error, key_text(prot_seen[i].key)));
  end
  prot_seen = kept;
  any_bad = flt_bucket_bad || flt_stash_bad;
  /* verilator unroll_disable */
  foreach (flt_rows[i]) if (model.row_bad(flt_rows[i].table_id, flt_rows[i].row)) any_bad = 1;
  $display("%s: %s, %0d flagged, %0d clean readers", test_name, what, flagged, clean_readers);
  if (!need_some) return;
  if (any_bad) require(flagged > 0, $sformatf("%s: no key was flagged", what));
  else require(clean_readers > 0, $sformatf("%s: no key read a watched entry", what));
endtask

task automatic flt_run(input int unsigned cycles, input string what);
  /* verilator no_inline_task */
  longint unsigned from;
  from = cycle;
  run_cycles(cycles);
  flt_check(from, cycle, what);
endtask

// SETUP AND FLIPS
task automatic flt_setup();
  /* verilator no_inline_task */
  rep_setup();
  flt_rows.delete();
  flt_labels.delete();
  flt_bucket_engine = -1;
  flt_bucket_bad = 0;
  flt_stash_watched = 0;
  flt_stash_bad = 0;
  prot_start();
endtask

// One data bit of a stride or range row, in the model and in the table.
task automatic flt_flip(input int unsigned table_id, input int unsigned row,
                        input int unsigned bit_index);
  /* verilator no_inline_task */
  model.note_flip(table_id, row, bit_index);
  if (table_id <= 7) fault.inject_flip(table_id, row, bit_index);
  else if (table_id <= 18) fault.inject_mac(table_id, row, bit_index);
  else if (table_id == 20 || table_id == 22) fault.inject_range_low(table_id, row, bit_index);
  else rep_flip_range(table_id, row, bit_index);
endtask

task automatic flt_flip_parity(input int unsigned table_id, input int unsigned row,
                               input int unsigned part);
  /* verilator no_inline_task */
  model.note_flip(table_id, row, -1, part);
  fault.inject_parity(table_id, row, part);
endtask

task automatic flt_keys(input int unsigned count, input int unsigned other_percent);
  /* verilator no_inline_task */
  key_list.delete();
  for (int i = 0; i < count; i++) key_list.push_back(rep_key_for(other_percent));
endtask

// A bad part that holds rules: readers flagged, logged at the head, then
// repaired under traffic with every owed column supplied, after which no
// key is flagged and the entry does not come back after its pop.
task automatic flt_repair_phase(input int unsigned table_id, input int unsigned row,
                                input int unsigned part, input string what);
  /* verilator no_inline_task */
  esn_status_e code;
  logic [31:0] wanted[$];
  require(model.part_bad(table_id, row, part), $sformatf("%s: the part is not bad", what));
  flt_run(1500, {what, ", flipped"});
  expect_irq_logged();
  rep_expect_head(err_word(table_id, row, part), what);
  model.heal_part(table_id, row, part);
  require(model.part_bad(table_id, row, part), $sformatf("%s: the heal would clear it", what));
  flt_run(500, {what, ", after its heal"});

  repair_part(rep_target(table_id, part, row), code);
  require(code == StOk, $sformatf("%s: repair ended with %0d", what, code));
  require(!model.part_bad(table_id, row, part), $sformatf("%s: the model kept the part bad", what));
  flt_run(1500, {what, ", repaired"});
  wanted = '{err_word(table_id, row, part)};
  expect_log(wanted, what);
endtask

// A committed column of a part, and a bit of it that lies in the part.
function automatic int unsigned flt_committed_bit(input int unsigned table_id,
                                                   input int unsigned part);
  /* verilator no_inline_task */
  int unsigned columns[$];
  int unsigned width;
  int unsigned bit_index;
  rep_committed(table_id, part, columns);
  require(columns.size() > 0, $sformatf("part %0d of table %0d holds no rule", part, table_id));
  width = table_column_width(table_id);
  do bit_index = width * columns[pick(columns.size())] + $urandom_range(width - 1, 0);
  while (bit_index / PartBits != part);
  return bit_index;
endfunction

// MAC STRIDE PART
// MAC rules sit in the MAC block, whose 64 columns are part 0 of every MAC
// stride here. A bit of a MAC rule's column flips in the row of one of its
// slices.
function automatic esn_spec_t flt_mac_spec();
  /* verilator no_inline_task */
  esn_spec_t s;
  s = rep_spec(70);
  if (chance(50)) begin
    s.dmac_value = random_mac();
    s.dmac_mask = chance(50) ? '1 : 48'hFFFF_FF00_0000;
  end else begin
    s.smac_value = random_mac();
    s.smac_mask = chance(50) ? '1 : 48'h0000_00FF_FFFF;
  end
  return s;
endfunction

task automatic test_repair_mac();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  int unsigned columns[$];
  int unsigned stride;
  int unsigned table_id;
  int unsigned row;
  int unsigned rule;
  int unsigned bit_index;
  logic [8:0]  value;
  logic [8:0]  mask;
  esn_key_t    k;

  flt_setup();
  for (int i = 0; i < 14; i++) specs.push_back(flt_mac_spec());
  for (int i = 0; i < 14; i++) specs.push_back(rep_spec(60));
  rep_load(specs, indices);
  sync_columns();
  rep_committed(8, 0, columns);
  require(columns.size() >= 8, $sformatf("%0d MAC-block columns hold rules", columns.size()));

  // a row that one MAC rule's slice selects, with its unmasked bits at random
  stride = pick(11);
  table_id = 8 + stride;
  rule = model.column_rule[columns[pick(columns.size())]];
  mac_slice(model.rules[rule].spec, stride, value, mask);
  row = int'((value & mask) | (9'($urandom) & ~mask)) % table_rows(table_id);
  bit_index = flt_committed_bit(table_id, 0);
  $display("%s: MAC stride %0d row %0d, column %0d of rule %0d flips", test_name, stride, row,
           bit_index, model.column_rule[bit_index]);

  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(30)) k = gen.key_for_spec(model.rules[rule].spec);
    else if (chance(30)) k = flt_with_mac_row(k, stride, row);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  flt_rows.push_back('{table_id, row});
  flt_flip(table_id, row, bit_index);
  flt_repair_phase(table_id, row, 0, "MAC stride part");
  pass();
endtask

// DIP LABEL ROW
// Nested DIP prefixes: a /8, a /16 inside it and a /24 inside that, each
// held by rules, and rules without a DIP prefix, whose columns are ones in
// every label row. The /24's label row gets a flip in a column of one part.
// Its readers are the keys whose longest DIP prefix is the /24.
task automatic flt_find_dip_labels();
  /* verilator no_inline_task */
  logic [AddrW-1:0] stored;
  logic [AddrW-1:0] mask;
  string            seen[string];
  string            name;
  flt_labels.delete();
  fault.snap_buckets();
  /* verilator unroll_disable */
  foreach (model.rules[i]) begin
    if (!model.rules[i].valid || !model.rules[i].spec.key_type_mask) continue;
    mask = model.rules[i].spec.dip_mask;
    if (mask == '0) continue;
    stored = model.rules[i].spec.dip_value & mask;
    name = $sformatf("%0d/%032h/%032h", model.rules[i].spec.key_type_value, mask, stored);
    if (seen.exists(name)) continue;
    seen[name] = "";
    for (int t = 0; t < esn_pfx_pkg::NumTables; t++)
      for (int b = 0; b < NumBuckets; b++)
        for (int s = 0; s < SlotsPerBucket; s++)
          if (slot_of(fault.bucket_image[1][t][b], s).label != 0 &&
              slot_of(fault.bucket_image[1][t][b], s).prefix == stored)
            flt_labels.push_back('{model.rules[i].spec.key_type_value, mask, stored,
                                   slot_of(fault.bucket_image[1][t][b], s).label});
    for (int e = 0; e < StashDepth; e++)
      if (fault.stash_label(1, e) != 0 && rep_stash_prefix(1, e) == stored)
        flt_labels.push_back('{model.rules[i].spec.key_type_value, mask, stored,
                               fault.stash_label(1, e)});
  end
  require(flt_labels.size() == seen.size(),
          $sformatf("%0d DIP prefixes held, %0d found in the buckets and stash", seen.size(),
                    flt_labels.size()));
endtask

task automatic test_repair_dip_label();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  esn_spec_t   s;
  int unsigned indices[$];
  logic [31:0] address;
  int unsigned lengths[3];
  int unsigned label;
  int unsigned part;
  int unsigned bit_index;
  esn_key_t    k;

  flt_setup();
  address = {8'($urandom_range(223, 1)), 8'($urandom_range(255, 1)), 8'($urandom_range(255, 1)), 8'd0};
  lengths = '{8, 16, 24};
  /* verilator unroll_disable */
  foreach (lengths[l])
    for (int i = 0; i < 3; i++) begin
      s = rep_spec(60);
      s.key_type_mask = 1'b1;
      s.key_type_value = 1'b0;
      s.sip_mask = s.sip_mask & ipv4_mask(32);
      s.sip_value = s.sip_value & s.sip_mask;
      s.dip_mask = ipv4_mask(lengths[l]);
      s.dip_value = {96'b0, address} & s.dip_mask;
      if (s.ethertype_mask != '0) s.ethertype_value = 16'h0800;
      specs.push_back(s);
    end
  for (int i = 0; i < 20; i++) begin
    s = rep_spec(60);
    s.dip_mask = '0;
    s.dip_value = '0;
    specs.push_back(s);
  end
  rep_load(specs, indices);
  sync_columns();
  flt_find_dip_labels();
  label = 0;
  /* verilator unroll_disable */
  foreach (flt_labels[i]) if (prefix_length(flt_labels[i].mask) == 24) label = flt_labels[i].label;
  require(label != 0, "the /24 DIP prefix has no label");

  part = pick(table_parts(2));
  if (model.part_empty(2, part)) part = 1 - part;
  bit_index = flt_committed_bit(2, part);
  $display("%s: DIP label %0d, part %0d, column %0d of rule %0d flips", test_name, label, part,
           bit_index, model.column_rule[bit_index]);

  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(40)) k = gen.key_for_spec(specs[pick(9)]);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  flt_rows.push_back('{2, label});
  flt_flip(2, label, bit_index);
  flt_repair_phase(2, label, part, "DIP label row");
  pass();
endtask

// DPORT RANGE PARTS
// Rules with destination port ranges. A high table part and a low table
// part each get a flip in a committed column, in rows that the ranges touch.
function automatic esn_spec_t flt_dport_spec();
  /* verilator no_inline_task */
  esn_spec_t   s;
  int unsigned low;
  int unsigned high;
  s = rep_spec(75);
  low = $urandom_range(200, 0);
  high = $urandom_range(255, low);
  s.dport_lo = {8'(low), 8'($urandom_range(200, 0))};
  s.dport_hi = {8'(high), 8'($urandom_range(255, 201))};
  return s;
endfunction

task automatic test_repair_dport();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  int unsigned indices[$];
  int unsigned high_row;
  int unsigned low_row;
  int unsigned high_part;
  int unsigned low_part;
  int unsigned rule;
  esn_key_t    k;

  flt_setup();
  for (int i = 0; i < 70; i++) specs.push_back(flt_dport_spec());
  rep_load(specs, indices);
  sync_columns();
  rule = indices[pick(indices.size())];
  high_row = int'(model.rules[rule].spec.dport_lo[15:8]);
  low_row = $urandom_range(255, 0);
  high_part = pick(table_parts(21));
  if (model.part_empty(21, high_part)) high_part = (HighCodeW * model.column_of(rule)) / PartBits;
  low_part = pick(table_parts(22));
  if (model.part_empty(22, low_part)) low_part = (LowCodeW * model.column_of(rule)) / PartBits;

  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(25)) k.dport[15:8] = 8'(high_row);
    if (chance(25)) k.dport[7:0] = 8'(low_row);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  flt_rows.push_back('{21, high_row});
  flt_flip(21, high_row, flt_committed_bit(21, high_part));
  flt_repair_phase(21, high_row, high_part, "dport high part");
  flt_rows.delete();
  flt_rows.push_back('{22, low_row});
  flt_flip(22, low_row, flt_committed_bit(22, low_part));
  flt_repair_phase(22, low_row, low_part, "dport low part");
  pass();
endtask

// PARITY BIT
// The parity bit of a part flips. In a part that holds rules the heal
// leaves it bad, and a repair with the right specs finds exactly one bit of
// difference and writes the part. In a part that holds no rule the heal
// writes zeros with parity 0. Small stride 0 and dport high are used, and
// the rules fill only block 1, so part 1 of the small stride is empty.
task automatic test_repair_parity();
  /* verilator no_inline_task */
  int unsigned     indices[$];
  int unsigned     small_row;
  int unsigned     empty_row;
  int unsigned     port_row;
  int unsigned     port_part;
  int unsigned     columns[$];
  longint unsigned logged_at;
  longint unsigned flipped_at;
  logic [31:0]     wanted[$];
  esn_key_t        k;

  flt_setup();
  rep_load_plain(24, 60, indices);
  sync_columns();
  require(model.part_empty(3, 1), "part 1 of small stride 0 holds a rule");
  small_row = $urandom_range(511, 0);
  do empty_row = $urandom_range(511, 0); while (empty_row == small_row);
  port_row = $urandom_range(255, 0);
  rep_committed(21, 0, columns);
  port_part = (columns.size() > 0) ? 0 : 1;
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(20)) k = with_small0(k, small_row);
    else if (chance(20)) k = with_small0(k, empty_row);
    if (chance(25)) k.dport[15:8] = 8'(port_row);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  flt_rows.push_back('{3, small_row});
  flt_flip_parity(3, small_row, 0);
  flt_repair_phase(3, small_row, 0, "small stride parity bit");

  flt_rows.delete();
  flt_rows.push_back('{21, port_row});
  flt_flip_parity(21, port_row, port_part);
  flt_repair_phase(21, port_row, port_part, "dport high parity bit");

  // a part without rules is healed whatever bit is bad
  flt_rows.delete();
  flt_rows.push_back('{3, empty_row});
  clear_logged_irq();
  flipped_at = cycle;
  flt_flip_parity(3, empty_row, 1);
  wait_logged(3000, "parity bit of an empty part", logged_at);
  flt_check(flipped_at, logged_at, "empty part, before its heal", 0);
  run_cycles(HealCycles);
  model.heal_part(3, empty_row, 1);
  require(!model.part_bad(3, empty_row, 1), "the model keeps the empty part bad after its heal");
  flt_run(1500, "empty part healed");
  wanted = '{err_word(3, empty_row, 1)};
  expect_log(wanted, "empty part healed");
  pass();
endtask

// FIFTH HEAL
// Five parts of small stride 0 go bad in free columns of block 0 while no
// key reads them. A REBUILD_LABEL that finds no prefix keeps the engine busy
// for NumRules + 2 cycles, and once it is dequeued every key reads one of
// the five rows, so all five are logged while the command runs. Four heals
// wait and the fifth is dropped. After the command the four parts are
// healed; the part logged fifth stays flagged while its entry stays in the
// log, and a repair then writes it.
task automatic test_heal_fifth();
  /* verilator no_inline_task */
  int unsigned     indices[$];
  int unsigned     rows[$];
  int unsigned     columns[$];
  int unsigned     row;
  esn_spec_t       probe;
  esn_status_e     code;
  logic [31:0]     dequeued;
  logic [31:0]     value;
  logic [31:0]     popped[$];
  logic [31:0]     wanted[$];
  esn_key_t        readers[$];
  esn_key_t        k;
  longint unsigned settled;
  int              fifth;

  flt_setup();
  rep_load_plain(12, 60, indices);
  sync_columns();
  rep_committed(3, 0, columns);
  require(columns.size() > 0 && !model.column_committed(0), "block 0 is not free or part 0 holds no rule");
  while (rows.size() < 5) begin
    bit seen;
    row = $urandom_range(511, 0);
    seen = 0;
    /* verilator unroll_disable */
    foreach (rows[i]) if (rows[i] == row) seen = 1;
    if (!seen) rows.push_back(row);
  end
  /* verilator unroll_disable */
  foreach (rows[i]) flt_rows.push_back('{3, rows[i]});

  // keys every cycle, none of them on the five rows, so neither a key nor
  // the scrub finds the flips yet
  for (int i = 0; i < 3000; i++) begin
    bit reads;
    k = rep_key_for(30);
    void'(flt_reads_bad(k, reads));
    if (!reads) key_list.push_back(k);
  end
  for (int i = 0; i < 400; i++) readers.push_back(with_small0(rep_key_for(30), rows[i % 5]));
  sink.ready_percent = 100;
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
  /* verilator unroll_disable */
  foreach (rows[i]) flt_flip(3, rows[i], $urandom_range(BlockCols - 1, 0));
  run_cycles(20);
  host.read(RegStatus, value);
  require(!value[4], "a flip was logged before the command");

  probe = ipv4_spec({8'd10, 8'($urandom), 8'($urandom), 8'd0}, 24, 0, 0);
  host.read(RepRegCmdDequeued, dequeued);
  fork
    repair_cmd(rep_cmd(OpRebuildLabel, 0, probe, rep_target(SipLabelTable, 0, 1 + pick(NumLabels - 1))),
               code);
    begin
      do host.read(RepRegCmdDequeued, value); while (value[15:0] == dequeued[15:0]);
      key_list = readers;
      key_list_next = 0;
    end
  join
  require(code == StMismatch, $sformatf("REBUILD_LABEL of a prefix the engine does not hold returned %0d", code));
  run_cycles(FltHealSettle);
  settled = cycle;
  run_cycles(1500);

  // the first four entries are healed parts; the fifth stays at the head
  for (int i = 0; i < 4; i++) begin
    host.read(RegErrInfo, value);
    require(value[31], $sformatf("the log holds %0d entries, expected five", i));
    popped.push_back(value);
    host.write(RegErrPop, 32'h1);
  end
  host.read(RegErrInfo, value);
  fifth = -1;
  /* verilator unroll_disable */
  foreach (rows[i]) if (value == err_word(3, rows[i], 0)) fifth = i;
  require(fifth >= 0, $sformatf("the fifth log entry is 0x%08h, no flipped row", value));
  /* verilator unroll_disable */
  foreach (popped[p]) begin
    bit known;
    known = 0;
    /* verilator unroll_disable */
    foreach (rows[i]) if (i != fifth && popped[p] == err_word(3, rows[i], 0)) known = 1;
    require(known, $sformatf("log entry %0d is 0x%08h", p, popped[p]));
    model.heal_part(3, popped[p][11:0], 0);
  end
  $display("%s: row %0d was logged fifth", test_name, rows[fifth]);
  flt_check(settled, cycle, "four parts healed, the fifth not");
  flt_run(1000, "fifth part still flagged");
  rep_expect_head(err_word(3, rows[fifth], 0), "after the others healed");

  // the fifth part needs its repair
  repair_part(rep_target(3, 0, rows[fifth]), code);
  require(code == StOk, $sformatf("repair of the fifth part ended with %0d", code));
  flt_run(1500, "fifth part repaired");
  wanted = '{err_word(3, rows[fifth], 0)};
  expect_log(wanted, "after the repair");
  pass();
endtask

// REFERENCE COUNTS
// Four rules hold EtherType 0x0800 and three protocol 6. One bit of one
// copy of each count flips. No key is flagged, each entry is logged once as
// part 1, and both copies then read the right count with good parity. The
// counts then take the releases exactly: the entries stay until their last
// rule goes and are then zeroed, and every map entry is free at the end.
function automatic bit flt_count_right(input int unsigned table_id, input int unsigned entry,
                                       input int unsigned wanted);
  /* verilator no_inline_task */
  logic [RefCountW:0] count;
  logic [RefCountW:0] copy;
  fault.ref_counts(table_id, entry, count, copy);
  return count[RefCountW-1:0] == RefCountW'(wanted) && copy[RefCountW-1:0] == RefCountW'(wanted) &&
         !(^count) && !(^copy);
endfunction

task automatic test_ref_count();
  /* verilator no_inline_task */
  esn_spec_t   specs[$];
  esn_spec_t   s;
  int unsigned indices[$];
  int unsigned eth_rules[$];
  int unsigned proto_rules[$];
  int          eth_entry;
  int          proto_entry;
  logic [31:0] entries[$];
  logic [31:0] wanted[$];
  logic [31:0] none[$];
  longint unsigned start;

  flt_setup();
  errors_allowed = 0;
  keys.gap_percent = 30;
  for (int i = 0; i < 24; i++) begin
    s = rep_spec(60);
    if (s.ethertype_mask != '0 && s.ethertype_value == 16'h0800) s.ethertype_value = 16'h0806;
    if (s.proto_mask != '0 && s.proto_value == 8'd6) s.proto_value = 8'd17;
    if (i < 4) begin
      s.ethertype_mask = 16'hFFFF;
      s.ethertype_value = 16'h0800;
    end
    if (i >= 2 && i < 5) begin
      s.proto_mask = 8'hFF;
      s.proto_value = 8'd6;
    end
    if (s.ethertype_value == 16'h0800 && s.ethertype_mask != '0 || s.proto_mask != '0 && s.proto_value == 8'd6) begin
      s.key_type_mask = 1'b1;
      s.key_type_value = 1'b0;
      s.sip_mask = s.sip_mask & ipv4_mask(32);
      s.sip_value = s.sip_value & s.sip_mask;
      s.dip_mask = s.dip_mask & ipv4_mask(32);
      s.dip_value = s.dip_value & s.dip_mask;
    end
    specs.push_back(s);
  end
  rep_load(specs, indices);
  eth_rules = indices[0:3];
  proto_rules = indices[2:4];
  eth_entry = rep_vmap_entry(27, 16'h0800);
  proto_entry = rep_vmap_entry(28, 8'd6);
  require(eth_entry >= 0 && proto_entry >= 0, "no map entry holds EtherType 0x0800 or protocol 6");
  require(flt_count_right(27, eth_entry, 4), "the EtherType entry does not count four rules");
  require(flt_count_right(28, proto_entry, 3), "the protocol entry does not count three rules");
  for (int i = 0; i < 3000; i++) begin
    esn_key_t k;
    k = rep_key_for(20);
    if (chance(40)) k = gen.key_for_spec(specs[pick(5)]);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);

  fault.inject_ref_count(27, eth_entry, 0, $urandom_range(RefCountW - 1, 0));
  fault.inject_ref_count(28, proto_entry, 1, $urandom_range(RefCountW, 0));
  start = cycle;
  while (!flt_count_right(27, eth_entry, 4) || !flt_count_right(28, proto_entry, 3)) begin
    if (cycle - start > 20000) fail("a flipped count copy was not rewritten within 20000 cycles");
    run_cycles(10);
  end
  $display("%s: both counts rewritten %0d cycles after the flips", test_name, cycle - start);
  run_cycles(3000);
  read_log(entries);
  wanted = '{err_word(27, eth_entry, 1), err_word(28, proto_entry, 1)};
  if (entries.size() == 2 && entries[0] == wanted[1]) wanted = '{wanted[1], wanted[0]};
  compare_log(entries, wanted, "count copies rewritten");

  // the counts take every release: rules 0 to 3 hold the EtherType, 2 to 4
  // the protocol
  for (int i = 0; i < 5; i++) begin
    int unsigned eth_left;
    int unsigned proto_left;
    rep_plain_cmd(make_cmd(OpDelete, indices[i], 0, 0, any_spec()), StOk, $sformatf("delete %0d", i));
    eth_left = (i < 3) ? 3 - i : 0;
    proto_left = (i < 2) ? 3 : 4 - i;
    require(fault.vmap_in_use(27, eth_entry) == (eth_left > 0),
            $sformatf("EtherType entry in use after %0d deletes", i + 1));
    require(fault.vmap_in_use(28, proto_entry) == (proto_left > 0),
            $sformatf("protocol entry in use after %0d deletes", i + 1));
    if (eth_left > 0)
      require(flt_count_right(27, eth_entry, eth_left), $sformatf("EtherType count after %0d deletes", i + 1));
    if (proto_left > 0)
      require(flt_count_right(28, proto_entry, proto_left), $sformatf("protocol count after %0d deletes", i + 1));
  end
  require(fault.vmap_zero(27, eth_entry) && fault.vmap_zero(28, proto_entry),
          "a released map entry is not zeros");
  run_cycles(3000);
  expect_log(none, "after the releases");
  rep_exact_counts();
  pass();
endtask

// An IPv6 key with the source and destination bits 31:0 of an IPv4 key, so
// it reads the same buckets of IPv4 groups.
function automatic esn_key_t flt_other_family(input esn_key_t k);
  /* verilator no_inline_task */
  logic [AddrW-1:0] sip;
  logic [AddrW-1:0] dip;
  sip = random_addr();
  dip = random_addr();
  sip[31:0] = k.sip[31:0];
  dip[31:0] = k.dip[31:0];
  return ipv6_key(sip, dip);
endfunction

// ZEROING BY RELEASE, READ BACK
// A labelled /16 source prefix shared by two rules has a prefix bit of its
// slot flipped; a /24 source prefix pushed into the stash has a prefix bit
// of its stash entry flipped. Each stays as damaged while a rule holds it,
// and the release of its last rule writes the slot or stash entry as zeros,
// which is read back from the memory. Bucket readers of both families are
// judged.
task automatic test_zero_released();
  /* verilator no_inline_task */
  esn_spec_t        specs[$];
  int unsigned      indices[$];
  logic [31:0]      address;
  int               where_table;
  int               where_bucket;
  int               where_slot;
  esn_pfx_pkg::esn_pfx_slot_t damaged;
  esn_key_t         k;
  logic [31:0]      entries[$];
  logic [31:0]      none[$];

  flt_setup();
  keys.gap_percent = 20;
  rep_load_slash16(address, specs, indices);
  find_source_slot({96'b0, address}, where_table, where_bucket, where_slot);
  require(where_table >= 0, "the /16 source prefix is in no bucket slot");
  for (int i = 0; i < 3000; i++) begin
    k = rep_key_for(30);
    if (chance(40)) k = gen.key_for_spec(specs[pick(3)]);
    if (chance(30)) k = flt_other_family(k);
    key_list.push_back(k);
  end
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  flt_bucket_engine = 0;
  flt_bucket_ipv6 = 0;
  flt_bucket_length = 16;
  flt_bucket_table = where_table;
  flt_bucket = where_bucket;
  flt_bucket_bad = 1;
  fault.inject_bucket(0, where_table, where_bucket, where_slot, 10 + 16 + $urandom_range(15, 0));
  flt_run(1500, "bucket slot flipped");
  fault.snap_buckets();
  damaged = slot_of(fault.bucket_image[0][where_table][where_bucket], where_slot);
  require(^damaged && damaged.label != 0, "the flipped slot does not read bad with its label");

  // the first delete keeps the slot, the second releases and zeroes it
  rep_plain_cmd(make_cmd(OpDelete, indices[0], 0, 0, any_spec()), StOk, "delete of the first /16 rule");
  fault.snap_buckets();
  require(slot_of(fault.bucket_image[0][where_table][where_bucket], where_slot) == damaged,
          "the bad slot changed while a rule still holds its prefix");
  flt_run(1000, "one rule left on the bad slot");
  rep_plain_cmd(make_cmd(OpDelete, indices[1], 0, 0, any_spec()), StOk, "delete of the second /16 rule");
  fault.snap_buckets();
  require(slot_of(fault.bucket_image[0][where_table][where_bucket], where_slot) == '0,
          $sformatf("the released bad slot reads 0x%035h, not zeros",
                    slot_of(fault.bucket_image[0][where_table][where_bucket], where_slot)));
  flt_bucket_bad = 0;
  flt_run(1500, "bad slot released");
  read_log(entries);
  /* verilator unroll_disable */
  foreach (entries[i])
    require((entries[i] & ~32'h001F_0000) == err_word(23, (where_table / 2) << 6 | (where_table % 2) << 5 | where_bucket, 0),
            $sformatf("log entry 0x%08h", entries[i]));
  run_cycles(3000);
  expect_log(none, "after the slot was zeroed");
  flt_bucket_engine = -1;
  /* verilator unroll_disable */
  foreach (model.rules[i])
    if (model.rules[i].valid) push_when_room(make_cmd(OpDelete, i, 0, 0, any_spec()));
  wait_commands();
  stop_traffic();
  zero_stash_phase();
  pass();
endtask

// Nine /24 source prefixes on one bucket pair put one into the stash.
task automatic zero_stash_phase();
  /* verilator no_inline_task */
  logic [31:0]      found[int][$];
  logic [31:0]      address;
  logic [31:0]      crowd[$];
  logic [AddrW-1:0] in_stash;
  int               pair;
  int               chosen;
  bit               repeated;
  esn_spec_t        specs[$];
  int unsigned      indices[$];
  int               entry;
  logic [31:0]      entries[$];
  logic [31:0]      none[$];

  chosen = -1;
  while (chosen < 0) begin
    address = {8'($urandom_range(223, 1)), 16'($urandom), 8'd0};
    pair = int'({cuckoo_hash({96'b0, address}, 0), cuckoo_hash({96'b0, address}, 1)});
    if (!found.exists(pair)) found[pair] = {};
    crowd = found[pair];
    repeated = 0;
    /* verilator unroll_disable */
    foreach (crowd[i]) if (crowd[i] == address) repeated = 1;
    if (repeated) continue;
    crowd.push_back(address);
    found[pair] = crowd;
    if (crowd.size() > 2 * SlotsPerBucket) chosen = pair;
  end
  /* verilator unroll_disable */
  foreach (crowd[i]) specs.push_back(ipv4_spec(crowd[i], 24, 0, 0));
  rep_load(specs, indices);
  entry = -1;
  for (int i = 0; i < StashDepth; i++) if (fault.stash_label(0, i) != 0 && entry < 0) entry = i;
  require(entry >= 0, "no stash entry in use");
  in_stash = rep_stash_prefix(0, entry);
  flt_keys(3000, 30);
  start_traffic(KeysList);
  run_cycles(300);

  flt_stash_watched = 1;
  flt_stash_bad = 1;
  fault.inject_stash(0, entry, $urandom_range(31, 8));
  flt_run(1500, "stash entry flipped");
  require(!fault.stash_zero(0, entry) && fault.stash_label(0, entry) != 0,
          "the bad stash entry lost its label before its release");
  /* verilator unroll_disable */
  foreach (specs[i])
    if (specs[i].sip_value == in_stash)
      rep_plain_cmd(make_cmd(OpDelete, indices[i], 0, 0, any_spec()), StOk, "delete of the stashed prefix's rule");
  require(fault.stash_zero(0, entry), $sformatf("released stash entry %0d is not zeros", entry));
  flt_stash_bad = 0;
  flt_run(1500, "stash entry released");
  read_log(entries);
  run_cycles(3000);
  expect_log(none, "after the stash entry was zeroed");
endtask

`endif
`endif

// TEST DISPATCH
task automatic run_fault_test(input string name, output bit found);
  found = 1;
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
  case (name)
    "repair_mac": `ESN_RUN_TEST(test_repair_mac)
    "repair_dip_label": `ESN_RUN_TEST(test_repair_dip_label)
    "repair_dport": `ESN_RUN_TEST(test_repair_dport)
    "repair_parity": `ESN_RUN_TEST(test_repair_parity)
    "heal_fifth": `ESN_RUN_TEST(test_heal_fifth)
    "ref_count": `ESN_RUN_TEST(test_ref_count)
    "zero_released": `ESN_RUN_TEST(test_zero_released)
    default: found = 0;
  endcase
`else
  found = 0;
`endif
`else
  found = 0;
`endif
endtask
