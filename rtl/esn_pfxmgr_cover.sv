// Bucket scan of one prefix and the cover vector folded from it.
module esn_pfxmgr_cover
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pfxmgr_cover_clear,  // start of a scan
    input  logic                         pfxmgr_cover_fill,   // a /0 prefix covers every label
    input  esn_pfx_rsp_t                 pfx_pfxmgr_rsp,
    input  logic                         update_pfxmgr_grant,
    output esn_slot_req_t                cover_pfxmgr_req,
    output logic                         cover_pfxmgr_done,   // last bucket folded in
    output logic                         cover_pfxmgr_error,  // a scan read a bad entry
    output logic         [NumLabels-1:0] cover_pfxmgr_vector
);

  localparam int unsigned ScanEntries = NumEntries + StashDepth;
  localparam int unsigned WalkWidth = 8;  // entries folded in per cycle
  localparam int unsigned WalkSteps = ScanEntries / WalkWidth;
  localparam int unsigned WalkW = $clog2(WalkSteps);

  // BUCKET SCAN
  // One scan slot per bucket, each folded in before the next is requested.
  typedef enum logic [1:0] {
    CvIdle,
    CvReq,
    CvWait,
    CvWalk
  } esn_cover_state_e;

  esn_cover_state_e state_q;
  logic [BucketW-1:0] bucket_q;
  logic error_q;
  logic load, walk_last, last_bucket;

  assign load = (state_q == CvWait) && pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxScan);
  assign last_bucket = (bucket_q == BucketW'(NumBuckets - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CvIdle;
      bucket_q <= '0;
      error_q <= 1'b0;
    end else begin
      unique case (state_q)
        CvIdle: begin
          if (pfxmgr_cover_clear) begin
            bucket_q <= '0;
            error_q <= 1'b0;
            state_q <= CvReq;
          end
        end
        CvReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= CvWait;
          end
        end
        CvWait: begin
          if (load) begin
            error_q <= error_q || pfx_pfxmgr_rsp.error;
            state_q <= CvWalk;
          end
        end
        CvWalk: begin
          if (walk_last) begin
            bucket_q <= bucket_q + 1'b1;
            state_q  <= last_bucket ? CvIdle : CvReq;
          end
        end
        default: begin
          state_q <= CvIdle;
        end
      endcase
    end
  end

  assign cover_pfxmgr_req = slot_req(state_q == CvReq, UopPfxScan, SlotArgW'(bucket_q));

  // SCAN BUFFER
  // The buffer shifts down by one step of lanes as the walk goes on, so the
  // lanes read fixed flops and the step counter selects nothing.
  logic [ScanEntries-1:0][LabelW-1:0] scan_label_q;
  logic [ScanEntries-1:0] scan_cover_q;
  logic walk_active_q;

  always_ff @(posedge clk) begin
    if (load) begin
      scan_label_q <= {pfx_pfxmgr_rsp.stash_label, pfx_pfxmgr_rsp.entry_label};
      scan_cover_q <= {pfx_pfxmgr_rsp.stash_cover, pfx_pfxmgr_rsp.entry_cover};
    end else if (walk_active_q) begin
      scan_label_q <= scan_label_q >> (WalkWidth * LabelW);
      scan_cover_q <= scan_cover_q >> WalkWidth;
    end
  end

  // WALK
  // Label 0 is never set here because only a /0 prefix covers it.
  logic [WalkW-1:0] walk_q;
  logic [NumLabels-1:0] cover_q;

  assign walk_last = walk_active_q && (walk_q == WalkW'(WalkSteps - 1));

  // LANES
  logic [WalkWidth-1:0][LabelW-1:0] lane_label;
  logic [WalkWidth-1:0] lane_cover;

  assign lane_label = scan_label_q[WalkWidth-1:0];
  assign lane_cover = scan_cover_q[WalkWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_q <= '0;
      cover_q <= '0;
    end else begin
      if (load) begin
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

  assign cover_pfxmgr_done   = walk_last && last_bucket;
  assign cover_pfxmgr_error  = error_q;
  assign cover_pfxmgr_vector = cover_q;

  // The scan takes the engine's summary error bit, not the per-entry ones.
  logic unused_rsp_bits;

  assign unused_rsp_bits = ^pfx_pfxmgr_rsp;

endmodule
