// CUCKOO TESTS
// Crowded bucket pairs are built from our own copy of the two bucket hashes
// of the architecture document (Prefix engines). The bucket and stash images
// below are read from the macro models and flops by hierarchy, as the fault
// injection does, to find where entries sit and to flip their bits.
localparam int unsigned CuckooTables = 2 * NumGroups;
localparam int unsigned CuckooSlotW = AddrW + LabelW + 1;
localparam int unsigned CuckooRowW = SlotsPerBucket * CuckooSlotW;
localparam int unsigned CuckooTileW = 46;
localparam int unsigned CuckooTiles = CuckooRowW / CuckooTileW;
localparam int unsigned CuckooStashW = GroupW + AddrW + LabelW + 1;
localparam int unsigned CuckooSearchLimit = 16;  // buckets one path search may read

// BUCKET HASHES
function automatic logic [AddrW-1:0] cuckoo_hash_row(input int unsigned table_sel,
                                                     input int unsigned bit_index);
  /* verilator no_inline_task */
  case ({table_sel[0], 3'(bit_index)})
    4'h0: return 128'h2108_4210_8421_0842_1084_2108_4210_8421;
    4'h1: return 128'h4210_8421_0842_1084_2108_4210_8421_0842;
    4'h2: return 128'h8421_0842_1084_2108_4210_8421_0842_1084;
    4'h3: return 128'h0842_1084_2108_4210_8421_0842_1084_2108;
    4'h4: return 128'h1084_2108_4210_8421_0842_1084_2108_4210;
    4'h8: return 128'hb0cd_4432_1698_53d7_a16a_2388_7144_c48e;
    4'h9: return 128'h4d0e_a21b_30a1_2284_8f16_84f6_babc_322f;
    4'hA: return 128'hc88b_25f0_910d_4858_47a6_5b1a_2911_f8c8;
    4'hB: return 128'h0ee1_150e_4a12_1425_4c28_4859_8f2b_2163;
    4'hC: return 128'h6750_ba44_a977_f5c8_fa1d_3e86_1427_8770;
    default: return '0;
  endcase
endfunction

function automatic logic [BucketW-1:0] cuckoo_hash(input logic [AddrW-1:0] masked,
                                                   input int unsigned table_sel);
  /* verilator no_inline_task */
  logic [BucketW-1:0] bucket;
  /* verilator unroll_disable */
  for (int j = 0; j < BucketW; j++) bucket[j] = ^(masked & cuckoo_hash_row(table_sel, j));
  return bucket;
endfunction

function automatic logic [AddrW-1:0] cuckoo_mask(input bit ipv6, input int unsigned length);
  /* verilator no_inline_task */
  return ipv6 ? ipv6_mask(length) : ipv4_mask(length);
endfunction

// A fresh prefix of one family and length whose bucket in table 0 is
// bucket0 and in table 1 is bucket1 (-1 takes any), unlike every value in
// taken.
function automatic logic [AddrW-1:0] cuckoo_find(input bit ipv6, input int unsigned length,
                                                 input int bucket0, input int bucket1,
                                                 input logic [AddrW-1:0] taken[$]);
  /* verilator no_inline_task */
  logic [AddrW-1:0] value;
  bit               clash;
  /* verilator unroll_disable */
  for (int attempt = 0; attempt < 400000; attempt++) begin
    if (ipv6) value = {32'h2001_0DB8, 96'(random_addr())} & ipv6_mask(length);
    else value = {96'b0, 8'($urandom_range(223, 1)), 24'($urandom)} & ipv4_mask(length);
    if (bucket0 >= 0 && int'(cuckoo_hash(value, 0)) != bucket0) continue;
    if (bucket1 >= 0 && int'(cuckoo_hash(value, 1)) != bucket1) continue;
    clash = 0;
    /* verilator unroll_disable */
    foreach (taken[i]) if (taken[i] == value) clash = 1;
    if (!clash) return value;
  end
  fail($sformatf("no fresh /%0d prefix with buckets %0d and %0d", length, bucket0, bucket1));
  return '0;
endfunction

function automatic esn_spec_t cuckoo_spec(input int unsigned engine, input bit ipv6,
                                          input int unsigned length,
                                          input logic [AddrW-1:0] value);
  /* verilator no_inline_task */
  esn_spec_t s;
  s = any_spec();
  s.key_type_mask = 1'b1;
  s.key_type_value = ipv6;
  if (engine == 0) begin
    s.sip_mask = cuckoo_mask(ipv6, length);
    s.sip_value = value & s.sip_mask;
  end else begin
    s.dip_mask = cuckoo_mask(ipv6, length);
    s.dip_value = value & s.dip_mask;
  end
  return s;
endfunction

// Prefix of one address field of a spec; returns 0 for none or /0.
function automatic bit cuckoo_spec_prefix(input esn_spec_t s, input int unsigned engine,
                                          output bit ipv6, output int unsigned length,
                                          output logic [AddrW-1:0] value);
  /* verilator no_inline_task */
  logic [AddrW-1:0] mask;
  mask = (engine == 0) ? s.sip_mask : s.dip_mask;
  ipv6 = s.key_type_value;
  length = prefix_length(mask);
  value = ((engine == 0) ? s.sip_value : s.dip_value) & mask;
  return s.key_type_mask && length > 0;
endfunction

// BUCKET AND STASH IMAGES
// Slots and stash entries: bit 0 parity, label above it, prefix above that,
// and for the stash the group on top. Table index t of an engine is group
// t/2, hash t%2.
logic [CuckooRowW-1:0]   cuckoo_bucket[NumEngines][CuckooTables][NumBuckets];
logic [CuckooStashW-1:0] cuckoo_stash[NumEngines][StashDepth];
bit                      cuckoo_snap_on;
bit                      cuckoo_flip_on;
int unsigned             cuckoo_flip_engine;
int unsigned             cuckoo_flip_table;
int unsigned             cuckoo_flip_bucket;
int unsigned             cuckoo_flip_bit;
bit                      cuckoo_fault_off = $test$plusargs("fault_off");

// The macros sit in generate blocks, so the image and the flips run here, on
// the falling edge, away from every RAM access. Each block sleeps until a
// snapshot or a flip is asked for, because several hundred blocks woken at
// every falling edge took a large share of a full-size run.
for (genvar engine = 0; engine < NumEngines; engine++) begin : g_cuckoo_engine
  for (genvar table_index = 0; table_index < CuckooTables; table_index++) begin : g_cuckoo_table
    for (genvar tile = 0; tile < CuckooTiles; tile++) begin : g_cuckoo_tile
      always begin
        wait (cuckoo_snap_on || cuckoo_flip_on);
        @(negedge clk);
        if (cuckoo_snap_on) begin
          /* verilator unroll_disable */
          for (int bucket = 0; bucket < NumBuckets; bucket++) begin
            cuckoo_bucket[engine][table_index][bucket][tile*CuckooTileW+:CuckooTileW] =
                `ESN_FLT_BUCKET(engine, table_index, 0).u_bucket_ram.g_row.u_row
                .g_tile[tile].g_macro.u_tile.g_32x46.u_macro.mem[bucket];
          end
        end
        if (cuckoo_flip_on && cuckoo_flip_engine == engine && cuckoo_flip_table == table_index &&
            cuckoo_flip_bit / CuckooTileW == tile) begin
          `ESN_FLT_BUCKET(engine, table_index, 0).u_bucket_ram.g_row.u_row.g_tile[tile]
              .g_macro.u_tile.g_32x46.u_macro.mem[cuckoo_flip_bucket][cuckoo_flip_bit%CuckooTileW]
              ^= 1'b1;
        end
      end
    end
  end
end

task automatic cuckoo_snap();
  /* verilator no_inline_task */
  cuckoo_snap_on = 1;
  @(negedge clk);
  /* verilator unroll_disable */
  for (int entry = 0; entry < StashDepth; entry++) begin
    cuckoo_stash[0][entry] = dut.g_engine[0].u_pfx.stash_q[entry];
    cuckoo_stash[1][entry] = dut.g_engine[1].u_pfx.stash_q[entry];
  end
  @(posedge clk);
  cuckoo_snap_on = 0;
endtask

// Flips bit slot_bit of a bucket slot: 0 parity, 9:1 label, 137:10 prefix.
task automatic cuckoo_flip_slot(input int unsigned engine, input int unsigned table_index,
                                input int unsigned bucket, input int unsigned slot,
                                input int unsigned slot_bit);
  /* verilator no_inline_task */
  cuckoo_flip_engine = engine;
  cuckoo_flip_table = table_index;
  cuckoo_flip_bucket = bucket;
  cuckoo_flip_bit = slot * CuckooSlotW + slot_bit;
  cuckoo_flip_on = !cuckoo_fault_off;
  @(negedge clk);
  @(posedge clk);
  cuckoo_flip_on = 0;
endtask

// Same bit numbering for a stash entry.
task automatic cuckoo_flip_stash(input int unsigned engine, input int unsigned entry,
                                 input int unsigned entry_bit);
  /* verilator no_inline_task */
  fault.flip_stash_entry(engine, entry, entry_bit);
endtask

function automatic logic [CuckooSlotW-1:0] cuckoo_slot(input int unsigned engine,
                                                       input int unsigned table_index,
                                                       input int unsigned bucket,
                                                       input int unsigned slot);
  /* verilator no_inline_task */
  return cuckoo_bucket[engine][table_index][bucket][slot*CuckooSlotW+:CuckooSlotW];
endfunction

function automatic logic [LabelW-1:0] slot_label(input logic [CuckooSlotW-1:0] slot);
  /* verilator no_inline_task */
  return slot[LabelW:1];
endfunction

function automatic logic [AddrW-1:0] slot_prefix(input logic [CuckooSlotW-1:0] slot);
  /* verilator no_inline_task */
  return slot[CuckooSlotW-1-:AddrW];
endfunction

function automatic bit slot_good(input logic [CuckooSlotW-1:0] slot);
  /* verilator no_inline_task */
  return !(^slot);
endfunction

// A slot is free only with label 0 and good parity.
function automatic bit slot_free(input logic [CuckooSlotW-1:0] slot);
  /* verilator no_inline_task */
  return slot_label(slot) == 0 && slot_good(slot);
endfunction

function automatic logic [CuckooSlotW-1:0] stash_slot(input int unsigned engine,
                                                      input int unsigned entry);
  /* verilator no_inline_task */
  return cuckoo_stash[engine][entry][CuckooSlotW-1:0];
endfunction

function automatic bit stash_good(input int unsigned engine, input int unsigned entry);
  /* verilator no_inline_task */
  return !(^cuckoo_stash[engine][entry]);
endfunction

function automatic int unsigned stash_group(input int unsigned engine, input int unsigned entry);
  /* verilator no_inline_task */
  return int'(cuckoo_stash[engine][entry][CuckooStashW-1-:GroupW]);
endfunction

function automatic bit stash_free(input int unsigned engine, input int unsigned entry);
  /* verilator no_inline_task */
  return slot_label(stash_slot(engine, entry)) == 0 && stash_good(engine, entry);
endfunction

function automatic int unsigned bucket_free_slots(input int unsigned engine,
                                                  input int unsigned table_index,
                                                  input int unsigned bucket);
  /* verilator no_inline_task */
  int unsigned n;
  n = 0;
  /* verilator unroll_disable */
  for (int s = 0; s < SlotsPerBucket; s++) n += slot_free(cuckoo_slot(engine, table_index, bucket, s));
  return n;
endfunction

function automatic int unsigned stash_free_entries(input int unsigned engine);
  /* verilator no_inline_task */
  int unsigned n;
  n = 0;
  /* verilator unroll_disable */
  for (int entry = 0; entry < StashDepth; entry++) n += stash_free(engine, entry);
  return n;
endfunction

// WHERE ENTRIES SIT
typedef struct {
  bit          in_stash;
  int unsigned table_index;
  int unsigned bucket;
  int unsigned slot;  // or stash entry
  logic [LabelW-1:0] label;
  bit          good;
} cuckoo_place_t;

function automatic string place_text(input cuckoo_place_t p);
  /* verilator no_inline_task */
  if (p.in_stash) return $sformatf("stash entry %0d (label %0d)", p.slot, p.label);
  return $sformatf("group %0d table %0d bucket %0d slot %0d (label %0d)", p.table_index / 2,
                   p.table_index % 2, p.bucket, p.slot, p.label);
endfunction

// Labelled entries holding a value, from the last image.
function automatic void cuckoo_where(input int unsigned engine, input logic [AddrW-1:0] value,
                                    output cuckoo_place_t places[$]);
  /* verilator no_inline_task */
  logic [CuckooSlotW-1:0] slot;
  places.delete();
  for (int index = 0; index < CuckooTables * NumBuckets * SlotsPerBucket; index++) begin
        int t;
        int b;
        int s;
        t = index / (NumBuckets * SlotsPerBucket);
        b = index / SlotsPerBucket % NumBuckets;
        s = index % SlotsPerBucket;
        slot = cuckoo_slot(engine, t, b, s);
        if (slot_label(slot) != 0 && slot_prefix(slot) == value)
          places.push_back('{0, t, b, s, slot_label(slot), slot_good(slot)});
      end
  /* verilator unroll_disable */
  for (int entry = 0; entry < StashDepth; entry++) begin
    slot = stash_slot(engine, entry);
    if (slot_label(slot) != 0 && slot_prefix(slot) == value)
      places.push_back('{1, stash_group(engine, entry) * 2, 0, entry, slot_label(slot),
                         stash_good(engine, entry)});
  end
endfunction

// Group that holds prefixes of one family and length, from any model prefix
// found in the last image, or -1.
function automatic int cuckoo_group_of(input int unsigned engine, input bit ipv6,
                                       input int unsigned length);
  /* verilator no_inline_task */
  bit               family;
  int unsigned      held_length;
  logic [AddrW-1:0] value;
  cuckoo_place_t    places[$];
  /* verilator unroll_disable */
  foreach (model.rules[i]) begin
    if (!model.rules[i].valid) continue;
    if (!cuckoo_spec_prefix(model.rules[i].spec, engine, family, held_length, value)) continue;
    if (family != ipv6 || held_length != length) continue;
    cuckoo_where(engine, value, places);
    if (places.size() > 0) return int'(places[0].table_index / 2);
  end
  return -1;
endfunction

function automatic bit cuckoo_prefix_held(input int unsigned engine, input bit ipv6,
                                          input int unsigned length,
                                          input logic [AddrW-1:0] value);
  /* verilator no_inline_task */
  bit               family;
  int unsigned      held_length;
  logic [AddrW-1:0] held;
  /* verilator unroll_disable */
  foreach (model.rules[i]) begin
    if (!model.rules[i].valid) continue;
    if (!cuckoo_spec_prefix(model.rules[i].spec, engine, family, held_length, held)) continue;
    if (family == ipv6 && held_length == length && held == value) return 1;
  end
  return 0;
endfunction

// PLACEMENT RULE
// What the architecture document allows for a new prefix, worked out from
// the last image: a free slot in either bucket, a displacement path found by
// a breadth-first search of at most CuckooSearchLimit buckets, or a free
// stash entry each mean it must be placed. With no path at all and a full
// stash it must be refused with STASH_FULL. A path that only a longer search
// finds allows both. A prefix placed by a free slot or a path must end in a
// bucket, one placed with no path at all in the stash. Entries with bad parity are never moved, so the search
// does not pass through them. The bound counts every bucket up to and
// including the level where the free slot turns up, which is the most a
// search can read in any order within a level.
localparam int unsigned PlaceMust = 0;
localparam int unsigned PlaceRefuse = 1;
localparam int unsigned PlaceEither = 2;
localparam int unsigned LandsAny = 0;  // where a placed prefix must end
localparam int unsigned LandsBucket = 1;
localparam int unsigned LandsStash = 2;

int cuckoo_found_level;  // moves of the shortest path found by the last placement rule, or -1
int unsigned cuckoo_search_reads;  // buckets that search read, probe included

function automatic int unsigned cuckoo_place_rule(input int unsigned engine, input bit ipv6,
                                                  input int unsigned length,
                                                  input logic [AddrW-1:0] value,
                                                  output string why, output int unsigned lands);
  /* verilator no_inline_task */
  int                     group;
  int unsigned            level_table[$];
  int unsigned            level_bucket[$];
  int unsigned            next_table[$];
  int unsigned            next_bucket[$];
  bit                     visited[2][NumBuckets];
  int unsigned            buckets_read;
  int                     found_level;
  int unsigned            level;
  logic [CuckooSlotW-1:0] slot;
  int unsigned            other;
  int unsigned            other_bucket;

  group = cuckoo_group_of(engine, ipv6, length);
  cuckoo_found_level = -1;
  cuckoo_search_reads = 0;
  if (group < 0) begin
    why = "first prefix of its length";
    lands = LandsBucket;
    return PlaceMust;
  end
  /* verilator unroll_disable */
  foreach (visited[t, b]) visited[t][b] = 0;
  /* verilator unroll_disable */
  for (int t = 0; t < 2; t++) begin
    level_table.push_back(t);
    level_bucket.push_back(cuckoo_hash(value, t));
    visited[t][cuckoo_hash(value, t)] = 1;
    if (bucket_free_slots(engine, 2 * group + t, cuckoo_hash(value, t)) > 0) begin
      why = $sformatf("free slot in table %0d bucket %0d", t, cuckoo_hash(value, t));
      lands = LandsBucket;
      return PlaceMust;
    end
  end
  buckets_read = 2;
  found_level = -1;
  level = 0;
  while (level_table.size() > 0 && found_level < 0) begin
    next_table.delete();
    next_bucket.delete();
    /* verilator unroll_disable */
    for (int index = 0; index < level_table.size() * SlotsPerBucket; index++) begin
        int i;
        int s;
        i = index / SlotsPerBucket;
        s = index % SlotsPerBucket;
        slot = cuckoo_slot(engine, 2 * group + level_table[i], level_bucket[i], s);
        if (slot_label(slot) == 0 || !slot_good(slot)) continue;
        other = 1 - level_table[i];
        other_bucket = cuckoo_hash(slot_prefix(slot), other);
        if (visited[other][other_bucket]) continue;
        visited[other][other_bucket] = 1;
        buckets_read++;
        next_table.push_back(other);
        next_bucket.push_back(other_bucket);
        if (bucket_free_slots(engine, 2 * group + other, other_bucket) > 0) found_level = level + 1;
      end
    level_table = next_table;
    level_bucket = next_bucket;
    level++;
  end
  cuckoo_found_level = found_level;
  cuckoo_search_reads = buckets_read;
  if (found_level > 0 && buckets_read <= CuckooSearchLimit) begin
    why = $sformatf("path of %0d moves within %0d buckets", found_level, buckets_read);
    lands = LandsBucket;
    return PlaceMust;
  end
  if (stash_free_entries(engine) > 0) begin
    why = $sformatf("%0d free stash entries", stash_free_entries(engine));
    lands = (found_level > 0) ? LandsAny : LandsStash;
    return PlaceMust;
  end
  if (found_level < 0) begin
    why = $sformatf("no path in %0d buckets and a full stash", buckets_read);
    lands = LandsAny;
    return PlaceRefuse;
  end
  why = $sformatf("path of %0d moves needs %0d buckets", found_level, buckets_read);
  lands = LandsAny;
  return PlaceEither;
endfunction

// TABLE CONSISTENCY
// Entries that a test has damaged on purpose, with the value they held.
typedef struct {
  int unsigned      engine;
  cuckoo_place_t    place;
  logic [AddrW-1:0] value;
  logic [CuckooSlotW-1:0] image;  // slot as damaged
} cuckoo_damage_t;

cuckoo_damage_t cuckoo_damaged[$];

function automatic bit cuckoo_is_damaged(input int unsigned engine, input bit in_stash,
                                         input int unsigned table_index, input int unsigned bucket,
                                         input int unsigned slot);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (cuckoo_damaged[i])
    if (cuckoo_damaged[i].engine == engine && cuckoo_damaged[i].place.in_stash == in_stash &&
        (in_stash || (cuckoo_damaged[i].place.table_index == table_index &&
                      cuckoo_damaged[i].place.bucket == bucket)) &&
        cuckoo_damaged[i].place.slot == slot)
      return 1;
  return 0;
endfunction

// Between commands, from the last image: every good entry sits in the bucket
// its own hash gives, no label is stored twice, every prefix of the model is
// stored, and nothing else is. A damaged entry must still hold exactly the
// bits it was left with.
function automatic void cuckoo_check_tables(input string what);
  /* verilator no_inline_task */
  logic [CuckooSlotW-1:0] slot;
  logic [AddrW-1:0]       stored[NumEngines][$];
  int unsigned            label_uses[NumEngines][NumLabels];
  bit                     family;
  int unsigned            length;
  logic [AddrW-1:0]       value;
  bit                     found;
  int unsigned            distinct;
  string                  seen[string];

  /* verilator unroll_disable */
  foreach (label_uses[e, l]) label_uses[e][l] = 0;
  /* verilator unroll_disable */
  foreach (cuckoo_damaged[i]) begin
    if (cuckoo_damaged[i].place.in_stash)
      slot = stash_slot(cuckoo_damaged[i].engine, cuckoo_damaged[i].place.slot);
    else
      slot = cuckoo_slot(cuckoo_damaged[i].engine, cuckoo_damaged[i].place.table_index,
                         cuckoo_damaged[i].place.bucket, cuckoo_damaged[i].place.slot);
    if (slot !== cuckoo_damaged[i].image ||
        (cuckoo_damaged[i].place.in_stash &&
         stash_good(cuckoo_damaged[i].engine, cuckoo_damaged[i].place.slot)))
      fail($sformatf("%s: damaged entry of engine %0d at %s was changed or moved", what,
                     cuckoo_damaged[i].engine, place_text(cuckoo_damaged[i].place)));
    stored[cuckoo_damaged[i].engine].push_back(cuckoo_damaged[i].value);
  end

  /* verilator unroll_disable */
  for (int e = 0; e < NumEngines; e++) begin
    for (int index = 0; index < CuckooTables * NumBuckets * SlotsPerBucket; index++) begin
          int t;
          int b;
          int s;
          t = index / (NumBuckets * SlotsPerBucket);
          b = index / SlotsPerBucket % NumBuckets;
          s = index % SlotsPerBucket;
          if (cuckoo_is_damaged(e, 0, t, b, s)) continue;
          slot = cuckoo_slot(e, t, b, s);
          if (!slot_good(slot))
            fail($sformatf("%s: engine %0d group %0d table %0d bucket %0d slot %0d has bad parity",
                           what, e, t / 2, t % 2, b, s));
          if (slot_label(slot) == 0) continue;
          if (cuckoo_hash(slot_prefix(slot), t % 2) != b)
            fail($sformatf("%s: engine %0d prefix 0x%032h (label %0d) sits in table %0d bucket %0d, its hash gives %0d",
                           what, e, slot_prefix(slot), slot_label(slot), t % 2, b,
                           cuckoo_hash(slot_prefix(slot), t % 2)));
          label_uses[e][slot_label(slot)]++;
          stored[e].push_back(slot_prefix(slot));
        end
    /* verilator unroll_disable */
    for (int entry = 0; entry < StashDepth; entry++) begin
      if (cuckoo_is_damaged(e, 1, 0, 0, entry)) continue;
      slot = stash_slot(e, entry);
      if (!stash_good(e, entry))
        fail($sformatf("%s: engine %0d stash entry %0d has bad parity", what, e, entry));
      if (slot_label(slot) == 0) continue;
      label_uses[e][slot_label(slot)]++;
      stored[e].push_back(slot_prefix(slot));
    end
    /* verilator unroll_disable */
    for (int l = 1; l < NumLabels; l++)
      if (label_uses[e][l] > 1)
        fail($sformatf("%s: engine %0d stores label %0d %0d times", what, e, l, label_uses[e][l]));

    seen.delete();
    distinct = 0;
    /* verilator unroll_disable */
    foreach (model.rules[i]) begin
      string name;
      if (!model.rules[i].valid) continue;
      if (!cuckoo_spec_prefix(model.rules[i].spec, e, family, length, value)) continue;
      name = $sformatf("%0d/%0d/%032h", family, length, value);
      if (seen.exists(name)) continue;
      seen[name] = "";
      distinct++;
      found = 0;
      /* verilator unroll_disable */
      foreach (stored[e][j]) if (stored[e][j] == value) found = 1;
      if (!found)
        fail($sformatf("%s: engine %0d lost the prefix 0x%032h /%0d of rule %0d", what, e, value,
                       length, i));
    end
    if (stored[e].size() != distinct)
      fail($sformatf("%s: engine %0d stores %0d entries for %0d prefixes", what, e,
                     stored[e].size(), distinct));
  end
endfunction

// Labels whose entries changed place between two images of one engine.
function automatic int unsigned cuckoo_moves_between(input string earlier[int], input string later[int]);
  /* verilator no_inline_task */
  int unsigned moved;
  moved = 0;
  /* verilator unroll_disable */
  foreach (earlier[l]) if (later.exists(l) && later[l] != earlier[l]) moved++;
  return moved;
endfunction

function automatic void cuckoo_label_places(input int unsigned engine, output string places[int]);
  /* verilator no_inline_task */
  logic [CuckooSlotW-1:0] slot;
  places.delete();
  for (int index = 0; index < CuckooTables * NumBuckets * SlotsPerBucket; index++) begin
        int t;
        int b;
        int s;
        t = index / (NumBuckets * SlotsPerBucket);
        b = index / SlotsPerBucket % NumBuckets;
        s = index % SlotsPerBucket;
        slot = cuckoo_slot(engine, t, b, s);
        if (slot_label(slot) != 0 && slot_good(slot))
          places[int'(slot_label(slot))] = $sformatf("t%0d b%0d s%0d", t, b, s);
      end
  /* verilator unroll_disable */
  for (int entry = 0; entry < StashDepth; entry++) begin
    slot = stash_slot(engine, entry);
    if (slot_label(slot) != 0 && stash_good(engine, entry))
      places[int'(slot_label(slot))] = $sformatf("stash %0d", entry);
  end
endfunction

// CHECKED COMMANDS
// Runs one command alone, with the placement rule applied to every new
// prefix it brings, and the table checks after it. Returns the code and the
// number of entries that changed place.
int unsigned cuckoo_refused;
int unsigned cuckoo_placed_checked;
int unsigned cuckoo_moved_total;
int unsigned cuckoo_moved_commands;
int unsigned cuckoo_longest_path;
bit          cuckoo_table_checks = 1;

// Commands are run by one server process, so that its body is built once.
esn_cmd_t    cuckoo_request;
bit          cuckoo_request_valid;
esn_status_e cuckoo_reply_code;
int unsigned cuckoo_reply_moved;

task automatic cuckoo_cmd(input esn_cmd_t c, output esn_status_e code, output int unsigned moved);
  /* verilator no_inline_task */
  cuckoo_request = c;
  cuckoo_request_valid = 1;
  while (cuckoo_request_valid) @(posedge clk);
  code = cuckoo_reply_code;
  moved = cuckoo_reply_moved;
endtask

task automatic cuckoo_server();
  /* verilator no_inline_task */
  forever begin
    while (!cuckoo_request_valid) @(posedge clk);
    cuckoo_execute(cuckoo_request, cuckoo_reply_code, cuckoo_reply_moved);
    cuckoo_request_valid = 0;
  end
endtask

// Tests of other groups (insert_time) run their commands through it as well.
initial cuckoo_server();

task automatic cuckoo_execute(input esn_cmd_t c, output esn_status_e code, output int unsigned moved);
  /* verilator no_inline_task */
  ref_codes_t       allowed;
  bit               ipv6;
  int unsigned      length;
  logic [AddrW-1:0] value;
  int unsigned      verdict[NumEngines];
  int unsigned      lands[NumEngines];
  logic [AddrW-1:0] placed[NumEngines];
  cuckoo_place_t    places[$];
  string            why[NumEngines];
  bit               must_refuse;
  bit               must_place;
  string            earlier0[int];
  string            earlier1[int];
  string            after[int];

  cuckoo_snap();
  allowed = model.expected_codes(c);
  must_refuse = 0;
  must_place = allowed[StOk] && (c.opcode == OpInsert || c.opcode == OpModify);
  cuckoo_label_places(0, earlier0);
  cuckoo_label_places(1, earlier1);
  /* verilator unroll_disable */
  for (int e = 0; e < NumEngines; e++) begin
    why[e] = "";
    lands[e] = LandsAny;
    if (!allowed[StOk] || !(c.opcode == OpInsert || c.opcode == OpModify)) continue;
    if (!cuckoo_spec_prefix(c.spec, e, ipv6, length, value)) continue;
    if (cuckoo_prefix_held(e, ipv6, length, value)) continue;
    verdict[e] = cuckoo_place_rule(e, ipv6, length, value, why[e], lands[e]);
    placed[e] = value;
    if (verdict[e] == PlaceRefuse) must_refuse = 1;
    if (verdict[e] != PlaceMust) must_place = 0;
  end
  if (must_refuse) must_place = 0;

  run_cmd(c, code);
  if (must_refuse && code != StStashFull)
    fail($sformatf("status %0d for %s, wanted STASH_FULL (engine 0: %s; engine 1: %s)", code,
                   cmd_text(c), why[0], why[1]));
  if (must_place && code == StStashFull)
    fail($sformatf("STASH_FULL for %s (engine 0: %s; engine 1: %s)", cmd_text(c), why[0], why[1]));
  if (must_refuse) cuckoo_refused++;
  if (must_place) cuckoo_placed_checked++;

  cuckoo_snap();
  /* verilator unroll_disable */
  for (int e = 0; e < NumEngines; e++) begin
    if (code != StOk || lands[e] == LandsAny) continue;
    cuckoo_where(e, placed[e], places);
    if (places.size() != 1)
      fail($sformatf("engine %0d stores the new prefix 0x%032h %0d times after %s", e, placed[e],
                     places.size(), cmd_text(c)));
    if (lands[e] == LandsBucket && places[0].in_stash)
      fail($sformatf("engine %0d put the new prefix 0x%032h in the stash (%s) after %s", e,
                     placed[e], why[e], cmd_text(c)));
    // A modify releases the old prefix after the new one is placed, which
    // can bring a stashed prefix back into a bucket.
    if (lands[e] == LandsStash && c.opcode == OpInsert && !places[0].in_stash)
      fail($sformatf("engine %0d put the new prefix 0x%032h at %s with no path to it after %s", e,
                     placed[e], place_text(places[0]), cmd_text(c)));
  end
  moved = 0;
  cuckoo_label_places(0, after);
  moved += cuckoo_moves_between(earlier0, after);
  cuckoo_label_places(1, after);
  moved += cuckoo_moves_between(earlier1, after);
  if (moved > 0) begin
    cuckoo_moved_commands++;
    cuckoo_moved_total += moved;
    if (moved > cuckoo_longest_path) cuckoo_longest_path = moved;
    if (c.opcode == OpInsert && code == StOk) cover_cuckoo_path(int'(moved));
  end
  if (cuckoo_table_checks) cuckoo_check_tables(cmd_text(c));
endtask

function automatic void cuckoo_summary(input string test);
  /* verilator no_inline_task */
  $display("%s: %0d commands moved %0d entries, longest %0d; placement required %0d times, STASH_FULL required %0d times",
           test, cuckoo_moved_commands, cuckoo_moved_total, cuckoo_longest_path,
           cuckoo_placed_checked, cuckoo_refused);
endfunction

// CROWDED BUCKETS
// One group of one engine. a0, d0 and z0 are buckets of table 0, a1, c1 and
// z1 of table 1. Kind A prefixes hash to (a0, a1), B to (a0, c1), D to
// (d0, a1) and Z to (z0, z1). A path for a new A prefix can only run through
// a B entry in a0 or a D entry in a1, and the Z crowd fills the stash.
typedef struct {
  int unsigned      rule;
  int unsigned      engine;
  bit               ipv6;
  int unsigned      length;
  logic [AddrW-1:0] value;
  byte              kind;
} cuckoo_prefix_t;

typedef struct {
  int unsigned engine;
  bit          ipv6;
  int unsigned length;
  int unsigned a0;
  int unsigned a1;
  int unsigned c1;
  int unsigned d0;
  int unsigned z0;
  int unsigned z1;
} cuckoo_set_t;

cuckoo_prefix_t   cuckoo_live[$];
logic [AddrW-1:0] cuckoo_used[$];
int unsigned      cuckoo_next_rule;
int unsigned      cuckoo_next_prio;

function automatic void distinct_buckets(output int unsigned picks[$]);
  /* verilator no_inline_task */
  int unsigned b;
  bit          seen;
  picks.delete();
  while (picks.size() < 3) begin
    b = pick(NumBuckets);
    seen = 0;
    /* verilator unroll_disable */
    foreach (picks[i]) if (picks[i] == b) seen = 1;
    if (!seen) picks.push_back(b);
  end
endfunction

function automatic cuckoo_set_t cuckoo_new_set(input int unsigned engine, input bit ipv6,
                                               input int unsigned length);
  /* verilator no_inline_task */
  cuckoo_set_t set;
  int unsigned picks[$];
  set.engine = engine;
  set.ipv6 = ipv6;
  set.length = length;
  distinct_buckets(picks);
  set.a0 = picks[0];
  set.d0 = picks[1];
  set.z0 = picks[2];
  distinct_buckets(picks);
  set.a1 = picks[0];
  set.c1 = picks[1];
  set.z1 = picks[2];
  return set;
endfunction

function automatic void kind_buckets(input cuckoo_set_t set, input byte kind, output int bucket0,
                                     output int bucket1);
  /* verilator no_inline_task */
  case (kind)
    "A": begin bucket0 = set.a0; bucket1 = set.a1; end
    "B": begin bucket0 = set.a0; bucket1 = set.c1; end
    "D": begin bucket0 = set.d0; bucket1 = set.a1; end
    default: begin bucket0 = set.z0; bucket1 = set.z1; end
  endcase
endfunction

function automatic cuckoo_prefix_t cuckoo_fresh(input cuckoo_set_t set, input byte kind);
  /* verilator no_inline_task */
  cuckoo_prefix_t p;
  int             bucket0;
  int             bucket1;
  kind_buckets(set, kind, bucket0, bucket1);
  p.engine = set.engine;
  p.ipv6 = set.ipv6;
  p.length = set.length;
  p.kind = kind;
  p.value = cuckoo_find(set.ipv6, set.length, bucket0, bucket1, cuckoo_used);
  cuckoo_used.push_back(p.value);
  p.rule = cuckoo_next_rule;
  cuckoo_next_rule = (cuckoo_next_rule + 1) % NumRules;
  return p;
endfunction

function automatic esn_spec_t prefix_spec(input cuckoo_prefix_t p);
  /* verilator no_inline_task */
  return cuckoo_spec(p.engine, p.ipv6, p.length, p.value);
endfunction

// Each command takes a priority below every earlier one, so the rule is
// appended after the others and no neighbour column has to shift.
function automatic logic [PrioW-1:0] next_prio();
  /* verilator no_inline_task */
  cuckoo_next_prio = (cuckoo_next_prio > 2) ? cuckoo_next_prio - 1 : 60000;
  return PrioW'(cuckoo_next_prio);
endfunction

// Inserts a fresh prefix of one kind; the placement rule decides the code.
task automatic cuckoo_add(input cuckoo_set_t set, input byte kind, output esn_status_e code,
                          output int unsigned moved);
  /* verilator no_inline_task */
  cuckoo_prefix_t p;
  p = cuckoo_fresh(set, kind);
  cuckoo_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)), code, moved);
  if (code == StOk) cuckoo_live.push_back(p);
endtask

task automatic cuckoo_delete(input int unsigned index);
  /* verilator no_inline_task */
  esn_status_e code;
  int unsigned moved;
  cuckoo_cmd(make_cmd(OpDelete, cuckoo_live[index].rule, 0, 0, any_spec()), code, moved);
  require(code == StOk, $sformatf("delete of rule %0d gave status %0d", cuckoo_live[index].rule, code));
  cuckoo_live.delete(index);
endtask

function automatic int cuckoo_live_index(input int unsigned engine, input logic [AddrW-1:0] value);
  /* verilator no_inline_task */
  /* verilator unroll_disable */
  foreach (cuckoo_live[i]) if (cuckoo_live[i].engine == engine && cuckoo_live[i].value == value) return i;
  return -1;
endfunction

// Entries of the live prefixes of one kind in one bucket, from the last image.
function automatic void cuckoo_in_bucket(input cuckoo_set_t set, input int unsigned table_sel,
                                         input int unsigned bucket, input byte kind,
                                         output int unsigned found[$]);
  /* verilator no_inline_task */
  cuckoo_place_t places[$];
  found.delete();
  /* verilator unroll_disable */
  foreach (cuckoo_live[i]) begin
    if (cuckoo_live[i].engine != set.engine || (kind != 0 && cuckoo_live[i].kind != kind)) continue;
    cuckoo_where(set.engine, cuckoo_live[i].value, places);
    /* verilator unroll_disable */
    foreach (places[j])
      if (!places[j].in_stash && places[j].table_index % 2 == table_sel && places[j].bucket == bucket)
        found.push_back(i);
  end
endfunction

function automatic int cuckoo_set_group(input cuckoo_set_t set);
  /* verilator no_inline_task */
  return cuckoo_group_of(set.engine, set.ipv6, set.length);
endfunction

function automatic int unsigned shared_free(input cuckoo_set_t set);
  /* verilator no_inline_task */
  int group;
  group = cuckoo_set_group(set);
  if (group < 0) return 2 * SlotsPerBucket;
  return bucket_free_slots(set.engine, 2 * group, set.a0) +
         bucket_free_slots(set.engine, 2 * group + 1, set.a1);
endfunction

// Fills the stash with Z prefixes until one is refused.
task automatic cuckoo_fill_stash(input cuckoo_set_t set);
  /* verilator no_inline_task */
  esn_status_e code;
  int unsigned moved;
  /* verilator unroll_disable */
  for (int i = 0; i < 2 * SlotsPerBucket + StashDepth + 1; i++) begin
    cuckoo_add(set, "Z", code, moved);
    if (code == StStashFull) break;
    require(code == StOk, $sformatf("Z prefix %0d gave status %0d", i, code));
  end
  require(code == StStashFull, "the stash never filled");
  cuckoo_snap();
  require(stash_free_entries(set.engine) == 0,
          $sformatf("STASH_FULL with %0d free stash entries", stash_free_entries(set.engine)));
endtask

// KEYS
function automatic esn_key_t cuckoo_key(input cuckoo_prefix_t p);
  /* verilator no_inline_task */
  esn_key_t k;
  k = gen.key_for_spec(prefix_spec(p));
  k.ethertype = p.ipv6 ? 16'h86DD : 16'h0800;
  return k;
endfunction

function automatic esn_key_t random_ipv4_key();
  /* verilator no_inline_task */
  return ipv4_key($urandom, $urandom);
endfunction

// A key of the other family whose address has the prefix key's bits 31:0,
// so that it reads the same buckets of an IPv4 group.
function automatic esn_key_t cuckoo_other_key(input cuckoo_prefix_t p);
  /* verilator no_inline_task */
  esn_key_t         k;
  logic [AddrW-1:0] sip;
  logic [AddrW-1:0] dip;
  k = cuckoo_key(p);
  if (p.ipv6) return ipv4_key(k.sip[31:0], k.dip[31:0]);
  sip = {32'h2001_0DB8, 96'(random_addr())};
  dip = {32'h2001_0DB8, 96'(random_addr())};
  sip[31:0] = k.sip[31:0];
  dip[31:0] = k.dip[31:0];
  return ipv6_key(sip, dip);
endfunction

// Keys on every live prefix, keys of the other family on the same buckets
// and keys on random addresses of both families.
function automatic void cuckoo_key_list(input int unsigned per_prefix, input int unsigned random_keys);
  /* verilator no_inline_task */
  esn_key_t k;
  key_list.delete();
  /* verilator unroll_disable */
  repeat (per_prefix) foreach (cuckoo_live[i]) key_list.push_back(cuckoo_key(cuckoo_live[i]));
  /* verilator unroll_disable */
  foreach (cuckoo_live[i]) key_list.push_back(cuckoo_other_key(cuckoo_live[i]));
  repeat (random_keys) key_list.push_back(random_ipv4_key());
  repeat (random_keys / 4) key_list.push_back(ipv6_key(random_addr(), random_addr()));
  key_list.shuffle();
  if (key_list.size() == 0) key_list.push_back(random_ipv4_key());
endfunction

// Counts of accepted keys that fall in chosen prefixes, while counting is on.
cuckoo_prefix_t count_prefixes[$];
int unsigned    count_keys[$];
bit             count_on;

function automatic bit key_in_prefix(input esn_key_t k, input cuckoo_prefix_t p);
  /* verilator no_inline_task */
  logic [AddrW-1:0] address;
  address = (p.engine == 0) ? k.sip : k.dip;
  if (k.key_type != p.ipv6) return 0;
  if (!p.ipv6) address = {96'b0, address[31:0]};
  return (address & cuckoo_mask(p.ipv6, p.length)) == p.value;
endfunction

always @(posedge clk) begin
  if (rst_n && count_on && key_valid && key_ready)
    /* verilator unroll_disable */
    foreach (count_prefixes[i]) if (key_in_prefix(key, count_prefixes[i])) count_keys[i]++;
end

// BAD ENTRY READERS
// A key reads a bucket of a group when its address, masked to the group's
// family and length, hashes to that bucket, whatever the key's own family.
// An IPv4 key's address has zeros above bit 31. A bad stash entry is
// compared by every key.
typedef struct {
  int unsigned engine;
  bit          ipv6;
  int unsigned length;
  int unsigned table_sel;
  int unsigned bucket;
} cuckoo_bad_t;

cuckoo_bad_t     cuckoo_bad[$];
bit              cuckoo_bad_stash;
bit              cuckoo_watch_on;
longint unsigned cuckoo_watch_since;
int unsigned     cuckoo_flagged;
int unsigned     cuckoo_clean;
esn_key_t        cuckoo_watch_key[$];
longint unsigned cuckoo_watch_cycle[$];

localparam int unsigned ReadsNo = 0;
localparam int unsigned ReadsYes = 1;

function automatic int unsigned cuckoo_reads_bad(input esn_key_t k);
  /* verilator no_inline_task */
  logic [AddrW-1:0] address;
  if (cuckoo_bad_stash) return ReadsYes;
  /* verilator unroll_disable */
  foreach (cuckoo_bad[i]) begin
    address = (cuckoo_bad[i].engine == 0) ? k.sip : k.dip;
    if (!k.key_type) address = {96'b0, address[31:0]};
    address &= cuckoo_mask(cuckoo_bad[i].ipv6, cuckoo_bad[i].length);
    if (int'(cuckoo_hash(address, cuckoo_bad[i].table_sel)) == cuckoo_bad[i].bucket) return ReadsYes;
  end
  return ReadsNo;
endfunction

task automatic cuckoo_watch();
  /* verilator no_inline_task */
  esn_key_t        k;
  longint unsigned accepted;
  int unsigned     reads;
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      cuckoo_watch_key.delete();
      cuckoo_watch_cycle.delete();
      continue;
    end
    if (res_valid && res_ready) begin
      if (cuckoo_watch_key.size() == 0) fail("bad entry check: result with no key");
      k = cuckoo_watch_key.pop_front();
      accepted = cuckoo_watch_cycle.pop_front();
      if (cuckoo_watch_on && accepted > cuckoo_watch_since) begin
        reads = cuckoo_reads_bad(k);
        if (res_error) cuckoo_flagged++;
        else if (reads == ReadsNo) cuckoo_clean++;
        if (reads == ReadsYes && !res_error)
          fail($sformatf("key accepted at cycle %0d reads a bad entry but has no res_error\n  key %s",
                         accepted, key_text(k)));
        if (reads == ReadsNo && res_error)
          fail($sformatf("key accepted at cycle %0d reads no bad entry but has res_error\n  key %s",
                         accepted, key_text(k)));
      end
    end
    if (key_valid && key_ready) begin
      cuckoo_watch_key.push_back(key);
      cuckoo_watch_cycle.push_back(cycle);
    end
  end
endtask

// Flips one bit of a bucket entry, or of its label so that it reads 0 when
// the label has one bit set, and records the entry as damaged and its bucket
// as read bad from now on.
task automatic cuckoo_damage_slot(input cuckoo_set_t set, input cuckoo_place_t place,
                                  input logic [AddrW-1:0] value, input bit label_to_zero);
  /* verilator no_inline_task */
  int unsigned    slot_bit;
  cuckoo_damage_t damage;
  if (label_to_zero) begin
    require($countones(place.label) == 1, $sformatf("label %0d has more than one bit set", place.label));
    slot_bit = 1 + $clog2(place.label);
  end else begin
    slot_bit = LabelW + 1 + (set.ipv6 ? AddrW - set.length : Ipv4W - set.length) +
               $urandom_range(set.length - 1, 0);
  end
  cuckoo_bad.push_back('{set.engine, set.ipv6, set.length, place.table_index % 2, place.bucket});
  cuckoo_watch_on = 1;
  cuckoo_watch_since = cycle;
  cuckoo_flip_slot(set.engine, place.table_index, place.bucket, place.slot, slot_bit);
  cuckoo_snap();
  damage.engine = set.engine;
  damage.place = place;
  damage.value = value;
  damage.image = cuckoo_slot(set.engine, place.table_index, place.bucket, place.slot);
  if (!cuckoo_fault_off) begin
    require(!slot_good(damage.image), "the flipped slot reads good parity");
    if (label_to_zero) require(slot_label(damage.image) == 0, "the flipped label does not read 0");
  end
  cuckoo_damaged.push_back(damage);
  $display("%s: engine %0d %s, bit %0d flipped%s", test_name, set.engine, place_text(place),
           slot_bit, label_to_zero ? ", label reads 0" : "");
endtask

// The log must hold a report of a bucket or stash entry that was damaged,
// and no report of another one. Which bad slot of a bucket a key reports is
// not specified, so a bucket report may name any slot of a damaged bucket.
task automatic cuckoo_expect_logged();
  /* verilator no_inline_task */
  logic [31:0] entries[$];
  logic [31:0] wanted;
  bit          known;
  int unsigned hits;
  // Keys keep reading the bad entries, and a popped entry is logged again at
  // its next report, so the log is read for one log depth and not until empty.
  entries.delete();
  /* verilator unroll_disable */
  for (int i = 0; i < LogDepth; i++) begin
    logic [31:0] value;
    host.read(RegErrInfo, value);
    if (!value[31]) break;
    entries.push_back(value);
    host.write(RegErrPop, 32'h1);
  end
  hits = 0;
  /* verilator unroll_disable */
  foreach (entries[i]) begin
    known = 0;
    /* verilator unroll_disable */
    foreach (cuckoo_damaged[d]) begin
      if (cuckoo_damaged[d].place.in_stash)
        wanted = err_word(25 + cuckoo_damaged[d].engine, cuckoo_damaged[d].place.slot, 0);
      else
        wanted = err_word(23 + cuckoo_damaged[d].engine,
                          (cuckoo_damaged[d].place.table_index / 2) << 6 |
                          (cuckoo_damaged[d].place.table_index % 2) << 5 |
                          cuckoo_damaged[d].place.bucket, 0);
      if (cuckoo_damaged[d].place.in_stash ? entries[i] == wanted :
          (entries[i] & ~32'h001F_0000) == wanted)
        known = 1;
    end
    if (!known) fail($sformatf("log entry 0x%08h names no damaged entry", entries[i]));
    hits++;
  end
  require(hits > 0, "no log entry for the damaged entries");
endtask

// SETUP
task automatic cuckoo_setup();
  /* verilator no_inline_task */
  start_up();
  set_default_action({16'hDEF0, seed[15:0]});
  gen.new_palette(NumGroups);
  cuckoo_live.delete();
  cuckoo_used.delete();
  cuckoo_bad.delete();
  cuckoo_damaged.delete();
  cuckoo_bad_stash = 0;
  cuckoo_watch_on = 0;
  cuckoo_flagged = 0;
  cuckoo_clean = 0;
  cuckoo_next_rule = pick(NumRules);
  cuckoo_next_prio = 60000;
endtask

// B and D entries, then A entries until the two shared buckets are full.
// Returns the B and D entries left in the shared buckets, which are the
// only ones a path for a further A prefix can move.
task automatic cuckoo_fill_shared(input cuckoo_set_t set, input int unsigned blockers,
                                  output int unsigned movable[$]);
  /* verilator no_inline_task */
  esn_status_e code;
  int unsigned moved;
  int unsigned in_a0[$];
  int unsigned in_a1[$];
  /* verilator unroll_disable */
  for (int i = 0; i < blockers; i++) begin
    cuckoo_add(set, "B", code, moved);
    require(code == StOk, $sformatf("B prefix %0d gave status %0d", i, code));
    cuckoo_add(set, "D", code, moved);
    require(code == StOk, $sformatf("D prefix %0d gave status %0d", i, code));
  end
  /* verilator unroll_disable */
  for (int i = 0; i < 2 * SlotsPerBucket; i++) begin
    cuckoo_snap();
    if (shared_free(set) == 0) break;
    cuckoo_add(set, "A", code, moved);
    require(code == StOk, $sformatf("A prefix %0d gave status %0d", i, code));
  end
  cuckoo_snap();
  require(shared_free(set) == 0, "the shared buckets never filled");
  cuckoo_in_bucket(set, 0, set.a0, "B", in_a0);
  cuckoo_in_bucket(set, 1, set.a1, "D", in_a1);
  movable = {in_a0, in_a1};
endtask

// ADVERSARIAL CROWDS UNDER LOAD
// Each engine (+engine picks one) gets a small bucket universe of one group:
// three buckets in table 0 and two in table 1, whose six pairs share 20
// slots, plus the stash. The source engine holds IPv4 /24 prefixes, the destination engine
// IPv6 /64. Prefixes on
// random pairs of that universe are loaded, then inserted, modified and
// deleted, first one at a time with the placement rule and table checks,
// then back to back. Keys come every cycle under random backpressure.
// Priorities fall with every command, so no neighbour column shifts and the
// time goes to the prefix engines.
task automatic test_cuckoo_crowd();
  /* verilator no_inline_task */
  cuckoo_set_t    sets[NumEngines];
  int unsigned    table0[NumEngines][$];
  int unsigned    table1[NumEngines][$];
  cuckoo_prefix_t p;
  esn_status_e    code;
  int unsigned    moved;
  int unsigned    engine;
  int unsigned    kind;
  int unsigned    index;
  int unsigned    loads;
  int unsigned    commands;
  int unsigned    engines[$];
  esn_cmd_t       c;

  cuckoo_setup();
  /* verilator unroll_disable */
  for (int e = 0; e < NumEngines; e++) begin
    sets[e] = cuckoo_new_set(e, e == 1, (e == 1) ? 64 : 24);
    table0[e] = '{sets[e].a0, sets[e].d0, sets[e].z0};
    table1[e] = '{sets[e].a1, sets[e].c1};
  end
  if ($value$plusargs("engine=%d", engine)) engines.push_back(engine);
  else engines = '{0, 1};
  sink.ready_percent = 90;
  keys.gap_percent = 0;
  hit_percent = 85;
  start_traffic(KeysMixed);
  run_cycles(200);

  // load
  loads = plusarg_or("rules", 26);
  /* verilator unroll_disable */
  for (int i = 0; i < engines.size() * loads; i++) begin
    engine = engines[i % engines.size()];
    p.engine = engine;
    p.ipv6 = sets[engine].ipv6;
    p.length = sets[engine].length;
    p.kind = "X";
    p.value = cuckoo_find(p.ipv6, p.length, table0[engine][pick(3)], table1[engine][pick(2)],
                          cuckoo_used);
    cuckoo_used.push_back(p.value);
    p.rule = cuckoo_next_rule;
    cuckoo_next_rule = (cuckoo_next_rule + 1) % NumRules;
    cuckoo_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)), code,
               moved);
    if (code == StOk) cuckoo_live.push_back(p);
  end
  $display("cuckoo_crowd: %0d prefixes loaded, %0d refused", cuckoo_live.size(),
           code_count[StStashFull]);

  // updates one at a time
  commands = plusarg_or("commands", 10);
  sink.ready_percent = 75;
  /* verilator unroll_disable */
  for (int i = 0; i < commands; i++) begin
    kind = $urandom_range(99, 0);
    engine = engines[pick(engines.size())];
    if (kind < 35 || cuckoo_live.size() < 4) begin
      p.engine = engine;
      p.ipv6 = sets[engine].ipv6;
      p.length = sets[engine].length;
      p.value = cuckoo_find(p.ipv6, p.length, table0[engine][pick(3)], table1[engine][pick(2)],
                            cuckoo_used);
      cuckoo_used.push_back(p.value);
      do p.rule = pick(NumRules); while (model.rules[p.rule].valid);
      cuckoo_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)),
                 code, moved);
      if (code == StOk) cuckoo_live.push_back(p);
    end else if (kind < 55) begin
      index = pick(cuckoo_live.size());
      cuckoo_delete(index);
    end else if (kind < 85) begin
      // a new prefix for the rule, sometimes the other engine's field
      index = pick(cuckoo_live.size());
      p = cuckoo_live[index];
      p.engine = engine;
      p.ipv6 = sets[engine].ipv6;
      p.length = sets[engine].length;
      p.value = cuckoo_find(p.ipv6, p.length, table0[engine][pick(3)], table1[engine][pick(2)],
                            cuckoo_used);
      cuckoo_used.push_back(p.value);
      cuckoo_cmd(make_cmd(OpModify, p.rule, next_prio(), $urandom, prefix_spec(p)), code, moved);
      if (code == StOk) cuckoo_live[index] = p;
    end else begin
      // a second rule on a prefix already stored
      index = pick(cuckoo_live.size());
      p = cuckoo_live[index];
      do p.rule = pick(NumRules); while (model.rules[p.rule].valid);
      cuckoo_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)),
                 code, moved);
      require(code == StOk, $sformatf("insert on a stored prefix gave status %0d", code));
      cuckoo_live.push_back(p);
    end
  end

  // back to back, checked by the scoreboard alone
  sink.ready_percent = 60;
  /* verilator unroll_disable */
  for (int i = 0; i < commands; i++) begin
    kind = $urandom_range(99, 0);
    engine = engines[pick(engines.size())];
    p.engine = engine;
    p.ipv6 = sets[engine].ipv6;
    p.length = sets[engine].length;
    p.value = cuckoo_find(p.ipv6, p.length, table0[engine][pick(3)], table1[engine][pick(2)],
                          cuckoo_used);
    cuckoo_used.push_back(p.value);
    p.rule = pick(NumRules);
    if (kind < 40) c = make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p));
    else if (kind < 70) c = make_cmd(OpModify, p.rule, next_prio(), $urandom, prefix_spec(p));
    else c = make_cmd(OpDelete, p.rule, 0, 0, any_spec());
    if (kind >= 40 && cuckoo_live.size() > 0) begin
      index = pick(cuckoo_live.size());
      c.rule = RuleW'(cuckoo_live[index].rule);
    end
    push_when_room(c);
  end
  wait_commands();
  run_cycles(300);
  cuckoo_live.delete();
  cuckoo_snap();
  cuckoo_check_tables("after the back-to-back updates");
  cuckoo_summary("cuckoo_crowd");
  require(cuckoo_moved_commands > 0, "no command moved an entry");
  pass();
endtask

// KEYS ON THE ENTRIES BEING MOVED
// Four B and four D prefixes, then A prefixes. Once the two shared buckets
// are full, every further A insert must move a B entry out of a0 or a D
// entry out of a1. Before each such insert the keys are narrowed to the
// entries that can move and offered every cycle, and each entry that moved
// must have been hit by keys while the command ran.
task automatic cuckoo_hot_phase(input int unsigned engine, input int unsigned ready);
  /* verilator no_inline_task */
  cuckoo_set_t   set;
  esn_status_e   code;
  int unsigned   moved;
  int unsigned   movable[$];
  int unsigned   in_a0[$];
  int unsigned   in_a1[$];
  cuckoo_place_t earlier[$];
  cuckoo_place_t after[$];
  string         placed_before[$];
  int unsigned   move_inserts;
  bit            shifted;

  set = cuckoo_new_set(engine, 0, 24);
  sink.ready_percent = ready;
  keys.gap_percent = 0;
  hit_percent = 90;
  start_traffic(KeysMixed);
  /* verilator unroll_disable */
  for (int i = 0; i < 4; i++) begin
    cuckoo_add(set, "B", code, moved);
    require(code == StOk, $sformatf("B prefix %0d gave status %0d", i, code));
    cuckoo_add(set, "D", code, moved);
    require(code == StOk, $sformatf("D prefix %0d gave status %0d", i, code));
  end

  move_inserts = 0;
  /* verilator unroll_disable */
  for (int i = 0; i < 2 * SlotsPerBucket; i++) begin
    cuckoo_snap();
    cuckoo_in_bucket(set, 0, set.a0, "B", in_a0);
    cuckoo_in_bucket(set, 1, set.a1, "D", in_a1);
    movable = {in_a0, in_a1};
    if (shared_free(set) > 0 || movable.size() == 0) begin
      cuckoo_add(set, "A", code, moved);
      require(code == StOk, $sformatf("A prefix %0d gave status %0d", i, code));
      continue;
    end

    // keys on every entry that can move, back to back
    stop_traffic();
    key_list.delete();
    count_prefixes.delete();
    count_keys.delete();
    placed_before.delete();
    /* verilator unroll_disable */
    foreach (movable[m]) begin
      count_prefixes.push_back(cuckoo_live[movable[m]]);
      count_keys.push_back(0);
      cuckoo_where(engine, cuckoo_live[movable[m]].value, earlier);
      placed_before.push_back(place_text(earlier[0]));
    end
    /* verilator unroll_disable */
    for (int r = 0; r < 8; r++) foreach (movable[m]) key_list.push_back(cuckoo_key(cuckoo_live[movable[m]]));
    start_traffic(KeysList);
    run_cycles(40);
    count_on = 1;
    cuckoo_add(set, "A", code, moved);
    count_on = 0;
    run_cycles(100);
    require(code == StOk, $sformatf("A insert with movable entries gave status %0d", code));
    require(moved > 0, "an A insert into full shared buckets moved no entry");

    // every moved entry was hit while it moved
    shifted = 0;
    /* verilator unroll_disable */
    foreach (count_prefixes[m]) begin
      cuckoo_where(engine, count_prefixes[m].value, after);
      require(after.size() == 1, "a movable prefix is not stored exactly once");
      if (place_text(after[0]) == placed_before[m]) continue;
      shifted = 1;
      require(count_keys[m] > 0,
              $sformatf("no key hit the %c prefix 0x%08h while it moved", count_prefixes[m].kind,
                        count_prefixes[m].value[31:0]));
      $display("cuckoo_hot: engine %0d, %c prefix 0x%08h moved from %s to %s under %0d keys",
               engine, count_prefixes[m].kind, count_prefixes[m].value[31:0], placed_before[m],
               place_text(after[0]), count_keys[m]);
    end
    require(shifted, "no movable entry left the shared buckets");
    move_inserts++;
    stop_traffic();
    start_traffic(KeysMixed);
  end
  require(move_inserts > 0,
          "every B and D entry was placed outside the shared buckets, so no insert needed a move");
  $display("cuckoo_hot: engine %0d, %0d inserts needed moves", engine, move_inserts);
endtask

task automatic test_cuckoo_hot();
  /* verilator no_inline_task */
  cuckoo_setup();
  cuckoo_hot_phase(0, 100);
  cuckoo_hot_phase(1, 70);
  cuckoo_summary("cuckoo_hot");
  pass();
endtask

// PARITY ON A WOULD-BE PATH
// The shared buckets hold A entries and the B and D entries that a new A
// prefix would have to move, and the stash is full. Every such entry is
// damaged, the first with a label bit that reads 0 where its label allows.
// The only paths now run through bad entries, so the insert must be refused
// with STASH_FULL and leave both buckets as they were. Keys that read the
// bad buckets stay flagged and every other key stays exact.
task automatic cuckoo_path_phase(input int unsigned engine);
  /* verilator no_inline_task */
  cuckoo_set_t   set;
  int unsigned   movable[$];
  cuckoo_place_t places[$];
  esn_status_e   code;
  int unsigned   moved;
  bit            label_zero_done;
  int unsigned   others[$];
  int unsigned   errors_before;

  cuckoo_setup();
  model.table_error_allowed = 1;
  errors_allowed = 1;
  errors_before = error_results;
  set = cuckoo_new_set(engine, 0, 24);
  cuckoo_fill_shared(set, 2, movable);
  require(movable.size() > 0, "no B or D entry sits in the shared buckets, so no path exists");
  cuckoo_fill_stash(set);

  cuckoo_key_list(4, 200);
  sink.ready_percent = 80;
  keys.gap_percent = 0;
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == errors_before, "res_error before any flip");

  label_zero_done = 0;
  /* verilator unroll_disable */
  foreach (movable[m]) begin
    cuckoo_where(engine, cuckoo_live[movable[m]].value, places);
    require(places.size() == 1, "a movable prefix is not stored exactly once");
    if (!label_zero_done && $countones(places[0].label) == 1) begin
      cuckoo_damage_slot(set, places[0], cuckoo_live[movable[m]].value, 1);
      label_zero_done = 1;
    end else begin
      cuckoo_damage_slot(set, places[0], cuckoo_live[movable[m]].value, 0);
    end
  end
  run_cycles(500);
  require(cuckoo_flagged > 0, "no key was flagged after the flips");
  cuckoo_expect_logged();

  // the insert that would move a bad entry
  cuckoo_add(set, "A", code, moved);
  require(code == StStashFull, $sformatf("A insert with only bad entries to move gave status %0d", code));
  require(moved == 0, "the refused insert moved entries");
  run_cycles(500);

  // a release in the shared buckets, then an A insert into the freed slot
  cuckoo_in_bucket(set, 0, set.a0, "A", others);
  if (others.size() == 0) cuckoo_in_bucket(set, 1, set.a1, "A", others);
  require(others.size() > 0, "no A entry in the shared buckets");
  cuckoo_delete(others[0]);
  run_cycles(300);
  cuckoo_add(set, "A", code, moved);
  require(code == StOk || code == StTableError,
          $sformatf("A insert into a freed slot gave status %0d", code));
  run_cycles(500);
  $display("cuckoo_path: engine %0d, %0d bad entries, label read 0: %0b, %0d flagged, %0d clean",
           engine, cuckoo_damaged.size(), label_zero_done, cuckoo_flagged, cuckoo_clean);
  require(cuckoo_clean > 0, "no key outside the bad buckets was checked");
  cuckoo_watch_on = 0;
  drain();
endtask

task automatic test_cuckoo_path_parity();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  fork
    cuckoo_watch();
  join_none
  cuckoo_path_phase(0);
  cuckoo_path_phase(1);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// LABEL THAT READS 0 IN A FULL BUCKET
// The shared buckets are left holding eight A entries and a ninth A prefix
// sits in the stash, which Z prefixes then fill. An A entry whose label has
// one bit set gets that bit flipped, so its slot reads label 0 with bad
// parity. It is not free: a new A prefix is refused with STASH_FULL and the
// slot is kept. Releasing another A entry of the same bucket must bring the
// stashed A prefix back into the freed slot, never into the bad one, which
// frees a stash entry for a new Z prefix.
task automatic cuckoo_shared_by_a(input cuckoo_set_t set, output int stashed);
  /* verilator no_inline_task */
  esn_status_e   code;
  int unsigned   moved;
  int unsigned   in_a0[$];
  int unsigned   in_a1[$];
  int unsigned   movable[$];
  cuckoo_place_t places[$];

  cuckoo_fill_shared(set, 2, movable);
  /* verilator unroll_disable */
  for (int i = 0; i <= 2 * SlotsPerBucket; i++) begin
    cuckoo_snap();
    cuckoo_in_bucket(set, 0, set.a0, "A", in_a0);
    cuckoo_in_bucket(set, 1, set.a1, "A", in_a1);
    if (in_a0.size() + in_a1.size() == 2 * SlotsPerBucket) break;
    cuckoo_add(set, "A", code, moved);
    require(code == StOk, $sformatf("A prefix gave status %0d", code));
  end
  require(in_a0.size() + in_a1.size() == 2 * SlotsPerBucket, "A entries never filled the shared buckets");

  // the next A prefix has no path and goes to the stash
  cuckoo_add(set, "A", code, moved);
  require(code == StOk, $sformatf("A prefix for the stash gave status %0d", code));
  stashed = cuckoo_live.size() - 1;
  cuckoo_where(set.engine, cuckoo_live[stashed].value, places);
  require(places.size() == 1 && places[0].in_stash, "the ninth A prefix is not in the stash");
  cuckoo_fill_stash(set);
endtask

task automatic test_cuckoo_label_zero();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  cuckoo_set_t   set;
  int            stashed;
  int unsigned   shared[$];
  int unsigned   in_a1[$];
  int            victim;
  int            neighbour;
  cuckoo_place_t places[$];
  cuckoo_place_t victim_place;
  cuckoo_prefix_t back;
  esn_status_e   code;
  int unsigned   moved;

  fork
    cuckoo_watch();
  join_none
  cuckoo_setup();
  model.table_error_allowed = 1;
  errors_allowed = 1;
  set = cuckoo_new_set(pick(NumEngines), 0, 24);
  cuckoo_shared_by_a(set, stashed);
  back = cuckoo_live[stashed];

  // a bucket of the pair with a one-bit label and a neighbour
  cuckoo_snap();
  cuckoo_in_bucket(set, 0, set.a0, "A", shared);
  cuckoo_in_bucket(set, 1, set.a1, "A", in_a1);
  shared = {shared, in_a1};
  victim = -1;
  /* verilator unroll_disable */
  foreach (shared[i]) begin
    cuckoo_where(set.engine, cuckoo_live[shared[i]].value, places);
    if (victim < 0 && $countones(places[0].label) == 1) begin
      victim = shared[i];
      victim_place = places[0];
    end
  end
  require(victim >= 0, "no A entry in the shared buckets has a one-bit label");
  neighbour = -1;
  /* verilator unroll_disable */
  foreach (shared[i]) begin
    cuckoo_where(set.engine, cuckoo_live[shared[i]].value, places);
    if (shared[i] != victim && places[0].table_index == victim_place.table_index &&
        places[0].bucket == victim_place.bucket)
      neighbour = shared[i];
  end
  require(neighbour >= 0, "the bad entry has no neighbour in its bucket");

  cuckoo_key_list(4, 200);
  sink.ready_percent = 85;
  keys.gap_percent = 0;
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");
  cuckoo_damage_slot(set, victim_place, cuckoo_live[victim].value, 1);
  run_cycles(500);
  require(cuckoo_flagged > 0, "no key was flagged after the flip");
  cuckoo_expect_logged();

  // an insert into that bucket finds no free slot
  cuckoo_add(set, "A", code, moved);
  require(code == StStashFull, $sformatf("A insert with a label-0 bad slot gave status %0d", code));
  cuckoo_add(set, "Z", code, moved);
  require(code == StStashFull, $sformatf("Z insert with a full stash gave status %0d", code));
  run_cycles(300);

  // release the neighbour: the stashed A prefix comes back into its slot
  cuckoo_delete(cuckoo_live_index(set.engine, cuckoo_live[neighbour].value));
  cuckoo_where(set.engine, back.value, places);
  require(places.size() == 1 && !places[0].in_stash,
          "the stashed A prefix did not move back into the freed bucket slot");
  require(places[0].table_index == victim_place.table_index && places[0].bucket == victim_place.bucket &&
          places[0].slot != victim_place.slot, "the stashed A prefix went elsewhere than the freed slot");
  $display("cuckoo_label_zero: stashed prefix moved back to %s", place_text(places[0]));
  run_cycles(300);

  // the stash entry it left is free for a collision
  cuckoo_add(set, "Z", code, moved);
  require(code == StOk || code == StTableError,
          $sformatf("Z insert after the stash entry was freed gave status %0d", code));
  run_cycles(500);
  $display("cuckoo_label_zero: engine %0d, %0d flagged, %0d clean", set.engine, cuckoo_flagged,
           cuckoo_clean);
  require(cuckoo_clean > 0, "no key outside the bad bucket was checked");
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// BAD STASH ENTRY LEFT IN PLACE
// As above, but the stashed A prefix gets a flipped prefix bit. Releasing
// an A entry of the shared buckets must leave the bad stash entry where it
// is, so every key stays flagged and the freed slot stays free.
task automatic test_cuckoo_stash_skip();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  cuckoo_set_t    set;
  int             stashed;
  int unsigned    shared[$];
  cuckoo_place_t  places[$];
  cuckoo_place_t  freed;
  cuckoo_damage_t damage;
  esn_status_e    code;
  int unsigned    moved;
  int unsigned    entry_bit;

  fork
    cuckoo_watch();
  join_none
  cuckoo_setup();
  model.table_error_allowed = 1;
  errors_allowed = 1;
  set = cuckoo_new_set(pick(NumEngines), 0, 24);
  cuckoo_shared_by_a(set, stashed);
  cuckoo_where(set.engine, cuckoo_live[stashed].value, places);

  cuckoo_key_list(4, 100);
  sink.ready_percent = 85;
  keys.gap_percent = 0;
  start_traffic(KeysList);
  run_cycles(300);
  require(error_results == 0, "res_error before any flip");

  damage.engine = set.engine;
  damage.place = places[0];
  damage.value = cuckoo_live[stashed].value;
  entry_bit = LabelW + 1 + Ipv4W - set.length + $urandom_range(set.length - 1, 0);
  cuckoo_bad_stash = 1;
  cuckoo_watch_on = 1;
  cuckoo_watch_since = cycle;
  cuckoo_flip_stash(set.engine, places[0].slot, entry_bit);
  cuckoo_snap();
  damage.image = stash_slot(set.engine, places[0].slot);
  cuckoo_damaged.push_back(damage);
  run_cycles(500);
  require(cuckoo_flagged > 0, "no key was flagged after the flip");
  cuckoo_expect_logged();

  // release an A entry of the shared buckets
  cuckoo_snap();
  cuckoo_in_bucket(set, 0, set.a0, "A", shared);
  require(shared.size() > 0, "no A entry in bucket a0");
  cuckoo_where(set.engine, cuckoo_live[shared[0]].value, places);
  freed = places[0];
  cuckoo_delete(shared[0]);
  require(slot_free(cuckoo_slot(set.engine, freed.table_index, freed.bucket, freed.slot)),
          "a slot was filled from a stash entry with bad parity");
  run_cycles(500);

  // the freed slot takes a new A prefix, the bad stash entry stays
  cuckoo_add(set, "A", code, moved);
  require(code == StOk || code == StTableError,
          $sformatf("A insert into the freed slot gave status %0d", code));
  run_cycles(500);
  $display("cuckoo_stash_skip: engine %0d stash entry %0d, %0d flagged", set.engine,
           damage.place.slot, cuckoo_flagged);
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// A REJECTED INSERT CHANGES NOTHING
// With the shared buckets and the stash full, new prefixes that have no
// path are refused by insert and by modify, also next to a DIP prefix that
// would have fitted. The same sweep of keys before and after the refusals
// must give the same results, and both engines' buckets and stashes must be
// unchanged.
logic [RuleW+ActionW+1:0] cuckoo_record[$];
bit                       cuckoo_recording;

always @(posedge clk) begin
  if (rst_n && cuckoo_recording && res_valid && res_ready)
    cuckoo_record.push_back({res_hit, res_rule, res_action, res_error});
end

task automatic cuckoo_sweep(input esn_key_t sweep[$], output logic [RuleW+ActionW+1:0] results[$]);
  /* verilator no_inline_task */
  drain();
  cuckoo_record.delete();
  cuckoo_recording = 1;
  key_list = sweep;
  sink.ready_percent = 80;
  start_traffic(KeysList, sweep.size());
  wait_keys_sent();
  drain();
  cuckoo_recording = 0;
  results = cuckoo_record;
  require(results.size() == sweep.size(),
          $sformatf("sweep of %0d keys gave %0d results", sweep.size(), results.size()));
endtask

task automatic test_cuckoo_reject();
  /* verilator no_inline_task */
  cuckoo_set_t              set;
  cuckoo_set_t              other;
  int unsigned              movable[$];
  cuckoo_prefix_t           refused[$];
  cuckoo_prefix_t           p;
  cuckoo_prefix_t           fits;
  esn_key_t                 sweep[$];
  logic [RuleW+ActionW+1:0] first[$];
  logic [RuleW+ActionW+1:0] second[$];
  logic [CuckooRowW-1:0]    buckets_before[NumEngines][CuckooTables][NumBuckets];
  logic [CuckooStashW-1:0]  stash_before[NumEngines][StashDepth];
  esn_spec_t                s;
  esn_status_e              code;
  int unsigned              moved;
  int unsigned              target;

  cuckoo_setup();
  set = cuckoo_new_set(0, 0, 24);
  other = cuckoo_new_set(1, 0, 20);
  sink.ready_percent = 80;
  keys.gap_percent = 0;
  hit_percent = 80;
  start_traffic(KeysMixed);
  cuckoo_fill_shared(set, 2, movable);
  cuckoo_fill_stash(set);
  /* verilator unroll_disable */
  for (int i = 0; i < 4; i++) begin
    cuckoo_add(other, "A", code, moved);
    require(code == StOk, $sformatf("DIP prefix gave status %0d", code));
  end

  // the refused prefixes: Z prefixes have no path while the stash is full
  /* verilator unroll_disable */
  for (int i = 0; i < 3; i++) refused.push_back(cuckoo_fresh(set, "Z"));
  fits = cuckoo_fresh(other, "A");

  // sweep: every live prefix, the refused ones, random keys
  cuckoo_key_list(3, 0);
  sweep = key_list;
  /* verilator unroll_disable */
  foreach (refused[i]) repeat (3) sweep.push_back(cuckoo_key(refused[i]));
  repeat (3) sweep.push_back(cuckoo_key(fits));
  repeat (60) sweep.push_back(random_ipv4_key());
  cuckoo_sweep(sweep, first);
  cuckoo_snap();
  buckets_before = cuckoo_bucket;
  stash_before = cuckoo_stash;

  // refusals under traffic
  start_traffic(KeysMixed);
  run_cycles(200);
  cuckoo_cmd(make_cmd(OpInsert, refused[0].rule, 16'd40000, action_of(refused[0].rule),
                      prefix_spec(refused[0])), code, moved);
  require(code == StStashFull, $sformatf("insert of a Z prefix gave status %0d", code));
  s = prefix_spec(refused[1]);
  s.dip_mask = ipv4_mask(fits.length);
  s.dip_value = fits.value;
  cuckoo_cmd(make_cmd(OpInsert, refused[1].rule, 16'd40001, action_of(refused[1].rule), s), code,
             moved);
  require(code == StStashFull, $sformatf("insert of a Z prefix with a DIP prefix that fits gave status %0d", code));
  target = cuckoo_live[movable.size() > 0 ? movable[0] : 0].rule;
  cuckoo_cmd(make_cmd(OpModify, target, 16'd40002, $urandom, prefix_spec(refused[2])), code, moved);
  require(code == StStashFull, $sformatf("modify to a Z prefix gave status %0d", code));
  run_cycles(200);

  cuckoo_snap();
  /* verilator unroll_disable */
  for (int e = 0; e < NumEngines; e++) begin
    for (int index = 0; index < CuckooTables * NumBuckets; index++)
      require(cuckoo_bucket[e][index/NumBuckets][index%NumBuckets] ==
              buckets_before[e][index/NumBuckets][index%NumBuckets],
              $sformatf("engine %0d group %0d table %0d bucket %0d changed under refused commands",
                        e, index / NumBuckets / 2, index / NumBuckets % 2, index % NumBuckets));
    /* verilator unroll_disable */
    for (int entry = 0; entry < StashDepth; entry++)
      require(cuckoo_stash[e][entry] == stash_before[e][entry],
              $sformatf("engine %0d stash entry %0d changed under refused commands", e, entry));
  end

  cuckoo_sweep(sweep, second);
  /* verilator unroll_disable */
  foreach (first[i])
    if (first[i] != second[i])
      fail($sformatf("sweep key %0d %s gave hit %0b rule %0d action 0x%08h error %0b before the refusals and hit %0b rule %0d action 0x%08h error %0b after",
                     i, key_text(sweep[i]), first[i][RuleW+ActionW+1], first[i][RuleW+ActionW:ActionW+1],
                     first[i][ActionW:1], first[i][0], second[i][RuleW+ActionW+1],
                     second[i][RuleW+ActionW:ActionW+1], second[i][ActionW:1], second[i][0]));

  // later commands still work: the DIP prefix alone, and a path insert
  p = fits;
  cuckoo_cmd(make_cmd(OpInsert, p.rule, 16'd40003, action_of(p.rule), prefix_spec(p)), code, moved);
  require(code == StOk, $sformatf("insert of the DIP prefix alone gave status %0d", code));
  cuckoo_live.push_back(p);
  if (movable.size() > 0) begin
    cuckoo_add(set, "A", code, moved);
    require(code == StOk, $sformatf("A insert with a path gave status %0d", code));
  end
  run_cycles(300);
  cuckoo_summary("cuckoo_reject");
  pass();
endtask

// UPDATE TIMES WITH PREFIX MOVES
// A timed command, filed by whether any entry changed place.
task automatic cuckoo_timed_cmd(input esn_cmd_t c, inout duration_t plain, inout duration_t moving,
                                output esn_status_e code);
  /* verilator no_inline_task */
  int unsigned moved;
  cuckoo_cmd(c, code, moved);
  if (code != StOk) return;
  if (moved > 0) begin
    moving.count++;
    moving.total += last_duration;
    if (last_duration > moving.worst) moving.worst = last_duration;
  end else begin
    plain.count++;
    plain.total += last_duration;
    if (last_duration > plain.worst) plain.worst = last_duration;
  end
endtask

// Inserts in descending priority, so each finds a free column in place: two
// B and two D prefixes, then A prefixes until two inserts have moved entries,
// then a modify of the last one at its own priority to a prefix that shares
// a bucket with them. Only inserts into full shared buckets and the modify
// are timed.
task automatic cuckoo_timed_inserts(input int unsigned first_rule, input logic [PrioW-1:0] first_prio,
                                    inout duration_t plain, inout duration_t moving);
  /* verilator no_inline_task */
  cuckoo_set_t      set;
  cuckoo_prefix_t   p;
  esn_status_e      code;
  byte              kind;
  logic [PrioW-1:0] prio;
  logic [PrioW-1:0] last_prio;
  int unsigned      moving_before;
  int unsigned      moved;

  set = cuckoo_new_set(0, 0, 24);
  prio = first_prio;
  last_prio = prio;
  moving_before = moving.count;
  cuckoo_next_rule = first_rule;
  /* verilator unroll_disable */
  for (int i = 0; i < 4 + 2 * SlotsPerBucket && moving.count < moving_before + 2; i++) begin
    kind = (i >= 4) ? "A" : (i % 2 == 0) ? "B" : "D";
    p = cuckoo_fresh(set, kind);
    cuckoo_snap();
    if (kind != "A" || shared_free(set) > 0) begin
      // fillers run without keys and are not timed, to keep the test short
      stop_traffic();
      cuckoo_cmd(make_cmd(OpInsert, p.rule, prio, action_of(p.rule), prefix_spec(p)), code, moved);
      start_traffic(KeysMixed);
      run_cycles(100);
    end else begin
      cuckoo_timed_cmd(make_cmd(OpInsert, p.rule, prio, action_of(p.rule), prefix_spec(p)), plain,
                       moving, code);
    end
    if (code == StOk) begin
      cuckoo_live.push_back(p);
      last_prio = prio;
    end
    prio -= 10;
  end
  require(cuckoo_live.size() > 0, "no crowded insert completed");
  p = cuckoo_live[cuckoo_live.size() - 1];
  p.value = cuckoo_find(0, 24, set.a0, set.c1, cuckoo_used);
  cuckoo_used.push_back(p.value);
  cuckoo_timed_cmd(make_cmd(OpModify, p.rule, last_prio, $urandom, prefix_spec(p)), plain, moving,
                   code);
endtask

// PAIRS BUILT BUCKET BY BUCKET
// A new prefix goes to the bucket of its pair with more free slots, table 0
// on a tie (architecture document, Prefix engines). So a prefix whose other
// bucket is full lands in the bucket wanted, and eight prefixes on one pair
// fill both buckets, after which the four in one of them can be deleted.
function automatic void cuckoo_pick_buckets(input int unsigned count, inout int unsigned taken[$],
                                            output int unsigned picks[$]);
  /* verilator no_inline_task */
  int unsigned b;
  bit          seen;
  picks.delete();
  while (picks.size() < count) begin
    b = pick(NumBuckets);
    seen = 0;
    /* verilator unroll_disable */
    foreach (taken[i]) if (taken[i] == b) seen = 1;
    if (seen) continue;
    taken.push_back(b);
    picks.push_back(b);
  end
endfunction

function automatic cuckoo_prefix_t cuckoo_fresh_on(input cuckoo_set_t set, input int unsigned bucket0,
                                                   input int unsigned bucket1);
  /* verilator no_inline_task */
  cuckoo_prefix_t p;
  p.engine = set.engine;
  p.ipv6 = set.ipv6;
  p.length = set.length;
  p.kind = "C";
  p.value = cuckoo_find(set.ipv6, set.length, bucket0, bucket1, cuckoo_used);
  cuckoo_used.push_back(p.value);
  p.rule = cuckoo_next_rule;
  cuckoo_next_rule = (cuckoo_next_rule + 1) % NumRules;
  return p;
endfunction

// Inserts a prefix on (bucket0, bucket1); with want_table 0 or 1 it must sit
// in that table's bucket afterwards.
task automatic cuckoo_add_on(input cuckoo_set_t set, input int unsigned bucket0,
                             input int unsigned bucket1, input int want_table);
  /* verilator no_inline_task */
  cuckoo_prefix_t p;
  cuckoo_place_t  places[$];
  esn_status_e    code;
  int unsigned    moved;
  p = cuckoo_fresh_on(set, bucket0, bucket1);
  cuckoo_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)), code, moved);
  require(code == StOk, $sformatf("prefix on buckets %0d and %0d gave status %0d", bucket0, bucket1, code));
  cuckoo_live.push_back(p);
  if (want_table < 0) return;
  cuckoo_where(set.engine, p.value, places);
  require(places.size() == 1 && !places[0].in_stash && int'(places[0].table_index % 2) == want_table,
          $sformatf("prefix on buckets %0d and %0d did not land in table %0d: %s", bucket0, bucket1,
                    want_table, (places.size() > 0) ? place_text(places[0]) : "nowhere"));
endtask

// Fills the bucket of table keep_table and leaves the other bucket of the
// pair empty.
task automatic cuckoo_fill_one(input cuckoo_set_t set, input int unsigned bucket0,
                               input int unsigned bucket1, input int unsigned keep_table);
  /* verilator no_inline_task */
  int unsigned found[$];
  /* verilator unroll_disable */
  for (int i = 0; i < 2 * SlotsPerBucket; i++) cuckoo_add_on(set, bucket0, bucket1, -1);
  cuckoo_snap();
  cuckoo_in_bucket(set, 1 - keep_table, (keep_table == 0) ? bucket1 : bucket0, "C", found);
  require(found.size() == SlotsPerBucket,
          $sformatf("eight prefixes on one pair left %0d in the bucket to empty", found.size()));
  found.sort();
  /* verilator unroll_disable */
  for (int i = found.size() - 1; i >= 0; i--) cuckoo_delete(found[i]);
  cuckoo_snap();
  require(bucket_free_slots(set.engine, 2 * cuckoo_set_group(set) + 1 - keep_table,
                            (keep_table == 0) ? bucket1 : bucket0) == SlotsPerBucket,
          "the emptied bucket has a slot in use");
endtask

// PATHS OF TWO OR MORE MOVES
// Buckets n0, n1, ... nL alternate between table 0 and table 1, and the
// entries in ni have their other bucket in ni+1. Only nL has free slots,
// and x1, the new prefix's table-1 bucket, holds entries whose other bucket
// is n0. The new prefix on (n0, x1) then needs a path of L moves, found
// after 2 + L bucket reads. Keys on every entry of the chain run back to
// back while the insert moves them, and each entry that moved must have
// been hit meanwhile.
task automatic cuckoo_chain_phase(input int unsigned engine, input bit ipv6,
                                  input int unsigned length, input int unsigned moves);
  /* verilator no_inline_task */
  cuckoo_set_t    set;
  int unsigned    taken0[$];
  int unsigned    taken1[$];
  int unsigned    picks0[$];
  int unsigned    picks1[$];
  int unsigned    node[$];
  int unsigned    x1;
  int unsigned    link0;
  int unsigned    link1;
  int unsigned    chain[$];
  int unsigned    found[$];
  cuckoo_prefix_t p;
  cuckoo_place_t  earlier[$];
  cuckoo_place_t  after[$];
  string          placed_before[$];
  string          why;
  int unsigned    lands;
  int unsigned    moved;
  int unsigned    shifted;
  esn_status_e    code;

  set = cuckoo_new_set(engine, ipv6, length);
  cuckoo_pick_buckets(moves / 2 + 1, taken0, picks0);
  cuckoo_pick_buckets((moves + 1) / 2 + 1, taken1, picks1);
  x1 = picks1.pop_back();
  /* verilator unroll_disable */
  for (int i = 0; i <= moves; i++) node.push_back((i % 2 == 0) ? picks0[i/2] : picks1[i/2]);

  // from the free end back to n0
  /* verilator unroll_disable */
  for (int i = moves - 1; i >= 0; i--) begin
    link0 = (i % 2 == 0) ? node[i] : node[i+1];
    link1 = (i % 2 == 0) ? node[i+1] : node[i];
    if (i == moves - 1) cuckoo_fill_one(set, link0, link1, i % 2);
    else repeat (SlotsPerBucket) cuckoo_add_on(set, link0, link1, i % 2);
  end
  repeat (SlotsPerBucket) cuckoo_add_on(set, node[0], x1, 1);

  // the placement rule must find exactly this path
  p = cuckoo_fresh_on(set, node[0], x1);
  cuckoo_snap();
  require(cuckoo_place_rule(engine, ipv6, length, p.value, why, lands) == PlaceMust &&
          cuckoo_found_level == int'(moves) && cuckoo_search_reads <= CuckooSearchLimit,
          $sformatf("the chain of %0d buckets gives: %s", moves + 1, why));

  // keys on every chain entry, back to back
  stop_traffic();
  key_list.delete();
  count_prefixes.delete();
  count_keys.delete();
  placed_before.delete();
  /* verilator unroll_disable */
  for (int i = 0; i < moves; i++) begin
    cuckoo_in_bucket(set, i % 2, node[i], "C", found);
    require(found.size() == SlotsPerBucket, $sformatf("chain bucket %0d holds %0d entries", i, found.size()));
    chain = {chain, found};
  end
  /* verilator unroll_disable */
  foreach (chain[m]) begin
    count_prefixes.push_back(cuckoo_live[chain[m]]);
    count_keys.push_back(0);
    cuckoo_where(engine, cuckoo_live[chain[m]].value, earlier);
    placed_before.push_back(place_text(earlier[0]));
  end
  /* verilator unroll_disable */
  for (int r = 0; r < 6; r++) foreach (chain[m]) key_list.push_back(cuckoo_key(cuckoo_live[chain[m]]));
  start_traffic(KeysList);
  run_cycles(40);
  count_on = 1;
  cuckoo_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)), code, moved);
  count_on = 0;
  require(code == StOk, $sformatf("insert needing %0d moves gave status %0d", moves, code));
  cuckoo_live.push_back(p);
  require(moved == moves, $sformatf("insert needing %0d moves moved %0d entries", moves, moved));

  // one entry left each chain bucket for the next, and keys hit it meanwhile
  shifted = 0;
  /* verilator unroll_disable */
  foreach (count_prefixes[m]) begin
    cuckoo_where(engine, count_prefixes[m].value, after);
    require(after.size() == 1, "a chain prefix is not stored exactly once");
    if (place_text(after[0]) == placed_before[m]) continue;
    shifted++;
    require(count_keys[m] > 0, $sformatf("no key hit the prefix 0x%032h while it moved",
                                         count_prefixes[m].value));
    $display("%s: engine %0d prefix 0x%032h moved from %s to %s under %0d keys", test_name, engine,
             count_prefixes[m].value, placed_before[m], place_text(after[0]), count_keys[m]);
  end
  require(shifted == moves, $sformatf("%0d chain entries changed place, expected %0d", shifted, moves));
  run_cycles(200);
  stop_traffic();
  start_traffic(KeysMixed);
endtask

task automatic test_cuckoo_chain();
  /* verilator no_inline_task */
  int unsigned moves;
  cuckoo_setup();
  sink.ready_percent = 100;
  keys.gap_percent = 0;
  hit_percent = 80;
  start_traffic(KeysMixed);
  moves = plusarg_or("moves", 3 + pick(4));
  cuckoo_chain_phase(0, 0, 24, moves);
  cuckoo_chain_phase(1, 1, 64, 3 + pick(3));

  // the shortest chain, in a group of its own
  cuckoo_chain_phase(0, 0, 20, 2);
  cuckoo_summary("cuckoo_chain");
  pass();
endtask

// SEARCH BOUND
// x0 holds four entries whose other buckets y0 to y3 are distinct, and x1
// four entries whose other bucket is x0. Each y holds four entries whose
// other buckets are four of sixteen buckets z, each z four entries whose
// other bucket is w, and w four entries whose other bucket h0 is empty. A
// new prefix on (x0, x1) has a path of four moves through a z and w, but a
// breadth-first search reads the four y and twelve z first, so it stops at
// 16 reads with no path and the prefix goes to the stash.
task automatic test_cuckoo_bound();
  /* verilator no_inline_task */
  cuckoo_set_t    set;
  int unsigned    taken0[$];
  int unsigned    taken1[$];
  int unsigned    t0[$];
  int unsigned    t1[$];
  int unsigned    engine;
  cuckoo_prefix_t p;
  cuckoo_place_t  places[$];
  string          why;
  int unsigned    lands;
  int unsigned    moved;
  esn_status_e    code;

  // the 101 commands that build the tree run without keys, to keep the test
  // short; keys run from the last insert on
  cuckoo_setup();
  sink.ready_percent = 90;
  keys.gap_percent = 0;
  engine = plusarg_or("engine", pick(NumEngines));
  set = cuckoo_new_set(engine, 0, 24);
  cuckoo_pick_buckets(18, taken0, t0);  // x0, h0, z0 to z15
  cuckoo_pick_buckets(6, taken1, t1);  // x1, y0 to y3, w

  cuckoo_fill_one(set, t0[1], t1[5], 1);
  /* verilator unroll_disable */
  for (int z = 0; z < 16; z++) repeat (SlotsPerBucket) cuckoo_add_on(set, t0[2+z], t1[5], 0);
  /* verilator unroll_disable */
  for (int y = 0; y < 4; y++)
    for (int k = 0; k < SlotsPerBucket; k++) cuckoo_add_on(set, t0[2+4*y+k], t1[1+y], 1);
  /* verilator unroll_disable */
  for (int y = 0; y < 4; y++) cuckoo_add_on(set, t0[0], t1[1+y], 0);
  repeat (SlotsPerBucket) cuckoo_add_on(set, t0[0], t1[0], 1);
  require(stash_free_entries(engine) == StashDepth, "a prefix went to the stash while the tree was built");

  p = cuckoo_fresh_on(set, t0[0], t1[0]);
  cuckoo_snap();
  void'(cuckoo_place_rule(engine, 0, 24, p.value, why, lands));
  require(cuckoo_found_level == 4 && cuckoo_search_reads > CuckooSearchLimit + 2,
          $sformatf("the tree gives: %s", why));
  $display("%s: engine %0d, unbounded search finds %0d moves after %0d bucket reads", test_name,
           engine, cuckoo_found_level, cuckoo_search_reads);
  cuckoo_key_list(1, 40);
  repeat (20) key_list.push_back(cuckoo_key(p));
  start_traffic(KeysList);
  run_cycles(200);
  cuckoo_cmd(make_cmd(OpInsert, p.rule, next_prio(), action_of(p.rule), prefix_spec(p)), code, moved);
  require(code == StOk, $sformatf("insert that reaches the search bound gave status %0d", code));
  cuckoo_live.push_back(p);
  require(moved == 0, $sformatf("insert that reaches the search bound moved %0d entries", moved));
  cuckoo_where(engine, p.value, places);
  require(places.size() == 1 && places[0].in_stash && places[0].slot == 0,
          $sformatf("the prefix beyond the search bound is at %s, not in stash entry 0",
                    (places.size() > 0) ? place_text(places[0]) : "nowhere"));
  run_cycles(500);
  cuckoo_summary("cuckoo_bound");
  pass();
endtask

// TEST DISPATCH
task automatic run_cuckoo_test(input string name, output bit found);
  found = 1;
  case (name)
    "cuckoo_crowd": `ESN_RUN_TEST(test_cuckoo_crowd)
    "cuckoo_hot": `ESN_RUN_TEST(test_cuckoo_hot)
    "cuckoo_path_parity": `ESN_RUN_TEST(test_cuckoo_path_parity)
    "cuckoo_label_zero": `ESN_RUN_TEST(test_cuckoo_label_zero)
    "cuckoo_stash_skip": `ESN_RUN_TEST(test_cuckoo_stash_skip)
    "cuckoo_reject": `ESN_RUN_TEST(test_cuckoo_reject)
    "cuckoo_chain": `ESN_RUN_TEST(test_cuckoo_chain)
    "cuckoo_move_flip": `ESN_RUN_TEST(test_cuckoo_move_flip)
    "cuckoo_bound": `ESN_RUN_TEST(test_cuckoo_bound)
    default: found = 0;
  endcase
endtask
