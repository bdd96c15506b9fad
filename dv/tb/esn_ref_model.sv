package esn_ref_pkg;
  import esn_pkg::*;

  typedef struct packed {
    logic               valid;
    logic [PrioW-1:0]   prio;
    logic [ActionW-1:0] action;
    esn_spec_t          spec;
  } ref_rule_t;

  typedef struct packed {
    logic               hit;
    logic [RuleW-1:0]   rule;
    logic [ActionW-1:0] action;
  } ref_result_t;

  // bit n set when status code n is acceptable
  typedef logic [31:0] ref_codes_t;

  // one bad bit put into a row part or a table entry by a test
  typedef struct {
    int unsigned table_id;
    int unsigned row;
    int unsigned part;
    int          bit_index;  // bit of the row, or -1 for the parity bit of the part
  } ref_flip_t;

  localparam int unsigned LastRowTable = 22;  // stride and range tables are 0 to 22
  localparam int unsigned RuleTable = 30;
  localparam int unsigned SipLabelTable = 31;
  localparam int unsigned DipLabelTable = 32;

  localparam int unsigned MaxEthValues = NumEthEntries;
  localparam int unsigned MaxProtoValues = NumProtoEntries;
  localparam int unsigned MaxLabels = NumLabels - 1;
  localparam int unsigned MaxGroups = NumGroups;

  // SPEC HELPERS
  function automatic bit is_prefix_mask(logic [AddrW-1:0] mask, int unsigned width);
    /* verilator no_inline_task */
    logic [AddrW-1:0] top;
    int unsigned len;
    top = mask << (AddrW - width);
    if (width < AddrW && (mask >> width) != '0) return 0;
    len = 0;
    for (int i = AddrW - 1; i >= 0; i--) begin
      if (top[i]) len++;
      else break;
    end
    for (int i = AddrW - 1 - len; i >= 0; i--) if (top[i]) return 0;
    return 1;
  endfunction

  function automatic int unsigned prefix_length(logic [AddrW-1:0] mask);
    /* verilator no_inline_task */
    int unsigned n;
    n = 0;
    for (int i = 0; i < AddrW; i++) n += mask[i];
    return n;
  endfunction

  function automatic bit spec_valid(esn_spec_t s);
    /* verilator no_inline_task */
    if (!s.key_type_mask && (s.sip_mask != '0 || s.dip_mask != '0)) return 0;
    if (s.key_type_mask && s.key_type_value) begin
      if (!is_prefix_mask(s.sip_mask, AddrW) || !is_prefix_mask(s.dip_mask, AddrW)) return 0;
    end
    if (s.key_type_mask && !s.key_type_value) begin
      if (!is_prefix_mask(s.sip_mask, Ipv4W) || !is_prefix_mask(s.dip_mask, Ipv4W)) return 0;
    end
    if (s.ethertype_mask != 16'h0000 && s.ethertype_mask != 16'hFFFF) return 0;
    if (s.proto_mask != 8'h00 && s.proto_mask != 8'hFF) return 0;
    if (s.sport_lo > s.sport_hi || s.dport_lo > s.dport_hi) return 0;
    return 1;
  endfunction

  function automatic bit spec_uses_mac(esn_spec_t s);
    /* verilator no_inline_task */
    return (s.dmac_mask != '0) || (s.smac_mask != '0);
  endfunction

  // MATCH
  function automatic bit rule_matches(esn_spec_t s, esn_key_t k);
    /* verilator no_inline_task */
    logic [AddrW-1:0] sip, dip;
    if (((k.policy ^ s.policy_value) & s.policy_mask) != '0) return 0;
    if (((k.key_type ^ s.key_type_value) & s.key_type_mask) != '0) return 0;
    if (((k.in_port ^ s.in_port_value) & s.in_port_mask) != '0) return 0;
    if (((k.dmac ^ s.dmac_value) & s.dmac_mask) != '0) return 0;
    if (((k.smac ^ s.smac_value) & s.smac_mask) != '0) return 0;
    if (((k.ethertype ^ s.ethertype_value) & s.ethertype_mask) != '0) return 0;
    if (((k.vlan ^ s.vlan_value) & s.vlan_mask) != '0) return 0;
    if (((k.pcp ^ s.pcp_value) & s.pcp_mask) != '0) return 0;
    if (((k.proto ^ s.proto_value) & s.proto_mask) != '0) return 0;
    if (((k.dscp ^ s.dscp_value) & s.dscp_mask) != '0) return 0;
    sip = k.sip;
    dip = k.dip;
    if (s.key_type_mask && !s.key_type_value) begin
      sip[AddrW-1:Ipv4W] = '0;
      dip[AddrW-1:Ipv4W] = '0;
    end
    if (((sip ^ s.sip_value) & s.sip_mask) != '0) return 0;
    if (((dip ^ s.dip_value) & s.dip_mask) != '0) return 0;
    if (k.sport < s.sport_lo || k.sport > s.sport_hi) return 0;
    if (k.dport < s.dport_lo || k.dport > s.dport_hi) return 0;
    return 1;
  endfunction

  function automatic string label_name(logic family, int unsigned len, logic [AddrW-1:0] value,
                                       logic [AddrW-1:0] mask);
    /* verilator no_inline_task */
    return $sformatf("%0d/%0d/%032h", family, len, value & mask);
  endfunction

  function automatic bit code_is_placement(esn_status_e code);
    /* verilator no_inline_task */
    return code == StStashFull || code == StMacFull || code == StRulesFull;
  endfunction

  // TEXT
  function automatic string cmd_text(esn_cmd_t c);
    /* verilator no_inline_task */
    return $sformatf("seq %0d op %0d rule %0d prio %0d action 0x%08h clear %0d spec %s", c.seq,
                     c.opcode, c.rule, c.prio, c.action, c.clear, spec_text(c.spec));
  endfunction

  function automatic string spec_text(esn_spec_t s);
    /* verilator no_inline_task */
    return $sformatf(
        "{pol %h/%h kt %0d/%0d port %h/%h dmac %h/%h smac %h/%h eth %h/%h vlan %h/%h pcp %0d/%0d sip %h/%0d dip %h/%0d proto %h/%h dscp %h/%h sp %0d-%0d dp %0d-%0d}",
        s.policy_value, s.policy_mask, s.key_type_value, s.key_type_mask, s.in_port_value,
        s.in_port_mask, s.dmac_value, s.dmac_mask, s.smac_value, s.smac_mask, s.ethertype_value,
        s.ethertype_mask, s.vlan_value, s.vlan_mask, s.pcp_value, s.pcp_mask, s.sip_value,
        prefix_length(s.sip_mask), s.dip_value, prefix_length(s.dip_mask), s.proto_value,
        s.proto_mask, s.dscp_value, s.dscp_mask, s.sport_lo, s.sport_hi, s.dport_lo, s.dport_hi);
  endfunction

  function automatic string key_text(esn_key_t k);
    /* verilator no_inline_task */
    return $sformatf(
        "{pol %h kt %0d port %h dmac %h smac %h eth %h vlan %h pcp %0d sip %h dip %h proto %h dscp %h sp %0d dp %0d len %0d}",
        k.policy, k.key_type, k.in_port, k.dmac, k.smac, k.ethertype, k.vlan, k.pcp, k.sip,
        k.dip, k.proto, k.dscp, k.sport, k.dport, k.pkt_len);
  endfunction

  function automatic string result_text(ref_result_t r);
    /* verilator no_inline_task */
    return $sformatf("hit %0d rule %0d action 0x%08h", r.hit, r.rule, r.action);
  endfunction


  // ROW TABLES
  // Geometry of the stride and range tables, numbered as in the error log.
  // Column c of a table with w bits per column holds row bits w*c to w*c+w-1,
  // and part p holds row bits 128*p to 128*p+127.
  function automatic int unsigned table_column_width(int unsigned table_id);
    /* verilator no_inline_task */
    if (table_id == 19 || table_id == 21) return HighCodeW;
    if (table_id == 20 || table_id == 22) return LowCodeW;
    return 1;
  endfunction

  function automatic int unsigned table_columns(int unsigned table_id);
    /* verilator no_inline_task */
    if (table_id >= 8 && table_id <= 18) return NumMacCols;
    return NumCols;
  endfunction

  function automatic int unsigned table_rows(int unsigned table_id);
    /* verilator no_inline_task */
    if (table_id <= 4) return 512;
    if (table_id <= 7) return 256;
    if (table_id <= 15) return 512;
    return 256;
  endfunction

  function automatic int unsigned table_parts(int unsigned table_id);
    /* verilator no_inline_task */
    return (table_columns(table_id) * table_column_width(table_id) + PartBits - 1) / PartBits;
  endfunction

  // Columns with at least one bit in the part, a straddling column included.
  function automatic void part_columns(int unsigned table_id, int unsigned part,
                                       output int unsigned columns[$]);
    /* verilator no_inline_task */
    int unsigned width;
    columns.delete();
    width = table_column_width(table_id);
    for (int unsigned c = 0; c < table_columns(table_id); c++)
      if (width * c + width - 1 >= PartBits * part && width * c < PartBits * (part + 1))
        columns.push_back(c);
  endfunction

  // Small fields {policy, key_type, in_port, vlan, pcp, dscp} are cut 9, 9, 8,
  // 8, 8 from the top; {DMAC, SMAC} eight times 9 and three times 8.
  function automatic void small_slice(esn_spec_t s, int unsigned stride, output logic [8:0] value,
                                      output logic [8:0] mask);
    /* verilator no_inline_task */
    logic [SmallW-1:0] all_value, all_mask;
    int unsigned top, width;
    all_value = {s.policy_value, s.key_type_value, s.in_port_value, s.vlan_value, s.pcp_value,
                 s.dscp_value};
    all_mask = {s.policy_mask, s.key_type_mask, s.in_port_mask, s.vlan_mask, s.pcp_mask,
                s.dscp_mask};
    top = (stride == 0) ? 41 : (stride == 1) ? 32 : 23 - 8 * (stride - 2);
    width = (stride < 2) ? 9 : 8;
    value = '0;
    mask = '0;
    for (int unsigned i = 0; i < width; i++) begin
      value[width-1-i] = all_value[top-i];
      mask[width-1-i] = all_mask[top-i];
    end
  endfunction

  function automatic void mac_slice(esn_spec_t s, int unsigned stride, output logic [8:0] value,
                                    output logic [8:0] mask);
    /* verilator no_inline_task */
    logic [MacW-1:0] all_value, all_mask;
    int unsigned top, width;
    all_value = {s.dmac_value, s.smac_value};
    all_mask = {s.dmac_mask, s.smac_mask};
    top = (stride < 8) ? 95 - 9 * stride : 23 - 8 * (stride - 8);
    width = (stride < 8) ? 9 : 8;
    value = '0;
    mask = '0;
    for (int unsigned i = 0; i < width; i++) begin
      value[width-1-i] = all_value[top-i];
      mask[width-1-i] = all_mask[top-i];
    end
  endfunction

  function automatic logic [HighCodeW-1:0] high_code(logic [L4PortW-1:0] lo, logic [L4PortW-1:0] hi,
                                                     int unsigned row);
    /* verilator no_inline_task */
    int unsigned lo_h, hi_h;
    lo_h = lo[15:8];
    hi_h = hi[15:8];
    if (lo_h < row && row < hi_h) return HighInside;
    if (row == hi_h && hi_h > lo_h) return HighAtUpper;
    if (row == lo_h && lo_h < hi_h) return HighAtLower;
    if (row == lo_h && lo_h == hi_h) return HighAtBoth;
    return HighOutside;
  endfunction

  function automatic logic [LowCodeW-1:0] low_code(logic [L4PortW-1:0] lo, logic [L4PortW-1:0] hi,
                                                   int unsigned row);
    /* verilator no_inline_task */
    return {1'(row <= int'(hi[7:0])), 1'(row >= int'(lo[7:0]))};
  endfunction

  // The bits of one rule's column in one row. known is 0 where the bits
  // depend on a code or label that the engine chose: the code stride outside
  // the 'anything else' codes and label rows other than 0.
  function automatic void column_bits(int unsigned table_id, int unsigned row, esn_spec_t s,
                                      output logic [2:0] bits, output bit known);
    /* verilator no_inline_task */
    logic [8:0] value, mask;
    logic       eth_bit, proto_bit;
    bit         eth_known, proto_known;
    int unsigned length;
    bits = '0;
    known = 1;
    case (table_id)
      0: begin
        eth_known = 1;
        proto_known = 1;
        if (s.ethertype_mask == 16'h0000) eth_bit = 1'b1;
        else if (row[8:4] == EthCodeOther) eth_bit = 1'b0;
        else begin
          eth_bit = 1'b0;
          eth_known = 0;
        end
        if (s.proto_mask == 8'h00) proto_bit = 1'b1;
        else if (row[3:0] == ProtoCodeOther) proto_bit = 1'b0;
        else begin
          proto_bit = 1'b0;
          proto_known = 0;
        end
        bits[0] = eth_bit & proto_bit;
        known = (eth_known || (proto_known && !proto_bit)) && (proto_known || (eth_known && !eth_bit));
      end
      1, 2: begin
        length = s.key_type_mask ? prefix_length(table_id == 1 ? s.sip_mask : s.dip_mask) : 0;
        if (length == 0) bits[0] = 1'b1;
        else if (row == 0) bits[0] = 1'b0;
        else known = 0;
      end
      3, 4, 5, 6, 7: begin
        small_slice(s, table_id - 3, value, mask);
        bits[0] = ((9'(row) ^ value) & mask) == '0;
      end
      19: bits = 3'(high_code(s.sport_lo, s.sport_hi, row));
      20: bits = 3'(low_code(s.sport_lo, s.sport_hi, row));
      21: bits = 3'(high_code(s.dport_lo, s.dport_hi, row));
      22: bits = 3'(low_code(s.dport_lo, s.dport_hi, row));
      default: begin
        mac_slice(s, table_id - 8, value, mask);
        bits[0] = ((9'(row) ^ value) & mask) == '0;
      end
    endcase
  endfunction

  function automatic string target_text(esn_target_t t);
    /* verilator no_inline_task */
    return $sformatf("table %0d row %0d part %0d", t.table_id, t.row, t.part);
  endfunction

  // ---- PLACEMENT PREDICTOR (start) ----
  // Block costs, the chosen column and STS_PASSES by the interface
  // document's Placement rules, over a column map the test reads from
  // COLUMN_INFO.
  typedef struct {
    bit               valid;
    int unsigned      rule;
    logic [PrioW-1:0] prio;
    bit               mac;  // the rule matches a MAC address
  } ref_column_t;

  typedef struct {
    int          block;
    int          column;  // R's column
    int unsigned cost;
    int          side;  // 0 gap, 1 upper, -1 lower
    int          first;  // shifted columns, first to last, or -1
    int          last;
  } ref_spot_t;

  typedef struct {
    esn_status_e code;
    int unsigned passes;  // STS_PASSES bits 15:0
    bit          evict;  // STS_PASSES bit 16
    bit          passed_over;  // a block with bad metadata was skipped
    ref_spot_t   spot;  // R, in its block after any eviction
    int unsigned evicted_rule;
    int          evicted_from;
    ref_spot_t   evicted_spot;
  } ref_place_t;

  class esn_place_model;
    ref_column_t map[NumCols];
    bit          bad_block[NumBlocks];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (map[c]) map[c] = '{0, 0, '0, 0};
      foreach (bad_block[b]) bad_block[b] = 0;
    endfunction

    static function bit outranks(logic [PrioW-1:0] prio_a, int unsigned rule_a,
                                 logic [PrioW-1:0] prio_b, int unsigned rule_b);
      return prio_a > prio_b || (prio_a == prio_b && rule_a < rule_b);
    endfunction

    // Cost of block b for rule R. With only_free >= 0 that column is taken
    // as the block's only free column. A candidate's rule E still counts
    // for a and z (eviction pick), while R's place once E has left is
    // found without it. Returns 0 when the block has no free column.
    function bit block_spot(int unsigned b, int unsigned rule, logic [PrioW-1:0] prio,
                            int only_free, bit candidate, output ref_spot_t spot);
      int          a;
      int          z;
      int          u;
      int          d;
      int unsigned c;
      bit          free_col[BlockCols];
      bit          held[BlockCols];
      spot = '{int'(b), -1, 0, 0, -1, -1};
      for (int k = 0; k < BlockCols; k++) begin
        c = b * BlockCols + k;
        free_col[k] = (only_free >= 0) ? (int'(c) == only_free) : !map[c].valid;
        held[k] = map[c].valid && (candidate || !free_col[k]);
      end
      a = -1;
      z = BlockCols;
      for (int k = 0; k < BlockCols; k++) begin
        c = b * BlockCols + k;
        if (held[k] && outranks(map[c].prio, map[c].rule, prio, rule)) a = k;
      end
      for (int k = BlockCols - 1; k >= 0; k--) begin
        c = b * BlockCols + k;
        if (held[k] && outranks(prio, rule, map[c].prio, map[c].rule)) z = k;
      end
      for (int k = a + 1; k < z; k++)
        if (free_col[k]) begin
          spot.column = b * BlockCols + k;
          return 1;
        end
      u = -1;
      for (int k = BlockCols - 1; k > a; k--) if (free_col[k]) u = k;
      d = -1;
      for (int k = 0; k <= a; k++) if (free_col[k]) d = k;
      if (u < 0 && d < 0) return 0;
      if (u >= 0 && (d < 0 || u - a - 1 <= a - d)) begin
        spot.side = 1;
        spot.cost = u - a - 1;
        spot.column = b * BlockCols + a + 1;
        spot.first = b * BlockCols + u - 1;
        spot.last = b * BlockCols + a + 1;
      end else begin
        spot.side = -1;
        spot.cost = a - d;
        spot.column = b * BlockCols + a;
        spot.first = b * BlockCols + d + 1;
        spot.last = b * BlockCols + a;
      end
      return 1;
    endfunction

    // Least cost over the blocks of the search order, ties to the earlier.
    function bit best_spot(int unsigned order[$], int unsigned rule, logic [PrioW-1:0] prio,
                           output ref_spot_t spot, output bit passed_over);
      ref_spot_t here;
      bit        found;
      found = 0;
      passed_over = 0;
      spot = '{-1, -1, 0, 0, -1, -1};
      foreach (order[i]) begin
        if (bad_block[order[i]]) begin
          passed_over = 1;
          continue;
        end
        if (!block_spot(order[i], rule, prio, -1, 0, here)) continue;
        if (!found || here.cost < spot.cost) spot = here;
        found = 1;
      end
      return found;
    endfunction

    static function void search_order(bit mac, bit evicted, output int unsigned order[$]);
      order.delete();
      if (!mac) for (int b = NumMacBlocks; b < NumBlocks; b++) order.push_back(b);
      if (mac || !evicted) for (int b = 0; b < NumMacBlocks; b++) order.push_back(b);
    endfunction

    function bit mac_block_free();
      for (int c = 0; c < NumMacCols; c++) if (!map[c].valid && !bad_block[c / BlockCols]) return 1;
      return 0;
    endfunction

    // Outcome of an insert, modify or move of rule R with priority prio.
    // The old column of a modify or move stays in the map as a committed
    // column with its old priority, so with an unchanged priority it lies
    // in R's gap and is an eviction candidate like any other.
    function ref_place_t predict(int unsigned rule, logic [PrioW-1:0] prio, bit mac);
      ref_place_t  p;
      int unsigned order[$];
      bit          passed;
      ref_spot_t   here;
      int unsigned c;
      p = '{StOk, 0, 0, 0, '{-1, -1, 0, 0, -1, -1}, 0, -1, '{-1, -1, 0, 0, -1, -1}};
      search_order(mac, 0, order);
      if (best_spot(order, rule, prio, p.spot, passed)) begin
        p.passed_over = passed;
        p.passes = p.spot.cost + 1;
        return p;
      end
      p.passed_over = passed;
      if (mac && !mac_block_free()) begin
        // eviction: least cost of R over the candidates, then the earlier
        // block, then the higher column, so the scan runs down each block
        // and keeps the first of equal cost
        bit found;
        found = 0;
        for (int b = 0; b < NumMacBlocks; b++) begin
          if (bad_block[b]) continue;
          for (int k = BlockCols - 1; k >= 0; k--) begin
            c = b * BlockCols + k;
            if (!map[c].valid || map[c].mac) continue;
            void'(block_spot(b, rule, prio, c, 1, here));
            if (!found || here.cost < p.spot.cost) begin
              p.spot = here;
              p.evicted_from = c;
            end
            found = 1;
          end
        end
        if (found && evict_outcome(p.evicted_from, rule, prio, p)) return p;
      end
      p.passes = 0;
      p.spot = '{-1, -1, 0, 0, -1, -1};
      if (p.passed_over) p.code = StTableError;
      else if (mac) p.code = StMacFull;
      else p.code = StRulesFull;
      return p;
    endfunction

    // R placed in column from of a MAC block once its rule E has moved to
    // the blocks without MAC strides. Returns 0 when E finds no column.
    function bit evict_outcome(int from, int unsigned rule, logic [PrioW-1:0] prio,
                               inout ref_place_t p);
      int unsigned order[$];
      ref_spot_t   e_spot;
      bit          e_passed;
      bit          e_found;
      void'(block_spot(from / BlockCols, rule, prio, from, 0, p.spot));
      p.evicted_from = from;
      p.evicted_rule = map[from].rule;
      search_order(0, 1, order);
      e_found = best_spot(order, map[from].rule, map[from].prio, e_spot, e_passed);
      p.passed_over |= e_passed;
      if (!e_found) return 0;
      p.evict = 1;
      p.evicted_spot = e_spot;
      p.passes = e_spot.cost + 1 + p.spot.cost + 1;
      return 1;
    endfunction

    // Moves the shifted columns of a spot by one and puts the rule in.
    function void shift_in(ref_spot_t spot, int unsigned rule, logic [PrioW-1:0] prio, bit mac);
      if (spot.side > 0)
        for (int c = spot.first; c >= spot.last; c--) map[c+1] = map[c];
      else if (spot.side < 0)
        for (int c = spot.first; c <= spot.last; c++) map[c-1] = map[c];
      map[spot.column] = '{1, rule, prio, mac};
    endfunction

    // The map after a command predicted OK. The old version of a modified
    // or moved rule is freed where the shifts left it.
    function void apply(ref_place_t p, int unsigned rule, logic [PrioW-1:0] prio, bit mac,
                        bit replaces);
      ref_column_t e;
      if (p.code != StOk) return;
      if (p.evict) begin
        e = map[p.evicted_from];
        map[p.evicted_from].valid = 0;
        shift_in(p.evicted_spot, e.rule, e.prio, e.mac);
      end
      shift_in(p.spot, rule, prio, mac);
      if (replaces)
        foreach (map[c])
          if (map[c].valid && map[c].rule == rule && int'(c) != p.spot.column) map[c].valid = 0;
    endfunction
  endclass
  // ---- PLACEMENT PREDICTOR (end) ----

  // MODEL
  class esn_ref_model;
    ref_rule_t   rules[NumRules];
    logic [ActionW-1:0] default_action;
    int unsigned version;  // commands resolved since reset
    bit          table_error_allowed;

    // One entry per resolved command, so version v differs from v-1 in at most
    // one rule. A rejected command logs index -1.
    int          delta_index[$];
    ref_rule_t   delta_old[$];

    // counters: every hit since the last insert, by global key index, and
    // the sum of the reads with clear since then
    longint unsigned cleared_packets[NumRules];
    longint unsigned cleared_bytes[NumRules];
    int unsigned     count_epoch[NumRules];  // results taken when the last insert was pushed
    int unsigned     count_version[NumRules];  // first version after the last insert
    int unsigned     hit_key[NumRules][$];
    int unsigned     hit_len[NumRules][$];

    // Hits of keys that may have seen the index's rule from before its
    // delete, with results taken after the next insert was pushed. The new
    // counters may or may not hold them.
    int unsigned     maybe_key[NumRules][$];
    int unsigned     maybe_len[NumRules][$];

    // placement-dependent outcomes seen
    int unsigned placement_rejects;

    // COLUMN MAP OF THE PLACEMENT RULES
    // Built from the empty map at reset by every status, so STS_PASSES of
    // any insert, modify or move can be predicted, back to back ones too.
    esn_place_model placement;
    bit             placement_known;  // cleared by an outcome the model does not predict
    bit             meta_bad[NumCols];  // metadata flipped and not rewritten since
    string          placement_lost;  // the command after which the map became unknown

    // PART REPAIR AND REBUILDS
    // The column map is read from COLUMN_INFO by the test, because placement
    // is the engine's choice. Flips are what the test put into the tables.
    int          column_rule[NumCols];  // rule committed in each column, -1 when free
    bit          columns_known;  // cleared by every command that can place a rule
    bit          stale_column[NumCols];  // freed since the last column pass
    bit          repair_open;
    esn_target_t repair_target;
    int unsigned repair_columns[$];  // committed columns of the open part, ascending
    bit          repair_given[int];
    esn_spec_t   repair_spec[int];
    ref_flip_t   flips[$];  // bad bits not yet cleared
    bit          rule_entry_bad[NumRules];
    bit          label_entry_bad[string];  // by field and label number
    int unsigned label_of[string];  // label numbers the test found, by prefix
    int unsigned value_flip_table[$];  // value-map entries flipped, with the value they hold
    int unsigned value_flip_entry[$];
    int unsigned value_flip_value[$];

    // RESET
    function void reset();
      foreach (rules[i]) begin
        rules[i] = '0;
        cleared_packets[i] = 0;
        cleared_bytes[i] = 0;
        count_epoch[i] = 0;
        count_version[i] = 0;
        maybe_key[i].delete();
        maybe_len[i].delete();
        hit_key[i].delete();
        hit_len[i].delete();
      end
      default_action = '0;
      version = 0;
      foreach (column_rule[i]) column_rule[i] = -1;
      foreach (stale_column[i]) stale_column[i] = 0;
      foreach (rule_entry_bad[i]) rule_entry_bad[i] = 0;
      columns_known = 1;
      repair_open = 0;
      repair_columns.delete();
      repair_given.delete();
      repair_spec.delete();
      flips.delete();
      label_entry_bad.delete();
      label_of.delete();
      value_flip_table.delete();
      value_flip_entry.delete();
      value_flip_value.delete();
      delta_index.delete();
      delta_old.delete();
      placement_rejects = 0;
      if (placement == null) placement = new();
      placement.clear();
      placement_known = 1;
      placement_lost = "";
      foreach (meta_bad[i]) meta_bad[i] = 0;
    endfunction

    // CLASSIFY
    // The rule at version v is the old value logged by the first command after
    // v that touched it, else the current one.
    function ref_rule_t rule_at(int unsigned index, int unsigned v);
      for (int unsigned d = v; d < version; d++)
        if (delta_index[d] == int'(index)) return delta_old[d];
      return rules[index];
    endfunction

    function ref_result_t classify_at(esn_key_t k, int unsigned v);
      ref_result_t res;
      ref_rule_t   r;
      bit          touched[NumRules];
      bit          found;
      logic [PrioW-1:0] best_prio;
      foreach (touched[i]) touched[i] = 0;
      for (int unsigned d = v; d < version; d++)
        if (delta_index[d] >= 0) touched[delta_index[d]] = 1;
      found = 0;
      best_prio = '0;
      res = '0;
      for (int i = 0; i < NumRules; i++) begin
        r = touched[i] ? rule_at(i, v) : rules[i];
        if (r.valid && (!found || r.prio > best_prio) && rule_matches(r.spec, k)) begin
          found = 1;
          best_prio = r.prio;
          res.hit = 1;
          res.rule = RuleW'(i);
          res.action = r.action;
        end
      end
      if (!found) res.action = default_action;
      return res;
    endfunction

    function ref_result_t classify(esn_key_t k);
      return classify_at(k, version);
    endfunction

    // RESOURCE COUNTS
    // Counted over every valid rule plus the candidate spec. A modify keeps its
    // old version in the count because the old one is held until the commit.
    function void count_resources(esn_spec_t candidate, output int unsigned eth_count,
                                  output int unsigned proto_count,
                                  output int unsigned sip_groups,
                                  output int unsigned dip_groups,
                                  output int unsigned sip_labels,
                                  output int unsigned dip_labels);
      bit eth_seen[logic [EthTypeW-1:0]];
      bit proto_seen[logic [ProtoW-1:0]];
      bit sip_group_seen[string];
      bit dip_group_seen[string];
      bit sip_label_seen[string];
      bit dip_label_seen[string];
      esn_spec_t s;
      int unsigned len;
      for (int i = 0; i <= NumRules; i++) begin
        if (i < NumRules) begin
          if (!rules[i].valid) continue;
          s = rules[i].spec;
        end else begin
          s = candidate;
        end
        if (s.ethertype_mask == 16'hFFFF) eth_seen[s.ethertype_value] = 1;
        if (s.proto_mask == 8'hFF) proto_seen[s.proto_value] = 1;
        if (s.key_type_mask) begin
          len = prefix_length(s.sip_mask);
          if (len > 0) begin
            sip_group_seen[$sformatf("%0d/%0d", s.key_type_value, len)] = 1;
            sip_label_seen[label_name(s.key_type_value, len, s.sip_value, s.sip_mask)] = 1;
          end
          len = prefix_length(s.dip_mask);
          if (len > 0) begin
            dip_group_seen[$sformatf("%0d/%0d", s.key_type_value, len)] = 1;
            dip_label_seen[label_name(s.key_type_value, len, s.dip_value, s.dip_mask)] = 1;
          end
        end
      end
      eth_count = eth_seen.num();
      proto_count = proto_seen.num();
      sip_groups = sip_group_seen.num();
      dip_groups = dip_group_seen.num();
      sip_labels = sip_label_seen.num();
      dip_labels = dip_label_seen.num();
    endfunction

    function bit brings_new_prefix(esn_spec_t s);
      bit seen_sip, seen_dip;
      int unsigned sip_len, dip_len;
      if (!s.key_type_mask) return 0;
      sip_len = prefix_length(s.sip_mask);
      dip_len = prefix_length(s.dip_mask);
      seen_sip = (sip_len == 0);
      seen_dip = (dip_len == 0);
      foreach (rules[i]) begin
        if (!rules[i].valid || !rules[i].spec.key_type_mask) continue;
        if (rules[i].spec.key_type_value != s.key_type_value) continue;
        if (!seen_sip && rules[i].spec.sip_mask == s.sip_mask &&
            (rules[i].spec.sip_value & s.sip_mask) == (s.sip_value & s.sip_mask))
          seen_sip = 1;
        if (!seen_dip && rules[i].spec.dip_mask == s.dip_mask &&
            (rules[i].spec.dip_value & s.dip_mask) == (s.dip_value & s.dip_mask))
          seen_dip = 1;
      end
      return !(seen_sip && seen_dip);
    endfunction

    function int unsigned rules_held();
      int unsigned n;
      n = 0;
      foreach (rules[i]) n += rules[i].valid;
      return n;
    endfunction

    function int unsigned mac_rules_held();
      int unsigned n;
      n = 0;
      foreach (rules[i]) n += (rules[i].valid && spec_uses_mac(rules[i].spec));
      return n;
    endfunction

    // EXPECTED STATUS
    // Returns the set of acceptable codes for a command run on the current
    // version. A deterministic outcome gives one code, and STASH_FULL,
    // MAC_FULL or RULES_FULL are added where the placement rules allow them.
    // A MAC rule is refused only when MAC rules fill every MAC-block column
    // or no column is free, and then always with MAC_FULL, which is checked
    // ahead of RULES_FULL.
    function ref_codes_t expected_codes(esn_cmd_t c);
      ref_codes_t codes;
      bit exists, needs_column, full, mac_full, mac_rule, new_prefix;
      int unsigned eth_count, proto_count, sip_groups, dip_groups, sip_labels, dip_labels;
      codes = '0;
      if (c.opcode < OpInsert || c.opcode > OpRebuildLabel) begin
        codes[StBadOpcode] = 1;
        return codes;
      end
      if (c.opcode >= OpRepairOpen) begin
        repair_expect(c, codes);
        return codes;
      end
      if (c.rule >= NumRules) begin
        codes[StBadIndex] = 1;
        return codes;
      end
      exists = rules[c.rule].valid;
      if (rule_entry_bad[c.rule]) begin
        codes[StTableError] = 1;
        return codes;
      end
      if (c.opcode == OpInsert && exists) begin
        codes[StExists] = 1;
        return codes;
      end
      if (c.opcode != OpInsert && !exists) begin
        codes[StAbsent] = 1;
        return codes;
      end
      if ((c.opcode == OpInsert || c.opcode == OpModify) && !spec_valid(c.spec)) begin
        codes[StBadSpec] = 1;
        return codes;
      end
      if (table_error_allowed) codes[StTableError] = 1;
      begin
        bit must_fail, may_fail;
        label_table_codes(c, must_fail, may_fail);
        if (must_fail) begin
          codes = '0;
          codes[StTableError] = 1;
          return codes;
        end
        if (may_fail) codes[StTableError] = 1;
      end
      if (c.opcode == OpDelete || c.opcode == OpCounters) begin
        codes[StOk] = 1;
        return codes;
      end
      if (c.opcode == OpInsert || c.opcode == OpModify) begin
        count_resources(c.spec, eth_count, proto_count, sip_groups, dip_groups, sip_labels,
                        dip_labels);
        if (eth_count > MaxEthValues || proto_count > MaxProtoValues) begin
          codes[StMapFull] = 1;
          return codes;
        end
        if (sip_groups > MaxGroups || dip_groups > MaxGroups) begin
          codes[StGroupsFull] = 1;
          return codes;
        end
        if (sip_labels > MaxLabels || dip_labels > MaxLabels) begin
          codes[StLabelsFull] = 1;
          return codes;
        end
      end

      // placement
      mac_rule = (c.opcode == OpMove) ? spec_uses_mac(rules[c.rule].spec) : spec_uses_mac(c.spec);
      new_prefix = (c.opcode == OpMove) ? 0 : brings_new_prefix(c.spec);
      full = rules_held() >= NumRules;
      mac_full = mac_rule && (mac_rules_held() >= NumMacCols);
      if (new_prefix) codes[StStashFull] = 1;
      if (mac_full || (mac_rule && full)) codes[StMacFull] = 1;
      if (full && !mac_rule) codes[StRulesFull] = 1;
      if (!full && !mac_full) codes[StOk] = 1;
      return codes;
    endfunction

    // APPLY
    // Called with the status the design posted, once it is known to be
    // acceptable. Anything but OK leaves the rule set as it was.
    // push_key_index is the count of keys accepted when the command's push
    // started, and push_result_index the count of results taken then (-1
    // for the same number).
    function void apply(esn_cmd_t c, esn_status_e code, int unsigned push_key_index,
                        int push_result_index = -1);
      ref_rule_t old;
      int        index;
      index = -1;
      old = '0;
      if (c.opcode >= OpRepairOpen && c.opcode <= OpRebuildLabel) begin
        repair_apply(c, code);
        delta_index.push_back(index);
        delta_old.push_back(old);
        version++;
        return;
      end
      if (c.opcode >= OpInsert && c.opcode <= OpMove) close_repair();
      if (code == StOk && c.rule < NumRules) place_effects(c);
      if (code == StOk && c.rule < NumRules) column_effects(c);
      if (code == StOk && (c.opcode == OpDelete || c.opcode == OpModify)) release_value_flips(c);
      if (code == StOk && c.rule < NumRules) begin
        old = rules[c.rule];
        case (c.opcode)
          OpInsert: begin
            index = c.rule;
            rules[c.rule] = '{valid: 1'b1, prio: c.prio, action: c.action, spec: c.spec};
            cleared_packets[c.rule] = 0;
            cleared_bytes[c.rule] = 0;
            restart_counts(c.rule, (push_result_index >= 0) ? push_result_index : push_key_index);
          end
          OpModify: begin
            index = c.rule;
            rules[c.rule] = '{valid: 1'b1, prio: c.prio, action: c.action, spec: c.spec};
          end
          OpDelete: begin
            index = c.rule;
            rules[c.rule].valid = 1'b0;
          end
          OpMove: begin
            index = c.rule;
            rules[c.rule].prio = c.prio;
          end
          default: ;
        endcase
      end
      if (code_is_placement(code)) placement_rejects++;
      delta_index.push_back(index);
      delta_old.push_back(old);
      version++;
    endfunction


    // PASS COUNTS
    function bit command_mac(esn_cmd_t c);
      return (c.opcode == OpMove) ? spec_uses_mac(rules[c.rule].spec) : spec_uses_mac(c.spec);
    endfunction

    function bit places_rule(esn_cmd_t c);
      return c.opcode inside {OpInsert, OpModify, OpMove} && c.rule < NumRules;
    endfunction

    // A block is passed over while a committed column of it has bad metadata.
    function ref_place_t predict_place(esn_cmd_t c);
      foreach (placement.bad_block[b]) placement.bad_block[b] = 0;
      foreach (meta_bad[i]) if (meta_bad[i] && placement.map[i].valid) placement.bad_block[i / BlockCols] = 1;
      return placement.predict(c.rule, c.prio, command_mac(c));
    endfunction

    function logic [31:0] passes_word(ref_place_t p);
      return {15'b0, p.evict, 16'(p.passes)};
    endfunction

    // STS_PASSES read with a status, before apply: the pass count and
    // eviction bit of the Placement rules for an OK insert, modify or move,
    // 0 for any other status. Returns 0 with why when the word is wrong.
    // checked tells whether the map fixed the value.
    function bit check_passes(esn_cmd_t c, esn_status_e code, logic [31:0] passes,
                              output bit checked, output string why);
      ref_place_t p;
      why = "";
      checked = 1;
      if (code != StOk || !places_rule(c)) begin
        if (passes != 0) why = "expected 0";
        return passes == 0;
      end
      checked = 0;
      if (!placement_known) return 1;
      p = predict_place(c);
      if (p.code != StOk) begin
        why = $sformatf("the Placement rules give status %0d", p.code);
        return 0;
      end
      checked = 1;
      if (passes == passes_word(p)) return 1;
      why = p.evict ? $sformatf("expected 0x%08h, rule %0d evicted from column %0d to column %0d, then column %0d",
                                passes_word(p), p.evicted_rule, p.evicted_from, p.evicted_spot.column,
                                p.spot.column) :
                      $sformatf("expected 0x%08h, column %0d", passes_word(p), p.spot.column);
      return 0;
    endfunction

    // The map after an OK command. A column that gets a rule gets fresh
    // metadata.
    function void place_effects(esn_cmd_t c);
      ref_place_t  p;
      ref_column_t earlier[NumCols];
      if (!placement_known) return;
      if (c.opcode == OpDelete) begin
        foreach (placement.map[i])
          if (placement.map[i].valid && placement.map[i].rule == c.rule) placement.map[i].valid = 0;
        return;
      end
      if (!places_rule(c)) return;
      p = predict_place(c);
      if (p.code != StOk) begin
        placement_known = 0;
        placement_lost = $sformatf("version %0d, opcode %0d rule %0d: placed where the rules refuse",
                                   version, c.opcode, c.rule);
        return;
      end
      earlier = placement.map;
      placement.apply(p, c.rule, c.prio, command_mac(c), c.opcode != OpInsert);
      foreach (placement.map[i])
        if (placement.map[i].valid && (!earlier[i].valid || placement.map[i].rule != earlier[i].rule))
          meta_bad[i] = 0;
    endfunction

    // A map read through COLUMN_INFO with no command running. A known map
    // must agree with it, and an unknown one is taken from it unless a
    // committed column has bad metadata. Returns what disagrees, or "".
    function string read_placement(ref_column_t seen[NumCols]);
      ref_column_t taken[NumCols];
      if (!placement_known) begin
        foreach (seen[i]) if (seen[i].valid && meta_bad[i]) return "";
        taken = seen;
        foreach (taken[i])
          taken[i].mac = taken[i].valid && taken[i].rule < NumRules &&
                         spec_uses_mac(rules[taken[i].rule].spec);
        placement.map = taken;
        placement_known = 1;
        return "";
      end
      foreach (seen[i]) begin
        if (seen[i].valid != placement.map[i].valid ||
            (seen[i].valid && (seen[i].prio != placement.map[i].prio ||
                               (!meta_bad[i] && seen[i].rule != placement.map[i].rule))))
          return $sformatf("column %0d holds %0d/rule %0d/priority %0d, the Placement rules give %0d/rule %0d/priority %0d",
                           i, seen[i].valid, seen[i].rule, seen[i].prio, placement.map[i].valid,
                           placement.map[i].rule, placement.map[i].prio);
      end
      return "";
    endfunction

    // COLUMN MAP AND FLIPS
    function void set_column(int unsigned column, bit committed, int unsigned rule);
      column_rule[column] = committed ? int'(rule) : -1;
    endfunction

    // Every committed column holds a valid rule, and every valid rule sits
    // in exactly one column. Returns an empty string when the map agrees.
    function string check_columns();
      int seen[NumRules];
      foreach (seen[i]) seen[i] = 0;
      foreach (column_rule[c]) begin
        if (column_rule[c] < 0) continue;
        if (!rules[column_rule[c]].valid)
          return $sformatf("column %0d holds rule %0d, which does not exist", c, column_rule[c]);
        seen[column_rule[c]]++;
      end
      foreach (rules[i])
        if (rules[i].valid && seen[i] != 1)
          return $sformatf("rule %0d sits in %0d columns", i, seen[i]);
      columns_known = 1;
      return "";
    endfunction

    function int column_of(int unsigned rule);
      foreach (column_rule[c]) if (column_rule[c] == int'(rule)) return c;
      return -1;
    endfunction

    function void note_flip(int unsigned table_id, int unsigned row, int bit_index,
                            int unsigned part = 0);
      ref_flip_t f;
      f.table_id = table_id;
      f.row = row;
      f.bit_index = bit_index;
      f.part = (bit_index >= 0) ? bit_index / PartBits : part;
      flips.push_back(f);
    endfunction

    function void note_rule_entry_flip(int unsigned rule);
      rule_entry_bad[rule] = !rule_entry_bad[rule];
    endfunction

    // Label numbers are the prefix manager's choice, so the test tells the
    // model which label a prefix took. Field 0 is SIP.
    function void set_label(int unsigned field, esn_spec_t s, int unsigned label);
      label_of[label_key(field, s)] = label;
    endfunction

    function void note_label_entry_flip(int unsigned field, int unsigned label);
      string name;
      name = $sformatf("%0d:%0d", field, label);
      label_entry_bad[name] = !(label_entry_bad.exists(name) && label_entry_bad[name]);
    endfunction

    function bit label_bad(int unsigned field, int unsigned label);
      string name;
      name = $sformatf("%0d:%0d", field, label);
      return label_entry_bad.exists(name) && label_entry_bad[name];
    endfunction

    function bit field_has_bad_label(int unsigned field);
      foreach (label_entry_bad[name])
        if (label_entry_bad[name] && name.substr(0, 0) == $sformatf("%0d", field)) return 1;
      return 0;
    endfunction

    function string label_key(int unsigned field, esn_spec_t s);
      int unsigned length;
      length = prefix_length(field == 0 ? s.sip_mask : s.dip_mask);
      if (!s.key_type_mask || length == 0) return "";
      return $sformatf("%0d:%s", field, label_name(s.key_type_value, length,
                                                   field == 0 ? s.sip_value : s.dip_value,
                                                   field == 0 ? s.sip_mask : s.dip_mask));
    endfunction

    // A prefix is held while a valid rule uses it.
    function bit prefix_held(int unsigned field, esn_spec_t s);
      string name;
      name = label_key(field, s);
      if (name == "") return 0;
      foreach (rules[i]) if (rules[i].valid && label_key(field, rules[i].spec) == name) return 1;
      return 0;
    endfunction

    // TABLE_ERROR outcomes of the label table: a command that takes or
    // releases a prefix whose entry reads bad must fail, and one that brings
    // a new prefix into a field with a bad entry may fail, because the
    // placement of a new label reads entries that the model does not track.
    function void label_table_codes(esn_cmd_t c, output bit must_fail, output bit may_fail);
      esn_spec_t specs[$];
      string     name;
      must_fail = 0;
      may_fail = 0;
      if (c.opcode == OpInsert || c.opcode == OpModify) specs.push_back(c.spec);
      if ((c.opcode == OpModify || c.opcode == OpDelete) && rules[c.rule].valid)
        specs.push_back(rules[c.rule].spec);
      foreach (specs[i])
        for (int unsigned field = 0; field < 2; field++) begin
          name = label_key(field, specs[i]);
          if (name == "") continue;
          if (label_of.exists(name) && label_bad(field, label_of[name])) must_fail = 1;
          else if (field_has_bad_label(field) && !prefix_held(field, specs[i])) may_fail = 1;
        end
    endfunction

    // What the engine's own tables hold for a rule: both labels (a prefix the
    // engine does not hold probes to label 0, as a /0 prefix does), both
    // codes and the MAC flag. Two specs agree when they give the same.
    function string engine_fields(esn_spec_t s);
      string sip, dip, eth, proto;
      bit    eth_held, proto_held;
      sip = prefix_held(0, s) ? label_key(0, s) : "none";
      dip = prefix_held(1, s) ? label_key(1, s) : "none";
      eth_held = 0;
      proto_held = 0;
      foreach (rules[i]) begin
        if (!rules[i].valid) continue;
        if (rules[i].spec.ethertype_mask == 16'hFFFF && rules[i].spec.ethertype_value == s.ethertype_value)
          eth_held = 1;
        if (rules[i].spec.proto_mask == 8'hFF && rules[i].spec.proto_value == s.proto_value)
          proto_held = 1;
      end
      eth = (s.ethertype_mask == 16'h0000) ? "any" :
            eth_held ? $sformatf("%04h", s.ethertype_value) : "other";
      proto = (s.proto_mask == 8'h00) ? "any" :
              proto_held ? $sformatf("%02h", s.proto_value) : "other";
      return $sformatf("sip %s dip %s eth %s proto %s mac %0d", sip, dip, eth, proto,
                       spec_uses_mac(s));
    endfunction

    // A value-map entry that reads bad takes releases and is zeroed by the
    // last one, so its flip goes when no rule other than the released one
    // holds its value.
    function void note_value_flip(int unsigned table_id, int unsigned entry, int unsigned value,
                                  int unsigned bit_index);
      note_flip(table_id, entry, bit_index);
      value_flip_table.push_back(table_id);
      value_flip_entry.push_back(entry);
      value_flip_value.push_back(value);
    endfunction

    function void release_value_flips(esn_cmd_t c);
      bit        held;
      ref_flip_t kept[$];
      for (int i = value_flip_table.size() - 1; i >= 0; i--) begin
        held = 0;
        if (c.opcode == OpModify) begin
          if (value_flip_table[i] == 27 && c.spec.ethertype_mask == 16'hFFFF &&
              c.spec.ethertype_value == 16'(value_flip_value[i]))
            held = 1;
          if (value_flip_table[i] == 28 && c.spec.proto_mask == 8'hFF &&
              c.spec.proto_value == 8'(value_flip_value[i]))
            held = 1;
        end
        foreach (rules[r]) begin
          if (!rules[r].valid || r == int'(c.rule)) continue;
          if (value_flip_table[i] == 27 && rules[r].spec.ethertype_mask == 16'hFFFF &&
              rules[r].spec.ethertype_value == 16'(value_flip_value[i]))
            held = 1;
          if (value_flip_table[i] == 28 && rules[r].spec.proto_mask == 8'hFF &&
              rules[r].spec.proto_value == 8'(value_flip_value[i]))
            held = 1;
        end
        if (held) continue;
        kept.delete();
        foreach (flips[f])
          if (!(flips[f].table_id == value_flip_table[i] && flips[f].row == value_flip_entry[i]))
            kept.push_back(flips[f]);
        flips = kept;
        value_flip_table.delete(i);
        value_flip_entry.delete(i);
        value_flip_value.delete(i);
      end
    endfunction

    function void clear_entry_flips(int unsigned table_id, int unsigned row);
      ref_flip_t kept[$];
      foreach (flips[f])
        if (!(flips[f].table_id == table_id && flips[f].row == row)) kept.push_back(flips[f]);
      flips = kept;
    endfunction

    function bit column_committed(int unsigned column);
      return column < NumCols && column_rule[column] >= 0;
    endfunction

    // A part reads bad when its data flips and parity flip do not cancel.
    function bit part_bad(int unsigned table_id, int unsigned row, int unsigned part);
      bit bad;
      bad = 0;
      foreach (flips[i])
        if (flips[i].table_id == table_id && flips[i].row == row && flips[i].part == part)
          bad ^= 1'b1;
      return bad;
    endfunction

    function bit row_bad(int unsigned table_id, int unsigned row);
      foreach (flips[i])
        if (flips[i].table_id == table_id && flips[i].row == row &&
            part_bad(table_id, row, flips[i].part))
          return 1;
      return 0;
    endfunction

    // A free column either has been free since the last column pass, and
    // holds zeros unless a bit flipped there, or was freed after it and may
    // still hold its rule's bits. A flip in the second kind can never be told
    // from the rule's bits, so the engine counts it into the parity of the
    // part, and the model turns it into a parity flip.
    function bit flip_column(ref_flip_t f, output int unsigned column);
      column = (f.bit_index >= 0) ? f.bit_index / table_column_width(f.table_id) : 0;
      return f.table_id <= LastRowTable && f.bit_index >= 0;
    endfunction

    function bit part_empty(int unsigned table_id, int unsigned part);
      int unsigned columns[$];
      part_columns(table_id, part, columns);
      foreach (columns[j]) if (column_committed(columns[j])) return 0;
      return 1;
    endfunction

    // The clear of a logged part's free columns. A part with no committed
    // rule is written as zeros with parity 0. Otherwise a flip in a column
    // free since the last pass is cleared with the parity left alone, which
    // heals it, and a column freed after the last pass is cleared with a
    // parity flip per bit, which keeps its flip bad.
    function void heal_part(int unsigned table_id, int unsigned row, int unsigned part);
      ref_flip_t   kept[$];
      ref_flip_t   f;
      int unsigned column;
      bit          empty;
      empty = part_empty(table_id, part);
      foreach (flips[i]) begin
        f = flips[i];
        if (f.table_id == table_id && f.row == row && f.part == part) begin
          if (empty) continue;
          if (flip_column(f, column) && !column_committed(column)) begin
            if (!stale_column[column]) continue;
            f.bit_index = -1;
          end
        end
        kept.push_back(f);
      end
      flips = kept;
    endfunction

    // Insert, modify and move run a column pass over every row table. It
    // zeroes every free column with a parity flip per changed bit, so a flip
    // there stays bad as a parity flip, and rewrites a part that holds no
    // committed column as zeros with fresh parity. The model does not know
    // the target column and treats a part without committed columns as
    // rewritten. A delete is one valid-bit slot and writes no row; its column
    // and the old column of a modify or move are then freed after the pass.
    function void column_effects(esn_cmd_t c);
      ref_flip_t   kept[$];
      ref_flip_t   f;
      int unsigned column;
      int          old_column;
      if (c.opcode == OpCounters) return;
      old_column = column_of(c.rule);
      if (c.opcode == OpDelete) begin
        if (old_column >= 0) begin
          column_rule[old_column] = -1;
          stale_column[old_column] = 1;
        end
        return;
      end
      foreach (flips[i]) begin
        f = flips[i];
        if (f.table_id <= LastRowTable) begin
          if (part_empty(f.table_id, f.part)) continue;
          if (flip_column(f, column) && !column_committed(column)) f.bit_index = -1;
        end
        kept.push_back(f);
      end
      flips = kept;
      foreach (stale_column[i]) stale_column[i] = 0;
      if (c.opcode != OpInsert && old_column >= 0) begin
        column_rule[old_column] = -1;
        stale_column[old_column] = 1;
      end
      columns_known = 0;
    endfunction

    function void close_repair();
      repair_open = 0;
      repair_columns.delete();
      repair_given.delete();
      repair_spec.delete();
    endfunction

    // REPAIR STATUS
    // The rebuilt part differs from the part as read in the bits that the
    // supplied specs change (d) and the bad bits (f), and in parity where d
    // and the parity flips disagree. Bits that the engine derives from its
    // own codes and labels are equal whenever the engine fields agree, which
    // REPAIR_RULE checks before it takes a column.
    function int unsigned repair_difference();
      int unsigned width;
      int unsigned column;
      int unsigned bit_in_column;
      logic [2:0]  right_bits, given_bits;
      bit          right_known, given_known;
      bit          d[PartBits];
      bit          f[PartBits];
      bit          parity_flip;
      bit          parity_d;
      int unsigned count;
      width = table_column_width(repair_target.table_id);
      foreach (d[i]) begin
        d[i] = 0;
        f[i] = 0;
      end
      parity_flip = 0;
      for (int unsigned i = 0; i < PartBits; i++) begin
        column = (PartBits * repair_target.part + i) / width;
        bit_in_column = (PartBits * repair_target.part + i) % width;
        if (column >= table_columns(repair_target.table_id)) continue;
        if (!column_committed(column) || !repair_given.exists(column)) continue;
        column_bits(repair_target.table_id, repair_target.row, rules[column_rule[column]].spec,
                    right_bits, right_known);
        column_bits(repair_target.table_id, repair_target.row, repair_spec[column], given_bits,
                    given_known);
        if (right_known && given_known) d[i] = right_bits[bit_in_column] ^ given_bits[bit_in_column];
      end
      // columns freed after the last pass are left out of the data compare
      // and their bits as read go into the parity of the part as read
      foreach (flips[i]) begin
        if (flips[i].table_id != repair_target.table_id || flips[i].row != repair_target.row ||
            flips[i].part != repair_target.part)
          continue;
        if (flips[i].bit_index < 0) parity_flip ^= 1'b1;
        else if (stale_column[flips[i].bit_index / width]) parity_flip ^= 1'b1;
        else f[flips[i].bit_index % PartBits] ^= 1'b1;
      end
      count = 0;
      parity_d = 0;
      foreach (d[i]) begin
        count += (d[i] ^ f[i]);
        parity_d ^= d[i];
      end
      count += (parity_d ^ parity_flip);
      return count;
    endfunction

    function bit repair_holds(int column);
      foreach (repair_columns[i]) if (int'(repair_columns[i]) == column) return 1;
      return 0;
    endfunction

    // Lowest column still owed, or -1.
    function int next_owed();
      foreach (repair_columns[i]) if (!repair_given.exists(repair_columns[i])) return repair_columns[i];
      return -1;
    endfunction

    // STS_COLUMN after the last repair command: bit 31 while a repair is
    // open and a column is owed, with the lowest owed column.
    function bit owed_valid();
      return repair_open && next_owed() >= 0;
    endfunction

    // Outcome of the write step with the current accumulator, as a code.
    function esn_status_e write_step_code();
      return (repair_difference() == 1) ? StOk : StMismatch;
    endfunction

    // Acceptable codes of a repair or rebuild command, in the order the
    // interface document checks them.
    function void repair_expect(esn_cmd_t c, output ref_codes_t codes);
      esn_target_t t;
      int          column;
      int unsigned columns[$];
      bit          others_owed;
      codes = '0;
      t = c.target;
      case (c.opcode)
        OpRepairOpen: begin
          if (t.table_id > LastRowTable || t.row >= table_rows(t.table_id) ||
              t.part >= table_parts(t.table_id)) begin
            codes[StBadIndex] = 1;
            return;
          end
          part_columns(t.table_id, t.part, columns);
          foreach (columns[i])
            if (column_committed(columns[i])) begin
              codes[StRepairOwed] = 1;
              return;
            end
          begin
            esn_target_t saved_target;
            bit          saved_open;
            saved_target = repair_target;
            saved_open = repair_open;
            repair_target = t;
            codes[write_step_code()] = 1;
            repair_target = saved_target;
            repair_open = saved_open;
          end
        end
        OpRepairRule: begin
          if (c.rule >= NumRules) codes[StBadIndex] = 1;
          else if (rule_entry_bad[c.rule]) codes[StTableError] = 1;
          else if (!rules[c.rule].valid) codes[StAbsent] = 1;
          else if (!spec_valid(c.spec)) codes[StBadSpec] = 1;
          else begin
            column = column_of(c.rule);
            if (!repair_open || column < 0 || !repair_holds(column)) codes[StNoRepair] = 1;
            else if (engine_fields(c.spec) != engine_fields(rules[c.rule].spec))
              codes[StSpecDiffer] = 1;
            else begin
              others_owed = 0;
              foreach (repair_columns[i])
                if (!repair_given.exists(repair_columns[i]) && int'(repair_columns[i]) != column)
                  others_owed = 1;
              if (others_owed) codes[StRepairOwed] = 1;
              else begin
                bit        had;
                esn_spec_t earlier;
                had = repair_given.exists(column);
                if (had) earlier = repair_spec[column];
                repair_given[column] = 1;
                repair_spec[column] = c.spec;
                codes[write_step_code()] = 1;
                if (had) repair_spec[column] = earlier;
                else begin
                  repair_given.delete(column);
                  repair_spec.delete(column);
                end
              end
            end
          end
        end
        OpRebuildRule: begin
          // The entry layout is the engine's own, so a spec that disagrees
          // with the rule's engine fields can land on either outcome.
          if (c.rule >= NumRules) codes[StBadIndex] = 1;
          else if (!spec_valid(c.spec)) codes[StBadSpec] = 1;
          else if (rules[c.rule].valid &&
                   engine_fields(c.spec) != engine_fields(rules[c.rule].spec)) begin
            codes[StMismatch] = 1;
            codes[StOk] = 1;
          end else if (rule_entry_bad[c.rule]) codes[StOk] = 1;
          else codes[StMismatch] = 1;
        end
        default: begin
          string name;
          int unsigned field;
          bit any_bad_entry;
          field = t.table_id - SipLabelTable;
          any_bad_entry = 0;
          foreach (rule_entry_bad[i]) any_bad_entry |= rule_entry_bad[i];
          if ((t.table_id != SipLabelTable && t.table_id != DipLabelTable) || t.row == 0 ||
              t.row >= NumLabels)
            codes[StBadIndex] = 1;
          else if (!spec_valid(c.spec) || label_key(field, c.spec) == "") codes[StBadSpec] = 1;
          else if (any_bad_entry) codes[StTableError] = 1;
          else begin
            name = label_key(field, c.spec);
            if (prefix_held(field, c.spec) && label_of.exists(name) && label_of[name] == t.row)
              codes[label_bad(field, t.row) ? StOk : StMismatch] = 1;
            else begin
              codes[StMismatch] = 1;
              codes[StOk] = 1;
            end
          end
        end
      endcase
    endfunction

    // Called with the status the design posted, once it is known to be
    // acceptable.
    function void repair_apply(esn_cmd_t c, esn_status_e code);
      esn_target_t t;
      int          column;
      int unsigned columns[$];
      t = c.target;
      case (c.opcode)
        OpRepairOpen: begin
          close_repair();
          if (code == StBadIndex) return;
          repair_open = 1;
          repair_target = t;
          part_columns(t.table_id, t.part, columns);
          foreach (columns[i]) if (column_committed(columns[i])) repair_columns.push_back(columns[i]);
          if (code == StOk) seal_part();
        end
        OpRepairRule: begin
          if (code != StOk && code != StRepairOwed && code != StMismatch) return;
          column = column_of(c.rule);
          repair_given[column] = 1;
          repair_spec[column] = c.spec;
          if (code == StOk) seal_part();
        end
        OpRebuildRule: begin
          close_repair();
          if (code == StOk) rule_entry_bad[c.rule] = 0;
        end
        default: begin
          close_repair();
          if (code == StOk) label_entry_bad[$sformatf("%0d:%0d", t.table_id - SipLabelTable, t.row)] = 0;
        end
      endcase
    endfunction

    // The written part holds the rebuilt bits with fresh parity, so every
    // flip in it is gone, and the repair closes.
    function void seal_part();
      ref_flip_t kept[$];
      foreach (flips[i])
        if (!(flips[i].table_id == repair_target.table_id && flips[i].row == repair_target.row &&
              flips[i].part == repair_target.part))
          kept.push_back(flips[i]);
      flips = kept;
      close_repair();
    endfunction

    // COUNTERS
    // Restarts the counts at an insert. Every hit recorded so far was on the
    // earlier rule. One whose result was taken before the insert's push went
    // into the old counters, and the new counters may or may not hold a later
    // one.
    function void restart_counts(int unsigned rule, int unsigned epoch);
      int unsigned kept_key[$];
      int unsigned kept_len[$];
      foreach (maybe_key[rule][i])
        if (maybe_key[rule][i] >= epoch) begin
          kept_key.push_back(maybe_key[rule][i]);
          kept_len.push_back(maybe_len[rule][i]);
        end
      foreach (hit_key[rule][i])
        if (hit_key[rule][i] >= epoch) begin
          kept_key.push_back(hit_key[rule][i]);
          kept_len.push_back(hit_len[rule][i]);
        end
      maybe_key[rule] = kept_key;
      maybe_len[rule] = kept_len;
      hit_key[rule].delete();
      hit_len[rule].delete();
      count_epoch[rule] = epoch;
      count_version[rule] = version + 1;
    endfunction

    // low_version is the first version the key may have seen. A key that
    // may have seen the rule from before the last insert's delete gives a
    // hit the new counters may or may not hold.
    function void count_hit(int unsigned rule, int unsigned key_index, int unsigned pkt_len,
                            int unsigned low_version = 32'hFFFF_FFFF);
      if (key_index < count_epoch[rule]) return;
      if (low_version < count_version[rule] && rule_at(rule, low_version).valid) begin
        maybe_key[rule].push_back(key_index);
        maybe_len[rule].push_back(pkt_len);
        return;
      end
      hit_key[rule].push_back(key_index);
      hit_len[rule].push_back(pkt_len);
    endfunction

    // The two partial counts are read at different points, so a read need
    // not count a prefix of the result stream. The reads with clear so far
    // plus this one must hold every hit of a key below index low, and some of
    // the hits of keys from low up to high, in packets and in bytes. The
    // counters wrap, so every sum is taken modulo the counter width.
    function bit check_counter_read(int unsigned rule, int unsigned low, int unsigned high,
                                    logic [PktCountW-1:0] packets,
                                    logic [ByteCountW-1:0] bytes, bit clear, output string why);
      longint unsigned packets_low, bytes_low, bytes_min, bytes_max;
      longint unsigned total_packets, total_bytes;
      longint unsigned packets_extra, bytes_extra;
      int unsigned     window[$];
      int unsigned     extra;
      packets_low = 0;
      bytes_low = 0;
      for (int i = 0; i < hit_key[rule].size(); i++) begin
        if (hit_key[rule][i] < low) begin
          packets_low++;
          bytes_low += hit_len[rule][i];
        end else if (hit_key[rule][i] < high) begin
          window.push_back(hit_len[rule][i]);
        end
      end
      foreach (maybe_key[rule][i]) if (maybe_key[rule][i] < high) window.push_back(maybe_len[rule][i]);
      total_packets = wrap_packets(cleared_packets[rule] + packets);
      total_bytes = wrap_bytes(cleared_bytes[rule] + bytes);
      packets_extra = wrap_packets(total_packets - packets_low);
      why = "";
      if (packets_extra > window.size()) begin
        why = $sformatf("rule %0d reads add up to %0d packets modulo 2^%0d, allowed %0d to %0d",
                        rule, total_packets, PktCountW, wrap_packets(packets_low),
                        wrap_packets(packets_low + window.size()));
        return 0;
      end

      // the bytes lie between the lightest and the heaviest choice of hits
      extra = int'(packets_extra);
      window.sort();
      bytes_min = bytes_low;
      bytes_max = bytes_low;
      for (int i = 0; i < extra; i++) begin
        bytes_min += window[i];
        bytes_max += window[window.size() - 1 - i];
      end
      bytes_extra = wrap_bytes(total_bytes - bytes_min);
      if (bytes_extra > bytes_max - bytes_min) begin
        why = $sformatf("rule %0d reads add up to %0d packets and %0d bytes modulo 2^%0d, allowed %0d to %0d bytes",
                        rule, total_packets, total_bytes, ByteCountW, wrap_bytes(bytes_min),
                        wrap_bytes(bytes_max));
        return 0;
      end
      if (clear) begin
        cleared_packets[rule] = total_packets;
        cleared_bytes[rule] = total_bytes;
      end
      return 1;
    endfunction

    static function longint unsigned wrap_packets(longint unsigned value);
      return value & ((64'd1 << PktCountW) - 1);
    endfunction

    static function longint unsigned wrap_bytes(longint unsigned value);
      return value & ((64'd1 << ByteCountW) - 1);
    endfunction

  endclass

endpackage
