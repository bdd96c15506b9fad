// Assertions on the value maps' update spacing, corrections and error reports.
module esn_vmap_checker
  import esn_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       intake_adv,
    input logic [       NumLanes-1:0] lane_key_s1,
    input logic [       NumLanes-1:0] error_s2,
    input logic                       eth_take,
    input logic                       eth_drop,
    input logic                       proto_take,
    input logic                       proto_drop,
    input logic [  NumEthEntries-1:0] eth_take_sel,
    input logic [NumProtoEntries-1:0] proto_take_sel,
    input logic [  NumEthEntries-1:0] eth_write,
    input logic [NumProtoEntries-1:0] proto_write,
    input logic [  NumEthEntries-1:0] eth_fix,
    input logic [NumProtoEntries-1:0] proto_fix,
    input logic [  NumEthEntries-1:0] eth_entry_bad,
    input logic [NumProtoEntries-1:0] proto_entry_bad,
    input logic [  NumEthEntries-1:0] eth_error,
    input logic [NumProtoEntries-1:0] proto_error,
    input logic                       report_asked,
    input esn_err_rpt_t               report
);

  // UPDATE SPACING
  // A take or release is written in the cycle after its pulse, from the
  // select and count made at the pulse, so the update engine must leave that
  // cycle empty.
  a_eth_update_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      eth_take || eth_drop |=> !eth_take && !eth_drop)
  else $fatal(1, "EtherType map: take or release in the cycle after a take or release");

  a_proto_update_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      proto_take || proto_drop |=> !proto_take && !proto_drop)
  else $fatal(1, "protocol map: take or release in the cycle after a take or release");

  // PENDING WRITE
  a_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eth_write) && $onehot0(proto_write))
  else $fatal(1, "value-map write of more than one entry");

  // PENDING CORRECTION
  // At most one entry of both maps waits for its correction.
  a_fix_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({eth_fix, proto_fix}))
  else $fatal(1, "more than one value-map correction pending");

  // A key that reads the entry while its correction waits is flagged, and a
  // take never picks it.
  logic fix_bad;

  assign fix_bad = (|(eth_fix & eth_entry_bad)) || (|(proto_fix & proto_entry_bad));

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    a_fix_read_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        intake_adv && lane_key_s1[lane] && fix_bad |=> error_s2[lane])
    else $fatal(1, "key read a value-map entry waiting for its correction without an error");
  end

  // EMPTY LANE
  // A lane without a key is never flagged.
  logic [NumLanes-1:0] lane_key_q;

  always_ff @(posedge clk) lane_key_q <= lane_key_s1;

  a_empty_lane_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_adv |=> (error_s2 & ~lane_key_q) == '0)
  else $fatal(1, "value-map error flag on a lane without a key");

  a_fix_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(eth_fix & eth_entry_bad & eth_take_sel))
      && !(|(proto_fix & proto_entry_bad & proto_take_sel)))
  else $fatal(1, "take picked a bad value-map entry waiting for its correction");

  // ERROR REPORT
  // A report leaves in the cycle after a reporting slot advances with any
  // entry in error. It names one of those entries, as they read in the slot's
  // cycle, and names the count part only when the valid bit and value read
  // good there.
  logic                       report_asked_q;
  logic [  NumEthEntries-1:0] eth_error_q;
  logic [NumProtoEntries-1:0] proto_error_q;
  logic [  NumEthEntries-1:0] eth_entry_bad_q;
  logic [NumProtoEntries-1:0] proto_entry_bad_q;
  logic                       report_named_error;
  logic                       report_named_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_asked_q <= 1'b0;
    end else begin
      report_asked_q <= report_asked;
    end
  end

  always_ff @(posedge clk) begin
    eth_error_q <= eth_error;
    proto_error_q <= proto_error;
    eth_entry_bad_q <= eth_entry_bad;
    proto_entry_bad_q <= proto_entry_bad;
  end

  always_comb begin
    report_named_error = 1'b0;
    report_named_count = 1'b0;
    if (report.table_id == TblVmapEth && report.row < NumEthEntries) begin
      report_named_error = eth_error_q[report.row];
      report_named_count = !eth_entry_bad_q[report.row];
    end else if (report.table_id == TblVmapProto && report.row < NumProtoEntries) begin
      report_named_error = proto_error_q[report.row];
      report_named_count = !proto_entry_bad_q[report.row];
    end
  end

  a_report_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) report.valid == report_asked_q)
  else $fatal(1, "value-map report without a reporting slot in error, or missing after one");

  a_report_names_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      report.valid |-> report_named_error && (report.copy == '0) &&
      (report.part == ErrPartW'(report_named_count)))
  else $fatal(1, "value-map report names an entry, part or copy that did not read bad");

  a_report_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !report.valid |-> report == '0)
  else $fatal(1, "value-map report fields set without a report");

endmodule

bind esn_vmap esn_vmap_checker u_vmap_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .intake_adv     (intake_adv),
    .lane_key_s1    (lane_key_s1),
    .error_s2       (vmap_resolve_error_s2),
    .eth_take       (update_vmap_eth_ctl.take),
    .eth_drop       (update_vmap_eth_ctl.drop),
    .proto_take     (update_vmap_proto_ctl.take),
    .proto_drop     (update_vmap_proto_ctl.drop),
    .eth_take_sel   (eth_take_sel),
    .proto_take_sel (proto_take_sel),
    .eth_write      (eth_write_q),
    .proto_write    (proto_write_q),
    .eth_fix        (eth_fix_zero | eth_fix_count | eth_fix_copy),
    .proto_fix      (proto_fix_zero | proto_fix_count | proto_fix_copy),
    .eth_entry_bad  (eth_entry_bad),
    .proto_entry_bad(proto_entry_bad),
    .eth_error      (eth_error_s1),
    .proto_error    (proto_error_s1),
    .report_asked   (|report_request),
    .report         (vmap_scrub_err)
);
