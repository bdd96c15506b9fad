// Copy heal queue, blocked parts and heal outcomes of the dual-lane update engine.
module esn_update_heal
  import esn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // REQUESTS
    // The copy fields are not read, because a heal works on every copy.
    // verilator lint_off UNUSEDSIGNAL
    input  esn_err_rpt_t                   scrub_update_heal_req,
    input  esn_err_rpt_t                   scrub_update_popped,
    // verilator lint_on UNUSEDSIGNAL
    // QUEUE HEAD
    output logic                           heal_valid,
    output esn_target_t                    heal_head,
    input  logic                           heal_go,
    input  logic                           heal_done,
    input  logic                           post_repair,
    input  esn_target_t                    update_repair_target,
    // OUTCOMES
    input  esn_heal_sts_t                  bvmem_update_heal_sts,
    input  esn_heal_sts_t                  range_update_heal_sts,
    input  esn_heal_sts_t [NumEngines-1:0] pfx_update_heal_sts,
    input  esn_heal_sts_t                  action_update_heal_sts,
    output esn_err_rpt_t                   update_scrub_healed
);

  localparam int unsigned HealDepth = 4;
  localparam int unsigned BlockDepth = 4;
  localparam int unsigned HealPtrW = $clog2(HealDepth);
  localparam logic [HealPtrW-1:0] HealPtrLast = HealPtrW'(HealDepth - 1);

  // owners of the healed tables, in the order of heal_sts below
  localparam int unsigned OwnerBvmem = 0;
  localparam int unsigned OwnerRange = 1;
  localparam int unsigned OwnerPfx = 2;
  localparam int unsigned OwnerAction = OwnerPfx + NumEngines;
  localparam int unsigned NumOwners = OwnerAction + 1;

  // strides, range tables, prefix buckets and the action store
  function automatic logic table_copied(input logic [5:0] table_id);
    return (table_id <= TblDipBucket) || (table_id == TblAction);
  endfunction

  function automatic logic [NumOwners-1:0] table_owner(input logic [5:0] table_id);
    logic [NumOwners-1:0] owner;
    owner = '0;
    if (table_id < TblSportHigh) begin
      owner[OwnerBvmem] = 1'b1;
    end else if (table_id <= TblDportLow) begin
      owner[OwnerRange] = 1'b1;
    end else if (table_id == TblAction) begin
      owner[OwnerAction] = 1'b1;
    end else begin
      owner[(table_id == TblDipBucket) ? OwnerPfx + 1 : OwnerPfx] = 1'b1;
    end
    return owner;
  endfunction

  esn_target_t request_target;
  esn_target_t popped_target;

  assign request_target = '{
          table_id: scrub_update_heal_req.table_id,
          part: scrub_update_heal_req.part,
          row: scrub_update_heal_req.row
      };
  assign popped_target = '{
          table_id: scrub_update_popped.table_id,
          part: scrub_update_popped.part,
          row: scrub_update_popped.row
      };

  // QUEUE STATE
  // A ring of entries with valid bits, so that every entry can be compared
  // with a request. The head stays queued until its heal is done.
  logic        [ HealDepth-1:0] queue_valid_q;
  esn_target_t [ HealDepth-1:0] queue_target_q;
  logic        [  HealPtrW-1:0] queue_write_ptr_q;
  logic        [  HealPtrW-1:0] queue_read_ptr_q;
  logic                         run_valid_q;  // a heal is posted and has no outcome yet
  logic        [ NumOwners-1:0] run_owner_q;
  logic        [BlockDepth-1:0] block_valid_q;
  esn_target_t [BlockDepth-1:0] block_target_q;

  // REQUEST FILTER
  // A request of a part that is queued, running or blocked is dropped, and so
  // is one that finds the queue full. The running part is the posted target,
  // which holds until the next post.
  logic                         request_queued;
  logic                         request_blocked;
  logic                         request_running;
  logic                         queue_full;
  logic                         queue_push;
  logic                         queue_pop;

  always_comb begin
    request_queued  = 1'b0;
    request_blocked = 1'b0;
    for (int entry = 0; entry < HealDepth; entry++) begin
      if (queue_valid_q[entry] && (queue_target_q[entry] == request_target)) begin
        request_queued = 1'b1;
      end
    end
    for (int entry = 0; entry < BlockDepth; entry++) begin
      if (block_valid_q[entry] && (block_target_q[entry] == request_target)) begin
        request_blocked = 1'b1;
      end
    end
  end

  assign request_running = run_valid_q && (update_repair_target == request_target);
  assign queue_full = queue_valid_q[queue_write_ptr_q];
  assign queue_push = scrub_update_heal_req.valid && table_copied(
      request_target.table_id
  ) && !request_queued && !request_running && !request_blocked && !queue_full;
  assign queue_pop = heal_done && queue_valid_q[queue_read_ptr_q];

  // QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_write_ptr_q <= '0;
      queue_read_ptr_q <= '0;
    end else begin
      for (int entry = 0; entry < HealDepth; entry++) begin
        if (queue_push && (queue_write_ptr_q == HealPtrW'(entry))) begin
          queue_valid_q[entry] <= 1'b1;
        end else if (queue_pop && (queue_read_ptr_q == HealPtrW'(entry))) begin
          queue_valid_q[entry] <= 1'b0;
        end
      end
      if (queue_push) begin
        queue_write_ptr_q <= (queue_write_ptr_q == HealPtrLast) ? '0 : queue_write_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_ptr_q <= (queue_read_ptr_q == HealPtrLast) ? '0 : queue_read_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < HealDepth; entry++) begin
      if (queue_push && (queue_write_ptr_q == HealPtrW'(entry))) begin
        queue_target_q[entry] <= request_target;
      end
    end
  end

  assign heal_valid = queue_valid_q[queue_read_ptr_q];
  assign heal_head  = queue_target_q[queue_read_ptr_q];

  // RUNNING HEAL
  // Only the unit that owns the posted table answers, so the outcome is taken
  // from that unit alone. The sequencer waits for the write slot to pass the
  // last write stage, so the outcome arrives before the next heal is posted.
  esn_heal_sts_t [NumOwners-1:0] heal_sts;
  esn_heal_sts_t                 run_sts;
  logic                          run_end;

  always_comb begin
    heal_sts[OwnerBvmem]  = bvmem_update_heal_sts;
    heal_sts[OwnerRange]  = range_update_heal_sts;
    heal_sts[OwnerAction] = action_update_heal_sts;
    for (int engine = 0; engine < NumEngines; engine++) begin
      heal_sts[OwnerPfx+engine] = pfx_update_heal_sts[engine];
    end
    run_sts = '0;
    for (int owner = 0; owner < NumOwners; owner++) begin
      run_sts |= run_owner_q[owner] ? heal_sts[owner] : '0;
    end
  end

  assign run_end = run_valid_q && run_sts.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_owner_q <= '0;
    end else if (heal_go) begin
      run_valid_q <= 1'b1;
      run_owner_q <= table_owner(heal_head.table_id);
    end else if (run_end || post_repair) begin
      run_valid_q <= 1'b0;
    end
  end

  // BLOCKED PARTS
  // A part whose heal left it bad in every copy is not queued again until
  // the host pops its log entry. With every entry in use the part is not
  // blocked, and its next report heals it again. That heal rewrites the same
  // data, and heals keep to the slot spacing and never run twice ahead of a
  // waiting command, so keys and commands still get their share.
  logic                  block_add;
  logic [BlockDepth-1:0] block_free;
  logic [BlockDepth-1:0] block_pick;
  logic [BlockDepth-1:0] block_clear;

  assign block_add = run_end && run_sts.unhealed &&
      !(scrub_update_popped.valid && (popped_target == update_repair_target));
  assign block_free = ~block_valid_q;

  always_comb begin
    block_pick = '0;
    for (int entry = BlockDepth - 1; entry >= 0; entry--) begin
      if (block_free[entry]) begin
        block_pick = '0;
        block_pick[entry] = 1'b1;
      end
    end
    for (int entry = 0; entry < BlockDepth; entry++) begin
      block_clear[entry] = scrub_update_popped.valid && (block_target_q[entry] == popped_target);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < BlockDepth; entry++) begin
        if (block_add && block_pick[entry]) begin
          block_valid_q[entry] <= 1'b1;
        end else if (block_clear[entry]) begin
          block_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < BlockDepth; entry++) begin
      if (block_add && block_pick[entry]) begin
        block_target_q[entry] <= update_repair_target;
      end
    end
  end

  // HEALED NOTICE
  // A bucket heal rewrites the whole row and can heal another slot of it
  // while the named slot stays bad in every copy, so unhealed wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_scrub_healed <= '0;
    end else if (run_end && run_sts.healed && !run_sts.unhealed) begin
      update_scrub_healed <= '{
          valid: 1'b1,
          copy: '0,
          table_id: update_repair_target.table_id,
          part: update_repair_target.part,
          row: update_repair_target.row
      };
    end else begin
      update_scrub_healed <= '0;
    end
  end

endmodule
