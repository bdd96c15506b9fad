// Slot delay line of the intake, as the formal harnesses drive it.
module esn_slot_line
  import esn_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      intake_adv,
    input  esn_slot_t                 slot_issue,  // parity is replaced
    output esn_slot_t [NumStages-1:0] intake_slot,
    output logic      [NumStages-1:0] slot_issued,  // issued since reset
    output logic                      slot_parity  // parity of the next slot issued
);

  // The stages leave reset holding init slots of row 0 and parity 0, as in
  // the intake. Every issued slot has the parity of its advance.
  esn_slot_t slot_reset;
  esn_slot_t slot_new;
  esn_slot_t [NumStages-1:0] slot_q;
  logic [NumStages-1:0] issued_q;
  logic parity_q;

  always_comb begin
    slot_reset = '0;
    slot_reset.kind = SlotInit;
    slot_new = slot_issue;
    slot_new.parity = parity_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {NumStages{slot_reset}};
      issued_q <= '0;
      parity_q <= 1'b0;
    end else if (intake_adv) begin
      slot_q <= {slot_q[NumStages-2:0], slot_new};
      issued_q <= {issued_q[NumStages-2:0], 1'b1};
      parity_q <= !parity_q;
    end
  end

  assign intake_slot = slot_q;
  assign slot_issued = issued_q;
  assign slot_parity = parity_q;

  // INDUCTION INVARIANTS
  // Issued slots fill the line from stage 0 and alternate in parity.
  logic line_ok;

  always_comb begin
    line_ok = !issued_q[0] || (slot_q[0].parity != parity_q);
    for (int stage = 1; stage < NumStages; stage++) begin
      line_ok &= !issued_q[stage] || (issued_q[stage-1]
          && (slot_q[stage].parity != slot_q[stage-1].parity));
      line_ok &= issued_q[stage] || (slot_q[stage] == slot_reset);
    end
    line_ok &= issued_q[0] || (slot_q[0] == slot_reset && !parity_q);
  end

  i_line : assert property (@(posedge clk) !rst_n || line_ok);

endmodule
