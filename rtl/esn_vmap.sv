// EtherType and protocol value maps.
module esn_vmap
  import esn_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                intake_adv,
    // verilator lint_off UNUSEDSIGNAL
    // Only the stage 1 slot kind and lanes and two key fields are used.
    input  esn_slot_t           [NumStages-1:0]                 intake_slot,
    input  esn_key_t            [ NumLanes-1:0]                 intake_key_s0,
    // verilator lint_on UNUSEDSIGNAL
    output logic                [ NumLanes-1:0][  EthCodeW-1:0] vmap_bvmem_eth_code_s2,
    output logic                [ NumLanes-1:0][ProtoCodeW-1:0] vmap_bvmem_proto_code_s2,
    output logic                [ NumLanes-1:0]                 vmap_resolve_error_s2,
    output esn_err_rpt_t                                        vmap_scrub_err,
    input  esn_vmap_eth_ctl_t                                   update_vmap_eth_ctl,
    output esn_vmap_eth_sts_t                                   vmap_update_eth_sts,
    input  esn_vmap_proto_ctl_t                                 update_vmap_proto_ctl,
    output esn_vmap_proto_sts_t                                 vmap_update_proto_sts
);

  // ENTRIES
  // The reference count is kept twice, each copy with its own parity bit, so
  // a flipped count bit is corrected from the other copy. A count that parity
  // could only detect would leave no safe release: a low count frees an entry
  // that rules still use, and a high one never frees it.
  typedef struct packed {
    logic                 valid;
    logic [EthTypeW-1:0]  value;
    logic [RefCountW-1:0] count;
    logic                 parity;  // even, over value and valid
    logic                 count_parity;  // even, over count
    logic [RefCountW-1:0] count_copy;
    logic                 copy_parity;  // even, over count_copy
  } eth_entry_t;

  typedef struct packed {
    logic                 valid;
    logic [ProtoW-1:0]    value;
    logic [RefCountW-1:0] count;
    logic                 parity;
    logic                 count_parity;
    logic [RefCountW-1:0] count_copy;
    logic                 copy_parity;
  } proto_entry_t;

  // one count copy with its parity bit, as a take or release writes both
  typedef struct packed {
    logic [RefCountW-1:0] count;
    logic                 parity;
  } count_word_t;

  function automatic count_word_t count_word(input logic [RefCountW-1:0] count);
    return {count, ^count};
  endfunction

  eth_entry_t [NumEthEntries-1:0] eth_entry_q;
  proto_entry_t [NumProtoEntries-1:0] proto_entry_q;

  // ENTRY PARITY
  // An entry is bad when its valid bit or value fails parity. A count copy
  // that fails parity is only reported and corrected; a count with both
  // copies bad is lost.
  logic [NumEthEntries-1:0] eth_entry_bad;
  logic [NumEthEntries-1:0] eth_count_bad;
  logic [NumEthEntries-1:0] eth_copy_bad;
  logic [NumEthEntries-1:0] eth_count_lost;
  logic [NumProtoEntries-1:0] proto_entry_bad;
  logic [NumProtoEntries-1:0] proto_count_bad;
  logic [NumProtoEntries-1:0] proto_copy_bad;
  logic [NumProtoEntries-1:0] proto_count_lost;

  always_comb begin
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_entry_bad[i] = ^{eth_entry_q[i].valid, eth_entry_q[i].value, eth_entry_q[i].parity};
      eth_count_bad[i] = ^{eth_entry_q[i].count, eth_entry_q[i].count_parity};
      eth_copy_bad[i] = ^{eth_entry_q[i].count_copy, eth_entry_q[i].copy_parity};
      eth_count_lost[i] = eth_count_bad[i] && eth_copy_bad[i];
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_entry_bad[i] = ^{proto_entry_q[i].valid, proto_entry_q[i].value,
                             proto_entry_q[i].parity};
      proto_count_bad[i] = ^{proto_entry_q[i].count, proto_entry_q[i].count_parity};
      proto_copy_bad[i] = ^{proto_entry_q[i].count_copy, proto_entry_q[i].copy_parity};
      proto_count_lost[i] = proto_count_bad[i] && proto_copy_bad[i];
    end
  end

  // GOOD COUNT AND ITS NEXT VALUES
  // Each copy is stepped and compared on its own and the good one is picked
  // last, so the count parity check runs beside the adders, not ahead of them.
  function automatic count_word_t count_step(input logic [RefCountW-1:0] count,
                                             input logic [RefCountW-1:0] copy,
                                             input logic count_bad, input logic up);
    count_word_t from_count;
    count_word_t from_copy;
    from_count = count_word(up ? count + 1'b1 : count - 1'b1);
    from_copy  = count_word(up ? copy + 1'b1 : copy - 1'b1);
    return count_bad ? from_copy : from_count;
  endfunction

  function automatic logic count_is(input logic [RefCountW-1:0] count,
                                    input logic [RefCountW-1:0] copy, input logic count_bad,
                                    input logic [RefCountW-1:0] value);
    logic count_equal;
    logic copy_equal;
    count_equal = (count == value);
    copy_equal  = (copy == value);
    return count_bad ? copy_equal : count_equal;
  endfunction

  count_word_t [NumEthEntries-1:0] eth_count_up;
  count_word_t [NumEthEntries-1:0] eth_count_down;
  logic [NumEthEntries-1:0] eth_count_zero;
  logic [NumEthEntries-1:0] eth_count_one;
  count_word_t [NumProtoEntries-1:0] proto_count_up;
  count_word_t [NumProtoEntries-1:0] proto_count_down;
  logic [NumProtoEntries-1:0] proto_count_zero;
  logic [NumProtoEntries-1:0] proto_count_one;

  always_comb begin
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_count_up[i] =
          count_step(eth_entry_q[i].count, eth_entry_q[i].count_copy, eth_count_bad[i], 1'b1);
      eth_count_down[i] =
          count_step(eth_entry_q[i].count, eth_entry_q[i].count_copy, eth_count_bad[i], 1'b0);
      eth_count_zero[i] = count_is(eth_entry_q[i].count, eth_entry_q[i].count_copy,
                                   eth_count_bad[i], RefCountW'(0));
      eth_count_one[i] = count_is(eth_entry_q[i].count, eth_entry_q[i].count_copy, eth_count_bad[i],
                                  RefCountW'(1));
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_count_up[i] =
          count_step(proto_entry_q[i].count, proto_entry_q[i].count_copy, proto_count_bad[i], 1'b1);
      proto_count_down[i] =
          count_step(proto_entry_q[i].count, proto_entry_q[i].count_copy, proto_count_bad[i], 1'b0);
      proto_count_zero[i] = count_is(proto_entry_q[i].count, proto_entry_q[i].count_copy,
                                     proto_count_bad[i], RefCountW'(0));
      proto_count_one[i] = count_is(proto_entry_q[i].count, proto_entry_q[i].count_copy,
                                    proto_count_bad[i], RefCountW'(1));
    end
  end

  // UPDATE QUERY
  // An entry with bad parity is neither hit nor free, so a take never seals
  // a damaged value under fresh parity and never reuses an entry that rules
  // may still reference. An entry whose count is lost is not free either.
  // A hit is a good valid entry of the value. The entry's own parity check
  // stands in for a compare with the parity a take would write, so the
  // update engine's value reaches the answer through the compares alone and
  // its parity tree only feeds the write register.
  logic                       eth_query_parity;
  logic                       proto_query_parity;
  logic [  NumEthEntries-1:0] eth_query_hit;
  logic [  NumEthEntries-1:0] eth_free;
  logic [NumProtoEntries-1:0] proto_query_hit;
  logic [NumProtoEntries-1:0] proto_free;

  assign eth_query_parity   = ~^update_vmap_eth_ctl.value;
  assign proto_query_parity = ~^update_vmap_proto_ctl.value;

  always_comb begin
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_query_hit[i] = eth_entry_q[i].valid && !eth_entry_bad[i]
          && (eth_entry_q[i].value == update_vmap_eth_ctl.value);
      eth_free[i] = !eth_entry_bad[i] && !eth_count_lost[i] && !eth_entry_q[i].valid;
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_query_hit[i] = proto_entry_q[i].valid && !proto_entry_bad[i]
          && (proto_entry_q[i].value == update_vmap_proto_ctl.value);
      proto_free[i] = !proto_entry_bad[i] && !proto_count_lost[i] && !proto_entry_q[i].valid;
    end
  end

  esn_vmap_eth_sts_t   eth_query_sts;
  esn_vmap_proto_sts_t proto_query_sts;

  // The code of the lowest free entry depends on the entries alone, and the
  // one-hot hit vector is encoded by an AND-OR, so the value reaches the code
  // through one select at the end instead of through the free priority chain.
  logic [  EthCodeW-1:0] eth_hit_code;
  logic [  EthCodeW-1:0] eth_free_code;
  logic [ProtoCodeW-1:0] proto_hit_code;
  logic [ProtoCodeW-1:0] proto_free_code;

  always_comb begin
    eth_hit_code  = '0;
    eth_free_code = '0;
    for (int i = NumEthEntries - 1; i >= 0; i--) begin
      if (eth_free[i]) begin
        eth_free_code = EthCodeW'(i);
      end
    end
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_hit_code = eth_hit_code | (EthCodeW'(i) & {EthCodeW{eth_query_hit[i]}});
    end
    eth_query_sts = '0;
    eth_query_sts.hit = |eth_query_hit;
    eth_query_sts.room = |eth_free;
    eth_query_sts.code = eth_query_sts.hit ? eth_hit_code : eth_free_code;
  end

  always_comb begin
    proto_hit_code  = '0;
    proto_free_code = '0;
    for (int i = NumProtoEntries - 1; i >= 0; i--) begin
      if (proto_free[i]) begin
        proto_free_code = ProtoCodeW'(i);
      end
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_hit_code = proto_hit_code | (ProtoCodeW'(i) & {ProtoCodeW{proto_query_hit[i]}});
    end
    proto_query_sts = '0;
    proto_query_sts.hit = |proto_query_hit;
    proto_query_sts.room = |proto_free;
    proto_query_sts.code = proto_query_sts.hit ? proto_hit_code : proto_free_code;
  end

  // ANSWER REGISTER
  // The answer leaves the unit from a register, so no path runs from the
  // control input to the status output. The update engine reads it in the
  // cycle after it presents the value. It reflects the entries of the query
  // cycle, and a take or release is in the entries from the second cycle
  // after its pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vmap_update_eth_sts   <= '0;
      vmap_update_proto_sts <= '0;
    end else begin
      vmap_update_eth_sts   <= eth_query_sts;
      vmap_update_proto_sts <= proto_query_sts;
    end
  end

  // TAKE AND RELEASE SELECT
  // The entry that a take writes is picked one-hot, the hit entry or else the
  // lowest free one, so the write enables do not wait for the code encoder.
  // A value has at most one good entry, so the hit vector is one-hot. A
  // release is taken by a bad entry too.
  logic [  NumEthEntries-1:0] eth_take_sel;
  logic [  NumEthEntries-1:0] eth_drop_sel;
  logic [NumProtoEntries-1:0] proto_take_sel;
  logic [NumProtoEntries-1:0] proto_drop_sel;

  always_comb begin
    logic eth_free_below;
    logic proto_free_below;
    eth_free_below = 1'b0;
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_take_sel[i] = update_vmap_eth_ctl.take && ((|eth_query_hit) ? eth_query_hit[i] :
          (eth_free[i] && !eth_free_below));
      eth_free_below = eth_free_below || eth_free[i];
      eth_drop_sel[i] = update_vmap_eth_ctl.drop && (update_vmap_eth_ctl.code == EthCodeW'(i)) &&
          (eth_entry_q[i].valid || eth_entry_bad[i]);
    end
    proto_free_below = 1'b0;
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_take_sel[i] = update_vmap_proto_ctl.take && ((|proto_query_hit) ?
          proto_query_hit[i] : (proto_free[i] && !proto_free_below));
      proto_free_below = proto_free_below || proto_free[i];
      proto_drop_sel[i] = update_vmap_proto_ctl.drop &&
          (update_vmap_proto_ctl.code == ProtoCodeW'(i)) &&
          (proto_entry_q[i].valid || proto_entry_bad[i]);
    end
  end

  // WRITE DATA
  // The new count comes from the hit entry or the released one through
  // one-hot selects, not a priority chain. A take writes the whole entry and
  // so does a last release, as zeros. A lost count is left as it is: takes
  // and releases do not change it and its entry is never zeroed, so no rule
  // loses its code.
  logic        [  NumEthEntries-1:0] eth_write_sel;
  count_word_t                       eth_write_count;
  logic                              eth_write_whole;
  logic        [NumProtoEntries-1:0] proto_write_sel;
  count_word_t                       proto_write_count;
  logic                              proto_write_whole;

  always_comb begin
    eth_write_sel   = (eth_take_sel | eth_drop_sel) & ~eth_count_lost;
    eth_write_count = '0;
    eth_write_whole = 1'b1;
    if (update_vmap_eth_ctl.take && !eth_query_sts.hit) begin
      eth_write_count = count_word(RefCountW'(1));
    end else if (update_vmap_eth_ctl.take) begin
      for (int i = 0; i < NumEthEntries; i++) begin
        eth_write_count = eth_write_count |
            (eth_count_up[i] & {$bits(count_word_t) {eth_query_hit[i]}});
      end
    end else begin
      eth_write_whole = 1'b0;
      for (int i = 0; i < NumEthEntries; i++) begin
        if (update_vmap_eth_ctl.code == EthCodeW'(i)) begin
          eth_write_count = eth_write_count | eth_count_down[i];
          eth_write_whole = eth_write_whole | eth_count_one[i];
        end
      end
    end
  end

  always_comb begin
    proto_write_sel   = (proto_take_sel | proto_drop_sel) & ~proto_count_lost;
    proto_write_count = '0;
    proto_write_whole = 1'b1;
    if (update_vmap_proto_ctl.take && !proto_query_sts.hit) begin
      proto_write_count = count_word(RefCountW'(1));
    end else if (update_vmap_proto_ctl.take) begin
      for (int i = 0; i < NumProtoEntries; i++) begin
        proto_write_count = proto_write_count |
            (proto_count_up[i] & {$bits(count_word_t) {proto_query_hit[i]}});
      end
    end else begin
      proto_write_whole = 1'b0;
      for (int i = 0; i < NumProtoEntries; i++) begin
        if (update_vmap_proto_ctl.code == ProtoCodeW'(i)) begin
          proto_write_count = proto_write_count | proto_count_down[i];
          proto_write_whole = proto_write_whole | proto_count_one[i];
        end
      end
    end
  end

  // WRITE REGISTER
  // A take or release is written in the cycle after its pulse, from these
  // registers, so each entry register loads through one select. The update
  // engine sends no take or release in the cycle after either.
  logic        [  NumEthEntries-1:0] eth_write_q;
  count_word_t                       eth_write_count_q;
  logic                              eth_write_whole_q;
  logic                              eth_write_valid_q;
  logic        [       EthTypeW-1:0] eth_write_value_q;
  logic                              eth_write_parity_q;
  logic        [NumProtoEntries-1:0] proto_write_q;
  count_word_t                       proto_write_count_q;
  logic                              proto_write_whole_q;
  logic                              proto_write_valid_q;
  logic        [         ProtoW-1:0] proto_write_value_q;
  logic                              proto_write_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_write_q <= '0;
      eth_write_count_q <= '0;
      eth_write_whole_q <= 1'b0;
      eth_write_valid_q <= 1'b0;
      eth_write_value_q <= '0;
      eth_write_parity_q <= 1'b0;
    end else begin
      eth_write_q <= eth_write_sel;
      if (update_vmap_eth_ctl.take || update_vmap_eth_ctl.drop) begin
        eth_write_count_q  <= eth_write_count;
        eth_write_whole_q  <= eth_write_whole;
        eth_write_valid_q  <= update_vmap_eth_ctl.take;
        eth_write_value_q  <= update_vmap_eth_ctl.take ? update_vmap_eth_ctl.value : '0;
        eth_write_parity_q <= update_vmap_eth_ctl.take && eth_query_parity;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_write_q <= '0;
      proto_write_count_q <= '0;
      proto_write_whole_q <= 1'b0;
      proto_write_valid_q <= 1'b0;
      proto_write_value_q <= '0;
      proto_write_parity_q <= 1'b0;
    end else begin
      proto_write_q <= proto_write_sel;
      if (update_vmap_proto_ctl.take || update_vmap_proto_ctl.drop) begin
        proto_write_count_q  <= proto_write_count;
        proto_write_whole_q  <= proto_write_whole;
        proto_write_valid_q  <= update_vmap_proto_ctl.take;
        proto_write_value_q  <= update_vmap_proto_ctl.take ? update_vmap_proto_ctl.value : '0;
        proto_write_parity_q <= update_vmap_proto_ctl.take && proto_query_parity;
      end
    end
  end

  // CORRECTION REGISTER
  // A reported entry is corrected in the cycle after its report. What to do
  // is decided for every entry from the entry as it reads in each cycle and
  // held in registers beside the registered grant, so the entry parity and
  // the report pick reach neither these registers nor the entry write
  // enables. A take or release that lands on the entry at the report edge
  // rewrites both count copies and cancels the correction, and one that lands
  // at the correction edge wins over it.
  logic [  NumEthEntries-1:0] eth_fix_ok;
  logic [NumProtoEntries-1:0] proto_fix_ok;
  logic [  NumEthEntries-1:0] eth_need_zero_q;  // bad entry that no rule references
  logic [  NumEthEntries-1:0] eth_need_count_q;  // count to rewrite from its copy
  logic [  NumEthEntries-1:0] eth_need_copy_q;  // copy to rewrite from the count
  logic [NumProtoEntries-1:0] proto_need_zero_q;
  logic [NumProtoEntries-1:0] proto_need_count_q;
  logic [NumProtoEntries-1:0] proto_need_copy_q;
  logic [  NumEthEntries-1:0] eth_fix_zero;
  logic [  NumEthEntries-1:0] eth_fix_count;
  logic [  NumEthEntries-1:0] eth_fix_copy;
  logic [NumProtoEntries-1:0] proto_fix_zero;
  logic [NumProtoEntries-1:0] proto_fix_count;
  logic [NumProtoEntries-1:0] proto_fix_copy;

  assign eth_fix_ok   = ~eth_write_q & ~eth_count_lost;
  assign proto_fix_ok = ~proto_write_q & ~proto_count_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_need_zero_q <= '0;
      eth_need_count_q <= '0;
      eth_need_copy_q <= '0;
      proto_need_zero_q <= '0;
      proto_need_count_q <= '0;
      proto_need_copy_q <= '0;
    end else begin
      eth_need_zero_q <= eth_fix_ok & eth_entry_bad & eth_count_zero;
      eth_need_count_q <= eth_fix_ok & ~(eth_entry_bad & eth_count_zero) & eth_count_bad;
      eth_need_copy_q <= eth_fix_ok & ~(eth_entry_bad & eth_count_zero) & eth_copy_bad;
      proto_need_zero_q <= proto_fix_ok & proto_entry_bad & proto_count_zero;
      proto_need_count_q <= proto_fix_ok & ~(proto_entry_bad & proto_count_zero) & proto_count_bad;
      proto_need_copy_q <= proto_fix_ok & ~(proto_entry_bad & proto_count_zero) & proto_copy_bad;
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_entry_q <= '0;
    end else begin
      for (int i = 0; i < NumEthEntries; i++) begin
        if (eth_write_q[i]) begin
          {eth_entry_q[i].count, eth_entry_q[i].count_parity, eth_entry_q[i].count_copy,
           eth_entry_q[i].copy_parity} <= {
            eth_write_count_q, eth_write_count_q
          };
          if (eth_write_whole_q) begin
            eth_entry_q[i].valid  <= eth_write_valid_q;
            eth_entry_q[i].value  <= eth_write_value_q;
            eth_entry_q[i].parity <= eth_write_parity_q;
          end
        end else if (eth_fix_zero[i]) begin
          eth_entry_q[i] <= '0;
        end else if (eth_fix_count[i]) begin
          eth_entry_q[i].count <= eth_entry_q[i].count_copy;
          eth_entry_q[i].count_parity <= eth_entry_q[i].copy_parity;
        end else if (eth_fix_copy[i]) begin
          eth_entry_q[i].count_copy  <= eth_entry_q[i].count;
          eth_entry_q[i].copy_parity <= eth_entry_q[i].count_parity;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_entry_q <= '0;
    end else begin
      for (int i = 0; i < NumProtoEntries; i++) begin
        if (proto_write_q[i]) begin
          {proto_entry_q[i].count, proto_entry_q[i].count_parity, proto_entry_q[i].count_copy,
           proto_entry_q[i].copy_parity} <= {
            proto_write_count_q, proto_write_count_q
          };
          if (proto_write_whole_q) begin
            proto_entry_q[i].valid  <= proto_write_valid_q;
            proto_entry_q[i].value  <= proto_write_value_q;
            proto_entry_q[i].parity <= proto_write_parity_q;
          end
        end else if (proto_fix_zero[i]) begin
          proto_entry_q[i] <= '0;
        end else if (proto_fix_count[i]) begin
          proto_entry_q[i].count <= proto_entry_q[i].count_copy;
          proto_entry_q[i].count_parity <= proto_entry_q[i].copy_parity;
        end else if (proto_fix_copy[i]) begin
          proto_entry_q[i].count_copy  <= proto_entry_q[i].count;
          proto_entry_q[i].copy_parity <= proto_entry_q[i].count_parity;
        end
      end
    end
  end

  // STAGE 1 SLOT
  // Lane 0 holds a key in every key slot. A key slot's error flag is any bad
  // valid bit or value, whichever entry the key meets, because a key never
  // reads the count. Reports cover counts too.
  logic                       slot_key_s1;
  logic                       slot_reports_s1;
  logic [       NumLanes-1:0] lane_key_s1;
  logic                       key_bad_s1;
  logic [  NumEthEntries-1:0] eth_error_s1;
  logic [NumProtoEntries-1:0] proto_error_s1;

  assign slot_key_s1 = (intake_slot[StageHash].kind == SlotKey);
  assign slot_reports_s1 = slot_key_s1 || (intake_slot[StageHash].kind == SlotIdle);
  assign key_bad_s1 = (|eth_entry_bad) || (|proto_entry_bad);
  assign eth_error_s1 = eth_entry_bad | eth_count_bad | eth_copy_bad;
  assign proto_error_s1 = proto_entry_bad | proto_count_bad | proto_copy_bad;

  // LANE COMPARES
  // Every lane has its own key registers and compares on the one copy of the
  // entries, so a second lane adds one compare load per entry bit and
  // nothing to the query or report paths.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [       EthTypeW-1:0] key_ethertype_s1;
    logic [         ProtoW-1:0] key_proto_s1;
    logic [  NumEthEntries-1:0] eth_key_hit_s1;
    logic [NumProtoEntries-1:0] proto_key_hit_s1;
    logic [       EthCodeW-1:0] eth_code_s1;
    logic [     ProtoCodeW-1:0] proto_code_s1;
    logic [       EthCodeW-1:0] eth_code_s2;
    logic [     ProtoCodeW-1:0] proto_code_s2;
    logic                       error_s2;

    if (lane == 0) begin : g_first
      assign lane_key_s1[lane] = slot_key_s1;
    end else begin : g_other
      assign lane_key_s1[lane] = slot_key_s1 && intake_slot[StageHash].lanes[lane];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        key_ethertype_s1 <= '0;
        key_proto_s1 <= '0;
      end else if (intake_adv) begin
        key_ethertype_s1 <= intake_key_s0[lane].ethertype;
        key_proto_s1 <= intake_key_s0[lane].proto;
      end
    end

    always_comb begin
      for (int i = 0; i < NumEthEntries; i++) begin
        eth_key_hit_s1[i] = eth_entry_q[i].valid && (eth_entry_q[i].value == key_ethertype_s1);
      end
      for (int i = 0; i < NumProtoEntries; i++) begin
        proto_key_hit_s1[i] = proto_entry_q[i].valid && (proto_entry_q[i].value == key_proto_s1);
      end
    end

    always_comb begin
      eth_code_s1 = EthCodeOther;
      for (int i = NumEthEntries - 1; i >= 0; i--) begin
        if (eth_key_hit_s1[i]) begin
          eth_code_s1 = EthCodeW'(i);
        end
      end
      proto_code_s1 = ProtoCodeOther;
      for (int i = NumProtoEntries - 1; i >= 0; i--) begin
        if (proto_key_hit_s1[i]) begin
          proto_code_s1 = ProtoCodeW'(i);
        end
      end
    end

    // stage 2 registers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eth_code_s2 <= EthCodeOther;
        proto_code_s2 <= ProtoCodeOther;
        error_s2 <= 1'b0;
      end else if (intake_adv) begin
        eth_code_s2 <= eth_code_s1;
        proto_code_s2 <= proto_code_s1;
        error_s2 <= lane_key_s1[lane] && key_bad_s1;
      end
    end

    assign vmap_bvmem_eth_code_s2[lane]   = eth_code_s2;
    assign vmap_bvmem_proto_code_s2[lane] = proto_code_s2;
    assign vmap_resolve_error_s2[lane]    = error_s2;
  end

  // REPORT PICK
  // Raised only in the advancing cycle, so a stalled slot reports once. The
  // protocol entries follow the EtherType entries in one round robin. The
  // request carries the advance so that the pointer moves only with a
  // report. A held slot cannot pick early, because the entries can change
  // while it waits in stage 1. The registered grant selects the correction.
  localparam int unsigned NumEntries = NumEthEntries + NumProtoEntries;

  logic [NumEntries-1:0] report_request;
  logic [NumEntries-1:0] report_grant;

  assign report_request = {proto_error_s1, eth_error_s1} &
      {NumEntries{intake_adv && slot_reports_s1}};

  esn_report_pick #(
      .NumSources(NumEntries)
  ) u_report_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .report_request(report_request),
      .report_grant  (report_grant)
  );

  // REPORT REGISTER
  // The grant is registered one-hot, beside a copy that keeps only entries
  // whose valid bit and value read good, and the report is encoded after
  // these flops, so the encoders do not follow the entry parity and the pick.
  // The report changes in the cycle after its slot advances, as from a
  // report register, and no input reaches it.
  logic [NumEntries-1:0] report_grant_q;
  logic [NumEntries-1:0] report_count_q;  // granted entry bad in a count copy only

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_grant_q <= '0;
      report_count_q <= '0;
    end else begin
      report_grant_q <= report_grant;
      report_count_q <= report_grant & ~{proto_entry_bad, eth_entry_bad};
    end
  end

  // CORRECTION SELECT
  assign eth_fix_zero    = report_grant_q[NumEthEntries-1:0] & eth_need_zero_q;
  assign eth_fix_count   = report_grant_q[NumEthEntries-1:0] & eth_need_count_q;
  assign eth_fix_copy    = report_grant_q[NumEthEntries-1:0] & eth_need_copy_q;
  assign proto_fix_zero  = report_grant_q[NumEntries-1:NumEthEntries] & proto_need_zero_q;
  assign proto_fix_count = report_grant_q[NumEntries-1:NumEthEntries] & proto_need_count_q;
  assign proto_fix_copy  = report_grant_q[NumEntries-1:NumEthEntries] & proto_need_copy_q;

  // ERROR REPORT
  // Part 0 names the valid bit and value, part 1 a count copy. The entries
  // are one copy, so a slot reports at most one entry whatever its lanes,
  // and the report names copy 0.
  logic                  eth_report;
  logic                  proto_report;
  logic                  eth_count_part;
  logic                  proto_count_part;
  logic [  EthCodeW-1:0] eth_bad_row;
  logic [ProtoCodeW-1:0] proto_bad_row;

  assign eth_report       = |report_grant_q[NumEthEntries-1:0];
  assign proto_report     = |report_grant_q[NumEntries-1:NumEthEntries];
  assign eth_count_part   = |report_count_q[NumEthEntries-1:0];
  assign proto_count_part = |report_count_q[NumEntries-1:NumEthEntries];

  always_comb begin
    eth_bad_row = '0;
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_bad_row = eth_bad_row | (EthCodeW'(i) & {EthCodeW{report_grant_q[i]}});
    end
    proto_bad_row = '0;
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_bad_row = proto_bad_row |
          (ProtoCodeW'(i) & {ProtoCodeW{report_grant_q[NumEthEntries+i]}});
    end
  end

  always_comb begin
    vmap_scrub_err = '0;
    if (eth_report) begin
      vmap_scrub_err.valid = 1'b1;
      vmap_scrub_err.table_id = TblVmapEth;
      vmap_scrub_err.part = ErrPartW'(eth_count_part);
      vmap_scrub_err.row = ErrRowW'(eth_bad_row);
    end else if (proto_report) begin
      vmap_scrub_err.valid = 1'b1;
      vmap_scrub_err.table_id = TblVmapProto;
      vmap_scrub_err.part = ErrPartW'(proto_count_part);
      vmap_scrub_err.row = ErrRowW'(proto_bad_row);
    end
  end

endmodule
