// Per-rule packet and byte counters of one key lane.
module esn_action_count
  import esn_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  intake_adv,
    input  logic [   PktLenW-1:0] key_pkt_len_s0,
    input  logic                  slot_parity_s12,
    input  logic                  count_s12,        // UopCount slot
    input  logic                  count_clear_s12,
    input  logic                  key_hit_s12,      // hit without a lookup error
    input  logic                  key_error_s12,    // the action read of the hit is bad
    input  logic [     RuleW-1:0] op_rule_s12,
    output logic                  count_valid,
    output logic [ PktCountW-1:0] count_packets,
    output logic [ByteCountW-1:0] count_bytes
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned CountW = PktCountW + ByteCountW;
  localparam int unsigned CountAddrW = $clog2(NumRules);
  localparam int unsigned HighW = ByteCountW - PktLenW;  // byte count bits above the length
  localparam int unsigned HighLowW = HighW / 2;
  localparam int unsigned PacketLowW = PktCountW / 2;

  typedef struct packed {
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
  } count_t;

  // PACKET LENGTH DELAY LINE
  logic [NumStages-1:1][PktLenW-1:0] pkt_len_q;

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      pkt_len_q[1] <= key_pkt_len_s0;
      for (int stage = 2; stage < NumStages; stage++) begin
        pkt_len_q[stage] <= pkt_len_q[stage-1];
      end
    end
  end

  // COUNTER OPERATION IN STAGE 12
  // A hit key reads its bank before the action parity is known, so the parity
  // tree stays off the macro enable. A key whose action is bad is dropped when
  // it enters the pipe and is never written back or forwarded.
  logic read_s12;
  logic op_s12;

  assign read_s12 = key_hit_s12 || count_s12;
  assign op_s12   = count_s12 || (key_hit_s12 && !key_error_s12);

  // COUNTER PIPE
  // A bank reads on the advance its slot leaves stage 12, the data is taken on
  // the next advance, the sum on the one after, and the write goes out on the
  // third. Reads fall on advances of the bank's parity and writes on others.
  logic                                        read_valid_q;
  logic                                        read_bank_q;
  logic   [             RuleW-1:0]             read_rule_q;
  logic                                        read_count_q;
  logic                                        read_clear_q;
  logic   [           PktLenW-1:0]             read_len_q;

  logic                                        data_valid_q;
  logic                                        data_bank_q;
  logic   [             RuleW-1:0]             data_rule_q;
  logic                                        data_count_q;
  logic                                        data_clear_q;
  logic   [           PktLenW-1:0]             data_len_q;
  count_t                                      data_value_q;
  logic   [          PacketLowW:0]             data_packets_low_plus_q;  // carry on top
  logic   [PktCountW-1:PacketLowW]             data_packets_high_plus_q;
  logic   [            HighLowW:0]             data_high_low_plus_q;  // carry on top
  logic   [      HighW-1:HighLowW]             data_high_high_plus_q;

  logic                                        sum_valid_q;
  logic                                        sum_bank_q;
  logic   [        CountAddrW-1:0]             sum_rule_q;
  count_t                                      sum_value_q;

  logic   [          NumBanks-1:0]             bank_read;
  logic   [          NumBanks-1:0]             bank_write;
  logic   [          NumBanks-1:0][CountW-1:0] bank_rdata;
  logic                                        forward_q;
  count_t                                      read_value;
  count_t                                      next_sum;
  logic   [             PktLenW:0]             low_sum;

  // Two slots apart in the same bank the write is still in the sum register.
  // The match is decided one advance early, from the operations that move
  // into the read and sum registers together, so the forward select comes
  // straight from a flop.
  assign read_value = forward_q ? sum_value_q : count_t'(bank_rdata[read_bank_q]);

  // SPLIT ADD
  // The read stage increments each half of the packet count and of the byte
  // count above the length bits, with the carry out of each lower half. The
  // add stage then only adds the length to the low bits and picks the upper
  // bits by the carries. A full 48-bit add in one stage, or a 34-bit increment
  // behind the bank select, left too little slack for layout.
  logic [ByteCountW-1:PktLenW] high_next;

  assign low_sum = {1'b0, data_value_q.bytes[PktLenW-1:0]} + {1'b0, data_len_q};

  always_comb begin
    high_next[PktLenW+:HighLowW] = data_high_low_plus_q[HighLowW-1:0];
    high_next[ByteCountW-1:PktLenW+HighLowW] = data_high_low_plus_q[HighLowW] ?
        data_high_high_plus_q : data_value_q.bytes[ByteCountW-1:PktLenW+HighLowW];
  end

  always_comb begin
    next_sum = data_value_q;
    if (data_count_q) begin
      if (data_clear_q) begin
        next_sum = '0;
      end
    end else begin
      next_sum.packets[PacketLowW-1:0] = data_packets_low_plus_q[PacketLowW-1:0];
      if (data_packets_low_plus_q[PacketLowW]) begin
        next_sum.packets[PktCountW-1:PacketLowW] = data_packets_high_plus_q;
      end
      next_sum.bytes[PktLenW-1:0] = low_sum[PktLenW-1:0];
      if (low_sum[PktLenW]) begin
        next_sum.bytes[ByteCountW-1:PktLenW] = high_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_bank_q  <= 1'b0;
      read_count_q <= 1'b0;
      read_clear_q <= 1'b0;
      data_valid_q <= 1'b0;
      data_bank_q  <= 1'b0;
      data_count_q <= 1'b0;
      data_clear_q <= 1'b0;
      sum_valid_q  <= 1'b0;
      sum_bank_q   <= 1'b0;
      forward_q    <= 1'b0;
    end else if (intake_adv) begin
      read_valid_q <= op_s12;
      read_bank_q <= slot_parity_s12;
      read_count_q <= count_s12;
      read_clear_q <= count_clear_s12;
      data_valid_q <= read_valid_q;
      data_bank_q <= read_bank_q;
      data_count_q <= read_count_q;
      data_clear_q <= read_clear_q;
      sum_valid_q <= data_valid_q;
      sum_bank_q <= data_bank_q;
      forward_q <= data_valid_q && (data_bank_q == slot_parity_s12) && (data_rule_q == op_rule_s12);
    end
  end

  always_ff @(posedge clk) begin
    if (intake_adv) begin
      read_rule_q <= op_rule_s12;
      read_len_q <= pkt_len_q[StageResult];
      data_rule_q <= read_rule_q;
      data_len_q <= read_len_q;
      data_value_q <= read_value;
      data_packets_low_plus_q <= {1'b0, read_value.packets[PacketLowW-1:0]} + 1'b1;
      data_packets_high_plus_q <= read_value.packets[PktCountW-1:PacketLowW] + 1'b1;
      data_high_low_plus_q <= {1'b0, read_value.bytes[PktLenW+:HighLowW]} + 1'b1;
      data_high_high_plus_q <= read_value.bytes[ByteCountW-1:PktLenW+HighLowW] + 1'b1;
      sum_rule_q <= data_rule_q[CountAddrW-1:0];
      sum_value_q <= next_sum;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign bank_read[bank]  = read_s12 && (slot_parity_s12 == 1'(bank));
    assign bank_write[bank] = sum_valid_q && (sum_bank_q == 1'(bank));

    esn_ram_sp #(
        .Depth(NumRules),
        .Width(CountW)
    ) u_ram (
        .clk  (clk),
        .ce   (intake_adv && (bank_read[bank] || bank_write[bank])),
        .we   (bank_write[bank]),
        .addr (bank_write[bank] ? sum_rule_q : op_rule_s12[CountAddrW-1:0]),
        .wdata(sum_value_q),
        .rdata(bank_rdata[bank])
    );
  end

  // COUNT OUT
  // A count sits in the data register on the second advance after its slot
  // left stage 12, with any forwarded sum applied.
  assign count_valid   = data_valid_q && data_count_q;
  assign count_packets = data_value_q.packets;
  assign count_bytes   = data_value_q.bytes;

endmodule
