// EtherType and protocol value maps.
module esn_vmap
  import esn_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 intake_adv,
    // verilator lint_off UNUSEDSIGNAL
    // Only the stage 1 slot kind and two key fields are used.
    input  esn_slot_t           [ NumStages-1:0] intake_slot,
    input  esn_key_t                             intake_key_s0,
    // verilator lint_on UNUSEDSIGNAL
    output logic                [  EthCodeW-1:0] vmap_bvmem_eth_code_s2,
    output logic                [ProtoCodeW-1:0] vmap_bvmem_proto_code_s2,
    output logic                                 vmap_resolve_error_s2,
    output esn_err_rpt_t                         vmap_scrub_err,
    input  esn_vmap_eth_ctl_t                    update_vmap_eth_ctl,
    output esn_vmap_eth_sts_t                    vmap_update_eth_sts,
    input  esn_vmap_proto_ctl_t                  update_vmap_proto_ctl,
    output esn_vmap_proto_sts_t                  vmap_update_proto_sts
);

  typedef struct packed {
    logic                 valid;
    logic [EthTypeW-1:0]  value;
    logic [RefCountW-1:0] count;
    logic                 parity;  // even, over value and valid
  } eth_entry_t;

  typedef struct packed {
    logic                 valid;
    logic [ProtoW-1:0]    value;
    logic [RefCountW-1:0] count;
    logic                 parity;
  } proto_entry_t;

  eth_entry_t [NumEthEntries-1:0] eth_entry_q;
  proto_entry_t [NumProtoEntries-1:0] proto_entry_q;

  // ENTRY PARITY
  logic [NumEthEntries-1:0] eth_entry_bad;
  logic [NumProtoEntries-1:0] proto_entry_bad;

  always_comb begin
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_entry_bad[i] = ^{eth_entry_q[i].valid, eth_entry_q[i].value, eth_entry_q[i].parity};
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_entry_bad[i] = ^{proto_entry_q[i].valid, proto_entry_q[i].value,
                             proto_entry_q[i].parity};
    end
  end

  // UPDATE QUERY
  // An entry with bad parity is neither hit nor free, so a take never seals
  // a damaged value under fresh parity and never reuses an entry that rules
  // may still reference.
  logic [NumEthEntries-1:0] eth_query_hit;
  logic [NumEthEntries-1:0] eth_free;
  logic [NumProtoEntries-1:0] proto_query_hit;
  logic [NumProtoEntries-1:0] proto_free;

  always_comb begin
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_query_hit[i] = !eth_entry_bad[i] && eth_entry_q[i].valid &&
          (eth_entry_q[i].value == update_vmap_eth_ctl.value);
      eth_free[i] = !eth_entry_bad[i] && !eth_entry_q[i].valid;
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_query_hit[i] = !proto_entry_bad[i] && proto_entry_q[i].valid &&
          (proto_entry_q[i].value == update_vmap_proto_ctl.value);
      proto_free[i] = !proto_entry_bad[i] && !proto_entry_q[i].valid;
    end
  end

  always_comb begin
    vmap_update_eth_sts = '0;
    vmap_update_eth_sts.hit = |eth_query_hit;
    vmap_update_eth_sts.room = |eth_free;
    for (int i = NumEthEntries - 1; i >= 0; i--) begin
      if (eth_free[i] && !vmap_update_eth_sts.hit) begin
        vmap_update_eth_sts.code = EthCodeW'(i);
      end
    end
    for (int i = 0; i < NumEthEntries; i++) begin
      if (eth_query_hit[i]) begin
        vmap_update_eth_sts.code = EthCodeW'(i);
      end
    end
  end

  always_comb begin
    vmap_update_proto_sts = '0;
    vmap_update_proto_sts.hit = |proto_query_hit;
    vmap_update_proto_sts.room = |proto_free;
    for (int i = NumProtoEntries - 1; i >= 0; i--) begin
      if (proto_free[i] && !vmap_update_proto_sts.hit) begin
        vmap_update_proto_sts.code = ProtoCodeW'(i);
      end
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      if (proto_query_hit[i]) begin
        vmap_update_proto_sts.code = ProtoCodeW'(i);
      end
    end
  end

  // TAKE SELECT
  // The entry that a take writes is picked one-hot, the hit entry or else the
  // lowest free one, so the write enables do not wait for the code encoder.
  // A value has at most one good entry, so the hit vector is one-hot.
  logic [NumEthEntries-1:0] eth_take_sel;
  logic [NumProtoEntries-1:0] proto_take_sel;

  always_comb begin
    logic eth_free_below;
    logic proto_free_below;
    eth_free_below = 1'b0;
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_take_sel[i] = update_vmap_eth_ctl.take && ((|eth_query_hit) ? eth_query_hit[i] :
          (eth_free[i] && !eth_free_below));
      eth_free_below = eth_free_below || eth_free[i];
    end
    proto_free_below = 1'b0;
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_take_sel[i] = update_vmap_proto_ctl.take && ((|proto_query_hit) ?
          proto_query_hit[i] : (proto_free[i] && !proto_free_below));
      proto_free_below = proto_free_below || proto_free[i];
    end
  end

  // ENTRY UPDATE
  // A release is taken by a bad entry too, and the last one zeroes it with
  // good parity. A bad entry that no rule references is zeroed on the advance
  // that reports it.
  logic                  eth_report;
  logic                  proto_report;
  logic [  EthCodeW-1:0] eth_bad_row;
  logic [ProtoCodeW-1:0] proto_bad_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_entry_q <= '0;
    end else begin
      for (int i = 0; i < NumEthEntries; i++) begin
        if (eth_take_sel[i]) begin
          eth_entry_q[i].count  <= vmap_update_eth_sts.hit ? eth_entry_q[i].count + 1'b1 : RefCountW'(1);
          eth_entry_q[i].valid <= 1'b1;
          eth_entry_q[i].value <= update_vmap_eth_ctl.value;
          eth_entry_q[i].parity <= ~^update_vmap_eth_ctl.value;
        end else if (update_vmap_eth_ctl.drop && (update_vmap_eth_ctl.code == EthCodeW'(i)) &&
                     (eth_entry_q[i].valid || eth_entry_bad[i])) begin
          eth_entry_q[i].count <= eth_entry_q[i].count - 1'b1;
          if (eth_entry_q[i].count == RefCountW'(1)) begin
            eth_entry_q[i] <= '0;
          end
        end else if (eth_report && (eth_bad_row == EthCodeW'(i)) &&
                     (eth_entry_q[i].count == '0)) begin
          eth_entry_q[i] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_entry_q <= '0;
    end else begin
      for (int i = 0; i < NumProtoEntries; i++) begin
        if (proto_take_sel[i]) begin
          proto_entry_q[i].count <= vmap_update_proto_sts.hit ?
              proto_entry_q[i].count + 1'b1 : RefCountW'(1);
          proto_entry_q[i].valid <= 1'b1;
          proto_entry_q[i].value <= update_vmap_proto_ctl.value;
          proto_entry_q[i].parity <= ~^update_vmap_proto_ctl.value;
        end else if (update_vmap_proto_ctl.drop &&
                     (update_vmap_proto_ctl.code == ProtoCodeW'(i)) &&
                     (proto_entry_q[i].valid || proto_entry_bad[i])) begin
          proto_entry_q[i].count <= proto_entry_q[i].count - 1'b1;
          if (proto_entry_q[i].count == RefCountW'(1)) begin
            proto_entry_q[i] <= '0;
          end
        end else if (proto_report && (proto_bad_row == ProtoCodeW'(i)) &&
                     (proto_entry_q[i].count == '0)) begin
          proto_entry_q[i] <= '0;
        end
      end
    end
  end

  // STAGE 1 KEY FIELDS
  logic [EthTypeW-1:0] key_ethertype_s1;
  logic [  ProtoW-1:0] key_proto_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_ethertype_s1 <= '0;
      key_proto_s1 <= '0;
    end else if (intake_adv) begin
      key_ethertype_s1 <= intake_key_s0.ethertype;
      key_proto_s1 <= intake_key_s0.proto;
    end
  end

  // STAGE 1 COMPARE
  logic [  NumEthEntries-1:0] eth_key_hit_s1;
  logic [  NumEthEntries-1:0] eth_bad_s1;
  logic [NumProtoEntries-1:0] proto_key_hit_s1;
  logic [NumProtoEntries-1:0] proto_bad_s1;
  logic [       EthCodeW-1:0] eth_code_s1;
  logic [     ProtoCodeW-1:0] proto_code_s1;

  always_comb begin
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_key_hit_s1[i] = eth_entry_q[i].valid && (eth_entry_q[i].value == key_ethertype_s1);
      eth_bad_s1[i] = eth_entry_bad[i];
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_key_hit_s1[i] = proto_entry_q[i].valid && (proto_entry_q[i].value == key_proto_s1);
      proto_bad_s1[i] = proto_entry_bad[i];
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

  // STAGE 2 REGISTERS
  logic slot_key_s1;
  logic slot_reports_s1;

  assign slot_key_s1 = (intake_slot[StageHash].kind == SlotKey);
  assign slot_reports_s1 = slot_key_s1 || (intake_slot[StageHash].kind == SlotIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vmap_bvmem_eth_code_s2 <= EthCodeOther;
      vmap_bvmem_proto_code_s2 <= ProtoCodeOther;
      vmap_resolve_error_s2 <= 1'b0;
    end else if (intake_adv) begin
      vmap_bvmem_eth_code_s2 <= eth_code_s1;
      vmap_bvmem_proto_code_s2 <= proto_code_s1;
      vmap_resolve_error_s2 <= slot_key_s1 && ((|eth_bad_s1) || (|proto_bad_s1));
    end
  end

  // ERROR REPORT
  // Raised only in the advancing cycle, so a stalled slot reports once.
  assign eth_report = intake_adv && slot_reports_s1 && (|eth_bad_s1);
  assign proto_report = intake_adv && slot_reports_s1 && !(|eth_bad_s1) && (|proto_bad_s1);

  always_comb begin
    eth_bad_row = '0;
    for (int i = NumEthEntries - 1; i >= 0; i--) begin
      if (eth_bad_s1[i]) begin
        eth_bad_row = EthCodeW'(i);
      end
    end
    proto_bad_row = '0;
    for (int i = NumProtoEntries - 1; i >= 0; i--) begin
      if (proto_bad_s1[i]) begin
        proto_bad_row = ProtoCodeW'(i);
      end
    end
  end

  always_comb begin
    vmap_scrub_err = '0;
    if (intake_adv && slot_reports_s1) begin
      if (|eth_bad_s1) begin
        vmap_scrub_err.valid = 1'b1;
        vmap_scrub_err.table_id = TblVmapEth;
        vmap_scrub_err.row = ErrRowW'(eth_bad_row);
      end else if (|proto_bad_s1) begin
        vmap_scrub_err.valid = 1'b1;
        vmap_scrub_err.table_id = TblVmapProto;
        vmap_scrub_err.row = ErrRowW'(proto_bad_row);
      end
    end
  end

endmodule
