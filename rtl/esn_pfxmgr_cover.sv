// Cover vector of one prefix, folded from the scan responses.
module esn_pfxmgr_cover
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pfxmgr_cover_clear,  // start of a cover build
    input  logic                         pfxmgr_cover_fill,   // a /0 prefix covers every label
    input  logic                         pfxmgr_cover_load,   // a scan response to fold in
    input  esn_pfx_rsp_t                 pfx_pfxmgr_rsp,
    output logic                         cover_pfxmgr_done,   // the loaded response is folded in
    output logic         [NumLabels-1:0] cover_pfxmgr_vector
);

  localparam int unsigned ScanEntries = NumEntries + StashDepth;
  localparam int unsigned WalkWidth = 8;  // entries folded in per cycle
  localparam int unsigned WalkSteps = ScanEntries / WalkWidth;
  localparam int unsigned WalkW = $clog2(WalkSteps);

  // SCAN BUFFER
  logic [ScanEntries-1:0][LabelW-1:0] scan_label_q;
  logic [ScanEntries-1:0] scan_cover_q;

  always_ff @(posedge clk) begin
    if (pfxmgr_cover_load) begin
      scan_label_q <= {pfx_pfxmgr_rsp.stash_label, pfx_pfxmgr_rsp.entry_label};
      scan_cover_q <= {pfx_pfxmgr_rsp.stash_cover, pfx_pfxmgr_rsp.entry_cover};
    end
  end

  // WALK
  // Label 0 is never set here because only a /0 prefix covers it.
  logic walk_active_q;
  logic [WalkW-1:0] walk_q;
  logic [NumLabels-1:0] cover_q;
  logic walk_last;

  assign walk_last = walk_active_q && (walk_q == WalkW'(WalkSteps - 1));

  // LANE SELECT
  // The step counter has spare codes past the last step, which select step 0.
  logic [WalkWidth-1:0][LabelW-1:0] lane_label;
  logic [WalkWidth-1:0] lane_cover;

  always_comb begin
    lane_label = '0;
    lane_cover = '0;
    for (int step = 0; step < WalkSteps; step++) begin
      if (walk_q == WalkW'(step)) begin
        for (int lane = 0; lane < WalkWidth; lane++) begin
          lane_label[lane] = scan_label_q[step*WalkWidth+lane];
          lane_cover[lane] = scan_cover_q[step*WalkWidth+lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_q <= '0;
      cover_q <= '0;
    end else begin
      if (pfxmgr_cover_load) begin
        walk_active_q <= 1'b1;
        walk_q <= '0;
      end else if (walk_active_q) begin
        walk_active_q <= !walk_last;
        walk_q <= walk_q + 1'b1;
      end

      if (pfxmgr_cover_clear) begin
        cover_q <= '0;
      end else if (pfxmgr_cover_fill) begin
        cover_q <= '1;
      end else if (walk_active_q) begin
        for (int lane = 0; lane < WalkWidth; lane++) begin
          if (lane_cover[lane] && (lane_label[lane] != '0)) begin
            cover_q[lane_label[lane]] <= 1'b1;
          end
        end
      end
    end
  end

  assign cover_pfxmgr_done   = walk_last;
  assign cover_pfxmgr_vector = cover_q;

  // The engine's per-entry errors and probe fields are not needed here.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^pfx_pfxmgr_rsp;

endmodule
