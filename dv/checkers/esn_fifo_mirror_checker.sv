// Simulation copy of the formal properties of esn_fifo.
module esn_fifo_mirror_checker #(
    parameter  int unsigned Depth  = 2,
    parameter  int unsigned Width  = 8,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic [ Width-1:0] push_data,
    input logic              pop,
    input logic [ Width-1:0] head_data,
    input logic              head_valid,
    input logic              full,
    input logic [LevelW-1:0] level
);

  localparam logic [LevelW-1:0] LevelFull = LevelW'(Depth);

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
  // The entry to follow is drawn at random here and left free in the proof.
  logic track_pick;
  logic tracking_q;
  logic [Width-1:0] tracked_q;
  logic [LevelW-1:0] ahead_q;
  logic track_start;

  always_ff @(posedge clk) track_pick <= 1'($urandom);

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
  // Reset is still unknown in the first cycles of a four-state run, so the
  // checks are off until it is a clean high.
  a_level_matches :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) level == count_q);

  a_level_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) level <= LevelFull);

  a_full_flag :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) full == (count_q == LevelFull));

  a_valid_flag :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) head_valid == (count_q != '0));

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tracking_q |-> ahead_q < count_q);

  a_tracked_at_head :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && ahead_q == '0 |-> head_valid && head_data == tracked_q);

endmodule

bind esn_fifo esn_fifo_mirror_checker #(
    .Depth(Depth),
    .Width(Width)
) u_fifo_mirror_checker (.*);
