// Operand, response and entry types shared by a prefix engine and its manager.
package esn_pfx_pkg;
  import esn_pkg::*;

  // SIZES
  localparam int unsigned NumTables = NumGroups * 2;
  localparam int unsigned NumEntries = NumTables * SlotsPerBucket;  // bucket slots seen by one scan
  localparam int unsigned SlotW = $clog2(SlotsPerBucket);
  localparam int unsigned StashW = $clog2(StashDepth);
  localparam int unsigned GroupCountW = 9;

  // ENTRIES
  typedef struct packed {
    logic [AddrW-1:0]  prefix;
    logic [LabelW-1:0] label;
    logic              parity;  // even over the slot
  } esn_pfx_slot_t;

  localparam int unsigned BucketRowW = SlotsPerBucket * $bits(esn_pfx_slot_t);  // 552

  typedef esn_pfx_slot_t [SlotsPerBucket-1:0] esn_pfx_row_t;

  typedef struct packed {
    logic [GroupW-1:0] group;
    logic [AddrW-1:0]  prefix;
    logic [LabelW-1:0] label;
    logic              parity;  // even over the entry
  } esn_pfx_stash_t;

  // LABEL TABLE
  // A bucket location has entry 0, and a stash location has table, bucket
  // and slot 0, so a rebuilt entry is comparable bit for bit.
  typedef struct packed {
    logic [RefCountW-1:0] count;
    logic                 in_stash;
    logic [GroupW-1:0]    group;
    logic                 table_sel;
    logic [BucketW-1:0]   bucket;
    logic [SlotW-1:0]     slot;
    logic [StashW-1:0]    entry;
    logic                 parity;     // even over the entry
  } esn_pfx_label_t;

  typedef struct packed {
    logic               valid;
    logic               ipv6;
    logic [PfxLenW-1:0] length;
  } esn_pfx_group_t;

  // MANAGER TO ENGINE
  // The group table is driven all the time, and the engine copies it a cycle
  // later. The op operands only have to hold while an op slot is between
  // stage 0 and the end of stage 2.
  typedef struct packed {
    esn_pfx_group_t [NumGroups-1:0] group_cfg;
    logic                           ipv6;        // probe and scan
    logic [PfxLenW-1:0]             length;      // scan
    logic [AddrW-1:0]               prefix;      // probe and scan
    logic [GroupW-1:0]              group;       // probe, read and write
    logic                           table_sel;   // write
    logic                           stash;       // write goes to the stash
    logic [StashW-1:0]              entry;       // stash entry of a write
    esn_pfx_row_t                   row;         // bucket write data, taken verbatim
    esn_pfx_stash_t                 stash_data;  // stash write data, taken verbatim
  } esn_pfx_req_t;

  // ENGINE TO MANAGER
  typedef struct packed {
    logic                              valid;
    esn_uop_e                          uop;
    logic                              error;        // any parity error the op read
    logic [NumGroups-1:0]              group_hit;    // probe
    logic [NumGroups-1:0][LabelW-1:0]  group_label;  // probe
    logic [NumGroups-1:0]              probe_hit;    // probe, the cycle after its response
    logic [NumGroups-1:0][LabelW-1:0]  probe_label;  // probe, the cycle after its response
    logic [1:0][BucketW-1:0]           bucket;       // probe and read, chosen group
    esn_pfx_row_t [1:0]                row;          // probe and read, chosen group
    logic [NumEntries-1:0][LabelW-1:0] entry_label;  // scan, {group, table, slot}
    logic [NumEntries-1:0]             entry_cover;  // scan
    logic [NumEntries-1:0]             entry_error;  // scan
    logic [StashDepth-1:0][LabelW-1:0] stash_label;  // scan
    logic [StashDepth-1:0]             stash_cover;  // scan
    logic [StashDepth-1:0]             stash_error;  // scan
    esn_pfx_stash_t [StashDepth-1:0]   stash;        // always, as stored
  } esn_pfx_rsp_t;

  // BUCKET HASHES
  // Output bit j of a hash is the parity of the address bits selected by
  // row j. Hash 0 folds the address modulo 5, so any five adjacent bits land
  // on five different outputs. Hash 1 has two or three outputs per bit, is
  // full rank on any five adjacent bits, and together with hash 0 is full
  // rank on any ten, so prefixes that share a bucket in one table are spread
  // in the other.
  localparam logic [BucketW-1:0][AddrW-1:0] HashRows0 = {
    128'h10842108421084210842108421084210,
    128'h08421084210842108421084210842108,
    128'h84210842108421084210842108421084,
    128'h42108421084210842108421084210842,
    128'h21084210842108421084210842108421
  };

  localparam logic [BucketW-1:0][AddrW-1:0] HashRows1 = {
    128'h6750ba44a977f5c8fa1d3e8614278770,
    128'h0ee1150e4a1214254c2848598f2b2163,
    128'hc88b25f0910d485847a65b1a2911f8c8,
    128'h4d0ea21b30a122848f1684f6babc322f,
    128'hb0cd4432169853d7a16a23887144c48e
  };

  function automatic logic [BucketW-1:0] pfx_hash(input logic [AddrW-1:0] value,
                                                  input logic table_sel);
    logic [BucketW-1:0] bucket;
    for (int bit_index = 0; bit_index < BucketW; bit_index++) begin
      bucket[bit_index] = table_sel ? ^(value & HashRows1[bit_index])
                                    : ^(value & HashRows0[bit_index]);
    end
    return bucket;
  endfunction

  function automatic logic [BucketW-1:0] pfx_hash0(input logic [AddrW-1:0] value);
    return pfx_hash(value, 1'b0);
  endfunction

  function automatic logic [BucketW-1:0] pfx_hash1(input logic [AddrW-1:0] value);
    return pfx_hash(value, 1'b1);
  endfunction

  // PREFIX MASK
  // IPv4 prefixes sit in the low 32 bits, so their mask never reaches bit 32.
  function automatic logic [AddrW-1:0] pfx_mask(input logic ipv6, input logic [PfxLenW-1:0] length);
    logic [AddrW-1:0] mask;
    for (int bit_index = 0; bit_index < AddrW; bit_index++) begin
      if (ipv6) begin
        mask[bit_index] = (32'(length) + 32'(bit_index) >= 32'(AddrW));
      end else begin
        mask[bit_index] = (bit_index < Ipv4W) && (32'(length) + 32'(bit_index) >= 32'(Ipv4W));
      end
    end
    return mask;
  endfunction

  // PARITY
  // A stash entry's parity also covers its group, so an entry moving between
  // the stash and a bucket carries its stored parity with the group bits
  // folded in or out.
  function automatic logic slot_parity(input logic [AddrW-1:0] prefix,
                                       input logic [LabelW-1:0] label);
    return ^{prefix, label};
  endfunction

  function automatic logic stash_parity(input logic [GroupW-1:0] group,
                                        input logic [AddrW-1:0] prefix,
                                        input logic [LabelW-1:0] label);
    return ^{group, prefix, label};
  endfunction

  function automatic esn_pfx_slot_t slot_of_stash(input esn_pfx_stash_t entry);
    return '{prefix: entry.prefix, label: entry.label, parity: entry.parity ^ (^entry.group)};
  endfunction

  // ENTRY BUILDERS
  function automatic esn_pfx_label_t label_with_parity(input esn_pfx_label_t entry);
    esn_pfx_label_t result;
    result = entry;
    result.parity = ^entry[$bits(esn_pfx_label_t)-1:1];
    return result;
  endfunction

  function automatic esn_pfx_label_t label_entry(
      input logic [RefCountW-1:0] count, input logic in_stash, input logic [GroupW-1:0] group,
      input logic table_sel, input logic [BucketW-1:0] bucket, input logic [SlotW-1:0] slot,
      input logic [StashW-1:0] entry);
    return label_with_parity('{
        count: count,
        in_stash: in_stash,
        group: group,
        table_sel: in_stash ? 1'b0 : table_sel,
        bucket: in_stash ? '0 : bucket,
        slot: in_stash ? '0 : slot,
        entry: in_stash ? entry : '0,
        parity: 1'b0
    });
  endfunction

  // A location change flips the parity bit by the parity of the bits it
  // changes, so an entry that read bad stays bad for a later rebuild.
  function automatic esn_pfx_label_t label_moved(
      input esn_pfx_label_t stored, input logic [GroupW-1:0] group, input logic table_sel,
      input logic [BucketW-1:0] bucket, input logic [SlotW-1:0] slot);
    esn_pfx_label_t result;
    result = label_entry(stored.count, 1'b0, group, table_sel, bucket, slot, '0);
    result.parity = stored.parity ^ (^(stored[$bits(esn_pfx_label_t)-1:1] ^ result[$bits(esn_pfx_label_t)-1:1]));
    return result;
  endfunction

  function automatic logic one_bit_apart(input esn_pfx_label_t first,
                                         input esn_pfx_label_t second);
    logic [$bits(esn_pfx_label_t)-1:0] diff;
    diff = first ^ second;
    return (diff != '0) && ((diff & (diff - 1'b1)) == '0);
  endfunction

  // A free slot (label 0, good parity) is written as zeros. A slot with bad
  // parity is carried as read.
  function automatic esn_pfx_row_t row_cleaned(input esn_pfx_row_t row);
    esn_pfx_row_t result;
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      result[slot] = ((row[slot].label == '0) && !(^row[slot])) ? '0 : row[slot];
    end
    return result;
  endfunction

  // SLOT REQUESTS
  // The engine bit is the manager's own and is set by it.
  function automatic esn_slot_req_t slot_req(input logic valid, input esn_uop_e uop,
                                             input logic [SlotArgW-1:0] arg);
    esn_slot_req_t req;
    req = '0;
    req.valid = valid;
    req.uop = uop;
    req.arg = arg;
    return req;
  endfunction

endpackage
