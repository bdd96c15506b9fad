// Unit testbench of the intake: slots, spacing, init, order and latency.
module tb_esn_intake;
  import esn_pkg::*;

  // SETTINGS
  localparam int unsigned KeyLatency = 15;  // key handshake to res_valid
  localparam int unsigned LatencyLimit = 24;
  localparam int unsigned UpdateGap = 7;
  localparam int unsigned ReadyAfterReset = 298;  // 300 at the top, less its reset synchronizer
  localparam int unsigned PhaseCycles = 4000;
`ifdef ESN_BUILD_DUAL
  localparam int unsigned WatchdogCycles = 60000;
`else
  localparam int unsigned WatchdogCycles = 40000;
`endif

  logic clk;
  logic rst_n;
  logic key_valid;
  logic key_ready;
  logic [NumLanes-1:0] key_lanes;
  logic [NumLanes-1:0][TagW-1:0] key_tag;
  esn_key_t [NumLanes-1:0] key;
  logic res_valid;
  logic res_ready;
  logic [NumLanes-1:0] res_lanes;
  logic [NumLanes-1:0][TagW-1:0] res_tag;
  logic [NumLanes-1:0] res_hit;
  logic [NumLanes-1:0][RuleW-1:0] res_rule;
  logic [NumLanes-1:0][ActionW-1:0] res_action;
  logic [NumLanes-1:0] res_error;
  logic intake_adv;
  esn_slot_t [NumStages-1:0] intake_slot;
  esn_key_t [NumLanes-1:0] intake_key_s0;
  logic intake_init_done;
  esn_slot_req_t update_intake_req;
  logic intake_update_grant;
  logic [StrideAddrW-1:0] scrub_intake_row;
  esn_lookup_t [NumLanes-1:0] resolve_lookup_s12;
  logic [NumLanes-1:0][ActionW-1:0] action_intake_action_s12;
  logic [NumLanes-1:0] action_intake_error_s12;
  logic [ActionW-1:0] host_default_action;

  esn_intake u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .key_valid               (key_valid),
      .key_ready               (key_ready),
      .key_lanes               (key_lanes),
      .key_tag                 (key_tag),
      .key                     (key),
      .res_valid               (res_valid),
      .res_ready               (res_ready),
      .res_lanes               (res_lanes),
      .res_tag                 (res_tag),
      .res_hit                 (res_hit),
      .res_rule                (res_rule),
      .res_action              (res_action),
      .res_error               (res_error),
      .intake_adv              (intake_adv),
      .intake_slot             (intake_slot),
      .intake_key_s0           (intake_key_s0),
      .intake_init_done        (intake_init_done),
      .update_intake_req       (update_intake_req),
      .intake_update_grant     (intake_update_grant),
      .scrub_intake_row        (scrub_intake_row),
      .resolve_lookup_s12      (resolve_lookup_s12),
      .action_intake_action_s12(action_intake_action_s12),
      .action_intake_error_s12 (action_intake_error_s12),
      .host_default_action     (host_default_action)
  );

  // LOOKUP MODEL
  // Stage 12 answers are a function of the tag of the slot there and of the
  // lane. An empty lane gets the answer of whatever tag its slot holds.
  typedef struct packed {
    logic               hit;
    logic [RuleW-1:0]   rule;
    logic [ActionW-1:0] action;
    logic               resolve_error;
    logic               action_error;
  } lookup_answer_t;

  function automatic lookup_answer_t answer(input logic [TagW-1:0] tag);
    lookup_answer_t result;
    logic [7:0] mix;
    mix = tag * 8'd37 + 8'd11;
    result.hit = mix[0] | mix[3];
    result.rule = {tag, mix[1:0]};
    result.action = {mix, tag, ~mix, tag ^ 8'h5a};
    result.resolve_error = (mix % 13) == 0;
    result.action_error = (mix % 17) == 5;
    return result;
  endfunction

  function automatic lookup_answer_t lane_answer(input logic [TagW-1:0] tag, input int lane);
    return answer(tag ^ 8'(lane * 8'h5b));
  endfunction

  always_comb begin
    lookup_answer_t stage_answer;
    resolve_lookup_s12 = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      stage_answer = lane_answer(intake_slot[NumStages-1].tag[lane], lane);
      resolve_lookup_s12[lane].hit = stage_answer.hit;
      resolve_lookup_s12[lane].rule = stage_answer.rule;
      resolve_lookup_s12[lane].column = ColW'(intake_slot[NumStages-1].tag[lane]);
      resolve_lookup_s12[lane].error = stage_answer.resolve_error;
      action_intake_action_s12[lane] = stage_answer.action;
      action_intake_error_s12[lane] = stage_answer.action_error;
    end
  end

  // SCOREBOARD
  typedef struct {
    logic [NumLanes-1:0] lanes;
    logic [NumLanes-1:0][TagW-1:0] tag;
    esn_key_t [NumLanes-1:0] key;
    longint unsigned cycle;
  } accepted_t;

  logic [7:0] ready_history;
  logic first_ready_seen;
  longint unsigned first_ready_cycle;
  longint unsigned reset_release_cycle;
  accepted_t issue_queue[$];  // keys not yet seen in stage 0
  accepted_t result_queue[$];  // keys whose results are due
  longint unsigned cycle;
  longint unsigned last_stall_cycle;
  longint unsigned keys_taken;
  longint unsigned results_seen;
  longint unsigned keys_dropped;  // in flight at a reset
  longint unsigned fixed_latency_checks;
  longint unsigned grants;
  longint unsigned spacing_checks;
  longint unsigned lane_beats[NumLanes];  // result beats checked with the lane full
  longint unsigned empty_lane_beats;  // result beats with a lane empty
  longint unsigned held_key_checks;  // empty lanes whose stage-0 key held

  // stimulus knobs
  int unsigned key_percent;
  int unsigned ready_percent;
  int unsigned update_percent;
  bit update_back_to_back;
  int unsigned lane_percent;  // chance of a key in each lane above 0

  function automatic esn_key_t random_key();
    esn_key_t value;
    logic [$bits(esn_key_t)-1:0] bits;
    for (int unsigned part = 0; part < $bits(esn_key_t); part += 32) begin
      bits = {bits[$bits(esn_key_t)-33:0], $urandom()};
    end
    value = bits;
    return value;
  endfunction

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // KEY SOURCE
  // A beat stays offered until it is taken. Empty lanes carry random keys and
  // tags, which the intake must not load.
  logic key_ready_taken;
  always @(posedge clk) key_ready_taken <= key_valid && key_ready;

  always @(negedge clk) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else if (!key_valid || key_ready_taken) begin
      key_valid    <= ($urandom_range(0, 99) < key_percent);
      key_tag[0]   <= 8'($urandom());
      key[0]       <= random_key();
      key_lanes[0] <= 1'b1;
      for (int lane = 1; lane < NumLanes; lane++) begin
        key_lanes[lane] <= ($urandom_range(0, 99) < lane_percent);
        key_tag[lane]   <= 8'($urandom());
        key[lane]       <= random_key();
      end
    end
  end

  // RESULT SINK AND SCRUB ROW
  always @(negedge clk) begin
    res_ready <= ($urandom_range(0, 99) < ready_percent);
    if ($urandom_range(0, 7) == 0) scrub_intake_row <= StrideAddrW'($urandom());
  end

  // UPDATE REQUESTER
  // A request is held until its grant and replaced only after it.
  logic grant_seen;
  always @(posedge clk) grant_seen <= intake_update_grant;

  always @(negedge clk) begin
    if (!rst_n) begin
      update_intake_req <= '0;
    end else if (!update_intake_req.valid || grant_seen) begin
      update_intake_req <= '0;
      if (update_back_to_back || $urandom_range(0, 99) < update_percent) begin
        update_intake_req.valid     <= 1'b1;
        update_intake_req.parity_en <= $urandom_range(0, 2) == 0;
        update_intake_req.parity    <= 1'($urandom());
        update_intake_req.uop       <= esn_uop_e'($urandom_range(1, 12));
        update_intake_req.engine    <= 1'($urandom());
        update_intake_req.arg       <= SlotArgW'($urandom());
      end
    end
  end

  // SLOT CHECKS
  // The previous cycle's choice is checked once it shows in stage 0.
  logic prev_adv;
  logic prev_grant;
  logic prev_init_active;
  int unsigned init_seen;
  int unsigned advances_total;
  esn_slot_req_t prev_req;
  logic [StrideAddrW-1:0] prev_scrub_row;
  esn_slot_t [NumStages-1:0] prev_slot;
  logic prev_parity_valid;
  logic last_issue_update;
  int unsigned advances_since_update;
  logic [1:0] key_waiting_history;
  logic init_last_leaving;
  logic intake_init_done_seen;
  logic [NumLanes-1:0] lane_key_seen;
  esn_key_t [NumLanes-1:0] lane_key_last;  // last stage-0 key of each lane

  always @(posedge clk) intake_init_done_seen <= rst_n && intake_init_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_adv <= 1'b0;
      prev_grant <= 1'b0;
      init_seen <= 0;
      advances_total <= 0;
      prev_parity_valid <= 1'b0;
      last_issue_update <= 1'b0;
      advances_since_update <= UpdateGap;
      key_waiting_history <= '0;
      init_last_leaving <= 1'b0;
      lane_key_seen <= '0;
    end else begin
      key_waiting_history <= {key_waiting_history[0], key_valid && !key_ready};

      // handshakes before init done
      if (!intake_init_done && key_ready) $fatal(1, "key_ready before init done");
      if (!intake_init_done && intake_update_grant) $fatal(1, "update grant before init done");
      if (intake_update_grant && !intake_adv) $fatal(1, "grant without advance");

      // spacing
      if (intake_update_grant) begin
        grants++;
        if (advances_since_update == 0) $fatal(1, "update slots on consecutive advances");
        if ((key_waiting_history[0] || (key_valid && !key_ready))
            && advances_since_update < UpdateGap) begin
          $fatal(1, "update slot %0d advances after the last while a key waits",
                 advances_since_update);
        end
        spacing_checks++;
      end
      if (intake_adv) begin
        advances_since_update <= intake_update_grant ? 0 : advances_since_update + 1;
      end

      // the slot issued on the previous advance
      if (prev_adv) begin
        if (prev_parity_valid && intake_slot[0].parity == prev_slot[0].parity) begin
          $fatal(1, "slot parity did not toggle");
        end
        prev_parity_valid <= 1'b1;
        for (int stage = 1; stage < NumStages; stage++) begin
          if (intake_slot[stage] !== prev_slot[stage-1])
            $fatal(1, "delay line broke at %0d", stage);
        end
        if (prev_init_active) begin
          if (intake_slot[0].kind != SlotInit || intake_slot[0].arg != SlotArgW'(init_seen)) begin
            $fatal(1, "init slot %0d wrong: kind %0d arg %0d", init_seen, intake_slot[0].kind,
                   intake_slot[0].arg);
          end
          init_seen <= init_seen + 1;
        end else if (prev_grant) begin
          if (intake_slot[0].kind != SlotUpdate || intake_slot[0].uop != prev_req.uop
              || intake_slot[0].engine != prev_req.engine || intake_slot[0].arg != prev_req.arg) begin
            $fatal(1, "granted update slot does not carry the request");
          end
          if (prev_req.parity_en && intake_slot[0].parity != prev_req.parity) begin
            $fatal(1, "parity %0b request granted a slot of the other parity", prev_req.parity);
          end
        end else if (intake_slot[0].kind == SlotKey) begin
          accepted_t head;
          if (issue_queue.size() == 0) $fatal(1, "key slot without a taken key");
          head = issue_queue.pop_front();
          if (intake_slot[0].lanes != head.lanes) begin
            $fatal(1, "key slot carries lanes %b, expected %b", intake_slot[0].lanes, head.lanes);
          end
          for (int lane = 0; lane < NumLanes; lane++) begin
            if (head.lanes[lane]) begin
              if (intake_slot[0].tag[lane] != head.tag[lane]
                  || intake_key_s0[lane] != head.key[lane]) begin
                $fatal(1, "key slot carries tag %0h in lane %0d, expected %0h",
                       intake_slot[0].tag[lane], lane, head.tag[lane]);
              end
              lane_key_seen[lane] <= 1'b1;
              lane_key_last[lane] <= head.key[lane];
            end else if (lane_key_seen[lane]) begin
              // the stage-0 register of an empty lane is not loaded
              if (intake_key_s0[lane] != lane_key_last[lane]) begin
                $fatal(1, "stage-0 key of empty lane %0d changed", lane);
              end
              held_key_checks++;
            end
          end
        end else if (intake_slot[0].kind == SlotIdle) begin
          if (intake_slot[0].arg != SlotArgW'(prev_scrub_row))
            $fatal(1, "idle slot without scrub row");
        end else begin
          $fatal(1, "unexpected slot kind %0d", intake_slot[0].kind);
        end
      end
      if (intake_slot[0].kind == SlotUpdate && prev_adv && !prev_grant) begin
        $fatal(1, "update slot without a grant");
      end
      if (intake_slot[0].kind != SlotKey && intake_slot[0].lanes != '0) begin
        $fatal(1, "slot of kind %0d carries lanes %b", intake_slot[0].kind, intake_slot[0].lanes);
      end

      // init done rises right after the last init slot leaves stage 12
      init_last_leaving <= intake_adv && intake_slot[NumStages-1].kind == SlotInit
          && intake_slot[NumStages-1].arg == SlotArgW'(InitSteps - 1);
      if (intake_init_done !== (init_last_leaving || intake_init_done_seen)) begin
        $fatal(1, "init done at the wrong time");
      end

      prev_adv <= intake_adv;
      prev_grant <= intake_update_grant;
      prev_init_active <= advances_total < InitSteps;
      if (intake_adv) advances_total <= advances_total + 1;
      prev_req <= update_intake_req;
      prev_scrub_row <= scrub_intake_row;
      prev_slot <= intake_slot;
    end
  end

  // KEYS AND RESULTS
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      keys_dropped += result_queue.size();
      issue_queue.delete();
      result_queue.delete();
      last_stall_cycle <= cycle;
      ready_history <= '1;
      // registers start random, so the check waits for the first edge in reset
      if (reset_seen && (key_ready || res_valid)) $fatal(1, "key_ready or res_valid high in reset");
      reset_seen <= 1'b1;
    end else begin
      if (!res_ready) last_stall_cycle <= cycle;

      // key_ready in at least 7 of any 8 cycles once results flow freely
      ready_history <= {ready_history[6:0], key_ready};
      if (first_ready_seen && cycle > first_ready_cycle + 8 && cycle > last_stall_cycle + 2 * NumStages && $countones(
              {ready_history[6:0], key_ready}
          ) < 7) begin
        $fatal(1, "key_ready low in %0d of 8 cycles", 8 - $countones
               ({ready_history[6:0], key_ready}));
      end
      if (key_ready && !first_ready_seen) begin
        first_ready_seen  <= 1'b1;
        first_ready_cycle <= cycle;
        if (cycle - reset_release_cycle > ReadyAfterReset) begin
          $fatal(1, "key_ready first rose %0d cycles after reset", cycle - reset_release_cycle);
        end
        $display("key_ready first high %0d cycles after reset", cycle - reset_release_cycle);
      end
      if (key_valid && key_ready) begin
        accepted_t taken;
        taken.lanes = key_lanes;
        taken.tag   = key_tag;
        taken.key   = key;
        taken.cycle = cycle;
        issue_queue.push_back(taken);
        result_queue.push_back(taken);
        keys_taken++;
      end
      if (res_valid && res_ready) begin
        accepted_t expected;
        lookup_answer_t model;
        if (result_queue.size() == 0) $fatal(1, "result without a key");
        expected = result_queue.pop_front();
        if (res_lanes != expected.lanes)
          $fatal(1, "result lanes %b, expected %b", res_lanes, expected.lanes);
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (!expected.lanes[lane]) begin
            if (res_tag[lane] != '0 || res_hit[lane] || res_rule[lane] != '0
                || res_action[lane] != '0 || res_error[lane]) begin
              $fatal(1, "empty lane %0d of a result is not 0", lane);
            end
            empty_lane_beats++;
            continue;
          end
          model = lane_answer(expected.tag[lane], lane);
          if (res_tag[lane] != expected.tag[lane])
            $fatal(1, "result tag %0h, expected %0h", res_tag[lane], expected.tag[lane]);
          if (model.resolve_error || model.action_error) begin
            if (!res_error[lane] || res_hit[lane] || res_rule[lane] != '0
                || res_action[lane] != host_default_action) begin
              $fatal(1, "error result wrong for tag %0h", res_tag[lane]);
            end
          end else if (model.hit) begin
            if (res_error[lane] || !res_hit[lane] || res_rule[lane] != model.rule
                || res_action[lane] != model.action) begin
              $fatal(1, "hit result wrong for tag %0h", res_tag[lane]);
            end
          end else begin
            if (res_error[lane] || res_hit[lane] || res_rule[lane] != '0
                || res_action[lane] != host_default_action) begin
              $fatal(1, "miss result wrong for tag %0h", res_tag[lane]);
            end
          end
          lane_beats[lane]++;
        end
        if (cycle - expected.cycle > LatencyLimit && last_stall_cycle < expected.cycle) begin
          $fatal(1, "latency %0d over the limit", cycle - expected.cycle);
        end
        if (last_stall_cycle < expected.cycle) begin
          if (cycle - expected.cycle != KeyLatency) begin
            $fatal(1, "latency %0d, expected %0d", cycle - expected.cycle, KeyLatency);
          end
          fixed_latency_checks++;
        end
        results_seen++;
      end
    end
  end

  // PHASES
  task automatic run_phase(input string name, input int unsigned keys, input int unsigned ready,
                           input int unsigned updates, input bit back_to_back,
                           input int unsigned cycles);
    longint unsigned start_keys;
    longint unsigned start_grants;
    key_percent = keys;
    ready_percent = ready;
    update_percent = updates;
    update_back_to_back = back_to_back;
    start_keys = keys_taken;
    start_grants = grants;
    repeat (cycles) @(posedge clk);
    $display("phase %s: keys %0d, grants %0d", name, keys_taken - start_keys,
             grants - start_grants);
    if (keys == 100 && ready == 100 && updates == 0 && !back_to_back
        && keys_taken - start_keys < cycles - 2) begin
      $fatal(1, "phase %s took %0d keys in %0d cycles", name, keys_taken - start_keys, cycles);
    end
    if (keys == 100 && ready == 100 && back_to_back
        && (keys_taken - start_keys) * 8 < (cycles - 8) * 7) begin
      $fatal(1, "phase %s took %0d keys in %0d cycles", name, keys_taken - start_keys, cycles);
    end
    // A parity request can wait one more slot, so nine slots per update are allowed.
    if (ready == 100 && back_to_back && (grants - start_grants) * 9 < cycles - 18) begin
      $fatal(1, "phase %s granted %0d updates in %0d cycles", name, grants - start_grants, cycles);
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    first_ready_seen = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    wait (intake_init_done);
    if (init_seen != InitSteps) $fatal(1, "%0d init slots", init_seen);
    $display("init done %0d cycles after reset", cycle - reset_release_cycle);
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    last_stall_cycle = 0;
    keys_taken = 0;
    results_seen = 0;
    keys_dropped = 0;
    fixed_latency_checks = 0;
    grants = 0;
    spacing_checks = 0;
    empty_lane_beats = 0;
    held_key_checks = 0;
    for (int lane = 0; lane < NumLanes; lane++) lane_beats[lane] = 0;
    lane_percent = 50;
    key_percent = 100;
    ready_percent = 100;
    update_percent = 0;
    update_back_to_back = 1'b1;
    host_default_action = $urandom();
    scrub_intake_row = '0;
    res_ready = 1'b1;
    apply_reset();

    run_phase("keys only", 100, 100, 0, 0, PhaseCycles);
    run_phase("keys and updates", 100, 100, 0, 1, PhaseCycles);
    run_phase("updates only", 0, 100, 0, 1, PhaseCycles / 4);
    run_phase("sparse keys, updates", 60, 100, 50, 0, PhaseCycles);
    run_phase("backpressure", 90, 60, 30, 0, PhaseCycles);
    run_phase("long stalls", 100, 5, 100, 1, PhaseCycles);
    run_phase("recovery", 100, 100, 20, 0, PhaseCycles);

    // reset in mid-traffic, keys and results in flight are dropped
    apply_reset();
    run_phase("after reset", 95, 80, 30, 0, PhaseCycles);

`ifdef ESN_BUILD_DUAL
    // DUAL-LANE PHASES
    lane_percent = 100;
    run_phase("both lanes", 100, 100, 0, 0, PhaseCycles);
    lane_percent = 0;
    run_phase("lane 0 only", 100, 100, 20, 0, PhaseCycles / 2);
    lane_percent = 50;
    run_phase("both lanes, backpressure", 90, 60, 30, 0, PhaseCycles);
    lane_percent = 20;
    run_phase("both lanes, long stalls", 100, 5, 100, 1, PhaseCycles);
    lane_percent = 80;
    run_phase("both lanes, recovery", 100, 100, 20, 0, PhaseCycles / 2);
