// Assertions on the prefix manager's slot requests, command handshake and moves.
// Checkers look at a few fields of wide structs.
// verilator lint_off UNUSEDSIGNAL
module esn_pfxmgr_checker
  import esn_pkg::*;
  import esn_pfx_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           intake_adv,
    input esn_slot_t     [ NumStages-1:0] intake_slot,
    input esn_pm_cmd_t                    update_pfxmgr_cmd,
    input esn_pm_sts_t                    pfxmgr_update_sts,
    input esn_slot_req_t                  pfxmgr_update_req,
    input logic                           update_pfxmgr_grant,
    input esn_pfx_req_t                   pfxmgr_pfx_req,
    input esn_pfx_rsp_t                   pfx_pfxmgr_rsp,
    input esn_pm_op_e                     op_q,
    input logic          [    LabelW-1:0] label_q,
    input logic                           path_start,
    input logic                           path_load,
    input logic                           release_start,
    input logic                           release_busy,
    input logic                           release_done,
    input logic                           release_req_valid,
    input logic                           release_stash_free,
    input logic                           release_give,
    input esn_status_e                    release_status,
    input logic                           release_label_we,
    input esn_pfx_label_t                 release_label_wdata,
    input logic          [    StashW-1:0] release_entry,
    input logic          [StashDepth-1:0] stash_used,
    input logic                           release_state,
    input logic                           move_state,
    input logic                           place_state,
    input logic                           move_next,
    input logic                           move_done,
    input logic                           place_fill,
    input logic          [           5:0] acquire_steps,
    input logic                           place_done,
    input logic                           own_start,
    input logic                           own_end,
    input logic                           heal_busy,
    input logic                           label_scrub,
    input logic                           label_access,
    input logic                           scrub_bad,
    input logic                           command_bad,
    input logic                           probe_read,
    input esn_pfx_group_t [NumGroups-1:0] group_cfg
);

  localparam int unsigned MaxSearchReads = 16;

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

  // RELEASE HANDSHAKE
  a_release_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) release_start |-> !release_busy)
  else $fatal(1, "release started while one runs");

  a_release_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_done |-> release_busy)
  else $fatal(1, "release done outside a release");

  a_release_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_req_valid |-> release_busy)
  else $fatal(1, "release slot request outside a release");

  // The release flag is a register of its own beside the state.
  a_release_flag :
  assert property (@(posedge clk) disable iff (!rst_n) release_busy == release_state)
  else $fatal(1, "release flag differs from the manager state");

  // A release whose label entry read bad neither frees the label nor touches
  // its location, and the entry it writes back keeps bad parity.
  logic release_bad;

  assign release_bad = release_busy && (release_status == StTableError);

  a_release_bad_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_bad |-> (!release_give && !release_req_valid && !release_stash_free))
  else $fatal(1, "a release over a bad label entry freed its label or wrote its location");

  a_release_bad_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (release_bad && release_label_we) |-> (^release_label_wdata))
  else $fatal(1, "a release over a bad label entry wrote it with good parity");

  // SUB-SEQUENCES
  a_move_in_state :
  assert property (@(posedge clk) disable iff (!rst_n) (move_next || move_done) |-> move_state)
  else $fatal(1, "path move step outside the move state");

  a_place_in_state :
  assert property (@(posedge clk) disable iff (!rst_n) (place_fill || place_done) |-> place_state)
  else $fatal(1, "placement step outside the placement state");

  // OWNER CHECK
  // The label table holds the checked slot's stored label from the start of
  // its check, so the row must not change until the check ends.
  logic own_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_busy_q <= 1'b0;
    end else if (own_start || own_end) begin
      own_busy_q <= own_start;
    end
  end

  // The 552-bit row of the edge before is kept here, as $stable would, so
  // the property samples one bit.
  esn_pfx_row_t row_q;
  logic         row_held;

  always_ff @(posedge clk) row_q <= pfxmgr_pfx_req.row;

  assign row_held = (pfxmgr_pfx_req.row == row_q);

  a_row_held_in_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      (own_start || (own_busy_q && !own_end)) |=> row_held)
  else $fatal(1, "row changed during an owner check");

  // A release frees only a stash entry that a label points at.
  a_release_frees_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_stash_free |-> stash_used[release_entry])
  else $fatal(1, "release freed stash entry %0d, which was not in use", release_entry);

  // SEARCH BOUND
  logic [4:0] search_reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_reads_q <= '0;
    end else if (path_start) begin
      search_reads_q <= '0;
    end else if (path_load) begin
      search_reads_q <= search_reads_q + 1'b1;
    end
  end

  a_search_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_load |-> (search_reads_q < 5'(MaxSearchReads)))
  else $fatal(1, "path search read more than %0d buckets", MaxSearchReads);

  // BUCKET SHADOW
  // Rows follow the init clears and the manager's writes. The stash is read
  // from the engine directly.
  esn_pfx_row_t shadow_q[NumTables][NumBuckets];
  logic write_s2, init_s2;
  logic [BucketW-1:0] write_bucket;
  logic [$clog2(NumTables)-1:0] write_table;

  assign write_s2 = intake_adv && (intake_slot[StageBucketRead].kind == SlotUpdate)
      && (intake_slot[StageBucketRead].uop == UopPfxWrite)
      && (intake_slot[StageBucketRead].engine == Engine[0]);
  assign init_s2 = intake_adv && (intake_slot[StageBucketRead].kind == SlotInit)
      && (intake_slot[StageBucketRead].arg < SlotArgW'(NumBuckets));
  assign write_bucket = intake_slot[StageBucketRead].arg[BucketW-1:0];
  assign write_table = {pfxmgr_pfx_req.group, pfxmgr_pfx_req.table_sel};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int table_index = 0; table_index < NumTables; table_index++) begin
        for (int bucket = 0; bucket < NumBuckets; bucket++) begin
          shadow_q[table_index][bucket] <= '0;
        end
      end
    end else if (init_s2) begin
      for (int table_index = 0; table_index < NumTables; table_index++) begin
        shadow_q[table_index][write_bucket] <= '0;
      end
    end else if (write_s2 && !pfxmgr_pfx_req.stash) begin
      shadow_q[write_table][write_bucket] <= pfxmgr_pfx_req.row;
    end
  end

  // ENTRY KEPT
  // A good labelled entry that a write takes away must be present after the
  // write in one of its two buckets or in the stash, unless the command is
  // the release of its label. A slot that the write carries with bad parity
  // was damaged outside the manager and is not followed.
  function automatic logic present_after(input logic [GroupW-1:0] group,
                                         input logic [AddrW-1:0] prefix,
                                         input logic [LabelW-1:0] label);
    logic found;
    found = 1'b0;
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      logic [BucketW-1:0] bucket;
      esn_pfx_row_t row;
      bucket = pfx_hash(prefix, 1'(table_sel));
      row = shadow_q[{group, 1'(table_sel)}][bucket];
      if (!pfxmgr_pfx_req.stash && (write_table == {group, 1'(table_sel)})
          && (write_bucket == bucket)) begin
        row = pfxmgr_pfx_req.row;
      end
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        if ((row[slot].label == label) && (row[slot].prefix == prefix)) begin
          found = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < StashDepth; entry++) begin
      esn_pfx_stash_t stash_entry;
      stash_entry = pfx_pfxmgr_rsp.stash[entry];
      if (pfxmgr_pfx_req.stash && (pfxmgr_pfx_req.entry == StashW'(entry))) begin
        stash_entry = pfxmgr_pfx_req.stash_data;
      end
      if ((stash_entry.group == group) && (stash_entry.label == label)
          && (stash_entry.prefix == prefix)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic entry_lost;

  always_comb begin
    entry_lost = 1'b0;
    if (write_s2 && !pfxmgr_pfx_req.stash) begin
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        esn_pfx_slot_t before_write, after_write;
        before_write = shadow_q[write_table][write_bucket][slot];
        after_write  = pfxmgr_pfx_req.row[slot];
        if ((before_write.label != '0) && !(^before_write) && (after_write != before_write)
            && !(^after_write) && !((op_q == PmRelease) && (before_write.label == label_q))
            && !present_after(
                pfxmgr_pfx_req.group, before_write.prefix, before_write.label
            )) begin
          entry_lost = 1'b1;
        end
      end
    end else if (write_s2) begin
      esn_pfx_stash_t before_write;
      before_write = pfx_pfxmgr_rsp.stash[pfxmgr_pfx_req.entry];
      if ((before_write.label != '0) && !(^before_write)
          && (pfxmgr_pfx_req.stash_data != before_write)
          && !((op_q == PmRelease) && (before_write.label == label_q))
          && !present_after(
              before_write.group, before_write.prefix, before_write.label
          )) begin
        entry_lost = 1'b1;
      end
    end
  end

  a_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !entry_lost)
  else $fatal(1, "a prefix write left a labelled entry in neither bucket nor the stash");

  // FREE STASH HEAL
  a_heal_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_s2 && heal_busy) |-> (pfxmgr_pfx_req.stash && !stash_used[pfxmgr_pfx_req.entry]
      && (pfxmgr_pfx_req.stash_data == '0)))
  else $fatal(1, "heal write to stash entry %0d, which is in use or not zeroed",
              pfxmgr_pfx_req.entry);

  // LABEL SCRUB
  a_label_scrub_alone :
  assert property (@(posedge clk) disable iff (!rst_n) label_scrub |-> !label_access)
  else $fatal(1, "label scrub read in a cycle in which a command uses the label table");

  // LABEL-TABLE REPORTS
  // A scrub read starts only while the manager is idle, so its report comes
  // before any command report. One drop bit per cycle is therefore enough.
  a_reports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_bad && command_bad))
  else $fatal(1, "scrub and command label-table reports in one cycle");

  // GROUP TABLE
  // The probe hits come from the engine's copy of the table and are read
  // against the manager's own, so the table holds from the probe to its use.
  a_groups_held_for_probe :
  assert property (@(posedge clk) disable iff (!rst_n) probe_read |-> $stable(group_cfg))
  else $fatal(1, "group table changed between a probe and the use of its hits");

  // ACQUIRE STEPS
  // The manager's next state takes at most one step that the acquire names.
  a_one_acquire_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acquire_steps))
  else $fatal(1, "two acquire steps at once");

endmodule
// verilator lint_on UNUSEDSIGNAL

bind esn_pfxmgr esn_pfxmgr_checker #(
    .Engine(Engine)
) u_esn_pfxmgr_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .intake_adv         (intake_adv),
    .intake_slot        (intake_slot),
    .update_pfxmgr_cmd  (update_pfxmgr_cmd),
    .pfxmgr_update_sts  (pfxmgr_update_sts),
    .pfxmgr_update_req  (pfxmgr_update_req),
    .update_pfxmgr_grant(update_pfxmgr_grant),
    .pfxmgr_pfx_req     (pfxmgr_pfx_req),
    .pfx_pfxmgr_rsp     (pfx_pfxmgr_rsp),
    .op_q               (op_q),
    .label_q            (label_q),
    .path_start         (path_start),
    .path_load          (path_load),
    .release_start      (release_start),
    .release_busy       (release_busy_q),
    .release_done       (release_done),
    .release_req_valid  (release_req.valid),
    .release_stash_free (release_stash_free),
    .release_give       (release_give),
    .release_status     (release_status),
    .release_label_we   (release_label_we),
    .release_label_wdata(release_label_wdata),
    .release_entry      (release_entry),
    .stash_used         (stash_used_q),
    .release_state      (state_q == MgRelease),
    .move_state         (state_q == MgMove),
    .place_state        (state_q == MgPlace),
    .move_next          (take_next),
    .move_done          (move_done),
    .place_fill         (take_fill),
    .acquire_steps      ({acquire_to_search, acquire_to_search_wait, acquire_to_move,
                          acquire_to_place, acquire_to_count, acquire_to_done}),
    .place_done         (place_done),
    .own_start          (label_own),
    .own_end            (label_done),
    .heal_busy          (heal_busy_q),
    .label_scrub        (label_scrub),
    .label_access       (label_ram_ce || label_ram_we || label_own || label_move),
    .scrub_bad          (label_scrub_bad),
    .command_bad        (command_bad),
    .probe_read         ((state_q == MgProbeWait) || (state_q == MgDecide)),
    .group_cfg          (group_cfg)
);
