`timescale 1ns / 1ps

module esn_result_sink
  import esn_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                res_valid,
  output logic                res_ready,
  input  logic [NumLanes-1:0] res_lanes
);

  // Tasks are called out of line and use the module state.
  // verilator lint_off IMPURE

  int unsigned ready_percent;  // chance of res_ready high in a cycle
  int unsigned stall_cycles;
  int unsigned lane_taken[NumLanes];  // results taken, per lane

  initial begin
    res_ready = 1'b0;
    ready_percent = 100;
    stall_cycles = 0;
    foreach (lane_taken[lane]) lane_taken[lane] = 0;
  end

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready)
      for (int lane = 0; lane < NumLanes; lane++) if (res_lanes[lane]) lane_taken[lane]++;
    if (stall_cycles > 0) begin
      stall_cycles = stall_cycles - 1;
      res_ready <= 1'b0;
    end else begin
      res_ready <= ($urandom_range(99, 0) < ready_percent);
    end
  end

  // LONG STALL
  task automatic stall(input int unsigned cycles);
    /* verilator no_inline_task */
    stall_cycles = cycles;
    wait (stall_cycles == 0);
  endtask

endmodule
