// Slot requests and slot progress of the update engine's sequencer.
module esn_update_slot
  import esn_pkg::*;
  import esn_update_pkg::*;
#(
    parameter int unsigned StepW = 10
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            intake_adv,
    input  esn_slot_t       [NumStages-1:0] intake_slot,
    input  seq_state_e                      state_q,
    input  logic            [    StepW-1:0] step_q,
    // REQUEST OPERANDS
    input  logic            [     ColW-1:0] slot_column,  // action read of a moved or old column
    input  logic            [    RuleW-1:0] slot_rule,
    input  logic                            slot_clear,
    // REQUEST AND PROGRESS
    output esn_slot_req_t                   slot_req,
    input  logic                            slot_grant,
    output logic                            slot_last,
    output logic                            slot_seen,
    output logic                            valid_done
);

  // SLOT REQUESTS
  logic          slot_state;
  esn_slot_req_t slot_next;
  esn_slot_req_t req_q;

  always_comb begin
    slot_next = '0;
    slot_next.valid = 1'b1;
    slot_state = 1'b1;
    slot_last = 1'b1;
    unique case (state_q)
      SeqPass: begin
        slot_next.uop = UopPass;
        slot_next.arg = SlotArgW'(step_q);
        slot_last = (step_q == StepW'(PassSteps - 1));
      end
      SeqActRead: begin
        slot_next.uop = UopActRead;
        slot_next.arg = SlotArgW'(slot_column);
      end
      SeqMeta: begin
        slot_next.uop = UopMeta;
      end
      SeqActWrite: begin
        slot_next.uop = UopActWrite;
      end
      SeqCommit: begin
        slot_next.uop = UopValid;
      end
      SeqRepAcc: begin
        slot_next.uop = UopRepAcc;
      end
      SeqRepRead, SeqRepWrite: begin
        slot_next.uop = UopRepWrite;
        slot_next.arg[0] = (state_q == SeqRepWrite);
      end
      SeqHealRead, SeqHealWrite: begin
        slot_next.uop = UopHeal;
        slot_next.arg[0] = (state_q == SeqHealWrite);
      end
      SeqCountClear, SeqCount: begin
        slot_next.uop = UopCount;
        slot_next.parity_en = 1'b1;
        slot_next.parity = step_q[0];
        slot_next.arg = SlotArgW'(slot_rule);
        slot_next.arg[CountClearBit] = (state_q == SeqCountClear) || slot_clear;
        slot_last = step_q[0];
      end
      default: begin
        slot_state = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (slot_grant) begin
      req_q.valid <= 1'b0;
    end else if (slot_state && !req_q.valid) begin
      req_q <= slot_next;
    end
  end

  assign slot_req = req_q;

  // RESPONSES
  assign valid_done = intake_adv && (intake_slot[StageResult].kind == SlotUpdate) &&
      (intake_slot[StageResult].uop == UopValid);

  // A repair or heal slot has done its work once it reaches stage 8: the
  // accumulator and the rebuild compare are loaded and any write is made.
  // In the dual-lane build a heal also writes the action store at stage 11
  // from the posted target, so its write slot is awaited at stage 12, and
  // the outcome is in before the next heal is posted.
  esn_uop_e  slot_wait_uop;
  logic      slot_wait_write;
  esn_slot_t slot_wait;

  always_comb begin
    slot_wait_uop   = UopRepAcc;
    slot_wait_write = 1'b0;
    unique case (state_q)
      SeqRepReadWait: slot_wait_uop = UopRepWrite;
      SeqRepWriteWait: begin
        slot_wait_uop   = UopRepWrite;
        slot_wait_write = 1'b1;
      end
      SeqHealWait: begin
        slot_wait_uop   = UopHeal;
        slot_wait_write = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign slot_wait = ((NumLanes > 1) && (state_q == SeqHealWait)) ? intake_slot[StageResult] :
      intake_slot[StageMetaSelect];
  assign slot_seen = (slot_wait.kind == SlotUpdate) && (slot_wait.uop == slot_wait_uop) &&
      (slot_wait.arg[0] == slot_wait_write);

endmodule
