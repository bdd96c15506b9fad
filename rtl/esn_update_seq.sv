// Command intake, state register and next-state logic of the update engine's sequencer.
module esn_update_seq
  import esn_pkg::*;
  import esn_update_pkg::*;
#(
    parameter int unsigned StepW = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    output seq_state_e       state_q,
    output seq_state_e       state_next,
    output logic             entered_q,  // first cycle of a state
    output logic [StepW-1:0] step_q,
    // COMMAND INTAKE
    input  logic             intake_init_done,
    input  logic             host_update_cmd_valid,
    output logic             update_host_cmd_ready,
    output logic             update_host_busy,
    output logic             cmd_pop,
    input  logic             heal_valid,
    output logic             heal_go,
    // COMMAND
    input  logic             check_fail,  // any verify check failed
    input  logic             is_insert,
    input  logic             is_modify,
    input  logic             is_delete,
    input  logic             is_move,
    input  logic             is_repair_open,
    input  logic             is_rebuild_label,
    input  logic             is_repair_rule,
    input  logic             is_rebuild_rule,
    input  logic             check_refused,  // a check before placement has recorded a refusal
    input  logic             spec_differ,
    input  logic             labels_differ,
    input  logic             meta_done,
    input  logic             meta_ok,
    input  logic             repair_label,
    // PREFIX MANAGERS AND PLACEMENT
    input  logic             pm_done,
    input  logic             pm_skipped,
    input  logic             pm_engine,
    input  esn_status_e      pm_status,
    output logic             place_start,
    input  logic             place_done,
    input  logic             place_evict_ready,
    input  esn_status_e      place_status,
    input  logic             place_shift,
    // SLOTS AND RESPONSES
    input  logic             slot_grant,
    input  logic             slot_last,
    input  logic             slot_seen,
    input  logic             copy_flow,
    input  logic             act_rsp_valid,
    input  logic             valid_done,
    input  logic             shift_q,
    output logic             evict_q,
    input  logic             shift_last,
    input  logic             shift_checked,  // the moved column's metadata has been read
    input  logic             shift_bad,
    input  logic [1:0]       count_seen,
    input  logic             sts_ready,
    // REPAIR AND REBUILD
    input  logic             owed_valid,
    input  logic             repair_ok,
    input  logic             scan_block_last,
    input  logic             scan_last,
    input  logic             scan_error,
    input  logic             rebuild_accept
);

  // COMMAND INTAKE
  // A waiting heal goes ahead of the next command, but never twice in a row
  // while a command waits. The ready is registered so that no input reaches
  // it within the cycle. It is decided a cycle ahead from the next state, and
  // it stays low in the cycle after a status push, because that push may
  // have filled the status queue.
  logic cmd_ready_next;
  logic cmd_ready_q;
  logic heal_last_q;

  assign cmd_pop = cmd_ready_q && host_update_cmd_valid;
  assign heal_go = (state_q == SeqIdle) && intake_init_done && heal_valid && !cmd_pop;
  assign cmd_ready_next = (state_next == SeqIdle) && (state_q != SeqStatus) && intake_init_done &&
      sts_ready && !(heal_valid && !heal_last_q);
  assign update_host_cmd_ready = cmd_ready_q;
  assign update_host_busy = (state_q != SeqIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready_q <= 1'b0;
    end else begin
      cmd_ready_q <= cmd_ready_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_last_q <= 1'b0;
    end else if (heal_go) begin
      heal_last_q <= 1'b1;
    end else if (cmd_pop) begin
      heal_last_q <= 1'b0;
    end
  end

  // STATE REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= SeqIdle;
      step_q    <= '0;
      entered_q <= 1'b0;
    end else begin
      state_q   <= state_next;
      entered_q <= state_next != state_q;
      if (state_next != state_q) begin
        step_q <= '0;
      end else if (slot_grant) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // PLACEMENT START
  // After an eviction the rule is placed again, and it finds the column the
  // evicted rule left.
  logic place_started_q;

  assign place_start = ((state_q == SeqPlace) || (state_q == SeqEvictPlace)) && !place_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_started_q <= 1'b0;
      evict_q <= 1'b0;
    end else begin
      place_started_q <= ((state_q == SeqPlace) || (state_q == SeqEvictPlace)) && !place_done;
      if (state_q == SeqIdle) begin
        evict_q <= 1'b0;
      end else if ((state_q == SeqEvictPlace) && place_done) begin
        evict_q <= (place_status == StOk);
      end else if (state_q == SeqShiftDone) begin
        evict_q <= 1'b0;
      end
    end
  end

  // VERIFY BRANCH
  // The branch a command takes once its rule-table entry has been read.
  seq_state_e verify_next;

  always_comb begin
    if (check_fail) begin
      verify_next = SeqStatus;
    end else if (is_modify || is_delete) begin
      verify_next = SeqPmReleaseCheck;
    end else if (is_insert) begin
      verify_next = SeqMap;
    end else if (is_move) begin
      verify_next = SeqPlace;
    end else if (is_repair_open) begin
      verify_next = SeqRepOpen;
    end else if (is_repair_rule) begin
      verify_next = SeqRepMeta;
    end else if (is_rebuild_rule) begin
      verify_next = SeqRbScan;
    end else if (is_rebuild_label) begin
      verify_next = SeqRlScan;
    end else begin
      verify_next = SeqCount;
    end
  end

  // NEXT STATE
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      SeqIdle: begin
        if (heal_go) begin
          state_next = SeqHealRead;
        end else if (cmd_pop) begin
          state_next = SeqRead;
        end
      end
      SeqRead: begin
        state_next = SeqVerify;
      end
      SeqVerify: begin
        state_next = verify_next;
      end
      SeqMap: begin
        if (is_repair_rule) begin
          state_next = spec_differ ? SeqStatus : SeqPmCheck;
        end else if (is_rebuild_rule) begin
          state_next = SeqPmCheck;
        end else begin
          state_next = SeqPmCheck;
        end
      end
      // Both engines are checked whatever the first one found, so that the
      // refusal posted is the first in the status order.
      SeqPmCheck: begin
        if (pm_done && pm_engine) begin
          if (is_repair_rule) begin
            state_next = SeqRepLabels;
          end else if (is_rebuild_rule) begin
            state_next = SeqRbCompare;
          end else begin
            state_next = SeqPmLabelCheck;
          end
        end
      end
      // The label-table entries of the prefixes held already are read here,
      // ahead of the map and placement refusals that rank below them.
      SeqPmLabelCheck: begin
        if (pm_done && !pm_skipped && (pm_status != StOk)) begin
          state_next = SeqStatus;
        end else if (pm_done && pm_engine) begin
          state_next = check_refused ? SeqStatus : SeqPlace;
        end
      end
      // The labels a modify or delete will release are read before any
      // change, because a release that finds its entry bad cannot be undone.
      SeqPmReleaseCheck: begin
        if (pm_done && !pm_skipped && (pm_status != StOk)) begin
          state_next = SeqStatus;
        end else if (pm_done && pm_engine) begin
          state_next = is_delete ? SeqCommit : SeqMap;
        end
      end
      SeqPlace: begin
        if (place_done && place_evict_ready) begin
          state_next = SeqEvictPlace;
        end else if (place_done && (place_status != StOk)) begin
          state_next = SeqStatus;
        end else if (place_done) begin
          if (place_shift) begin
            state_next = SeqShiftStart;
          end else begin
            state_next = is_move ? SeqPass : SeqTake;
          end
        end
      end
      SeqEvictPlace: begin
        if (place_done) begin
          state_next = (place_status == StOk) ? SeqShiftStart : SeqStatus;
        end
      end
      SeqTake: begin
        state_next = SeqPmAcquire;
      end
      SeqPmAcquire, SeqPmCover: begin
        if (pm_done && !pm_skipped && (pm_status != StOk)) begin
          state_next = is_repair_rule ? SeqStatus : SeqUndoMap;
        end else if (pm_done && pm_engine) begin
          if (is_repair_rule) begin
            state_next = SeqRepAcc;
          end else begin
            state_next = (state_q == SeqPmAcquire) ? SeqPmCover : SeqPass;
          end
        end
      end
      SeqUndoMap: begin
        state_next = SeqPmUndo;
      end
      SeqPmUndo: begin
        if (pm_done && pm_engine) begin
          state_next = SeqStatus;
        end
      end
      SeqPass: begin
        if (slot_grant && slot_last) begin
          state_next = copy_flow ? SeqActRead : SeqMeta;
        end
      end
      SeqActRead: begin
        if (slot_grant) begin
          state_next = SeqActWait;
        end
      end
      SeqActWait: begin
        if (act_rsp_valid) begin
          state_next = SeqActWrite;
        end
      end
      SeqMeta: begin
        if (slot_grant) begin
          state_next = copy_flow ? SeqCommit : SeqActWrite;
        end
      end
      SeqActWrite: begin
        if (slot_grant) begin
          if (copy_flow) begin
            state_next = SeqMeta;
          end else begin
            state_next = is_insert ? SeqCountClear : SeqCommit;
          end
        end
      end
      SeqCountClear: begin
        if (slot_grant && slot_last) begin
          state_next = SeqCommit;
        end
      end
      SeqCommit: begin
        if (slot_grant) begin
          state_next = SeqDrain;
        end
      end
      SeqDrain: begin
        if (valid_done) begin
          if (shift_q) begin
            state_next = SeqShiftRead;
          end else begin
            state_next = (is_insert || is_move) ? SeqWrite : SeqDropMap;
          end
        end
      end
      SeqDropMap: begin
        state_next = SeqPmRelease;
      end
      // The commit is made, so a release that reads its label entry bad
      // neither stops nor refuses the command. The manager logs the entry.
      SeqPmRelease: begin
        if (pm_done && pm_engine) begin
          state_next = SeqWrite;
        end
      end
      SeqWrite: begin
        state_next = SeqStatus;
      end
      SeqShiftStart: begin
        state_next = SeqShiftCheck;
      end
      // A column whose metadata reads bad is never copied. The moves made so
      // far stay, since each was complete.
      SeqShiftCheck: begin
        if (shift_checked) begin
          state_next = shift_bad ? SeqStatus : SeqPass;
        end
      end
      SeqShiftRead: begin
        state_next = SeqShiftWrite;
      end
      SeqShiftWrite: begin
        state_next = shift_last ? SeqShiftDone : SeqShiftStart;
      end
      SeqShiftDone: begin
        if (evict_q) begin
          state_next = SeqPlace;
        end else begin
          state_next = is_move ? SeqPass : SeqTake;
        end
      end
      SeqCount: begin
        if (slot_grant && slot_last) begin
          state_next = SeqCountWait;
        end
      end
      SeqCountWait: begin
        if (count_seen == 2'd2) begin
          state_next = SeqStatus;
        end
      end
      SeqStatus: begin
        if (sts_ready) begin
          state_next = SeqIdle;
        end
      end
      SeqRepOpen: begin
        state_next = SeqRepWindow;
      end
      SeqRepWindow: begin
        state_next = SeqRepNext;
      end
      SeqRepNext: begin
        state_next = owed_valid ? SeqStatus : SeqRepRead;
      end
      SeqRepMeta: begin
        if (meta_done) begin
          state_next = meta_ok ? SeqMap : SeqStatus;
        end
      end
      SeqRepLabels: begin
        if (labels_differ) begin
          state_next = SeqStatus;
        end else begin
          state_next = repair_label ? SeqPmCover : SeqRepAcc;
        end
      end
      SeqRepAcc: begin
        if (slot_grant) begin
          state_next = SeqRepAccWait;
        end
      end
      SeqRepAccWait: begin
        if (slot_seen) begin
          state_next = SeqRepNext;
        end
      end
      SeqRepRead: begin
        if (slot_grant) begin
          state_next = SeqRepReadWait;
        end
      end
      SeqRepReadWait: begin
        if (slot_seen) begin
          state_next = repair_ok ? SeqRepWrite : SeqStatus;
        end
      end
      SeqRepWrite: begin
        if (slot_grant) begin
          state_next = SeqRepWriteWait;
        end
      end
      SeqRepWriteWait: begin
        if (slot_seen) begin
          state_next = SeqStatus;
        end
      end
      SeqHealRead: begin
        if (slot_grant) begin
          state_next = SeqHealWrite;
        end
      end
      SeqHealWrite: begin
        if (slot_grant) begin
          state_next = SeqHealWait;
        end
      end
      SeqHealWait: begin
        if (slot_seen) begin
          state_next = SeqIdle;
        end
      end
      SeqRbScan: begin
        if (scan_block_last) begin
          state_next = SeqMap;
        end
      end
      SeqRbCompare: begin
        state_next = rebuild_accept ? SeqWrite : SeqStatus;
      end
      SeqRlScan: begin
        if (scan_last) begin
          state_next = scan_error ? SeqStatus : SeqRlRebuild;
        end
      end
      SeqRlRebuild: begin
        if (pm_done && pm_engine) begin
          state_next = SeqStatus;
        end
      end
      default: begin
        state_next = SeqIdle;
      end
    endcase
  end

endmodule
