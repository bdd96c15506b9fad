// Command, rule-entry, value-map check and status-code registers of the update engine.
module esn_update_regs
  import esn_pkg::*;
  import esn_update_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  seq_state_e                        state_q,
    // COMMAND
    input  logic                              cmd_pop,
    input  esn_cmd_t                          host_update_cmd,
    input  logic                              is_insert,
    input  logic                              is_modify,
    input  logic                              is_delete,
    input  logic                              is_repair_rule,
    input  logic                              is_rebuild_rule,
    input  logic                              repair_flow,
    // ENTRY READ AND CHECKS
    input  rule_entry_t                       rtab_rdata,
    input  esn_status_e                       verify_code,
    input  logic                              check_mac,
    input  logic                              check_eth_any,
    input  logic                              check_proto_any,
    input  logic                              spec_differ,
    output logic                              spec_differ_q,
    input  logic        [       EthCodeW-1:0] derived_eth_code,
    input  logic        [     ProtoCodeW-1:0] derived_proto_code,
    // VALUE MAPS
    input  esn_vmap_eth_sts_t                 vmap_update_eth_sts,
    input  esn_vmap_proto_sts_t               vmap_update_proto_sts,
    // PREFIX MANAGERS
    input  logic                              pm_done,
    input  logic                              pm_skipped,
    input  logic                              pm_engine,
    input  esn_status_e                       pm_status,
    input  logic        [         LabelW-1:0] pm_label,
    // PLACEMENT AND SHIFTS
    input  logic                              place_done,
    input  esn_status_e                       place_status,
    input  logic        [           ColW-1:0] place_column,
    input  logic        [          RuleW-1:0] move_rule,
    input  logic        [           ColW-1:0] shift_cursor,
    input  logic                              shift_refused,
    // REPAIR AND REBUILD
    input  logic                              owed_valid,
    input  logic                              meta_done,
    input  logic                              meta_ok,
    input  logic                              labels_differ,
    input  logic                              slot_seen,
    input  logic                              repair_ok,
    input  rule_entry_t                       rebuild_entry,
    input  logic                              rebuild_accept,
    input  logic                              rebuild_meta_bad,
    input  logic                              scan_error,
    // REGISTERS
    output esn_cmd_t                          cmd_q,
    output rule_entry_t                       old_q,
    output rule_entry_t                       new_q,
    output esn_status_e                       code_q,
    output logic        [     NumEngines-1:0] acquired_q
);

  // VALUE MAP ROOM
  // The value maps register their answers, and the room and spec checks made
  // from them are registered here before they steer the sequencer. Both are
  // only used in the map state, which is entered at least two cycles after
  // the command's values were first presented to the maps. The codes of a
  // take are loaded in the cycle after it from the answer registered in the
  // take cycle, which is the entry the map takes, to keep the value compare
  // off the rule entry's enable logic.
  logic eth_needed;
  logic proto_needed;
  logic map_full;
  logic map_full_q;
  logic map_take_q;

  assign eth_needed = !check_eth_any;
  assign proto_needed = !check_proto_any;
  assign map_full = (eth_needed && !vmap_update_eth_sts.hit && !vmap_update_eth_sts.room) ||
      (proto_needed && !vmap_update_proto_sts.hit && !vmap_update_proto_sts.room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_full_q    <= 1'b0;
      spec_differ_q <= 1'b0;
      map_take_q    <= 1'b0;
    end else begin
      map_full_q    <= map_full;
      spec_differ_q <= spec_differ;
      map_take_q    <= (state_q == SeqTake);
    end
  end

  // REFUSAL ORDER
  // Place of a refusal among those found from the label-table check on,
  // lower first. A label-table error ranks above a full value map.
  localparam int unsigned RankW = 3;

  function automatic logic [RankW-1:0] refusal_rank(input esn_status_e code);
    unique case (code)
      StTableError: return RankW'(1);
      StMapFull: return RankW'(2);
      StGroupsFull: return RankW'(3);
      StLabelsFull: return RankW'(4);
      StStashFull: return RankW'(5);
      StOk: return '1;
      default: return RankW'(6);
    endcase
  endfunction

  esn_status_e check_first;

  assign check_first = (refusal_rank(pm_status) < refusal_rank(code_q)) ? pm_status : code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
      old_q <= '0;
      new_q <= '0;
      code_q <= StOk;
      acquired_q <= '0;
    end else begin
      unique case (state_q)
        SeqIdle: begin
          if (cmd_pop) begin
            cmd_q <= host_update_cmd;
            code_q <= StOk;
            acquired_q <= '0;
          end
        end
        SeqVerify: begin
          old_q <= rtab_rdata;
          code_q <= verify_code;
          new_q <= rtab_rdata;
          new_q.prio <= cmd_q.prio;
          if (is_insert || is_modify) begin
            new_q.valid <= 1'b1;
            new_q.mac <= check_mac;
            new_q.label <= '0;
            new_q.eth_any <= check_eth_any;
            new_q.proto_any <= check_proto_any;
          end else if (is_delete) begin
            new_q <= '0;
          end
        end
        SeqMap: begin
          if (is_repair_rule) begin
            code_q <= spec_differ_q ? StSpecDiffer : code_q;
          end else if (is_rebuild_rule) begin
            new_q.eth_any    <= check_eth_any;
            new_q.eth_code   <= derived_eth_code;
            new_q.proto_any  <= check_proto_any;
            new_q.proto_code <= derived_proto_code;
          end else if (map_full_q) begin
            code_q <= StMapFull;
          end
        end
        SeqPmCheck: begin
          if (pm_done && !pm_skipped && !repair_flow) begin
            code_q <= check_first;
            if (pm_status == StOk) begin
              new_q.label[pm_engine] <= pm_label;
            end
          end
        end
        SeqPmLabelCheck: begin
          if (pm_done && !pm_skipped && (pm_status != StOk)) begin
            code_q <= pm_status;
          end
        end
        SeqPmReleaseCheck: begin
          if (pm_done && !pm_skipped) begin
            code_q <= pm_status;
          end
        end
        SeqRepNext: begin
          if (owed_valid) begin
            code_q <= StRepairOwed;
          end
        end
        SeqRepMeta: begin
          if (meta_done && !meta_ok) begin
            code_q <= StNoRepair;
          end
        end
        SeqRepLabels: begin
          if (labels_differ) begin
            code_q <= StSpecDiffer;
          end
        end
        SeqRepReadWait: begin
          if (slot_seen && !repair_ok) begin
            code_q <= StMismatch;
          end
        end
        SeqRbCompare: begin
          new_q <= rebuild_entry;
          if (rebuild_meta_bad) begin
            code_q <= StTableError;
          end else begin
            code_q <= rebuild_accept ? StOk : StMismatch;
          end
        end
        SeqRlScan: begin
          if (scan_error) begin
            code_q <= StTableError;
          end
        end
        SeqRlRebuild: begin
          if (pm_done && !pm_skipped) begin
            code_q <= pm_status;
          end
        end
        SeqPlace: begin
          if (place_done) begin
            code_q <= place_status;
            new_q.column <= place_column;
          end
        end
        SeqEvictPlace: begin
          if (place_done && (place_status != StOk)) begin
            code_q <= place_status;
          end
        end
        SeqShiftCheck: begin
          if (shift_refused) begin
            code_q <= StTableError;
          end
        end
        SeqShiftWrite: begin
          if (move_rule == cmd_q.rule) begin
            old_q.column <= shift_cursor;
          end
        end
        SeqPmAcquire: begin
          if (map_take_q) begin
            new_q.eth_code   <= eth_needed ? vmap_update_eth_sts.code : '0;
            new_q.proto_code <= proto_needed ? vmap_update_proto_sts.code : '0;
          end
          if (pm_done && !pm_skipped) begin
            code_q <= pm_status;
            if (pm_status == StOk) begin
              new_q.label[pm_engine] <= pm_label;
              acquired_q[pm_engine]  <= 1'b1;
            end
          end
        end
        SeqPmCover: begin
          if (pm_done && !pm_skipped) begin
            code_q <= pm_status;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
