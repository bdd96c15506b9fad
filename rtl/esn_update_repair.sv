// Open part repair, owed columns, heal queue and posted repair target of the update engine.
module esn_update_repair
  import esn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // TARGET CHECKS
    input  esn_target_t                    cmd_target,
    output logic                           repair_target_bad,
    output logic                           label_target_bad,
    // OPEN REPAIR
    input  logic                           repair_close,
    input  logic                           repair_open,
    input  logic                           repair_window,
    input  logic          [   NumCols-1:0] resolve_valid,
    input  logic                           repair_supply,
    input  logic          [      ColW-1:0] repair_column,
    output logic                           repair_member,
    output logic          [           5:0] repair_table,
    output logic                           owed_valid,
    output logic          [      ColW-1:0] owed_column,
    // HEAL QUEUE
    // The single-lane build heals the parts the log takes, the dual-lane build
    // the parts of the copy heal requests.
    // verilator lint_off UNUSEDSIGNAL
    input  esn_err_rpt_t                   scrub_update_logged,
    input  esn_err_rpt_t                   scrub_update_heal_req,
    input  esn_err_rpt_t                   scrub_update_popped,
    input  esn_heal_sts_t                  bvmem_update_heal_sts,
    input  esn_heal_sts_t                  range_update_heal_sts,
    input  esn_heal_sts_t [NumEngines-1:0] pfx_update_heal_sts,
    input  esn_heal_sts_t                  action_update_heal_sts,
    // verilator lint_on UNUSEDSIGNAL
    output esn_err_rpt_t                   update_scrub_healed,
    output logic                           heal_valid,
    input  logic                           heal_done,
    // WRITTEN COLUMNS
    input  logic                           pass_done,
    input  logic          [      ColW-1:0] pass_column,
    output logic          [   NumCols-1:0] update_written,
    // POSTED TARGET
    input  logic                           post_repair,
    input  logic                           post_heal,
    output esn_target_t                    update_repair_target
);

  localparam int unsigned PartW = $clog2(PartBits);
  localparam int unsigned CountW = PartW + 1;
  localparam int unsigned HealDepth = 4;
  localparam int unsigned OnePartsPerRow = NumCols / PartBits;
  localparam int unsigned MacParts = (NumMacCols + PartBits - 1) / PartBits;
  localparam int unsigned MacCount = (NumMacCols < PartBits) ? NumMacCols : PartBits;
  localparam int unsigned HighParts = HighCodeW * NumCols / PartBits;
  localparam int unsigned LowParts = LowCodeW * NumCols / PartBits;
  localparam int unsigned LowCount = PartBits / LowCodeW;

  typedef enum logic [1:0] {
    KindOne,   // one bit per column, every block
    KindMac,   // one bit per MAC-block column
    KindHigh,  // three bits per column
    KindLow    // two bits per column
  } part_kind_e;

  function automatic part_kind_e table_kind(input logic [5:0] table_id);
    if (table_id < TblMac0) begin
      return KindOne;
    end else if (table_id < TblSportHigh) begin
      return KindMac;
    end
    return table_id[0] ? KindHigh : KindLow;
  endfunction

  // 512-row tables: code, labels, small 0 and 1, MAC 0 to 7
  function automatic logic table_wide(input logic [5:0] table_id);
    return (table_id <= TblSmall0 + 6'd1) || ((table_id >= TblMac0) && (table_id <= TblMac0 + 6'd7));
  endfunction

  // TARGET CHECKS
  part_kind_e          cmd_kind;
  logic       [ 5:0]   cmd_parts;

  assign cmd_kind = table_kind(cmd_target.table_id);

  always_comb begin
    unique case (cmd_kind)
      KindOne: cmd_parts = 6'(OnePartsPerRow);
      KindMac: cmd_parts = 6'(MacParts);
      KindHigh: cmd_parts = 6'(HighParts);
      default: cmd_parts = 6'(LowParts);
    endcase
  end

  assign repair_target_bad = (cmd_target.table_id > TblDportLow) ||
      ({1'b0, cmd_target.part} >= cmd_parts) ||
      (cmd_target.row >= (table_wide(cmd_target.table_id) ? ErrRowW'(512) : ErrRowW'(256)));

  assign label_target_bad = ((cmd_target.table_id != TblSipLabelTab) &&
                             (cmd_target.table_id != TblDipLabelTab)) ||
      (cmd_target.row == '0) || (cmd_target.row >= ErrRowW'(NumLabels));

  // COLUMNS OF THE TARGET PART
  // A high range part starts at column floor(128p / 3); the quotients are
  // constants of the loop, not dividers.
  logic [  ColW-1:0] cmd_first;
  logic [CountW-1:0] cmd_count;

  always_comb begin
    cmd_first = '0;
    cmd_count = CountW'(PartBits);
    unique case (cmd_kind)
      KindOne: begin
        cmd_first = ColW'(cmd_target.part) << PartW;
      end
      KindMac: begin
        cmd_first = ColW'(cmd_target.part) << PartW;
        cmd_count = CountW'(MacCount);
      end
      KindLow: begin
        cmd_first = ColW'(cmd_target.part) << (PartW - 1);
        cmd_count = CountW'(LowCount);
      end
      default: begin
        for (int part = 0; part < HighParts; part++) begin
          if (cmd_target.part == ErrPartW'(part)) begin
            cmd_first = ColW'((part * PartBits) / HighCodeW);
            cmd_count = CountW'(((part * PartBits + PartBits - 1) / HighCodeW) -
                                ((part * PartBits) / HighCodeW) + 1);
          end
        end
      end
    endcase
  end

  // OPEN REPAIR
  logic                active_q;
  esn_target_t         target_q;
  logic [    ColW-1:0] first_q;
  logic [  CountW-1:0] count_q;
  logic [PartBits-1:0] window_q;  // committed columns of the part at open
  logic [PartBits-1:0] supplied_q;
  logic [    ColW-1:0] relative;
  logic [PartBits-1:0] count_mask;

  always_comb begin
    for (int index = 0; index < PartBits; index++) begin
      count_mask[index] = CountW'(index) < count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      target_q   <= '0;
      first_q    <= '0;
      count_q    <= '0;
      window_q   <= '0;
      supplied_q <= '0;
    end else begin
      if (repair_close) begin
        active_q <= 1'b0;
      end else if (repair_open) begin
        active_q   <= 1'b1;
        target_q   <= cmd_target;
        first_q    <= cmd_first;
        count_q    <= cmd_count;
        supplied_q <= '0;
      end
      if (repair_window) begin
        window_q <= PartBits'(resolve_valid >> first_q) & count_mask;
      end
      if (repair_supply) begin
        supplied_q[relative[PartW-1:0]] <= 1'b1;
      end
    end
  end

  assign relative = repair_column - first_q;
  assign repair_member = active_q && (repair_column >= first_q) &&
      (relative < ColW'(count_q)) && window_q[relative[PartW-1:0]];
  assign repair_table = target_q.table_id;

  // NEXT OWED COLUMN
  logic [PartBits-1:0] owed_bits;
  logic [   PartW-1:0] owed_index;

  assign owed_bits = window_q & ~supplied_q;

  always_comb begin
    owed_index = '0;
    for (int index = PartBits - 1; index >= 0; index--) begin
      if (owed_bits[index]) begin
        owed_index = PartW'(index);
      end
    end
  end

  assign owed_valid  = active_q && (|owed_bits);
  assign owed_column = owed_valid ? first_q + ColW'(owed_index) : '0;

  // HEAL QUEUE
  localparam int unsigned TargetW = $bits(esn_target_t);

  logic [TargetW-1:0] heal_head;

  if (NumLanes == 1) begin : g_logged_heal
    // One heal per log entry of a stride or range part. A heal that finds the
    // queue full is dropped, and the part is healed when the scrub logs it again.
    logic                           heal_push;
    logic [            TargetW-1:0] heal_push_data;
    // verilator lint_off UNUSEDSIGNAL
    logic                           heal_full;  // a full queue drops the push itself
    logic [$clog2(HealDepth+1)-1:0] heal_level;
    // verilator lint_on UNUSEDSIGNAL

    assign heal_push = scrub_update_logged.valid && (scrub_update_logged.table_id <= TblDportLow);
    assign heal_push_data = {
      scrub_update_logged.table_id, scrub_update_logged.part, scrub_update_logged.row
    };

    esn_fifo #(
        .Depth(HealDepth),
        .Width(TargetW)
    ) u_heal_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (heal_push),
        .push_data (heal_push_data),
        .pop       (heal_done),
        .head_data (heal_head),
        .head_valid(heal_valid),
        .full      (heal_full),
        .level     (heal_level)
    );

    assign update_scrub_healed = '0;
  end else begin : g_copy_heal
    esn_target_t copy_head;

    esn_update_heal u_heal (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .scrub_update_heal_req (scrub_update_heal_req),
        .scrub_update_popped   (scrub_update_popped),
        .heal_valid            (heal_valid),
        .heal_head             (copy_head),
        .heal_go               (post_heal),
        .heal_done             (heal_done),
        .post_repair           (post_repair),
        .update_repair_target  (update_repair_target),
        .bvmem_update_heal_sts (bvmem_update_heal_sts),
        .range_update_heal_sts (range_update_heal_sts),
        .pfx_update_heal_sts   (pfx_update_heal_sts),
        .action_update_heal_sts(action_update_heal_sts),
        .update_scrub_healed   (update_scrub_healed)
    );

    assign heal_head = copy_head;
  end

  // WRITTEN COLUMNS
  // A pass zeroes every column that is neither valid nor its target, so after
  // it only those can hold data; a column freed later keeps its bits until the
  // next pass. The tables start as zeros.
  logic [NumCols-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (pass_done) begin
      for (int column = 0; column < NumCols; column++) begin
        written_q[column] <= resolve_valid[column] || (pass_column == ColW'(column));
      end
    end
  end

  assign update_written = written_q;

  // POSTED TARGET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_repair_target <= '0;
    end else if (post_heal) begin
      update_repair_target <= esn_target_t'(heal_head);
    end else if (post_repair) begin
      update_repair_target <= target_q;
    end
  end

endmodule
