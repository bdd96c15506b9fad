// Counter bank and response assertions for esn_action.
module esn_action_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       intake_adv,
    input logic [1:0] bank_read,
    input logic [1:0] bank_write,
    input logic       count_rsp_valid,
    input logic       act_rsp_valid
);

  // SINGLE PORT
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv |-> !(bank_read[bank] && bank_write[bank]));
  end

  // RESPONSES ON ADVANCES ONLY
  a_count_rsp_adv :
  assert property (@(posedge clk) disable iff (!rst_n) count_rsp_valid |-> intake_adv);

  a_act_rsp_adv :
  assert property (@(posedge clk) disable iff (!rst_n) act_rsp_valid |-> intake_adv);

endmodule

bind esn_action esn_action_checker u_action_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .intake_adv     (intake_adv),
    .bank_read      (bank_read),
    .bank_write     (bank_write),
    .count_rsp_valid(action_update_count_rsp.valid),
    .act_rsp_valid  (action_update_act_rsp.valid)
);
