package esn_rule_gen_pkg;
  import esn_pkg::*;

  // PREFIX LENGTH PALETTE
  // A generated set draws its address prefixes from a few (family, length)
  // pairs per field, so a set stays inside the group limit of the build.
  typedef struct packed {
    logic       ipv6;
    logic [7:0] length;
  } gen_group_t;

  localparam logic [15:0] WellKnownPorts[8] = '{16'd80, 16'd443, 16'd22, 16'd53, 16'd25,
                                                 16'd123, 16'd161, 16'd3389};

  function automatic int unsigned pick(int unsigned n);
    /* verilator no_inline_task */
    return (n == 0) ? 0 : $urandom_range(n - 1, 0);
  endfunction

  function automatic bit chance(int unsigned percent);
    /* verilator no_inline_task */
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [AddrW-1:0] ipv4_mask(int unsigned length);
    /* verilator no_inline_task */
    logic [AddrW-1:0] mask;
    mask = '0;
    for (int i = 0; i < 32; i++) mask[31 - i] = (i < length);
    return mask;
  endfunction

  function automatic logic [AddrW-1:0] ipv6_mask(int unsigned length);
    /* verilator no_inline_task */
    logic [AddrW-1:0] mask;
    mask = '0;
    for (int i = 0; i < 128; i++) mask[127 - i] = (i < length);
    return mask;
  endfunction

  function automatic logic [AddrW-1:0] random_addr();
    /* verilator no_inline_task */
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [47:0] random_mac();
    /* verilator no_inline_task */
    return {$urandom, $urandom} & 48'hFFFF_FFFF_FFFF;
  endfunction

  // WILDCARD SPEC
  function automatic esn_spec_t any_spec();
    /* verilator no_inline_task */
    esn_spec_t s;
    s = '0;
    s.sport_hi = 16'hFFFF;
    s.dport_hi = 16'hFFFF;
    return s;
  endfunction

  function automatic logic [PrioW-1:0] random_prio();
    /* verilator no_inline_task */
    return chance(30) ? PrioW'($urandom_range(15, 0)) : PrioW'($urandom);
  endfunction

  // ADVERSARIAL SETS
  // Nested chain on one address: /4, /8, /12 ... /32 of one IPv4 address,
  // lengths limited to the groups available.
  function automatic esn_spec_t nested_spec(logic [31:0] address, int unsigned length, bit dip);
    /* verilator no_inline_task */
    esn_spec_t s;
    s = any_spec();
    s.key_type_mask = 1'b1;
    s.ethertype_value = 16'h0800;
    s.ethertype_mask = 16'hFFFF;
    if (dip) begin
      s.dip_mask = ipv4_mask(length);
      s.dip_value = {96'b0, address} & s.dip_mask;
    end else begin
      s.sip_mask = ipv4_mask(length);
      s.sip_value = {96'b0, address} & s.sip_mask;
    end
    return s;
  endfunction

  // Crowded group: many distinct prefixes of one length in one field.
  function automatic esn_spec_t crowded_spec(int unsigned length, int unsigned serial);
    /* verilator no_inline_task */
    esn_spec_t s;
    logic [31:0] address;
    s = any_spec();
    s.key_type_mask = 1'b1;
    address = {8'd10, 24'($urandom)};
    address[31 - length + 1 +: 8] = 8'(serial);
    s.sip_mask = ipv4_mask(length);
    s.sip_value = {96'b0, address} & s.sip_mask;
    return s;
  endfunction

  // BUCKET HASHES
  // Written from the table of the architecture document (Prefix engines),
  // apart from the design's own functions. Bit j of a bucket address is the
  // parity of the masked prefix ANDed with row j.
  localparam logic [AddrW-1:0] HashRows[2][BucketW] = '{
      '{128'h21084210842108421084210842108421, 128'h42108421084210842108421084210842,
        128'h84210842108421084210842108421084, 128'h08421084210842108421084210842108,
        128'h10842108421084210842108421084210},
      '{128'hb0cd4432169853d7a16a23887144c48e, 128'h4d0ea21b30a122848f1684f6babc322f,
        128'hc88b25f0910d485847a65b1a2911f8c8, 128'h0ee1150e4a1214254c2848598f2b2163,
        128'h6750ba44a977f5c8fa1d3e8614278770}};

  function automatic logic [BucketW-1:0] bucket_of(bit table_index, logic [AddrW-1:0] prefix);
    /* verilator no_inline_task */
    logic [BucketW-1:0] bucket;
    for (int j = 0; j < BucketW; j++) bucket[j] = ^(prefix & HashRows[table_index][j]);
    return bucket;
  endfunction

  // IPv4 prefixes of one length whose two buckets are those of the first,
  // so they crowd one bucket pair of their group.
  function automatic void crowd_prefixes(int unsigned length, int unsigned count,
                                         output logic [31:0] crowd[$]);
    /* verilator no_inline_task */
    logic [AddrW-1:0]   first;
    logic [AddrW-1:0]   next;
    logic [BucketW-1:0] bucket0;
    logic [BucketW-1:0] bucket1;
    bit                 known;
    crowd.delete();
    first = {96'b0, 32'($urandom) & 32'(ipv4_mask(length))};
    bucket0 = bucket_of(0, first);
    bucket1 = bucket_of(1, first);
    crowd.push_back(first[31:0]);
    while (crowd.size() < count) begin
      next = {96'b0, 32'($urandom) & 32'(ipv4_mask(length))};
      known = 0;
      foreach (crowd[i]) if (crowd[i] == next[31:0]) known = 1;
      if (!known && bucket_of(0, next) == bucket0 && bucket_of(1, next) == bucket1)
        crowd.push_back(next[31:0]);
    end
  endfunction

  // GENERATOR
  class esn_rule_gen;
    gen_group_t sip_palette[$];
    gen_group_t dip_palette[$];
    logic [31:0] ipv4_bases[$];  // shared /8 to /16 networks, so prefixes nest
    logic [AddrW-1:0] ipv6_bases[$];

    // Prefix pools: when set, addresses are drawn from a fixed list per
    // field, so a large set reuses its prefixes as real ACLs do and stays
    // below the label limit.
    logic [AddrW-1:0] sip_pool_value[$];
    logic [AddrW-1:0] sip_pool_mask[$];
    bit               sip_pool_ipv6[$];
    logic [AddrW-1:0] dip_pool_value[$];
    logic [AddrW-1:0] dip_pool_mask[$];
    bit               dip_pool_ipv6[$];
    int unsigned      mac_percent;  // chance of a DMAC or SMAC match, 0 for the default

    function new();
      mac_percent = 0;
    endfunction

    // PALETTE SETUP
    function void new_palette(int unsigned groups);
      int unsigned ipv4_lengths[$];
      int unsigned ipv6_lengths[$];
      sip_palette.delete();
      dip_palette.delete();
      ipv4_bases.delete();
      ipv6_bases.delete();
      for (int i = 0; i < 6; i++) ipv4_bases.push_back({8'($urandom_range(223, 1)), 24'($urandom)});
      for (int i = 0; i < 3; i++) ipv6_bases.push_back({16'h2001, 16'($urandom), 96'(random_addr())});
      for (int field = 0; field < 2; field++) begin
        gen_group_t palette[$];
        ipv4_lengths = '{24, 32, 16, 8, 28, 20, 12, 30, 26, 22, 18, 29};
        ipv6_lengths = '{64, 128, 48, 32, 56, 96, 112, 120};
        palette.push_back('{1'b0, 8'd24});
        if (groups > 1) palette.push_back('{1'b0, 8'd32});
        if (groups > 2) palette.push_back('{1'b1, 8'(ipv6_lengths[pick(4)])});
        while (palette.size() < groups) begin
          gen_group_t g;
          bit dup;
          if (chance(70)) g = '{1'b0, 8'(ipv4_lengths[pick(ipv4_lengths.size())])};
          else g = '{1'b1, 8'(ipv6_lengths[pick(ipv6_lengths.size())])};
          dup = 0;
          foreach (palette[i]) if (palette[i] == g) dup = 1;
          if (!dup) palette.push_back(g);
        end
        if (field == 0) sip_palette = palette;
        else dip_palette = palette;
      end
    endfunction

    // Draws count distinct prefixes per field from the palette.
    function void new_pools(int unsigned count);
      logic [AddrW-1:0] value, mask;
      bit seen[string];
      drop_pools();
      for (int field = 0; field < 2; field++) begin
        int unsigned tries;
        seen.delete();
        tries = 0;
        while (seen.num() < count && tries < 20 * count) begin
          gen_group_t g;
          string name;
          tries++;
          g = (field == 0) ? sip_palette[pick(sip_palette.size())] : dip_palette[pick(dip_palette.size())];
          set_prefix(g.ipv6, g.length, value, mask);
          name = $sformatf("%0d/%0d/%032h", g.ipv6, g.length, value);
          if (seen.exists(name)) continue;
          seen[name] = 1;
          if (field == 0) begin
            sip_pool_value.push_back(value);
            sip_pool_mask.push_back(mask);
            sip_pool_ipv6.push_back(g.ipv6);
          end else begin
            dip_pool_value.push_back(value);
            dip_pool_mask.push_back(mask);
            dip_pool_ipv6.push_back(g.ipv6);
          end
        end
      end
    endfunction

    function void drop_pools();
      sip_pool_value.delete();
      sip_pool_mask.delete();
      sip_pool_ipv6.delete();
      dip_pool_value.delete();
      dip_pool_mask.delete();
      dip_pool_ipv6.delete();
    endfunction

    function void set_prefix(bit ipv6, int unsigned length, ref logic [AddrW-1:0] value,
                             ref logic [AddrW-1:0] mask);
      if (ipv6) begin
        mask = ipv6_mask(length);
        value = ipv6_bases[pick(ipv6_bases.size())];
        if (length > 32) value[95:0] = chance(50) ? value[95:0] : 96'(random_addr());
        if (length > 64) value[63:0] = 64'(random_addr());
      end else begin
        mask = ipv4_mask(length);
        value = '0;
        value[31:0] = ipv4_bases[pick(ipv4_bases.size())];
        if (length > 16) value[15:0] = chance(60) ? value[15:0] : 16'($urandom);
        if (length > 24 || chance(50)) value[7:0] = 8'($urandom);
      end
      value &= mask;
    endfunction

    // OPENFLOW 1.0 ACL SHAPE
    function esn_spec_t openflow_spec();
      esn_spec_t s;
      int unsigned kind;
      gen_group_t g;
      bit ipv6;
      s = any_spec();

      if (chance(25)) begin
        s.policy_value = 4'($urandom);
        s.policy_mask = 4'hF;
      end
      if (chance(20)) begin
        s.in_port_value = 16'($urandom_range(47, 0));
        s.in_port_mask = 16'hFFFF;
      end
      if (chance(mac_percent > 0 ? mac_percent : 8)) begin
        s.dmac_value = random_mac();
        s.dmac_mask = chance(80) ? 48'hFFFF_FFFF_FFFF : 48'hFFFF_FF00_0000;
      end
      if (mac_percent == 0 && chance(6)) begin
        s.smac_value = random_mac();
        s.smac_mask = 48'hFFFF_FFFF_FFFF;
      end
      if (chance(15)) begin
        s.vlan_value = 12'($urandom_range(4094, 1));
        s.vlan_mask = chance(85) ? 12'hFFF : 12'hFF0;
      end
      if (chance(5)) begin
        s.pcp_value = 3'($urandom);
        s.pcp_mask = 3'h7;
      end
      if (chance(15)) begin
        s.dscp_value = 6'($urandom);
        s.dscp_mask = chance(80) ? 6'h3F : 6'h38;
      end

      // EtherType and family
      kind = $urandom_range(99, 0);
      if (kind < 60) begin
        s.ethertype_value = 16'h0800;
        s.ethertype_mask = 16'hFFFF;
        s.key_type_mask = 1'b1;
        s.key_type_value = 1'b0;
      end else if (kind < 80) begin
        s.ethertype_value = 16'h86DD;
        s.ethertype_mask = 16'hFFFF;
        s.key_type_mask = 1'b1;
        s.key_type_value = 1'b1;
      end else if (kind < 86) begin
        s.ethertype_value = 16'h0806;
        s.ethertype_mask = 16'hFFFF;
      end else if (kind < 93) begin
        s.key_type_mask = 1'b1;
        s.key_type_value = 1'b0;
      end
      ipv6 = s.key_type_value;

      // a rule with no EtherType and no family still pins one small field,
      // so a set rarely holds a catch-all
      if (!s.key_type_mask && !s.ethertype_mask && s.in_port_mask == 0 && s.vlan_mask == 0) begin
        s.in_port_value = 16'($urandom_range(47, 0));
        s.in_port_mask = 16'hFFFF;
      end

      // addresses from the palette of the family
      if (s.key_type_mask) begin
        for (int field = 0; field < 2; field++) begin
          gen_group_t choices[$];
          logic [AddrW-1:0] value, mask;
          int unsigned pooled[$];
          int unsigned chosen;
          if (field == 0 && sip_pool_value.size() > 0) begin
            pooled = sip_pool_ipv6.find_index(x) with (x == ipv6);
            if (pooled.size() == 0 || chance(30)) continue;
            chosen = pooled[pick(pooled.size())];
            s.sip_value = sip_pool_value[chosen];
            s.sip_mask = sip_pool_mask[chosen];
            continue;
          end
          if (field == 1 && dip_pool_value.size() > 0) begin
            pooled = dip_pool_ipv6.find_index(x) with (x == ipv6);
            if (pooled.size() == 0 || chance(30)) continue;
            chosen = pooled[pick(pooled.size())];
            s.dip_value = dip_pool_value[chosen];
            s.dip_mask = dip_pool_mask[chosen];
            continue;
          end
          if (field == 0) choices = sip_palette.find(x) with (x.ipv6 == ipv6);
          else choices = dip_palette.find(x) with (x.ipv6 == ipv6);
          if (choices.size() == 0 || chance(30)) continue;
          g = choices[pick(choices.size())];
          set_prefix(ipv6, g.length, value, mask);
          if (field == 0) begin
            s.sip_value = value;
            s.sip_mask = mask;
          end else begin
            s.dip_value = value;
            s.dip_mask = mask;
          end
        end
      end

      // protocol and ports
      if (s.key_type_mask && chance(90)) begin
        kind = $urandom_range(99, 0);
        s.proto_mask = 8'hFF;
        s.proto_value = (kind < 50) ? 8'd6 : (kind < 88) ? 8'd17 : 8'd1;
        if (s.proto_value != 8'd1) begin
          kind = $urandom_range(99, 0);
          if (kind < 15) begin
            s.sport_lo = 16'($urandom);
            s.sport_hi = s.sport_lo;
          end else if (kind < 30) begin
            s.sport_lo = 16'd1024;
          end
          kind = $urandom_range(99, 0);
          if (kind < 40) begin
            s.dport_lo = WellKnownPorts[pick(8)];
            s.dport_hi = s.dport_lo;
          end else if (kind < 50) begin
            s.dport_hi = 16'd1023;
          end else if (kind < 70) begin
            s.dport_lo = 16'd1024;
          end else if (kind < 80) begin
            s.dport_lo = 16'($urandom);
            s.dport_hi = 16'($urandom_range(65535, s.dport_lo));
          end
        end
      end
      return s;
    endfunction

    // KEYS
    function esn_key_t random_key();
      esn_key_t k;
      int unsigned kind;
      k = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
           $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (chance(60)) k.policy = 4'($urandom_range(3, 0));
      if (chance(70)) k.in_port = 16'($urandom_range(47, 0));
      if (chance(70)) k.vlan = 12'($urandom_range(15, 0));
      kind = $urandom_range(9, 0);
      k.ethertype = (kind < 5) ? 16'h0800 : (kind < 8) ? 16'h86DD : (kind < 9) ? 16'h0806 : k.ethertype;
      k.key_type = (k.ethertype == 16'h86DD) ? 1'b1 : (k.ethertype == 16'h0800) ? 1'b0 : k.key_type;
      kind = $urandom_range(9, 0);
      k.proto = (kind < 4) ? 8'd6 : (kind < 7) ? 8'd17 : (kind < 8) ? 8'd1 : k.proto;
      if (chance(50)) k.dport = WellKnownPorts[pick(8)];
      if (!k.key_type && ipv4_bases.size() > 0 && chance(60)) begin
        k.sip[31:8] = ipv4_bases[pick(ipv4_bases.size())][31:8];
        k.dip[31:16] = ipv4_bases[pick(ipv4_bases.size())][31:16];
      end
      if (k.key_type && ipv6_bases.size() > 0 && chance(60)) begin
        k.sip[127:64] = ipv6_bases[pick(ipv6_bases.size())][127:64];
        k.dip[127:96] = ipv6_bases[pick(ipv6_bases.size())][127:96];
      end
      return k;
    endfunction

    // Builds a key that the spec matches: masked bits from the value, the rest
    // random, ports inside the range.
    function esn_key_t key_for_spec(esn_spec_t s);
      esn_key_t k;
      k = random_key();
      k.policy = (k.policy & ~s.policy_mask) | (s.policy_value & s.policy_mask);
      k.key_type = (k.key_type & ~s.key_type_mask) | (s.key_type_value & s.key_type_mask);
      k.in_port = (k.in_port & ~s.in_port_mask) | (s.in_port_value & s.in_port_mask);
      k.dmac = (k.dmac & ~s.dmac_mask) | (s.dmac_value & s.dmac_mask);
      k.smac = (k.smac & ~s.smac_mask) | (s.smac_value & s.smac_mask);
      k.ethertype = (k.ethertype & ~s.ethertype_mask) | (s.ethertype_value & s.ethertype_mask);
      k.vlan = (k.vlan & ~s.vlan_mask) | (s.vlan_value & s.vlan_mask);
      k.pcp = (k.pcp & ~s.pcp_mask) | (s.pcp_value & s.pcp_mask);
      k.sip = (k.sip & ~s.sip_mask) | (s.sip_value & s.sip_mask);
      k.dip = (k.dip & ~s.dip_mask) | (s.dip_value & s.dip_mask);
      k.proto = (k.proto & ~s.proto_mask) | (s.proto_value & s.proto_mask);
      k.dscp = (k.dscp & ~s.dscp_mask) | (s.dscp_value & s.dscp_mask);
      k.sport = 16'($urandom_range(s.sport_hi, s.sport_lo));
      k.dport = 16'($urandom_range(s.dport_hi, s.dport_lo));
      if (chance(30)) k.sport = chance(50) ? s.sport_lo : s.sport_hi;
      if (chance(30)) k.dport = chance(50) ? s.dport_lo : s.dport_hi;
      return k;
    endfunction

  endclass

endpackage
