// Small first-in first-out queue in flops.
module esn_fifo #(
    parameter  int unsigned Depth  = 2,
    parameter  int unsigned Width  = 8,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ Width-1:0] push_data,
    input  logic              pop,
    output logic [ Width-1:0] head_data,
    output logic              head_valid,
    output logic              full,
    output logic [LevelW-1:0] level
);

  localparam logic [LevelW-1:0] LevelFull = LevelW'(Depth);
  localparam logic [PtrW-1:0] PtrLast = PtrW'(Depth - 1);

  logic [Width-1:0] entry_q[Depth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [LevelW-1:0] level_q;
  logic push_en;
  logic pop_en;

  // Pushes to a full queue and pops of an empty one are ignored.
  assign push_en = push && (level_q != LevelFull);
  assign pop_en  = pop && (level_q != '0);

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_en) begin
      entry_q[write_ptr_q] <= push_data;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (push_en) begin
        write_ptr_q <= (write_ptr_q == PtrLast) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_en) begin
        read_ptr_q <= (read_ptr_q == PtrLast) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_en != pop_en) begin
        level_q <= push_en ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

  // HEAD
  assign head_data = entry_q[read_ptr_q];
  assign head_valid = (level_q != '0);
  assign full = (level_q == LevelFull);
  assign level = level_q;

endmodule
