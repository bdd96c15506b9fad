// Rule spec checks, prefix operands and the write-mode pass fields of a command.
module esn_update_check
  import esn_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the spec is checked here; the value-map values go to the maps.
    input  esn_cmd_t                                  update_cmd_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      rtab_valid,
    input  logic                                      rtab_error,
    output logic                                      check_index_bad,
    output logic                                      check_fail,
    output esn_status_e                               check_code,
    output logic                                      check_mac,
    output logic                                      check_ipv6,
    output logic        [NumEngines-1:0][PfxLenW-1:0] check_length,
    output logic        [NumEngines-1:0][  AddrW-1:0] check_prefix,
    output esn_pass_t                                 check_pass
);

  // PREFIX HELPERS
  // A mask is a prefix when no one sits below a zero, so each bit must be
  // covered by the bit above it.
  function automatic logic is_prefix128(input logic [AddrW-1:0] mask);
    return (mask[AddrW-2:0] & ~mask[AddrW-1:1]) == '0;
  endfunction

  function automatic logic is_prefix32(input logic [AddrW-1:0] mask);
    return (mask[AddrW-1:Ipv4W] == '0) && ((mask[Ipv4W-2:0] & ~mask[Ipv4W-1:1]) == '0);
  endfunction

  function automatic logic [PfxLenW-1:0] ones_count(input logic [AddrW-1:0] mask);
    logic [PfxLenW-1:0] count;
    count = '0;
    for (int i = 0; i < AddrW; i++) begin
      count = count + PfxLenW'(mask[i]);
    end
    return count;
  endfunction

  // FIELD CHECKS
  // verilator lint_off UNUSEDSIGNAL
  esn_spec_t spec;  // EtherType and protocol values are unused here
  // verilator lint_on UNUSEDSIGNAL
  logic      family_ipv6;
  logic      sip_bad;
  logic      dip_bad;
  logic      mask_bad;
  logic      range_bad;

  assign spec = update_cmd_q.spec;
  assign family_ipv6 = spec.key_type_value;

  always_comb begin
    if (!spec.key_type_mask) begin
      sip_bad = (spec.sip_mask != '0);
      dip_bad = (spec.dip_mask != '0);
    end else if (family_ipv6) begin
      sip_bad = !is_prefix128(spec.sip_mask);
      dip_bad = !is_prefix128(spec.dip_mask);
    end else begin
      sip_bad = !is_prefix32(spec.sip_mask);
      dip_bad = !is_prefix32(spec.dip_mask);
    end
  end

  assign mask_bad = ((spec.ethertype_mask != '0) && (spec.ethertype_mask != '1)) ||
      ((spec.proto_mask != '0) && (spec.proto_mask != '1));
  assign range_bad = (spec.sport_lo > spec.sport_hi) || (spec.dport_lo > spec.dport_hi);

  // PASS FIELDS
  esn_pass_t pass_fields;

  always_comb begin
    pass_fields = '0;
    pass_fields.mode = PassWrite;
    pass_fields.eth_any = (spec.ethertype_mask == '0);
    pass_fields.proto_any = (spec.proto_mask == '0);
    pass_fields.small_value = {
      spec.policy_value,
      spec.key_type_value,
      spec.in_port_value,
      spec.vlan_value,
      spec.pcp_value,
      spec.dscp_value
    };
    pass_fields.small_mask = {
      spec.policy_mask,
      spec.key_type_mask,
      spec.in_port_mask,
      spec.vlan_mask,
      spec.pcp_mask,
      spec.dscp_mask
    };
    pass_fields.mac_value = {spec.dmac_value, spec.smac_value};
    pass_fields.mac_mask = {spec.dmac_mask, spec.smac_mask};
    pass_fields.sport_lo = spec.sport_lo;
    pass_fields.sport_hi = spec.sport_hi;
    pass_fields.dport_lo = spec.dport_lo;
    pass_fields.dport_hi = spec.dport_hi;
  end

  // FIRST FAILING CHECK
  // The rule table entry is read while the spec checks settle, so state and
  // parity arrive one cycle after the command.
  // Which checks apply to each opcode. A rebuild reads an entry that may be
  // bad, so it skips the state and parity checks; the repair-open and
  // label-rebuild targets are checked by the repair logic.
  // Parity of the rule's own entry is checked ahead of EXISTS and ABSENT
  // because a bad entry's valid bit cannot be trusted.
  logic spec_bad_q;
  logic is_insert;
  logic uses_rule;
  logic needs_rule;
  logic uses_spec;
  logic reads_entry;

  assign is_insert = (update_cmd_q.opcode == OpInsert);
  assign check_index_bad = ({22'd0, update_cmd_q.rule} >= NumRules);

  always_comb begin
    uses_rule   = 1'b0;
    needs_rule  = 1'b0;
    uses_spec   = 1'b0;
    reads_entry = 1'b0;
    unique case (update_cmd_q.opcode)
      OpInsert: begin
        uses_rule   = 1'b1;
        uses_spec   = 1'b1;
        reads_entry = 1'b1;
      end
      OpModify, OpRepairRule: begin
        uses_rule   = 1'b1;
        needs_rule  = 1'b1;
        uses_spec   = 1'b1;
        reads_entry = 1'b1;
      end
      OpDelete, OpMove, OpCounters: begin
        uses_rule   = 1'b1;
        needs_rule  = 1'b1;
        reads_entry = 1'b1;
      end
      OpRebuildRule: begin
        uses_rule = 1'b1;
        uses_spec = 1'b1;
      end
      OpRebuildLabel: begin
        uses_spec = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    check_fail = 1'b1;
    check_code = StOk;
    if ((update_cmd_q.opcode < OpInsert) || (update_cmd_q.opcode > OpRebuildLabel)) begin
      check_code = StBadOpcode;
    end else if (uses_rule && check_index_bad) begin
      check_code = StBadIndex;
    end else if (reads_entry && rtab_error) begin
      check_code = StTableError;
    end else if (is_insert && rtab_valid) begin
      check_code = StExists;
    end else if (needs_rule && !rtab_valid) begin
      check_code = StAbsent;
    end else if (uses_spec && spec_bad_q) begin
      check_code = StBadSpec;
    end else begin
      check_fail = 1'b0;
    end
  end

  // REGISTERED RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_bad_q <= 1'b0;
      check_mac <= 1'b0;
      check_ipv6 <= 1'b0;
      check_length <= '0;
      check_prefix <= '0;
      check_pass <= '0;
    end else begin
      spec_bad_q <= sip_bad || dip_bad || mask_bad || range_bad;
      check_mac <= (spec.dmac_mask != '0) || (spec.smac_mask != '0);
      check_ipv6 <= family_ipv6;
      check_length[0] <= ones_count(spec.sip_mask);
      check_length[1] <= ones_count(spec.dip_mask);
      check_prefix[0] <= spec.sip_value & spec.sip_mask;
      check_prefix[1] <= spec.dip_value & spec.dip_mask;
      check_pass <= pass_fields;
    end
  end

endmodule
