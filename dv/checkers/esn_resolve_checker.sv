// Assertions on the valid mask and the resolve result registers.
module esn_resolve_checker
  import esn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          intake_adv,
    input esn_slot_t     [NumStages-1:0] intake_slot,
    input esn_commit_t                   update_resolve_commit,
    input logic          [  NumCols-1:0] resolve_valid,
    input esn_lookup_t   [ NumLanes-1:0] resolve_lookup_s11,
    input esn_lookup_t   [ NumLanes-1:0] resolve_lookup_s12,
    input esn_err_rpt_t                  resolve_scrub_err,
    input logic                          heal_now,
    input logic                          meta_open_q,
    input logic                          meta_s8,
    input esn_meta_rpt_t                 place_hold_q,
    input logic                          place_send,
    input logic                          heal_valid_q,
    input logic                          meta_report_s9,
    input logic          [   BlockW-1:0] update_resolve_block,
    input esn_col_info_t [BlockCols-1:0] resolve_update_block_info,
    input logic          [     ColW-1:0] host_resolve_column,
    input esn_col_info_t                 resolve_host_column_info
);

  // FREE ENTRY HEAL
  // A heal is armed only by a metadata report on the advance before it.
  logic heal_armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heal_armed_q <= 1'b0;
    end else if (intake_adv) begin
      heal_armed_q <= meta_report_s9;
    end
  end

  a_heal_armed_by_report :
  assert property (@(posedge clk) disable iff (!rst_n) heal_valid_q == heal_armed_q);

  // COMMIT DECODE
  logic commit_s6;

  assign commit_s6 = intake_adv && (intake_slot[StageStrideCheck].kind == SlotUpdate)
      && (intake_slot[StageStrideCheck].uop == UopValid);

  // VALID MASK
  // The mask and commit operand of the edge before are kept here, as $past
  // would, so the properties sample single bits rather than 1,024-bit masks.
  logic [NumCols-1:0] valid_q;
  esn_commit_t        commit_operand_q;
  logic [NumCols-1:0] columns_before;
  logic               valid_held;
  logic               named_only;
  logic               set_valid;

  always_ff @(posedge clk) begin
    valid_q          <= resolve_valid;
    commit_operand_q <= update_resolve_commit;
  end

  always_comb begin
    columns_before = '0;
    if (commit_operand_q.set_en && (int'(commit_operand_q.set_column) < int'(NumCols))) begin
      columns_before[commit_operand_q.set_column] = 1'b1;
    end
    if (commit_operand_q.clear_en && (int'(commit_operand_q.clear_column) < int'(NumCols))) begin
      columns_before[commit_operand_q.clear_column] = 1'b1;
    end
  end

  assign valid_held = (resolve_valid == valid_q);
  assign named_only = (((resolve_valid ^ valid_q) & ~columns_before) == '0);
  assign set_valid = resolve_valid[commit_operand_q.set_column];

  a_valid_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_s6 |=> valid_held);

  a_valid_only_named_columns :
  assert property (@(posedge clk) disable iff (!rst_n) commit_s6 |=> named_only);

  a_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_s6 && update_resolve_commit.set_en |=> set_valid);

  // READ PORTS
  // Each answer follows its block or column by one cycle and shows the
  // valid mask as it stands then.
  logic [BlockCols-1:0] block_valid;
  logic                 host_valid;

  always_comb begin
    for (int column = 0; column < BlockCols; column++) begin
      block_valid[column] = resolve_update_block_info[column].valid;
    end
  end

  a_block_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 block_valid == resolve_valid[$past(update_resolve_block)*BlockCols+:BlockCols]);

  assign host_valid = resolve_host_column_info.valid;

  a_host_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 host_valid == ((int'($past(host_resolve_column)) < int'(NumCols))
      && resolve_valid[$past(host_resolve_column)]));

  // RESULT REGISTERS
  // The result registers are not reset, so the shift is checked once known.
  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !intake_adv |=> $stable(
      resolve_lookup_s11
  ) && $stable(
      resolve_lookup_s12
  ));

  a_result_shift :
  assert property (@(posedge clk) disable iff (!rst_n) intake_adv && !$isunknown(
      resolve_lookup_s11
  ) |=> resolve_lookup_s12 == $past(
      resolve_lookup_s11
  ));

  // METADATA REPORT AND HEAL
  // Reports are registered, so each follows its advance by one cycle.
  a_report_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_scrub_err.valid |-> $past(
      intake_adv
  ));

  a_report_names_column :
  assert property (@(posedge clk) disable iff (!rst_n)
    resolve_scrub_err.valid |-> (resolve_scrub_err.table_id == TblMeta)
        && (resolve_scrub_err.part == '0) && (int'(resolve_scrub_err.row) < int'(NumCols)));

  // no heal between a metadata write and the commit that follows it
  a_no_heal_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) meta_open_q |-> !heal_now);

  a_open_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) meta_s8 |=> meta_open_q);

  // PLACEMENT REPORTS
  // A held placement report goes out after the first advance that carries
  // no key or scrub report, naming its column.
  a_place_report_sent :
  assert property (@(posedge clk) disable iff (!rst_n) place_send |=>
      (resolve_scrub_err.valid && (int'(resolve_scrub_err.row) == int'($past(
      place_hold_q.column
  )))));

  a_place_report_not_stuck :
  assert property (@(posedge clk) disable iff (!rst_n)
      (place_hold_q.valid && intake_adv) |=> resolve_scrub_err.valid);

endmodule

bind esn_resolve esn_resolve_checker u_esn_resolve_checker (.*);
