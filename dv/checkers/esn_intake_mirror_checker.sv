// Simulation copy of the formal properties of esn_intake.
module esn_intake_mirror_checker
  import esn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          key_valid,
    input logic                          key_ready,
    input logic [NumLanes-1:0]           key_lanes,
    input logic [NumLanes-1:0][TagW-1:0] key_tag,
    input logic                          res_valid,
    input logic                          res_ready,
    input logic [NumLanes-1:0]           res_lanes,
    input logic [NumLanes-1:0][TagW-1:0] res_tag,
    input logic                          intake_adv,
    input logic                          intake_init_done,
    input logic                          intake_update_grant
);

  localparam int unsigned QuietW = 3;
  localparam logic [QuietW-1:0] QuietGap = 3'd7;  // advances between updates while a key waits
  localparam int unsigned FlightW = 5;
  localparam logic [FlightW-1:0] FlightMax = 5'd16;  // key register, 13 stages, 2 buffer entries
  localparam int unsigned AgeW = 5;
  localparam logic [AgeW-1:0] KeyLatency = 5'd15;  // acceptance to res_valid
  localparam int unsigned RunW = 4;
  localparam logic [RunW-1:0] ReadyRun = 4'd4;  // res_ready cycles before the latency holds
  localparam int unsigned WaitW = 3;
  localparam logic [WaitW-1:0] WaitLimit = 3'd2;  // cycles a key may wait with res_ready high
  localparam int unsigned WindowLen = 8;

  // A key waits when it was offered and not taken in the cycle before.
  logic key_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wait_q <= 1'b0;
    end else begin
      key_wait_q <= key_valid && !key_ready;
    end
  end

  // GRANT HISTORY
  logic last_grant_q;
  logic [QuietW-1:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q <= 1'b0;
      quiet_q      <= QuietGap;
    end else if (intake_adv) begin
      last_grant_q <= intake_update_grant;
      if (intake_update_grant) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietGap) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // KEYS IN FLIGHT
  logic key_take;
  logic res_take;
  logic [FlightW-1:0] flight_q;

  assign key_take = key_valid && key_ready;
  assign res_take = res_valid && res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(key_take) - FlightW'(res_take);
    end
  end

  // RES_READY HISTORY
  logic [RunW-1:0] ready_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_run_q <= '0;
    end else if (!res_ready) begin
      ready_run_q <= '0;
    end else if (ready_run_q != '1) begin
      ready_run_q <= ready_run_q + 1'b1;
    end
  end

  // TRACKED KEY
  logic track_pick;
  logic tracking_q;
  logic [NumLanes-1:0] tracked_lanes_q;
  logic [NumLanes-1:0][TagW-1:0] tracked_tag_q;
  logic [FlightW-1:0] ahead_q;
  logic [AgeW-1:0] age_q;
  logic steady_q;
  logic track_start;

  always_ff @(posedge clk) track_pick <= 1'($urandom);

  assign track_start = key_take && track_pick && (!tracking_q || (res_take && ahead_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q      <= 1'b0;
      tracked_lanes_q <= '0;
      tracked_tag_q   <= '0;
      ahead_q         <= '0;
      age_q           <= '0;
      steady_q        <= 1'b0;
    end else if (track_start) begin
      tracking_q      <= 1'b1;
      tracked_lanes_q <= key_lanes;
      for (int lane = 0; lane < NumLanes; lane++) begin
        tracked_tag_q[lane] <= key_lanes[lane] ? key_tag[lane] : '0;
      end
      ahead_q  <= flight_q - FlightW'(res_take);
      age_q    <= AgeW'(1);
      steady_q <= res_ready && (ready_run_q >= ReadyRun);
    end else begin
      if (tracking_q && res_take) begin
        tracking_q <= (ahead_q != '0);
        ahead_q    <= ahead_q - 1'b1;
      end
      if (age_q != '1) age_q <= age_q + 1'b1;
      if (!res_ready) steady_q <= 1'b0;
    end
  end

  // WAITING KEY
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (key_valid && !key_ready && res_ready && intake_init_done) begin
      if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // KEY_READY WINDOW
  logic [WindowLen-1:0] ready_window_q;
  logic [WindowLen-1:0] steady_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_window_q  <= '0;
      steady_window_q <= '0;
    end else begin
      ready_window_q <= {ready_window_q[WindowLen-2:0], key_ready};
      steady_window_q <= {
        steady_window_q[WindowLen-2:0], intake_init_done && res_ready && (ready_run_q >= ReadyRun)
      };
    end
  end

  // GRANT SPACING
  // Reset is still unknown in the first cycles of a four-state run, so the
  // checks are off until it is a clean high.
  a_grant_on_advance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) intake_update_grant |-> intake_adv);

  a_grant_apart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) intake_update_grant |-> !last_grant_q);

  // Waits behind held results are left out, because a stall holds keys off
  // whatever the scheduler does.
  a_grant_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    intake_update_grant && key_wait_q && ready_run_q >= ReadyRun |-> quiet_q == QuietGap);

  // ONE RESULT PER KEY IN ORDER
  a_flight_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) flight_q <= FlightMax);

  a_no_extra_result :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) res_valid |-> flight_q != '0);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tracking_q |-> ahead_q < flight_q);

  // An empty lane's tag reads 0.
  a_tracked_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && ahead_q == '0 && res_valid |-> res_tag == tracked_tag_q);

  a_tracked_lanes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && ahead_q == '0 && res_valid |-> res_lanes == tracked_lanes_q);

  // FIXED LATENCY
  a_latency_not_early :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && steady_q && ahead_q == '0 && res_valid |-> age_q == KeyLatency);

  a_latency_on_time :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && steady_q && age_q == KeyLatency |-> res_valid && ahead_q == '0);

  // PROGRESS
  a_key_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wait_q <= WaitLimit);

  a_ready_seven_of_eight :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) steady_window_q == '1 |-> $countones(
      ready_window_q
  ) >= WindowLen - 1);

  // REACHABILITY
  c_update_while_key_waits :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    intake_update_grant && key_wait_q && ready_run_q >= ReadyRun);

  c_latency_checked :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && steady_q && age_q == KeyLatency);

  c_order_checked :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    tracking_q && ahead_q == '0 && res_valid && flight_q > 5'd3);

  c_longest_wait :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) wait_q == WaitLimit);

  c_window_with_gap :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) steady_window_q == '1 && $countones(
      ready_window_q
  ) == WindowLen - 1);

endmodule

bind esn_intake esn_intake_mirror_checker u_intake_mirror_checker (.*);
