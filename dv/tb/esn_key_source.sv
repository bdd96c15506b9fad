`timescale 1ns / 1ps

module esn_key_source
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  output logic                          key_valid,
  input  logic                          key_ready,
  output logic [NumLanes-1:0]           key_lanes,
  output logic [NumLanes-1:0][TagW-1:0] key_tag,
  output esn_key_t [NumLanes-1:0]       key
);

  // Tasks are called out of line and use the module state.
  // verilator lint_off IMPURE

  int unsigned gap_percent;  // chance of an idle cycle before each beat
  bit          abort;  // drops every queued beat, used around resets
  longint unsigned cycle;
  longint unsigned accept_cycle[$];
  int unsigned     accepted;  // beats
  int unsigned     lane_accepted[NumLanes];  // keys, per lane
  esn_key_t [NumLanes-1:0]       queued_key[$];
  logic [NumLanes-1:0][TagW-1:0] queued_tag[$];
  logic [NumLanes-1:0]           queued_lanes[$];

  initial begin
    key_valid = 1'b0;
    key_lanes = '0;
    key_tag = '0;
    key = '0;
    gap_percent = 0;
    abort = 0;
    cycle = 0;
    accepted = 0;
    foreach (lane_accepted[lane]) lane_accepted[lane] = 0;
  end

  // DRIVER
  // Valid and data are driven from this block alone, so the next beat is
  // loaded on the same edge that transfers the current one. An empty lane
  // still carries a key and a tag, which the block must ignore.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || abort) begin
      key_valid <= 1'b0;
      if (abort) begin
        queued_key.delete();
        queued_tag.delete();
        queued_lanes.delete();
      end
    end else begin
      if (key_valid && key_ready) begin
        accept_cycle.push_back(cycle);
        accepted++;
        for (int lane = 0; lane < NumLanes; lane++) if (key_lanes[lane]) lane_accepted[lane]++;
      end
      if (!key_valid || key_ready) begin
        if (queued_key.size() > 0 && $urandom_range(99, 0) >= gap_percent) begin
          key_valid <= 1'b1;
          key <= queued_key.pop_front();
          key_tag <= queued_tag.pop_front();
          key_lanes <= queued_lanes.pop_front();
        end else begin
          key_valid <= 1'b0;
        end
      end
    end
  end

  // QUEUE ONE BEAT
  // Returns once the beat is queued behind at most one other, which keeps
  // the stream gap-free. Taken is low when the beat was dropped by abort.
  task automatic send_beat(input esn_key_t [NumLanes-1:0] values,
                           input logic [NumLanes-1:0][TagW-1:0] tags,
                           input logic [NumLanes-1:0] lanes, output bit taken);
    /* verilator no_inline_task */
    taken = 0;
    if (abort) return;
    queued_key.push_back(values);
    queued_tag.push_back(tags);
    queued_lanes.push_back(lanes);
    while (queued_key.size() > 1 && !abort) @(posedge clk);
    taken = !abort;
  endtask

  // A beat of lane 0 alone
  task automatic send(input esn_key_t value, input logic [TagW-1:0] tag, output bit taken);
    /* verilator no_inline_task */
    esn_key_t [NumLanes-1:0]       values;
    logic [NumLanes-1:0][TagW-1:0] tags;
    values = '0;
    tags = '0;
    values[0] = value;
    tags[0] = tag;
    send_beat(values, tags, NumLanes'(1), taken);
  endtask

  function automatic int unsigned pending();
    /* verilator no_inline_task */
    return queued_key.size() + (key_valid ? 1 : 0);
  endfunction

  function automatic void clear_log();
    /* verilator no_inline_task */
    accept_cycle.delete();
  endfunction

endmodule
