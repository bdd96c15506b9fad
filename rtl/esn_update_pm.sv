// Prefix manager op driver and update slot request mux of the update engine.
module esn_update_pm
  import esn_pkg::*;
  import esn_update_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // OP REQUEST
    input  seq_state_e                                  state_q,
    input  logic                                        pm_restart,
    input  logic                                        is_repair_rule,
    input  logic                                        label_engine,
    input  logic          [NumEngines-1:0]              acquired,  // labels taken by this command
    input  logic          [NumEngines-1:0][ LabelW-1:0] old_label,
    input  logic          [NumEngines-1:0][ LabelW-1:0] new_label,
    input  logic          [ LabelW-1:0]                 rebuild_label,
    input  logic                                        pm_ipv6,
    input  logic          [NumEngines-1:0][PfxLenW-1:0] pm_length,
    input  logic          [NumEngines-1:0][  AddrW-1:0] pm_prefix,
    input  logic          [RefCountW-1:0]               pm_count,
    output logic                                        pm_engine,
    output logic                                        pm_skipped,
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

  // OP DECODE
  logic                                pm_run;
  esn_pm_op_e                          pm_op;
  logic       [NumEngines-1:0]         pm_skip;
  logic       [NumEngines-1:0][LabelW-1:0] pm_label;

  assign pm_run = (state_q == SeqPmCheck) || (state_q == SeqPmReleaseCheck) ||
      (state_q == SeqPmLabelCheck) || (state_q == SeqPmAcquire) ||
      (state_q == SeqPmCover) || (state_q == SeqPmUndo) || (state_q == SeqPmRelease) ||
      (state_q == SeqRlRebuild);

  always_comb begin
    pm_op   = PmIdle;
    pm_skip = '0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      pm_label[engine] = ((state_q == SeqPmRelease) || (state_q == SeqPmReleaseCheck)) ?
          old_label[engine] : new_label[engine];
      if (state_q == SeqRlRebuild) begin
        pm_label[engine] = rebuild_label;
      end
      unique case (state_q)
        SeqPmCheck: begin
          pm_op = PmCheck;
          pm_skip[engine] = (pm_length[engine] == '0);
        end
        SeqPmReleaseCheck: begin
          pm_op = PmReleaseCheck;
          pm_skip[engine] = (old_label[engine] == '0);
        end
        SeqPmLabelCheck: begin
          pm_op = PmReleaseCheck;
          pm_skip[engine] = (new_label[engine] == '0);
        end
        SeqPmAcquire: begin
          pm_op = PmAcquire;
          pm_skip[engine] = (pm_length[engine] == '0);
        end
        SeqPmCover: begin
          pm_op = PmCover;
          pm_skip[engine] = is_repair_rule && (label_engine != 1'(engine));
        end
        SeqRlRebuild: begin
          pm_op = PmRebuild;
          pm_skip[engine] = label_engine != 1'(engine);
        end
        SeqPmUndo: begin
          pm_op = PmRelease;
          pm_skip[engine] = !acquired[engine] || (new_label[engine] == '0);
        end
        SeqPmRelease: begin
          pm_op = PmRelease;
          pm_skip[engine] = (old_label[engine] == '0);
        end
        default: begin
        end
      endcase
    end
  end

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
  assign pm_skipped = skip;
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
  // The running manager's request and its grant are registered on the way
  // through, so no path runs from port to port. A manager sees its grant a
  // cycle late and still holds the granted request in that cycle, so the
  // copy is left empty in the cycle of the grant and the one after it.
  esn_slot_req_t                  pm_req_q;
  logic                           pm_grant;
  logic          [NumEngines-1:0] pm_grant_q;

  assign pm_grant = started_q && intake_update_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_req_q   <= '0;
      pm_grant_q <= '0;
    end else begin
      pm_req_q <= pfxmgr_update_req[engine_q];
      if (pm_grant || (|pm_grant_q)) begin
        pm_req_q.valid <= 1'b0;
      end
      pm_grant_q <= '0;
      pm_grant_q[engine_q] <= pm_grant;
    end
  end

  assign update_intake_req = started_q ? pm_req_q : engine_req;
  assign engine_grant = engine_req.valid && intake_update_grant && !started_q;
  assign update_pfxmgr_grant = pm_grant_q;

endmodule
