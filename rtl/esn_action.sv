// Column-indexed action store and per-rule counters.
module esn_action
  import esn_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        intake_adv,
    input  esn_slot_t      [NumStages-1:0]              intake_slot,
    // Only pkt_len of the key, the hit and column in stage 11, the hit, error
    // and rule in stage 12, and the table and row of the repair target are
    // used. The single-lane build does not use the repair target.
    // verilator lint_off UNUSEDSIGNAL
    input  esn_key_t       [ NumLanes-1:0]              intake_key_s0,
    input  esn_lookup_t    [ NumLanes-1:0]              resolve_lookup_s11,
    input  esn_lookup_t    [ NumLanes-1:0]              resolve_lookup_s12,
    input  esn_target_t                                 update_repair_target,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [ NumLanes-1:0][ActionW-1:0] action_intake_action_s12,
    output logic           [ NumLanes-1:0]              action_intake_error_s12,
    output esn_err_rpt_t                                action_scrub_err,
    input  logic           [  NumCols-1:0]              resolve_action_valid,
    input  esn_act_wr_t                                 update_action_wr,
    output esn_heal_sts_t                               action_update_heal_sts,
    output esn_act_rsp_t                                action_update_act_rsp,
    output esn_count_rsp_t                              action_update_count_rsp
);

  localparam int unsigned NumPieces = NumCols / BankRows;
  localparam int unsigned PieceW = (NumPieces > 1) ? $clog2(NumPieces) : 1;
  localparam int unsigned NumSources = NumPieces * NumCopies;  // report sources, copy major
  localparam int unsigned SourceW = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned EntryW = ActionW + 1;  // parity on top
  localparam int unsigned ColIndexW = $clog2(NumCols);

  // verilator lint_off UNUSEDSIGNAL
  esn_slot_t slot_s11;  // engine and tag are not needed here
  esn_slot_t slot_s12;
  // verilator lint_on UNUSEDSIGNAL

  assign slot_s11 = intake_slot[StageActionRead];
  assign slot_s12 = intake_slot[StageResult];

  // LANES
  // Lane 0 holds a key in every key slot, so only the dual-lane build looks
  // at the lane bits.
  logic [NumLanes-1:0] lane_s11;
  logic [NumLanes-1:0] lane_s12;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_valid
    assign lane_s11[lane] = (slot_s11.kind == SlotKey) && ((NumLanes == 1) || slot_s11.lanes[lane]);
    assign lane_s12[lane] = (slot_s12.kind == SlotKey) && ((NumLanes == 1) || slot_s12.lanes[lane]);
  end

  // HEAL TARGET
  // The update engine counts a heal slot done in its first cycle in stage 8
  // and may post the next target while the slot is still held there. Each
  // heal slot therefore takes its column as it enters stage 8 and carries it
  // to the action read. The single-lane build ignores heal slots.
  logic            copy_heal_read_s11;
  logic            copy_heal_write_s11;
  logic [ColW-1:0] copy_heal_column_s11;

  if (NumCopies > 1) begin : g_heal_target
    localparam int unsigned FirstStage = StageMetaSelect;

    logic      [StageActionRead:FirstStage]           heal_valid_q;
    logic      [StageActionRead:FirstStage]           heal_write_q;
    logic      [StageActionRead:FirstStage][ColW-1:0] heal_column_q;
    esn_slot_t                                        slot_s7;

    assign slot_s7 = intake_slot[FirstStage-1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        heal_valid_q  <= '0;
        heal_write_q  <= '0;
        heal_column_q <= '0;
      end else if (intake_adv) begin
        heal_valid_q[FirstStage] <= (slot_s7.kind == SlotUpdate) && (slot_s7.uop == UopHeal) &&
            (update_repair_target.table_id == TblAction);
        heal_write_q[FirstStage] <= slot_s7.arg[0];
        heal_column_q[FirstStage] <= update_repair_target.row[ColW-1:0];
        for (int stage = FirstStage + 1; stage <= StageActionRead; stage++) begin
          heal_valid_q[stage]  <= heal_valid_q[stage-1];
          heal_write_q[stage]  <= heal_write_q[stage-1];
          heal_column_q[stage] <= heal_column_q[stage-1];
        end
      end
    end

    assign copy_heal_read_s11   = heal_valid_q[StageActionRead] && !heal_write_q[StageActionRead];
    assign copy_heal_write_s11  = heal_valid_q[StageActionRead] && heal_write_q[StageActionRead];
    assign copy_heal_column_s11 = heal_column_q[StageActionRead];
  end else begin : g_heal_ignored
    assign copy_heal_read_s11   = 1'b0;
    assign copy_heal_write_s11  = 1'b0;
    assign copy_heal_column_s11 = '0;
  end

  // STAGE 11 DECODE
  logic                               init_s11;
  logic                               idle_s11;
  logic [ NumLanes-1:0]               key_read_s11;
  logic                               act_write_s11;
  logic                               act_read_s11;
  logic                               commit_s11;
  logic [     ColW-1:0]               column_s11;  // column of an update slot
  logic [NumCopies-1:0][    ColW-1:0] copy_column_s11;
  logic [NumCopies-1:0][BankRowW-1:0] row_s11;
  logic [NumCopies-1:0][  PieceW-1:0] piece_s11;
  logic [   EntryW-1:0]               write_entry_s11;

  assign init_s11 = (slot_s11.kind == SlotInit);
  assign idle_s11 = (slot_s11.kind == SlotIdle);
  assign act_write_s11 = (slot_s11.kind == SlotUpdate) && (slot_s11.uop == UopActWrite);
  assign act_read_s11 = (slot_s11.kind == SlotUpdate) && (slot_s11.uop == UopActRead);
  assign commit_s11 = (slot_s11.kind == SlotUpdate) && (slot_s11.uop == UopValid);

  always_comb begin
    column_s11 = slot_s11.arg[ColW-1:0];
    if (act_write_s11) begin
      column_s11 = update_action_wr.column;
    end else if (copy_heal_read_s11 || copy_heal_write_s11) begin
      column_s11 = copy_heal_column_s11;
    end
  end

  // Lane k reads copy k. Init and idle slots use the same row of every piece.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy_address
    assign key_read_s11[copy] = lane_s11[copy] && resolve_lookup_s11[copy].hit;
    assign copy_column_s11[copy] = key_read_s11[copy] ? resolve_lookup_s11[copy].column : column_s11;
    assign row_s11[copy] = (init_s11 || idle_s11) ? slot_s11.arg[BankRowW-1:0] :
        copy_column_s11[copy][BankRowW-1:0];

    if (NumPieces > 1) begin : g_piece_select
      assign piece_s11[copy] = copy_column_s11[copy][BankRowW+:PieceW];
    end else begin : g_piece_single
      assign piece_s11[copy] = '0;
    end
  end

  // COPIED PARITY
  // The update engine reads an action only to copy it into the write that
  // follows. When the read found the entry bad, that write inverts its parity,
  // so a copied bad action stays flagged instead of being sealed. A write or
  // a commit ends the copy.
  logic copy_bad_q;

  assign write_entry_s11 = act_write_s11 ?
      {^update_action_wr.action ^ copy_bad_q, update_action_wr.action} : '0;

  // FREE ENTRY HEAL
  // An idle read that finds the entry of a column without a committed rule
  // bad in any copy arms a heal, and the next idle slot writes that entry to
  // zero with good parity in its piece of every copy instead of reading it. A
  // write of the column's action disarms the heal. The heal waits while a
  // commit is between the valid mask and this stage, because keys ahead of a
  // commit that frees the column may still read its action here. It also
  // waits from an action write until the next commit has passed, because the
  // written column is not yet valid and may hold a copied bad action on
  // purpose, and between the read and the write of a copy heal, whose write
  // would otherwise put back the entry read. A heal whose column has
  // meanwhile been committed is dropped.
  logic                write_open_q;
  logic                copy_heal_open_q;
  logic                heal_armed_q;
  logic [    ColW-1:0] heal_column_q;
  logic                heal_blocked_s11;
  logic                heal_now_s11;
  logic                heal_drop_s11;
  logic [  PieceW-1:0] heal_piece;
  logic [BankRowW-1:0] heal_row;

  assign heal_row = heal_column_q[BankRowW-1:0];

  if (NumPieces > 1) begin : g_heal_piece
    assign heal_piece = heal_column_q[BankRowW+:PieceW];
  end else begin : g_heal_single
    assign heal_piece = '0;
  end

  always_comb begin
    heal_blocked_s11 = write_open_q || copy_heal_open_q ||
        resolve_action_valid[heal_column_q[ColIndexW-1:0]];
    for (int stage = StageStrideCheck + 1; stage < StageActionRead; stage++) begin
      if ((intake_slot[stage].kind == SlotUpdate) && (intake_slot[stage].uop == UopValid)) begin
        heal_blocked_s11 = 1'b1;
      end
    end
  end

  assign heal_now_s11 = heal_armed_q && idle_s11 && !heal_blocked_s11;
  assign heal_drop_s11 = heal_armed_q && idle_s11 &&
      resolve_action_valid[heal_column_q[ColIndexW-1:0]];

  // COPY HEAL WRITE
  // The write takes the read data straight from the macros while the read is
  // still in stage 12, and from the copy buffer once it has left. There are
  // at most two copies, and each copy takes the other's entry, so the parity
  // check only drives the write enables and never selects data. Neither copy
  // is written when both read bad.
  logic                             copy_heal_live_s11;  // the heal read sits in stage 12
  logic [NumCopies-1:0]             copy_heal_bad_s11;
  logic [NumCopies-1:0]             copy_heal_enable_s11;
  logic [NumCopies-1:0][EntryW-1:0] buffer_entry_q;
  logic [NumCopies-1:0]             buffer_bad_q;
  logic [NumCopies-1:0][EntryW-1:0] entry_s12;
  logic [NumCopies-1:0]             entry_bad_s12;

  if (NumCopies > 1) begin : g_copy_heal
    if (NumCopies > 2) begin : g_too_many_copies
      $error("esn_action: the copy heal takes two copies");
    end

    assign copy_heal_bad_s11 = copy_heal_live_s11 ? entry_bad_s12 : buffer_bad_q;
    assign copy_heal_enable_s11[0] = copy_heal_bad_s11[0] && !copy_heal_bad_s11[1];
    assign copy_heal_enable_s11[1] = !copy_heal_bad_s11[0];
  end else begin : g_copy_heal_none
    assign copy_heal_bad_s11 = '0;
    assign copy_heal_enable_s11 = '0;
  end

  // ACTION STORE
  logic [NumPieces-1:0]                              piece_heal_s11;
  logic [NumPieces-1:0][NumCopies-1:0]               piece_ce;
  logic [NumPieces-1:0][NumCopies-1:0]               piece_we;
  logic [NumPieces-1:0][NumCopies-1:0][BankRowW-1:0] piece_row;
  logic [NumPieces-1:0][NumCopies-1:0][  EntryW-1:0] piece_wdata;
  logic [NumPieces-1:0][NumCopies-1:0][  EntryW-1:0] piece_rdata;
  logic [NumPieces-1:0][NumCopies-1:0]               piece_bad;

  for (genvar piece = 0; piece < NumPieces; piece++) begin : g_piece_port
    assign piece_heal_s11[piece] = heal_now_s11 && (heal_piece == PieceW'(piece));

    for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy_port
      localparam int unsigned Other = NumCopies - 1 - copy;  // copy a heal writes from

      logic selected;
      logic copy_write;

      assign selected = (piece_s11[copy] == PieceW'(piece));
      assign copy_write = copy_heal_write_s11 && selected && copy_heal_enable_s11[copy];
      assign piece_row[piece][copy] = piece_heal_s11[piece] ? heal_row : row_s11[copy];
      assign piece_wdata[piece][copy] = !copy_write ? write_entry_s11 :
          copy_heal_live_s11 ? piece_rdata[piece][Other] : buffer_entry_q[Other];
      assign piece_we[piece][copy] = intake_adv && (init_s11 || (act_write_s11 && selected) ||
          piece_heal_s11[piece] || copy_write);
      assign piece_ce[piece][copy] = piece_we[piece][copy] || (intake_adv && (idle_s11 ||
          ((key_read_s11[copy] || act_read_s11 || copy_heal_read_s11) && selected)));
      assign piece_bad[piece][copy] = ^piece_rdata[piece][copy];
    end
  end

  // The single-lane build keeps the action RAMs directly under the piece.
  for (genvar piece = 0; piece < NumPieces; piece++) begin : g_piece
`ifdef ESN_BUILD_DUAL
    for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
      esn_ram_sp #(
          .Depth(BankRows),
          .Width(EntryW)
      ) u_ram (
          .clk  (clk),
          .ce   (piece_ce[piece][copy]),
          .we   (piece_we[piece][copy]),
          .addr (piece_row[piece][copy]),
          .wdata(piece_wdata[piece][copy]),
          .rdata(piece_rdata[piece][copy])
      );
    end
`else
    esn_ram_sp #(
        .Depth(BankRows),
        .Width(EntryW)
    ) u_ram (
        .clk  (clk),
        .ce   (piece_ce[piece][0]),
        .we   (piece_we[piece][0]),
        .addr (piece_row[piece][0]),
        .wdata(piece_wdata[piece][0]),
        .rdata(piece_rdata[piece][0])
    );
`endif
  end

  // STAGE 12
  logic [ NumLanes-1:0]             key_read_s12_q;
  logic                             idle_s12_q;
  logic                             act_read_s12_q;
  logic                             copy_heal_read_s12_q;
  logic [NumCopies-1:0][  ColW-1:0] column_s12_q;
  logic [ BankRowW-1:0]             row_s12_q;  // row of an idle slot
  logic [NumCopies-1:0][PieceW-1:0] piece_s12_q;
  logic [NumPieces-1:0]             heal_s12_q;  // pieces written by a heal, not read

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_read_s12_q <= '0;
      idle_s12_q <= 1'b0;
      act_read_s12_q <= 1'b0;
      copy_heal_read_s12_q <= 1'b0;
      column_s12_q <= '0;
      row_s12_q <= '0;
      piece_s12_q <= '0;
      heal_s12_q <= '0;
    end else if (intake_adv) begin
      key_read_s12_q <= key_read_s11;
      idle_s12_q <= idle_s11;
      act_read_s12_q <= act_read_s11;
      copy_heal_read_s12_q <= copy_heal_read_s11;
      column_s12_q <= copy_column_s11;
      row_s12_q <= row_s11[0];
      piece_s12_q <= piece_s11;
      heal_s12_q <= piece_heal_s11;
    end
  end

  assign copy_heal_live_s11 = copy_heal_read_s12_q;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy_read
    always_comb begin
      entry_s12[copy] = '0;
      entry_bad_s12[copy] = 1'b0;
      for (int piece = 0; piece < NumPieces; piece++) begin
        if (piece_s12_q[copy] == PieceW'(piece)) begin
          entry_s12[copy] = piece_rdata[piece][copy];
          entry_bad_s12[copy] = piece_bad[piece][copy];
        end
      end
    end

    assign action_intake_action_s12[copy] = entry_s12[copy][ActionW-1:0];
    assign action_intake_error_s12[copy]  = key_read_s12_q[copy] && entry_bad_s12[copy];
  end

  // REPORT PICK
  // A slot picks its source once, in its first cycle in stage 12, so the
  // pointer moves once per report and the late advance stays off the pick. A
  // slot held in stage 12 reports the source picked then, because the pieces
  // hold their read data until the next advance. A key lane requests only
  // the piece it read in its own copy. Of two reports in one slot the one not
  // picked is dropped, and the next read of the entry reports it again.
  logic                  fresh_s12_q;
  logic [NumSources-1:0] report_bad_s12;
  logic [NumSources-1:0] report_request_s12;
  logic [NumSources-1:0] report_grant_s12;
  logic [   SourceW-1:0] grant_source_s12;
  logic [   SourceW-1:0] held_source_q;
  logic [   SourceW-1:0] report_source_s12;
  logic [    PieceW-1:0] idle_piece_s12;
  logic [     CopyW-1:0] report_copy_s12;
  logic [      ColW-1:0] report_column_s12;  // column of the key lane reported
  logic                  report_bad_any_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_s12_q <= 1'b0;
    end else begin
      fresh_s12_q <= intake_adv;
    end
  end

  always_comb begin
    for (int copy = 0; copy < NumCopies; copy++) begin
      for (int piece = 0; piece < NumPieces; piece++) begin
        report_bad_s12[copy*NumPieces+piece] = piece_bad[piece][copy] &&
            ((key_read_s12_q[copy] && (piece_s12_q[copy] == PieceW'(piece))) ||
             (idle_s12_q && !heal_s12_q[piece]));
      end
    end
  end

  assign report_request_s12 = fresh_s12_q ? report_bad_s12 : '0;
  assign report_bad_any_s12 = |report_bad_s12;

  esn_report_pick #(
      .NumSources(NumSources)
  ) u_report_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .report_request(report_request_s12),
      .report_grant  (report_grant_s12)
  );

  always_comb begin
    grant_source_s12 = '0;
    for (int source = 0; source < NumSources; source++) begin
      grant_source_s12 |= SourceW'(source) & {SourceW{report_grant_s12[source]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_source_q <= '0;
    end else if (fresh_s12_q) begin
      held_source_q <= grant_source_s12;
    end
  end

  assign report_source_s12 = fresh_s12_q ? grant_source_s12 : held_source_q;

  if (NumCopies > 1) begin : g_report_copy
    assign report_copy_s12 = CopyW'(report_source_s12 / SourceW'(NumPieces));
    assign idle_piece_s12 = PieceW'(report_source_s12 % SourceW'(NumPieces));
    assign report_column_s12 = column_s12_q[report_copy_s12];
  end else begin : g_report_single
    assign report_copy_s12 = '0;
    assign idle_piece_s12 = PieceW'(report_source_s12);
    assign report_column_s12 = column_s12_q[0];
  end

  always_comb begin
    action_scrub_err = '0;
    action_scrub_err.table_id = TblAction;
    action_scrub_err.copy = report_copy_s12;
    if (|key_read_s12_q) begin
      action_scrub_err.valid = intake_adv && report_bad_any_s12;
      action_scrub_err.row   = ErrRowW'(report_column_s12);
    end else if (idle_s12_q) begin
      action_scrub_err.valid = intake_adv && report_bad_any_s12;
      action_scrub_err.row   = (ErrRowW'(idle_piece_s12) << BankRowW) | ErrRowW'(row_s12_q);
    end
  end

  // COPY BUFFER
  // An action read or a copy heal read leaves every copy's entry and parity
  // check here. The first good copy is picked from these flops, so the pick
  // never follows the parity trees in the cycle that sees the read data. The
  // dual-lane build therefore answers an action read one advance later.
  logic act_read_late_q;  // an action read left stage 12 on the last advance

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_entry_q <= '0;
      buffer_bad_q <= '0;
      act_read_late_q <= 1'b0;
      copy_heal_open_q <= 1'b0;
    end else if (intake_adv) begin
      if ((NumCopies > 1) && (act_read_s12_q || copy_heal_read_s12_q)) begin
        buffer_entry_q <= entry_s12;
        buffer_bad_q   <= entry_bad_s12;
      end
      act_read_late_q <= (NumCopies > 1) && act_read_s12_q;
      if (copy_heal_read_s11) begin
        copy_heal_open_q <= 1'b1;
      end else if (copy_heal_write_s11) begin
        copy_heal_open_q <= 1'b0;
      end
    end
  end

  // ACTION READ RESPONSE
  logic act_read_done;
  logic act_read_bad;

  always_comb begin
    action_update_act_rsp = '0;
    if (NumCopies > 1) begin
      act_read_done = intake_adv && act_read_late_q;
      act_read_bad = &buffer_bad_q;
      action_update_act_rsp.action = buffer_entry_q[0][ActionW-1:0];
      if (buffer_bad_q[0] && !buffer_bad_q[NumCopies-1]) begin
        action_update_act_rsp.action = buffer_entry_q[NumCopies-1][ActionW-1:0];
      end
    end else begin
      act_read_done = intake_adv && act_read_s12_q;
      act_read_bad = entry_bad_s12[0];
      action_update_act_rsp.action = entry_s12[0][ActionW-1:0];
    end
    action_update_act_rsp.valid = act_read_done;
    action_update_act_rsp.error = act_read_bad;
  end

  // HEAL STATUS
  logic heal_done_s11;

  assign heal_done_s11 = intake_adv && copy_heal_write_s11;

  always_comb begin
    action_update_heal_sts = '0;
    action_update_heal_sts.valid = heal_done_s11;
    action_update_heal_sts.healed = heal_done_s11 && (|copy_heal_bad_s11) && !(&copy_heal_bad_s11);
    action_update_heal_sts.unhealed = heal_done_s11 && (&copy_heal_bad_s11);
  end

  // HEAL AND COPY STATE
  logic [ColW-1:0] idle_bad_column_s12;
  logic            heal_arm;

  assign idle_bad_column_s12 = ColW'({idle_piece_s12, row_s12_q});
  assign heal_arm = intake_adv && idle_s12_q && report_bad_any_s12 &&
      !resolve_action_valid[idle_bad_column_s12[ColIndexW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_armed_q <= 1'b0;
      heal_column_q <= '0;
      copy_bad_q <= 1'b0;
      write_open_q <= 1'b0;
    end else begin
      if (intake_adv && act_write_s11) begin
        write_open_q <= 1'b1;
      end else if (intake_adv && commit_s11) begin
        write_open_q <= 1'b0;
      end
      if (intake_adv && act_write_s11 && (update_action_wr.column == heal_column_q)) begin
        heal_armed_q <= 1'b0;
      end else if (intake_adv && (heal_now_s11 || heal_drop_s11)) begin
        heal_armed_q <= 1'b0;
      end else if (heal_arm && !heal_armed_q && !(act_write_s11 &&
                   (update_action_wr.column == idle_bad_column_s12))) begin
        heal_armed_q  <= 1'b1;
        heal_column_q <= idle_bad_column_s12;
      end
      if (act_read_done) begin
        copy_bad_q <= act_read_bad;
      end else if (intake_adv && (act_write_s11 || commit_s11)) begin
        copy_bad_q <= 1'b0;
      end
    end
  end

  // COUNTERS
  // Each lane has its own two banks, so the two hits of one beat never meet
  // in a bank. A count slot reads and clears the rule in every lane, and the
  // response is the sum of the lanes.
  // verilator lint_off UNUSEDSIGNAL
  logic [NumLanes-1:0]                 lane_count_valid;  // the same in every lane
  // verilator lint_on UNUSEDSIGNAL
  logic [NumLanes-1:0][ PktCountW-1:0] lane_count_packets;
  logic [NumLanes-1:0][ByteCountW-1:0] lane_count_bytes;
  logic                                count_s12;

  assign count_s12 = (slot_s12.kind == SlotUpdate) && (slot_s12.uop == UopCount);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic             key_hit_s12;
    logic [RuleW-1:0] op_rule_s12;

    assign key_hit_s12 = lane_s12[lane] && resolve_lookup_s12[lane].hit &&
        !resolve_lookup_s12[lane].error;
    assign op_rule_s12 = count_s12 ? slot_s12.arg[RuleW-1:0] : resolve_lookup_s12[lane].rule;

    esn_action_count u_count (
        .clk            (clk),
        .rst_n          (rst_n),
        .intake_adv     (intake_adv),
        .key_pkt_len_s0 (intake_key_s0[lane].pkt_len),
        .slot_parity_s12(slot_s12.parity),
        .count_s12      (count_s12),
        .count_clear_s12(slot_s12.arg[CountClearBit]),
        .key_hit_s12    (key_hit_s12),
        .key_error_s12  (action_intake_error_s12[lane]),
        .op_rule_s12    (op_rule_s12),
        .count_valid    (lane_count_valid[lane]),
        .count_packets  (lane_count_packets[lane]),
        .count_bytes    (lane_count_bytes[lane])
    );
  end

  // COUNT RESPONSE
  // The count is answered on the second advance after the slot left stage 12.
  always_comb begin
    action_update_count_rsp = '0;
    action_update_count_rsp.valid = intake_adv && lane_count_valid[0];
    for (int lane = 0; lane < NumLanes; lane++) begin
      action_update_count_rsp.packets += lane_count_packets[lane];
      action_update_count_rsp.bytes += lane_count_bytes[lane];
    end
  end

endmodule
