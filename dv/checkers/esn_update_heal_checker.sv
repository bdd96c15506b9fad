// Queue, blocked-part and outcome properties of the copy heal queue.
module esn_update_heal_checker
  import esn_pkg::*;
#(
    parameter int unsigned HealDepth  = 4,
    parameter int unsigned BlockDepth = 4,
    parameter int unsigned NumOwners  = 5
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           heal_go,
    input logic                           heal_done,
    input logic                           heal_valid,
    input logic                           queue_push,
    input logic                           queue_full,
    input logic          [ HealDepth-1:0] queue_valid,
    input esn_target_t   [ HealDepth-1:0] queue_target,
    input logic          [BlockDepth-1:0] block_valid,
    input esn_target_t   [BlockDepth-1:0] block_target,
    input logic                           run_valid,
    input logic          [ NumOwners-1:0] run_owner,
    input esn_heal_sts_t [ NumOwners-1:0] heal_sts,
    input esn_err_rpt_t                   update_scrub_healed
);

  // QUEUE
  logic queue_twin;
  logic block_twin;

  always_comb begin
    queue_twin = 1'b0;
    block_twin = 1'b0;
    for (int first = 0; first < HealDepth; first++) begin
      for (int second = first + 1; second < HealDepth; second++) begin
        if (queue_valid[first] && queue_valid[second] &&
            (queue_target[first] == queue_target[second])) begin
          queue_twin = 1'b1;
        end
      end
    end
    for (int first = 0; first < BlockDepth; first++) begin
      for (int second = first + 1; second < BlockDepth; second++) begin
        if (block_valid[first] && block_valid[second] &&
            (block_target[first] == block_target[second])) begin
          block_twin = 1'b1;
        end
      end
    end
  end

  a_queue_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_twin)
  else $fatal(1, "heal queue holds one part twice");

  a_block_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !block_twin)
  else $fatal(1, "blocked list holds one part twice");

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full);

  a_heal_from_head :
  assert property (@(posedge clk) disable iff (!rst_n) (heal_go || heal_done) |-> heal_valid);

  // OUTCOMES
  // Only the owner of the posted table answers, once per heal, and before
  // the next heal is posted.
  logic [NumOwners-1:0] answered;

  always_comb begin
    for (int owner = 0; owner < NumOwners; owner++) begin
      answered[owner] = heal_sts[owner].valid;
    end
  end

  a_outcome_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|answered) |-> (run_valid && ((answered & ~run_owner) == '0)))
  else $fatal(1, "heal outcome %b without a heal of that unit's table", answered);

  a_outcome_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) heal_go |-> !run_valid)
  else $fatal(1, "heal posted before the outcome of the one before");

  a_healed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_scrub_healed.valid |=> !update_scrub_healed.valid);

endmodule

bind esn_update_heal esn_update_heal_checker #(
    .HealDepth (HealDepth),
    .BlockDepth(BlockDepth),
    .NumOwners (NumOwners)
) u_heal_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .heal_go            (heal_go),
    .heal_done          (heal_done),
    .heal_valid         (heal_valid),
    .queue_push         (queue_push),
    .queue_full         (queue_full),
    .queue_valid        (queue_valid_q),
    .queue_target       (queue_target_q),
    .block_valid        (block_valid_q),
    .block_target       (block_target_q),
    .run_valid          (run_valid_q),
    .run_owner          (run_owner_q),
    .heal_sts           (heal_sts),
    .update_scrub_healed(update_scrub_healed)
);
