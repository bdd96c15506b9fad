`timescale 1ns / 1ps

module esn_key_source
  import esn_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  output logic               key_valid,
  input  logic               key_ready,
  output logic [TagW-1:0]    key_tag,
  output esn_key_t           key
);

  // Tasks are called out of line and use the module state.
  // verilator lint_off IMPURE

  int unsigned gap_percent;  // chance of an idle cycle before each key
  bit          abort;  // drops every queued key, used around resets
  longint unsigned cycle;
  longint unsigned accept_cycle[$];
  int unsigned     accepted;
  esn_key_t        queued_key[$];
  logic [TagW-1:0] queued_tag[$];

  initial begin
    key_valid = 1'b0;
    key_tag = '0;
    key = '0;
    gap_percent = 0;
    abort = 0;
    cycle = 0;
    accepted = 0;
  end

  // DRIVER
  // Valid and data are driven from this block alone, so the next key is
  // loaded on the same edge that transfers the current one.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || abort) begin
      key_valid <= 1'b0;
      if (abort) begin
        queued_key.delete();
        queued_tag.delete();
      end
    end else begin
      if (key_valid && key_ready) begin
        accept_cycle.push_back(cycle);
        accepted++;
      end
      if (!key_valid || key_ready) begin
        if (queued_key.size() > 0 && $urandom_range(99, 0) >= gap_percent) begin
          key_valid <= 1'b1;
          key <= queued_key.pop_front();
          key_tag <= queued_tag.pop_front();
        end else begin
          key_valid <= 1'b0;
        end
      end
    end
  end

  // QUEUE ONE KEY
  // Returns once the key is queued behind at most one other, which keeps
  // the stream gap-free. Taken is low when the key was dropped by abort.
  task automatic send(input esn_key_t value, input logic [TagW-1:0] tag, output bit taken);
    /* verilator no_inline_task */
    taken = 0;
    if (abort) return;
    queued_key.push_back(value);
    queued_tag.push_back(tag);
    while (queued_key.size() > 1 && !abort) @(posedge clk);
    taken = !abort;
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
