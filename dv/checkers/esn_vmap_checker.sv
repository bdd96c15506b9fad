// Assertions on the value maps' update spacing and delayed corrections.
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
    input logic [NumProtoEntries-1:0] proto_entry_bad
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
    .eth_fix        (eth_fix_zero_q | eth_fix_count_q | eth_fix_copy_q),
    .proto_fix      (proto_fix_zero_q | proto_fix_count_q | proto_fix_copy_q),
    .eth_entry_bad  (eth_entry_bad),
    .proto_entry_bad(proto_entry_bad)
);
