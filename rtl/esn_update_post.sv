// Posted operands, value-map pulses, counter sums and status of the update engine.
module esn_update_post
  import esn_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // OPERAND LOADS
    input  logic                                 post_pass,
    input  logic                                 post_commit,
    input  logic                                 post_meta,
    input  logic                                 post_act,
    input  logic                                 post_copy,
    input  logic                                 post_shift,
    input  logic                                 post_insert,
    input  logic                                 post_delete,
    input  esn_pass_t                            check_pass,
    input  logic                [  EthCodeW-1:0] post_eth_code,
    input  logic                [ProtoCodeW-1:0] post_proto_code,
    input  logic                [      ColW-1:0] post_pass_column,
    input  logic                [      ColW-1:0] post_source,
    input  logic                [      ColW-1:0] post_target,
    input  logic                [      ColW-1:0] post_clear_column,
    input  logic                [     PrioW-1:0] post_prio,
    input  logic                [     RuleW-1:0] post_rule,
    input  logic                [   ActionW-1:0] post_action,
    output esn_pass_t                            update_pass,
    output esn_commit_t                          update_resolve_commit,
    output esn_meta_t                            update_resolve_meta,
    output esn_act_wr_t                          update_action_wr,
    // VALUE MAPS
    input  logic                                 map_take,
    input  logic                                 map_undo,
    input  logic                                 map_drop,
    input  logic                [  EthTypeW-1:0] map_eth_value,
    input  logic                [    ProtoW-1:0] map_proto_value,
    input  logic                                 map_new_eth_any,
    input  logic                [  EthCodeW-1:0] map_new_eth_code,
    input  logic                                 map_new_proto_any,
    input  logic                [ProtoCodeW-1:0] map_new_proto_code,
    input  logic                                 map_old_eth_any,
    input  logic                [  EthCodeW-1:0] map_old_eth_code,
    input  logic                                 map_old_proto_any,
    input  logic                [ProtoCodeW-1:0] map_old_proto_code,
    output esn_vmap_eth_ctl_t                    update_vmap_eth_ctl,
    output esn_vmap_proto_ctl_t                  update_vmap_proto_ctl,
    // COUNTERS AND STATUS
    input  logic                                 count_clear,
    input  logic                                 count_enable,
    input  esn_count_rsp_t                       action_update_count_rsp,
    output logic                [           1:0] count_seen,
    input  logic                [      SeqW-1:0] status_seq,
    input  logic                [   OpcodeW-1:0] status_opcode,
    input  logic                [     RuleW-1:0] status_rule,
    input  esn_status_e                          status_code,
    input  logic                                 status_owed_valid,
    input  logic                [      ColW-1:0] status_owed_column,
    input  logic                                 status_pass_done,
    input  logic                                 status_evict_done,
    output esn_sts_t                             update_host_sts
);

  // OPERAND REGISTERS
  // Each is loaded before its first slot is requested and held until that
  // slot has drained. Shifts and evictions load them again for each move.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pass <= '0;
      update_resolve_commit <= '0;
      update_resolve_meta <= '0;
      update_action_wr <= '0;
    end else begin
      if (post_pass) begin
        if (post_copy) begin
          update_pass <= '0;
          update_pass.mode <= PassCopy;
          update_pass.source <= post_source;
        end else begin
          update_pass <= check_pass;
          update_pass.eth_code <= post_eth_code;
          update_pass.proto_code <= post_proto_code;
        end
        update_pass.column <= post_pass_column;
      end
      if (post_commit) begin
        update_resolve_commit.set_en <= post_shift || !post_delete;
        update_resolve_commit.set_column <= post_target;
        update_resolve_commit.clear_en <= post_shift || !post_insert;
        update_resolve_commit.clear_column <= post_clear_column;
      end
      if (post_meta) begin
        update_resolve_meta.column <= post_target;
        update_resolve_meta.prio   <= post_prio;
        update_resolve_meta.rule   <= post_rule;
      end
      if (post_act) begin
        update_action_wr.column <= post_target;
        update_action_wr.action <= post_action;
      end
    end
  end

  // VALUE MAP PULSES
  always_comb begin
    update_vmap_eth_ctl = '0;
    update_vmap_eth_ctl.value = map_eth_value;
    update_vmap_proto_ctl = '0;
    update_vmap_proto_ctl.value = map_proto_value;
    if (map_take) begin
      update_vmap_eth_ctl.take   = !map_new_eth_any;
      update_vmap_proto_ctl.take = !map_new_proto_any;
    end else if (map_undo) begin
      update_vmap_eth_ctl.drop   = !map_new_eth_any;
      update_vmap_eth_ctl.code   = map_new_eth_code;
      update_vmap_proto_ctl.drop = !map_new_proto_any;
      update_vmap_proto_ctl.code = map_new_proto_code;
    end else if (map_drop) begin
      update_vmap_eth_ctl.drop   = !map_old_eth_any;
      update_vmap_eth_ctl.code   = map_old_eth_code;
      update_vmap_proto_ctl.drop = !map_old_proto_any;
      update_vmap_proto_ctl.code = map_old_proto_code;
    end
  end

  // COUNTER SUMS
  // The response is registered first and each sum is then added in two halves
  // on consecutive cycles, the low half carrying into the high half through a
  // register. A count is seen once its high half is in, two cycles after the
  // response.
  localparam int unsigned PktLowW = PktCountW / 2;
  localparam int unsigned PktHighW = PktCountW - PktLowW;
  localparam int unsigned ByteLowW = ByteCountW / 2;
  localparam int unsigned ByteHighW = ByteCountW - ByteLowW;

  logic                 rsp_valid_q;
  logic [  PktLowW-1:0] rsp_packets_low_q;
  logic [ PktHighW-1:0] rsp_packets_high_q;
  logic [ ByteLowW-1:0] rsp_bytes_low_q;
  logic [ByteHighW-1:0] rsp_bytes_high_q;

  logic                 high_valid_q;
  logic                 packets_carry_q;
  logic                 bytes_carry_q;
  logic [ PktHighW-1:0] packets_high_part_q;
  logic [ByteHighW-1:0] bytes_high_part_q;

  logic [  PktLowW-1:0] packets_low_q;
  logic [ PktHighW-1:0] packets_high_q;
  logic [ ByteLowW-1:0] bytes_low_q;
  logic [ByteHighW-1:0] bytes_high_q;
  logic [  PktLowW-1:0] packets_low_sum;
  logic                 packets_low_carry;
  logic [ ByteLowW-1:0] bytes_low_sum;
  logic                 bytes_low_carry;

  assign {packets_low_carry, packets_low_sum} = {1'b0, packets_low_q} + {1'b0, rsp_packets_low_q};
  assign {bytes_low_carry, bytes_low_sum} = {1'b0, bytes_low_q} + {1'b0, rsp_bytes_low_q};

  // response register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else if (count_clear) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= count_enable && action_update_count_rsp.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (count_enable && action_update_count_rsp.valid) begin
      rsp_packets_low_q <= action_update_count_rsp.packets[PktLowW-1:0];
      rsp_packets_high_q <= action_update_count_rsp.packets[PktCountW-1:PktLowW];
      rsp_bytes_low_q <= action_update_count_rsp.bytes[ByteLowW-1:0];
      rsp_bytes_high_q <= action_update_count_rsp.bytes[ByteCountW-1:ByteLowW];
    end
  end

  // low halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_valid_q <= 1'b0;
      packets_carry_q <= 1'b0;
      bytes_carry_q <= 1'b0;
      packets_high_part_q <= '0;
      bytes_high_part_q <= '0;
      packets_low_q <= '0;
      bytes_low_q <= '0;
    end else if (count_clear) begin
      high_valid_q <= 1'b0;
      packets_carry_q <= 1'b0;
      bytes_carry_q <= 1'b0;
      packets_high_part_q <= '0;
      bytes_high_part_q <= '0;
      packets_low_q <= '0;
      bytes_low_q <= '0;
    end else begin
      high_valid_q <= rsp_valid_q;
      if (rsp_valid_q) begin
        packets_carry_q <= packets_low_carry;
        bytes_carry_q <= bytes_low_carry;
        packets_high_part_q <= rsp_packets_high_q;
        bytes_high_part_q <= rsp_bytes_high_q;
        packets_low_q <= packets_low_sum;
        bytes_low_q <= bytes_low_sum;
      end
    end
  end

  // high halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_seen <= '0;
      packets_high_q <= '0;
      bytes_high_q <= '0;
    end else if (count_clear) begin
      count_seen <= '0;
      packets_high_q <= '0;
      bytes_high_q <= '0;
    end else if (high_valid_q) begin
      count_seen <= count_seen + 1'b1;
      packets_high_q <= packets_high_q + packets_high_part_q + PktHighW'(packets_carry_q);
      bytes_high_q <= bytes_high_q + bytes_high_part_q + ByteHighW'(bytes_carry_q);
    end
  end

  // PASS COUNT
  logic [PassCountW-1:0] passes_q;
  logic                  evicted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q  <= '0;
      evicted_q <= 1'b0;
    end else if (count_clear) begin
      passes_q  <= '0;
      evicted_q <= 1'b0;
    end else begin
      if (status_pass_done) begin
        passes_q <= passes_q + 1'b1;
      end
      if (status_evict_done) begin
        evicted_q <= 1'b1;
      end
    end
  end

  // STATUS
  always_comb begin
    update_host_sts = '0;
    update_host_sts.seq = status_seq;
    update_host_sts.opcode = status_opcode;
    update_host_sts.rule = status_rule;
    update_host_sts.code = status_code;
    update_host_sts.packets = {packets_high_q, packets_low_q};
    update_host_sts.bytes = {bytes_high_q, bytes_low_q};
    update_host_sts.owed_valid = status_owed_valid;
    update_host_sts.owed_column = status_owed_column;
    update_host_sts.passes = passes_q;
    update_host_sts.evicted = evicted_q;
  end

endmodule
