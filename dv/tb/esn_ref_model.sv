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
  typedef logic [15:0] ref_codes_t;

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
    int unsigned     count_epoch[NumRules];
    int unsigned     hit_key[NumRules][$];
    int unsigned     hit_len[NumRules][$];

    // placement-dependent outcomes seen
    int unsigned placement_rejects;

    // RESET
    function void reset();
      foreach (rules[i]) begin
        rules[i] = '0;
        cleared_packets[i] = 0;
        cleared_bytes[i] = 0;
        count_epoch[i] = 0;
        hit_key[i].delete();
        hit_len[i].delete();
      end
      default_action = '0;
      version = 0;
      delta_index.delete();
      delta_old.delete();
      placement_rejects = 0;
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
    // or no column is free.
    function ref_codes_t expected_codes(esn_cmd_t c);
      ref_codes_t codes;
      bit exists, needs_column, full, mac_full, mac_rule, new_prefix;
      int unsigned eth_count, proto_count, sip_groups, dip_groups, sip_labels, dip_labels;
      codes = '0;
      if (c.opcode < OpInsert || c.opcode > OpCounters) begin
        codes[StBadOpcode] = 1;
        return codes;
      end
      if (c.rule >= NumRules) begin
        codes[StBadIndex] = 1;
        return codes;
      end
      exists = rules[c.rule].valid;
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
      if (full) codes[StRulesFull] = 1;
      if (!full && !mac_full) codes[StOk] = 1;
      return codes;
    endfunction

    // APPLY
    // Called with the status the design posted, once it is known to be
    // acceptable. Anything but OK leaves the rule set as it was.
    function void apply(esn_cmd_t c, esn_status_e code, int unsigned push_key_index);
      ref_rule_t old;
      int        index;
      index = -1;
      old = '0;
      if (code == StOk && c.rule < NumRules) begin
        old = rules[c.rule];
        case (c.opcode)
          OpInsert: begin
            index = c.rule;
            rules[c.rule] = '{valid: 1'b1, prio: c.prio, action: c.action, spec: c.spec};
            cleared_packets[c.rule] = 0;
            cleared_bytes[c.rule] = 0;
            count_epoch[c.rule] = push_key_index;
            while (hit_key[c.rule].size() > 0 && hit_key[c.rule][0] < push_key_index) begin
              void'(hit_key[c.rule].pop_front());
              void'(hit_len[c.rule].pop_front());
            end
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

    // COUNTERS
    function void count_hit(int unsigned rule, int unsigned key_index, int unsigned pkt_len);
      if (key_index < count_epoch[rule]) return;
      hit_key[rule].push_back(key_index);
      hit_len[rule].push_back(pkt_len);
    endfunction

    // The two partial counts are read at different points, so a read need
    // not count a prefix of the result stream. The reads with clear so far
    // plus this one must hold every hit of a key below index low, and some of
    // the hits of keys from low up to high, in packets and in bytes.
    function bit check_counter_read(int unsigned rule, int unsigned low, int unsigned high,
                                    logic [PktCountW-1:0] packets,
                                    logic [ByteCountW-1:0] bytes, bit clear, output string why);
      longint unsigned packets_low, bytes_low, bytes_min, bytes_max;
      longint unsigned total_packets, total_bytes;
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
      total_packets = cleared_packets[rule] + packets;
      total_bytes = cleared_bytes[rule] + bytes;
      why = "";
      if (total_packets < packets_low || total_packets > packets_low + window.size()) begin
        why = $sformatf("rule %0d reads add up to %0d packets, allowed %0d to %0d", rule,
                        total_packets, packets_low, packets_low + window.size());
        return 0;
      end

      // the bytes lie between the lightest and the heaviest choice of hits
      extra = int'(total_packets - packets_low);
      window.sort();
      bytes_min = bytes_low;
      bytes_max = bytes_low;
      for (int i = 0; i < extra; i++) begin
        bytes_min += window[i];
        bytes_max += window[window.size() - 1 - i];
      end
      if (total_bytes < bytes_min || total_bytes > bytes_max) begin
        why = $sformatf("rule %0d reads add up to %0d packets and %0d bytes, allowed %0d to %0d bytes",
                        rule, total_packets, total_bytes, bytes_min, bytes_max);
        return 0;
      end
      if (clear) begin
        cleared_packets[rule] = total_packets;
        cleared_bytes[rule] = total_bytes;
      end
      return 1;
    endfunction

  endclass

endpackage
