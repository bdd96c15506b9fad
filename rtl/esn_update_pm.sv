// Prefix manager op driver and update slot request mux of the update engine.
module esn_update_pm
  import esn_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // OP REQUEST
    input  logic                                        pm_run,
    input  logic                                        pm_restart,
    input  esn_pm_op_e                                  pm_op,
    input  logic          [NumEngines-1:0]              pm_skip,
    input  logic                                        pm_ipv6,
    input  logic          [NumEngines-1:0][PfxLenW-1:0] pm_length,
    input  logic          [NumEngines-1:0][  AddrW-1:0] pm_prefix,
    input  logic          [NumEngines-1:0][ LabelW-1:0] pm_label,
    input  logic          [RefCountW-1:0]               pm_count,
    output logic                                        pm_engine,
    output logic                                        pm_done,
    output esn_pm_sts_t                                 pm_result,
    // PREFIX MANAGERS
    output esn_pm_cmd_t   [NumEngines-1:0]              update_pfxmgr_cmd,
    input  esn_pm_sts_t   [NumEngines-1:0]              pfxmgr_update_sts,
    input  esn_slot_req_t [NumEngines-1:0]              pfxmgr_update_req,
    output logic          [NumEngines-1:0]              update_pfxmgr_grant,
    // SLOT REQUESTS
    input  esn_slot_req_t                               engine_req,
    output logic                                        engine_grant,
    output esn_slot_req_t                               update_intake_req,
    input  logic                                        intake_update_grant
);

  // ENGINE SELECT
  // Both engines are stepped in order, one op at a time, and the running
  // manager's slot requests are passed through to the intake.
  logic engine_q;
  logic started_q;
  logic skip;
  logic launch;

  assign pm_engine = engine_q;
  assign pm_result = pfxmgr_update_sts[engine_q];
  assign skip = pm_skip[engine_q];
  assign launch = pm_run && !skip && !started_q && !pm_result.busy;
  assign pm_done = pm_run && (skip || (started_q && pm_result.done));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q  <= 1'b0;
      started_q <= 1'b0;
    end else begin
      if (launch) begin
        started_q <= 1'b1;
      end else if (started_q && pm_result.done) begin
        started_q <= 1'b0;
      end
      if (pm_restart) begin
        engine_q <= 1'b0;
      end else if (pm_done) begin
        engine_q <= 1'b1;
      end
    end
  end

  // OP REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pfxmgr_cmd <= '0;
    end else begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        update_pfxmgr_cmd[engine].start <= 1'b0;
      end
      if (launch) begin
        update_pfxmgr_cmd[engine_q].start <= 1'b1;
        update_pfxmgr_cmd[engine_q].op <= pm_op;
        update_pfxmgr_cmd[engine_q].ipv6 <= pm_ipv6;
        update_pfxmgr_cmd[engine_q].length <= pm_length[engine_q];
        update_pfxmgr_cmd[engine_q].prefix <= pm_prefix[engine_q];
        update_pfxmgr_cmd[engine_q].label <= pm_label[engine_q];
        update_pfxmgr_cmd[engine_q].count <= pm_count;
      end
    end
  end

  // SLOT REQUEST MUX
  assign update_intake_req = started_q ? pfxmgr_update_req[engine_q] : engine_req;
  assign engine_grant = engine_req.valid && intake_update_grant && !started_q;

  always_comb begin
    update_pfxmgr_grant = '0;
    update_pfxmgr_grant[engine_q] = started_q && intake_update_grant;
  end

endmodule
