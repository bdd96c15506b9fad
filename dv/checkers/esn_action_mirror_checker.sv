// Simulation copy of the formal counter properties of esn_action.
module esn_action_mirror_checker
  import esn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           intake_adv,
    input esn_slot_t      [NumStages-1:0] intake_slot,
    input esn_key_t       [ NumLanes-1:0] intake_key_s0,
    input esn_lookup_t    [ NumLanes-1:0] resolve_lookup_s12,
    input logic           [ NumLanes-1:0] action_intake_error_s12,
    input esn_count_rsp_t                 action_update_count_rsp
);

  localparam int unsigned NumBanks = 2;

  typedef struct packed {
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
  } count_t;

  // a counter read on its way to the response
  typedef struct packed {
    logic   valid;
    logic   known;  // the bank was cleared since reset
    count_t value;
  } read_t;

  // PACKET LENGTHS
  logic [PktLenW-1:0] length_q[NumLanes][NumStages];

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        length_q[lane][1] <= intake_key_s0[lane].pkt_len;
        for (int stage = 2; stage < NumStages; stage++) begin
          length_q[lane][stage] <= length_q[lane][stage-1];
        end
      end
    end
  end

  // GHOST COUNTS
  // One count per rule and slot parity, holding the hits of every lane,
  // because a count slot answers the sum of the lanes. The banks are not
  // cleared by reset, so a count is known from its first read with clear,
  // which every insert makes.
  esn_slot_t slot_s12;
  logic [NumLanes-1:0] hit_s12;
  logic [NumLanes-1:0][RuleW-1:0] hit_rule_s12;
  logic count_s12;
  logic bank_s12;
  logic [RuleW-1:0] rule_s12;
  count_t ghost_q[NumBanks][NumRules];
  logic [NumRules-1:0] known_q[NumBanks];
  read_t read_q;
  read_t data_q;

  assign slot_s12 = intake_slot[StageResult];
  assign bank_s12 = slot_s12.parity;
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    assign hit_s12[lane] = intake_adv && slot_s12.kind == SlotKey
        && ((NumLanes == 1) || slot_s12.lanes[lane]) && resolve_lookup_s12[lane].hit
        && !resolve_lookup_s12[lane].error && !action_intake_error_s12[lane];
    assign hit_rule_s12[lane] = resolve_lookup_s12[lane].rule;
  end

  assign count_s12 = intake_adv && slot_s12.kind == SlotUpdate && slot_s12.uop == UopCount;
  assign rule_s12 = count_s12 ? slot_s12.arg[RuleW-1:0] : hit_rule_s12[0];

  // When both lanes of a beat hit one rule, lane 0 adds both hits.
  logic   [NumLanes-1:0] add_s12;
  count_t [NumLanes-1:0] add_value_s12;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      add_s12[lane] = hit_s12[lane] && int'(hit_rule_s12[lane]) < int'(NumRules);
      add_value_s12[lane].packets = PktCountW'(1);
      add_value_s12[lane].bytes = ByteCountW'(length_q[lane][StageResult]);
    end
    if (NumLanes > 1 && add_s12[0] && add_s12[NumLanes-1]
        && hit_rule_s12[0] == hit_rule_s12[NumLanes-1]) begin
      add_value_s12[0].packets += add_value_s12[NumLanes-1].packets;
      add_value_s12[0].bytes += add_value_s12[NumLanes-1].bytes;
      add_s12[NumLanes-1] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '{default: '0};
      read_q <= '0;
      data_q <= '0;
    end else begin
      if (intake_adv) begin
        data_q <= read_q;
        read_q <= '0;
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (add_s12[lane]) begin
          ghost_q[bank_s12][hit_rule_s12[lane]].packets <=
              ghost_q[bank_s12][hit_rule_s12[lane]].packets + add_value_s12[lane].packets;
          ghost_q[bank_s12][hit_rule_s12[lane]].bytes <=
              ghost_q[bank_s12][hit_rule_s12[lane]].bytes + add_value_s12[lane].bytes;
        end
      end
      if (count_s12) begin
        read_q.valid <= 1'b1;
      end
      if (count_s12 && int'(rule_s12) < int'(NumRules)) begin
        read_q.known <= known_q[bank_s12][rule_s12];
        read_q.value <= ghost_q[bank_s12][rule_s12];
        if (slot_s12.arg[CountClearBit]) begin
          ghost_q[bank_s12][rule_s12] <= '0;
          known_q[bank_s12][rule_s12] <= 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  // Reset is still unknown in the first cycles of a four-state run, so the
  // checks are off until it is a clean high.
  a_count_rsp_when :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    action_update_count_rsp.valid == (intake_adv && data_q.valid));

  a_count_rsp_value :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    action_update_count_rsp.valid && data_q.known |->
        action_update_count_rsp.packets == data_q.value.packets
        && action_update_count_rsp.bytes == data_q.value.bytes);

  // The formal proof assumes these two, so they are checked here.
  a_count_rule_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    slot_s12.kind == SlotUpdate && slot_s12.uop == UopCount |->
        int'(slot_s12.arg[RuleW-1:0]) < int'(NumRules));

  a_hit_rule_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    slot_s12.kind == SlotKey && resolve_lookup_s12[0].hit && !resolve_lookup_s12[0].error |->
        int'(resolve_lookup_s12[0].rule) < int'(NumRules));

  // REACHABILITY
  c_read_after_hits :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    action_update_count_rsp.valid && data_q.known && data_q.value.packets > 36'd1);

  // The ghost entry of the stage 12 rule is a net, so the cover samples two
  // bits rather than the ghost arrays.
  logic known_s12;
  logic ghost_hits_s12;

  assign known_s12 = known_q[bank_s12][rule_s12];
  assign ghost_hits_s12 = (ghost_q[bank_s12][rule_s12].packets != '0);

  c_read_and_clear_after_hits :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    count_s12 && slot_s12.arg[CountClearBit] && known_s12 && ghost_hits_s12);

endmodule

bind esn_action esn_action_mirror_checker u_action_mirror_checker (.*);
