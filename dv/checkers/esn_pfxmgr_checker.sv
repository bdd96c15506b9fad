// Assertions on the prefix manager's slot requests and command handshake.
// Checkers look at a few fields of wide structs.
// verilator lint_off UNUSEDSIGNAL
module esn_pfxmgr_checker
  import esn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input esn_pm_cmd_t   update_pfxmgr_cmd,
    input esn_pm_sts_t   pfxmgr_update_sts,
    input esn_slot_req_t pfxmgr_update_req,
    input logic          update_pfxmgr_grant
);

  // SLOT REQUEST
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfxmgr_update_req.valid && !update_pfxmgr_grant
      |=> pfxmgr_update_req.valid && $stable(
      pfxmgr_update_req
  ))
  else $fatal(1, "slot request changed before its grant");

  a_grant_with_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_pfxmgr_grant |-> pfxmgr_update_req.valid)
  else $fatal(1, "grant without a slot request");

  // COMMAND HANDSHAKE
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_pfxmgr_cmd.start |-> !pfxmgr_update_sts.busy)
  else $fatal(1, "command started while the manager is busy");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfxmgr_update_sts.done |=> !pfxmgr_update_sts.done)
  else $fatal(1, "done held for more than one cycle");

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfxmgr_update_sts.done |-> !pfxmgr_update_sts.busy)
  else $fatal(1, "done while busy");

endmodule
// verilator lint_on UNUSEDSIGNAL

bind esn_pfxmgr esn_pfxmgr_checker u_esn_pfxmgr_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .update_pfxmgr_cmd  (update_pfxmgr_cmd),
    .pfxmgr_update_sts  (pfxmgr_update_sts),
    .pfxmgr_update_req  (pfxmgr_update_req),
    .update_pfxmgr_grant(update_pfxmgr_grant)
);
