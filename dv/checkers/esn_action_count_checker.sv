// Counter bank assertions for esn_action_count.
module esn_action_count_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       intake_adv,
    input logic [1:0] bank_read,
    input logic [1:0] bank_write,
    input logic       forward,
    input logic       read_valid,
    input logic       sum_valid,
    input logic       sum_bank,
    input logic       read_bank,
    input logic [9:0] sum_rule,
    input logic [9:0] read_rule
);

  // SINGLE PORT
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv |-> !(bank_read[bank] && bank_write[bank]));
  end

  // FORWARDING
  // The forward select is registered one advance early and must equal the
  // match of the sum and read registers it stands for.
  // The match is checked only while the read register holds an operation.
  // A key flagged by a metadata error is no operation and may carry a rule
  // index at or above NumRules, which the design compares in full width and
  // the counter address here sees truncated; its select is never used.
  a_forward_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> forward == (sum_valid && (sum_bank == read_bank) && (sum_rule == read_rule)));

endmodule

bind esn_action_count esn_action_count_checker u_count_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .intake_adv(intake_adv),
    .bank_read (bank_read),
    .bank_write(bank_write),
    .forward   (forward_q),
    .read_valid(read_valid_q),
    .sum_valid (sum_valid_q),
    .sum_bank  (sum_bank_q),
    .read_bank (read_bank_q),
    .sum_rule  (10'(sum_rule_q)),
    .read_rule (10'(read_rule_q[CountAddrW-1:0]))
);
