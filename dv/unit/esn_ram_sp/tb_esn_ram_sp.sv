// Unit testbench of the RAM wrapper at every mapping.
module tb_esn_ram_sp;

  // SHAPES
  localparam int unsigned NumShapes = 11;
  localparam int unsigned MaxWidth = 1032;
  localparam int unsigned MaxDepth = 2048;
  localparam int unsigned MaxAddrW = 11;
  localparam int unsigned Cycles = 20000;

  localparam int unsigned ShapeDepth[NumShapes] = '{
      256,
      32,
      512,
      1024,
      1024,
      64,
      16,
      2048,
      100,
      700,
      256
  };
  localparam int unsigned ShapeWidth[NumShapes] = '{1032, 552, 24, 64, 33, 300, 8, 40, 50, 20, 145};

  logic clk;
  logic ce;
  logic we;
  logic [MaxAddrW-1:0] addr;
  logic [MaxWidth-1:0] wdata;
  logic [NumShapes-1:0][MaxWidth-1:0] rdata;

  // DUTS
  for (genvar shape = 0; shape < NumShapes; shape++) begin : g_shape
    localparam int unsigned Depth = ShapeDepth[shape];
    localparam int unsigned Width = ShapeWidth[shape];
    localparam int unsigned AddrW = $clog2(Depth);
    logic [Width-1:0] shape_rdata;

    esn_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (AddrW'(int'(addr[AddrW-1:0]) % Depth)),
        .wdata(wdata[Width-1:0]),
        .rdata(shape_rdata)
    );

    assign rdata[shape] = MaxWidth'(shape_rdata);
  end

  // REFERENCE
  logic [MaxWidth-1:0] model_mem[NumShapes][MaxDepth];
  logic [MaxWidth-1:0] model_rdata[NumShapes];
  bit model_known[NumShapes][MaxDepth];
  bit model_read_known[NumShapes];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic logic [MaxWidth-1:0] random_word();
    logic [MaxWidth-1:0] word;
    for (int unsigned part = 0; part < MaxWidth; part += 32) begin
      word = {word[MaxWidth-33:0], $urandom()};
    end
    return word;
  endfunction

  function automatic logic [MaxWidth-1:0] width_mask(input int unsigned width);
    logic [MaxWidth-1:0] mask;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) mask[bit_index] = 1'b1;
    return mask;
  endfunction

  int unsigned seed;
  int unsigned checks;
  int unsigned cycle;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    for (int shape = 0; shape < NumShapes; shape++) begin
      model_read_known[shape] = 1'b0;
      for (int row = 0; row < MaxDepth; row++) model_known[shape][row] = 1'b0;
    end
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill every row of every shape first, then mix reads, writes and idles.
    for (cycle = 0; cycle < MaxDepth + Cycles; cycle++) begin
      @(negedge clk);
      for (int shape = 0; shape < NumShapes; shape++) begin
        if (model_read_known[shape]) begin
          if ((rdata[shape] & width_mask(
                  ShapeWidth[shape]
              )) !== (model_rdata[shape] & width_mask(
                  ShapeWidth[shape]
              ))) begin
            $fatal(1, "shape %0dx%0d cycle %0d: read data mismatch", ShapeDepth[shape],
                   ShapeWidth[shape], cycle);
          end
          checks++;
        end
      end
      if (cycle < MaxDepth) begin
        ce   = 1'b1;
        we   = 1'b1;
        addr = MaxAddrW'(cycle);
      end else begin
        ce   = ($urandom_range(0, 3) != 0);
        we   = ($urandom_range(0, 2) == 0);
        addr = MaxAddrW'($urandom());
      end
      wdata = random_word();
      @(posedge clk);
      #0;
      for (int shape = 0; shape < NumShapes; shape++) begin
        int row;
        row = (int'(addr) % (1 << $clog2(ShapeDepth[shape]))) % int'(ShapeDepth[shape]);
        if (ce && we) begin
          model_mem[shape][row]   = wdata;
          model_known[shape][row] = 1'b1;
        end else if (ce) begin
          model_rdata[shape] = model_mem[shape][row];
          model_read_known[shape] = model_known[shape][row];
        end
      end
    end
    $display("checks %0d", checks);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(4 * (MaxDepth + Cycles) + 1000);
    $fatal(1, "watchdog expired");
  end

endmodule
