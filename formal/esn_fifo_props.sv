// Formal harness for esn_fifo with one symbolically tracked entry.
module esn_fifo_props #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 4,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [Width-1:0] push_data,
    input logic             pop,
    input logic             track_pick  // free choice of the entry to follow
);

  localparam logic [LevelW-1:0] LevelFull = LevelW'(Depth);

  logic [Width-1:0] head_data;
  logic head_valid;
  logic full;
  logic [LevelW-1:0] level;

  esn_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .head_data (head_data),
      .head_valid(head_valid),
      .full      (full),
      .level     (level)
  );

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REFERENCE COUNT
  logic push_taken;
  logic pop_taken;
  logic [LevelW-1:0] count_q;

  assign push_taken = push && !full;
  assign pop_taken  = pop && head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + LevelW'(push_taken) - LevelW'(pop_taken);
    end
  end

  // TRACKED ENTRY
  // ahead_q counts the entries that leave before the tracked one.
  logic tracking_q;
  logic [Width-1:0] tracked_q;
  logic [LevelW-1:0] ahead_q;
  logic track_start;

  assign track_start = push_taken && track_pick && (!tracking_q || (pop_taken && ahead_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      tracked_q  <= push_data;
      ahead_q    <= count_q - LevelW'(pop_taken);
    end else if (tracking_q && pop_taken) begin
      tracking_q <= (ahead_q != '0);
      ahead_q    <= ahead_q - 1'b1;
    end
  end

  // PROPERTIES
  a_level_matches : assert property (@(posedge clk) !rst_n || level == count_q);
  a_level_bound : assert property (@(posedge clk) !rst_n || level <= LevelFull);
  a_full_flag : assert property (@(posedge clk) !rst_n || full == (count_q == LevelFull));
  a_valid_flag : assert property (@(posedge clk) !rst_n || head_valid == (count_q != '0));
  a_tracked_inside : assert property (@(posedge clk) !rst_n || !tracking_q || ahead_q < count_q);
  a_tracked_at_head : assert property (@(posedge clk)
      !rst_n || !tracking_q || ahead_q != '0 || (head_valid && head_data == tracked_q));

  // REACHABILITY
  c_full : cover property (@(posedge clk) rst_n && full && tracking_q && ahead_q == LevelW'(Depth - 1));
  c_wrap : cover property (@(posedge clk) rst_n && push_taken && pop_taken && tracking_q);

endmodule
