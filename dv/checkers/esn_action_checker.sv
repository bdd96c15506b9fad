// Store, heal and response assertions for esn_action.
module esn_action_checker (
    input logic clk,
    input logic rst_n,
    input logic intake_adv,
    input logic count_rsp_valid,
    input logic act_rsp_valid,
    input logic heal_armed,
    input logic heal_now,
    input logic write_open,
    input logic copy_heal_read,
    input logic copy_heal_write,
    input logic copy_heal_open,
    input logic heal_sts_valid,
    input logic heal_sts_healed,
    input logic heal_sts_unhealed
);

  // RESPONSES ON ADVANCES ONLY
  a_count_rsp_adv :
  assert property (@(posedge clk) disable iff (!rst_n) count_rsp_valid |-> intake_adv);

  a_act_rsp_adv :
  assert property (@(posedge clk) disable iff (!rst_n) act_rsp_valid |-> intake_adv);

  a_heal_sts_adv :
  assert property (@(posedge clk) disable iff (!rst_n) heal_sts_valid |-> intake_adv);

  // FREE ENTRY HEAL
  a_heal_armed :
  assert property (@(posedge clk) disable iff (!rst_n) heal_now |-> heal_armed);

  a_heal_not_open :
  assert property (@(posedge clk) disable iff (!rst_n) heal_now |-> !write_open);

  // COPY HEAL
  // A copy heal is a read slot and then a write slot of one target, and no
  // free-entry heal writes between them.
  a_copy_heal_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_adv && copy_heal_read |-> !copy_heal_open);

  a_copy_heal_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_adv && copy_heal_write |-> copy_heal_open);

  a_copy_heal_no_free_heal :
  assert property (@(posedge clk) disable iff (!rst_n) heal_now |-> !copy_heal_open);

  a_heal_sts_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(heal_sts_healed && heal_sts_unhealed));

  a_heal_sts_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    heal_sts_healed || heal_sts_unhealed |-> heal_sts_valid);

endmodule

bind esn_action esn_action_checker u_action_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .intake_adv       (intake_adv),
    .count_rsp_valid  (action_update_count_rsp.valid),
    .act_rsp_valid    (action_update_act_rsp.valid),
    .heal_armed       (heal_armed_q),
    .heal_now         (heal_now_s11),
    .write_open       (write_open_q),
    .copy_heal_read   (copy_heal_read_s11),
    .copy_heal_write  (copy_heal_write_s11),
    .copy_heal_open   (copy_heal_open_q),
    .heal_sts_valid   (action_update_heal_sts.valid),
    .heal_sts_healed  (action_update_heal_sts.healed),
    .heal_sts_unhealed(action_update_heal_sts.unhealed)
);