`endif

    // drain
    key_percent   = 0;
    ready_percent = 100;
    repeat (200) @(posedge clk);
    if (key_valid) begin
      wait (!key_valid);
      repeat (200) @(posedge clk);
    end
    if (result_queue.size() != 0) $fatal(1, "%0d results missing", result_queue.size());
    if (results_seen + keys_dropped != keys_taken) begin
      $fatal(1, "%0d results and %0d dropped for %0d keys", results_seen, keys_dropped, keys_taken);
    end
    if (fixed_latency_checks < 1000 || spacing_checks < 100) $fatal(1, "too few checks");
    if (NumLanes > 1 && (lane_beats[NumLanes-1] < 1000 || empty_lane_beats < 1000
                         || held_key_checks < 1000)) begin
      $fatal(1, "too few lane checks: %0d full, %0d empty, %0d held", lane_beats[NumLanes-1],
             empty_lane_beats, held_key_checks);
    end
    $display("keys %0d, results %0d, dropped at reset %0d, fixed-latency checks %0d, grants %0d",
             keys_taken, results_seen, keys_dropped, fixed_latency_checks, grants);
    for (int lane = 0; lane < NumLanes; lane++) begin
      $display("lane %0d: %0d results checked", lane, lane_beats[lane]);
    end
    $display("empty lanes checked %0d, held stage-0 keys %0d", empty_lane_beats, held_key_checks);
    $display("latency %0d cycles", KeyLatency);
    $display("TEST PASSED");
    $finish;
  end

endmodule
