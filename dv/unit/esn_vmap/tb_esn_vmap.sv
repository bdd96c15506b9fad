// Unit testbench of the value maps.
module tb_esn_vmap;
  import esn_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned EthPool = 40;
  localparam int unsigned ProtoPool = 20;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                                 intake_adv;
  esn_slot_t           [ NumStages-1:0] intake_slot;
  esn_key_t            [  NumLanes-1:0]                 intake_key_s0;
  logic                [  NumLanes-1:0][  EthCodeW-1:0] eth_code_s2;
  logic                [  NumLanes-1:0][ProtoCodeW-1:0] proto_code_s2;
  logic                [  NumLanes-1:0]                 error_s2;
  esn_err_rpt_t                         scrub_err;
  esn_vmap_eth_ctl_t                    eth_ctl;
  esn_vmap_eth_sts_t                    eth_sts;
  esn_vmap_proto_ctl_t                  proto_ctl;
  esn_vmap_proto_sts_t                  proto_sts;

  esn_vmap dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .intake_adv              (intake_adv),
      .intake_slot             (intake_slot),
      .intake_key_s0           (intake_key_s0),
      .vmap_bvmem_eth_code_s2  (eth_code_s2),
      .vmap_bvmem_proto_code_s2(proto_code_s2),
      .vmap_resolve_error_s2   (error_s2),
      .vmap_scrub_err          (scrub_err),
      .update_vmap_eth_ctl     (eth_ctl),
      .vmap_update_eth_sts     (eth_sts),
      .update_vmap_proto_ctl   (proto_ctl),
      .vmap_update_proto_sts   (proto_sts)
  );

  // REFERENCE MODEL
  logic        [EthTypeW-1:0] eth_value           [  NumEthEntries];
  int unsigned                eth_count           [  NumEthEntries];
  logic        [  ProtoW-1:0] proto_value         [NumProtoEntries];
  int unsigned                proto_count         [NumProtoEntries];
  logic                       eth_bad             [  NumEthEntries];
  logic                       proto_bad           [NumProtoEntries];
  logic                       eth_valid_flip      [  NumEthEntries];
  logic                       eth_count_flip      [  NumEthEntries];  // one count copy is bad
  logic                       proto_count_flip    [NumProtoEntries];
  int                         drain_eth;  // entry whose releases are favoured, -1 for none
  int                         drain_proto;
  bit                         no_takes;
  logic        [EthTypeW-1:0] eth_pool            [        EthPool];
  logic        [  ProtoW-1:0] proto_pool          [      ProtoPool];

  logic        [EthTypeW-1:0] model_eth_s1        [       NumLanes];
  logic        [  ProtoW-1:0] model_proto_s1      [       NumLanes];
  int unsigned                model_eth_code_s2   [       NumLanes];
  int unsigned                model_proto_code_s2 [       NumLanes];
  logic                       model_error_s2      [       NumLanes];

  int unsigned                errors;
  int unsigned                checks;
  int unsigned                takes;
  bit                         update_last;  // a take or drop was driven in the last cycle
  int                         pend_eth = -1;  // entry of a take or drop not yet written
  bit                         pend_eth_drop;
  bit                         pend_eth_hit;
  logic        [EthTypeW-1:0] pend_eth_value;
  int                         pend_proto = -1;
  bit                         pend_proto_drop;
  bit                         pend_proto_hit;
  logic        [  ProtoW-1:0] pend_proto_value;
  int                         fix_eth = -1;  // entry corrected on the next edge
  bit                         fix_eth_zero;  // zeroed, or else its bad count copy rewritten
  int                         fix_proto = -1;
  bit                         fix_proto_zero;
  int unsigned                drops;
  int unsigned                full_seen;
  int unsigned                reports;
  int unsigned                zeroed;
  int unsigned                count_reports;
  int unsigned                count_fixed;
  int unsigned                count_by_update;  // flipped copies rewritten by a take or release
  int unsigned                races;  // corrections placed beside a take or release
  bit                         query_valid;  // an answer is expected after the next edge
  logic        [EthTypeW-1:0] query_eth_value;
  int unsigned                query_eth_hit;
  int unsigned                query_eth_free;
  logic        [  ProtoW-1:0] query_proto_value;
  int unsigned                query_proto_hit;
  int unsigned                query_proto_free;
  logic                       report_valid;  // a report is expected after the next edge
  logic                       report_proto_table;
  int unsigned                report_row;
  logic        [ErrPartW-1:0] report_part;

  // A take neither hits nor reuses an entry with bad parity.
  function automatic int unsigned eth_lookup(input logic [EthTypeW-1:0] value);
    for (int i = 0; i < NumEthEntries; i++) begin
      if ((eth_count[i] != 0) && !eth_bad[i] && (eth_value[i] == value)) return i;
    end
    return NumEthEntries;
  endfunction

  function automatic int unsigned proto_lookup(input logic [ProtoW-1:0] value);
    for (int i = 0; i < NumProtoEntries; i++) begin
      if ((proto_count[i] != 0) && !proto_bad[i] && (proto_value[i] == value)) return i;
    end
    return NumProtoEntries;
  endfunction

  function automatic int unsigned eth_first_free();
    for (int i = 0; i < NumEthEntries; i++) begin
      if ((eth_count[i] == 0) && !eth_bad[i]) return i;
    end
    return NumEthEntries;
  endfunction

  function automatic int unsigned proto_first_free();
    for (int i = 0; i < NumProtoEntries; i++) begin
      if ((proto_count[i] == 0) && !proto_bad[i]) return i;
    end
    return NumProtoEntries;
  endfunction

  // Keys compare every entry whose valid bit is set, whatever its parity.
  function automatic int unsigned eth_key_lookup(input logic [EthTypeW-1:0] value);
    for (int i = 0; i < NumEthEntries; i++) begin
      if (((eth_count[i] != 0) ^ eth_valid_flip[i]) && (eth_value[i] == value)) return i;
    end
    return NumEthEntries;
  endfunction

  function automatic int unsigned proto_key_lookup(input logic [ProtoW-1:0] value);
    for (int i = 0; i < NumProtoEntries; i++) begin
      if ((proto_count[i] != 0) && (proto_value[i] == value)) return i;
    end
    return NumProtoEntries;
  endfunction

  function automatic logic any_eth_bad();
    for (int i = 0; i < NumEthEntries; i++) begin
      if (eth_bad[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic any_proto_bad();
    for (int i = 0; i < NumProtoEntries; i++) begin
      if (proto_bad[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An entry reports when its value or one of its count copies is bad.
  function automatic logic eth_error(input int unsigned i);
    return eth_bad[i] || eth_count_flip[i];
  endfunction

  function automatic logic proto_error(input int unsigned i);
    return proto_bad[i] || proto_count_flip[i];
  endfunction

  function automatic logic any_eth_error();
    for (int i = 0; i < NumEthEntries; i++) begin
      if (eth_error(i)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic any_proto_error();
    for (int i = 0; i < NumProtoEntries; i++) begin
      if (proto_error(i)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // REPORT ORDER
  // The protocol entries follow the EtherType entries in one order. A report
  // names the first entry with an error after the entry reported last,
  // wrapping to EtherType entry 0, where the order also starts after reset.
  int model_last_entry;

  function automatic int report_pick();
    for (int step = 1; step <= NumEthEntries + NumProtoEntries; step++) begin
      int entry;
      entry = (model_last_entry + step) % (NumEthEntries + NumProtoEntries);
      if (entry < NumEthEntries ? eth_error(entry) : proto_error(entry - NumEthEntries)) begin
        return entry;
      end
    end
    return -1;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // QUERY CHECK
  // The answer is registered. The one read after the falling edge is that of
  // the values driven in the last cycle, against the entries as they read
  // before the edge, so it is expected then and checked in the next cycle.
  task automatic expect_query();
    query_eth_value = eth_ctl.value;
    query_eth_hit = eth_lookup(eth_ctl.value);
    query_eth_free = eth_first_free();
    query_proto_value = proto_ctl.value;
    query_proto_hit = proto_lookup(proto_ctl.value);
    query_proto_free = proto_first_free();
    query_valid = 1'b1;
  endtask

  // A hit gives the entry's code, a miss the first free entry if any.
  task automatic check_answer(input string query, input int unsigned hit, input int unsigned free,
                              input int unsigned entries, input logic answer_hit,
                              input logic answer_room, input int unsigned answer_code);
    if (hit < entries) begin
      if (!answer_hit || (answer_code != hit)) begin
        fail($sformatf("%s: hit %0b code %0d, expected hit code %0d", query, answer_hit, answer_code,
                       hit));
      end
    end else if (answer_hit || (answer_room != (free < entries)) ||
                 ((free < entries) && (answer_code != free))) begin
      fail($sformatf("%s: hit %0b room %0b code %0d, expected free %0d", query, answer_hit, answer_room,
                     answer_code, free));
    end
  endtask

  task automatic check_query();
    if (!query_valid) return;
    checks++;
    check_answer($sformatf("eth query %h", query_eth_value), query_eth_hit, query_eth_free,
                 NumEthEntries, eth_sts.hit, eth_sts.room, eth_sts.code);
    check_answer($sformatf("proto query %h", query_proto_value), query_proto_hit, query_proto_free,
                 NumProtoEntries, proto_sts.hit, proto_sts.room, proto_sts.code);
  endtask

  // STIMULUS
  task automatic drive_random(input int unsigned stall_pct, input int unsigned op_pct);
    int unsigned pick;
    int unsigned ops;
    // the cycle after a take or drop carries neither, as the update engine does
    ops = update_last ? 0 : op_pct;
    intake_adv = ($urandom_range(99) >= stall_pct);
    intake_slot[0].kind = esn_slot_kind_e'($urandom_range(3));
    intake_key_s0[0].ethertype = ($urandom_range(9) == 0) ? 16'($urandom()) :
        eth_pool[$urandom_range(EthPool-1)];
    intake_key_s0[0].proto = ($urandom_range(9) == 0) ? 8'($urandom()) :
        proto_pool[$urandom_range(ProtoPool-1)];
`ifdef ESN_BUILD_DUAL
    drive_lanes();
`endif
    eth_ctl = '0;
    proto_ctl = '0;
    eth_ctl.value = eth_pool[$urandom_range(EthPool-1)];
    proto_ctl.value = proto_pool[$urandom_range(ProtoPool-1)];
    if ($urandom_range(99) < ops) begin
      pick = $urandom_range(NumEthEntries - 1);
      if ((drain_eth >= 0) && ($urandom_range(1) == 0)) pick = drain_eth;
      if ((($urandom_range(1) == 0) || (eth_count[pick] == 0)) && !no_takes) begin
        eth_ctl.take = 1'b1;
      end else begin
        eth_ctl.drop = 1'b1;
        eth_ctl.code = EthCodeW'(pick);
      end
    end
    if ($urandom_range(99) < ops) begin
      pick = $urandom_range(NumProtoEntries - 1);
      if ((drain_proto >= 0) && ($urandom_range(1) == 0)) pick = drain_proto;
      if ((($urandom_range(1) == 0) || (proto_count[pick] == 0)) && !no_takes) begin
        proto_ctl.take = 1'b1;
      end else begin
        proto_ctl.drop = 1'b1;
        proto_ctl.code = ProtoCodeW'(pick);
      end
    end
    update_last = eth_ctl.take || eth_ctl.drop || proto_ctl.take || proto_ctl.drop;
  endtask

  // Model of one clock edge, from the inputs applied in this cycle. A take
  // or drop is written one edge after its pulse, to the entry and with the
  // count chosen at the pulse. A reported entry is corrected one edge after
  // its report, as its state at the report calls for, unless a take or drop
  // is written to it on either edge.
  task automatic model_edge();
    int unsigned hit;
    int unsigned free;
    int          report_eth;
    int          report_proto;
    int          next_eth;
    bit          next_eth_drop;
    bit          next_eth_hit;
    int          next_proto;
    bit          next_proto_drop;
    bit          next_proto_hit;
    int          next_fix_eth;
    bit          next_fix_eth_zero;
    int          next_fix_proto;
    bit          next_fix_proto_zero;

    // reports of this cycle and the corrections they call for
    report_eth = -1;
    report_proto = -1;
    next_fix_eth = -1;
    next_fix_eth_zero = 1'b0;
    next_fix_proto = -1;
    next_fix_proto_zero = 1'b0;
    if (intake_adv && (intake_slot[StageHash].kind inside {SlotKey, SlotIdle})) begin
      int entry;
      entry = report_pick();
      if (entry >= 0) begin
        model_last_entry = entry;
        if (entry < NumEthEntries) report_eth = entry;
        else report_proto = entry - NumEthEntries;
      end
    end
    if ((report_eth >= 0) && (report_eth != pend_eth)) begin
      if (eth_bad[report_eth] && (eth_count[report_eth] == 0)) begin
        next_fix_eth = report_eth;
        next_fix_eth_zero = 1'b1;
      end else if (eth_count_flip[report_eth]) begin
        next_fix_eth = report_eth;
      end
    end
    if ((report_proto >= 0) && (report_proto != pend_proto)) begin
      if (proto_bad[report_proto] && (proto_count[report_proto] == 0)) begin
        next_fix_proto = report_proto;
        next_fix_proto_zero = 1'b1;
      end else if (proto_count_flip[report_proto]) begin
        next_fix_proto = report_proto;
      end
    end

    // every lane compares in every slot, and only a lane that holds a key
    // is flagged
    if (intake_adv) begin
`ifdef ESN_BUILD_DUAL
      count_lane_reads();
`endif
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic lane_key;
        lane_key = (intake_slot[StageHash].kind == SlotKey)
            && ((lane == 0) || intake_slot[StageHash].lanes[lane]);
        hit = eth_key_lookup(model_eth_s1[lane]);
        model_eth_code_s2[lane] = (hit < NumEthEntries) ? hit : int'(EthCodeOther);
        hit = proto_key_lookup(model_proto_s1[lane]);
        model_proto_code_s2[lane] = (hit < NumProtoEntries) ? hit : int'(ProtoCodeOther);
        model_error_s2[lane] = lane_key && (any_eth_bad() || any_proto_bad());
        model_eth_s1[lane] = intake_key_s0[lane].ethertype;
        model_proto_s1[lane] = intake_key_s0[lane].proto;
      end
    end

    // takes and drops of this cycle, chosen from the entries as they read now
    next_eth = -1;
    next_eth_drop = 1'b0;
    next_eth_hit = 1'b0;
    if (eth_ctl.take) begin
      hit  = eth_lookup(eth_ctl.value);
      free = eth_first_free();
      if (hit < NumEthEntries) begin
        next_eth = hit;
        next_eth_hit = 1'b1;
        takes++;
      end else if (free < NumEthEntries) begin
        next_eth = free;
        takes++;
      end else begin
        full_seen++;
      end
    end else if (eth_ctl.drop && (eth_count[eth_ctl.code] != 0)) begin
      next_eth = eth_ctl.code;
      next_eth_drop = 1'b1;
    end
    next_proto = -1;
    next_proto_drop = 1'b0;
    next_proto_hit = 1'b0;
    if (proto_ctl.take) begin
      hit  = proto_lookup(proto_ctl.value);
      free = proto_first_free();
      if (hit < NumProtoEntries) begin
        next_proto = hit;
        next_proto_hit = 1'b1;
      end else if (free < NumProtoEntries) begin
        next_proto = free;
      end
    end else if (proto_ctl.drop && (proto_count[proto_ctl.code] != 0)) begin
      next_proto = proto_ctl.code;
      next_proto_drop = 1'b1;
    end

    // a take or drop of the last cycle writes both count copies, and a take
    // the valid bit, value and parity too
    if (pend_eth >= 0) begin
      if (pend_eth_drop) begin
        eth_count[pend_eth]--;
        if (eth_count_flip[pend_eth]) count_by_update++;
        drops++;
        if (eth_count[pend_eth] == 0) begin
          eth_bad[pend_eth] = 1'b0;
          eth_valid_flip[pend_eth] = 1'b0;
        end
      end else begin
        if (pend_eth_hit && eth_count_flip[pend_eth]) count_by_update++;
        eth_count[pend_eth] = pend_eth_hit ? eth_count[pend_eth] + 1 : 1;
        eth_value[pend_eth] = pend_eth_value;
        eth_bad[pend_eth] = 1'b0;
        eth_valid_flip[pend_eth] = 1'b0;
      end
      eth_count_flip[pend_eth] = 1'b0;
    end
    if (pend_proto >= 0) begin
      if (pend_proto_drop) begin
        proto_count[pend_proto]--;
        if (proto_count_flip[pend_proto]) count_by_update++;
        if (proto_count[pend_proto] == 0) proto_bad[pend_proto] = 1'b0;
      end else begin
        if (pend_proto_hit && proto_count_flip[pend_proto]) count_by_update++;
        proto_count[pend_proto] = pend_proto_hit ? proto_count[pend_proto] + 1 : 1;
        proto_value[pend_proto] = pend_proto_value;
        proto_bad[pend_proto] = 1'b0;
      end
      proto_count_flip[pend_proto] = 1'b0;
    end

    // corrections of the last report, unless a write of the same edge came first
    if ((fix_eth >= 0) && (fix_eth != pend_eth)) begin
      if (fix_eth_zero) begin
        eth_bad[fix_eth] = 1'b0;
        eth_valid_flip[fix_eth] = 1'b0;
        eth_count_flip[fix_eth] = 1'b0;
        zeroed++;
      end else if (eth_count_flip[fix_eth]) begin
        eth_count_flip[fix_eth] = 1'b0;
        count_fixed++;
      end
    end
    if ((fix_proto >= 0) && (fix_proto != pend_proto)) begin
      if (fix_proto_zero) begin
        proto_bad[fix_proto] = 1'b0;
        proto_count_flip[fix_proto] = 1'b0;
        zeroed++;
      end else if (proto_count_flip[fix_proto]) begin
        proto_count_flip[fix_proto] = 1'b0;
        count_fixed++;
      end
    end

    pend_eth = next_eth;
    pend_eth_drop = next_eth_drop;
    pend_eth_hit = next_eth_hit;
    pend_eth_value = eth_ctl.value;
    pend_proto = next_proto;
    pend_proto_drop = next_proto_drop;
    pend_proto_hit = next_proto_hit;
    pend_proto_value = proto_ctl.value;
    fix_eth = next_fix_eth;
    fix_eth_zero = next_fix_eth_zero;
    fix_proto = next_fix_proto;
    fix_proto_zero = next_fix_proto_zero;
  endtask

  // REPORT CHECK
  // The report is registered too, so it is expected from the entries and the
  // slot of this cycle and checked after the edge.
  task automatic expect_report();
    report_valid = intake_adv && (intake_slot[StageHash].kind inside {SlotKey, SlotIdle}) &&
        (any_eth_error() || any_proto_error());
    if (!report_valid) return;
    reports++;
    report_row = report_pick();
    report_proto_table = report_row >= NumEthEntries;
    if (!report_proto_table) begin
      report_part = eth_bad[report_row] ? 0 : 1;
    end else begin
      report_row -= NumEthEntries;
      report_part = proto_bad[report_row] ? 0 : 1;
    end
    if (report_part == 1) count_reports++;
  endtask

  int unsigned report_log[$];  // reported entries, protocol entries after EtherType entries

  task automatic check_report();
    if (scrub_err.valid) begin
      report_log.push_back((scrub_err.table_id == TblVmapProto) ? NumEthEntries + scrub_err.row :
                           scrub_err.row);
    end
    if (scrub_err.valid != report_valid) begin
      fail($sformatf("scrub report valid %0b, expected %0b", scrub_err.valid, report_valid));
    end else if (report_valid && (scrub_err.copy != '0)) begin
      fail($sformatf("report names copy %0d of a one-copy table", scrub_err.copy));
    end else if (report_valid && ((scrub_err.table_id != (report_proto_table ? TblVmapProto :
        TblVmapEth)) || (scrub_err.row != ErrRowW'(report_row)) ||
        (scrub_err.part != report_part))) begin
      fail($sformatf(
           "report table %0d part %0d row %0d, expected %s part %0d row %0d",
           scrub_err.table_id,
           scrub_err.part,
           scrub_err.row,
           report_proto_table ? "proto" : "eth",
           report_part,
           report_row
           ));
    end
  endtask

  task automatic check_stage2();
    checks++;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if ((eth_code_s2[lane] != EthCodeW'(model_eth_code_s2[lane])) ||
          (proto_code_s2[lane] != ProtoCodeW'(model_proto_code_s2[lane])) ||
          (error_s2[lane] != model_error_s2[lane])) begin
        fail($sformatf(
             "stage 2 lane %0d: eth %0d proto %0d error %0b, expected %0d %0d %0b",
             lane,
             eth_code_s2[lane],
             proto_code_s2[lane],
             error_s2[lane],
             model_eth_code_s2[lane],
             model_proto_code_s2[lane],
             model_error_s2[lane]
             ));
      end
    end
  endtask

  // One cycle: drive at the falling edge, check, then let the edge happen.
  task automatic cycle(input int unsigned stall_pct, input int unsigned op_pct);
    @(negedge clk);
    check_stage2();
    check_query();
    check_report();
    intake_slot[StageHash] = intake_adv ? intake_slot[StageKey] : intake_slot[StageHash];
    drive_random(stall_pct, op_pct);
    #1;
    expect_query();
    expect_report();
    model_edge();
  endtask

  // One cycle with idle slots and at most one take or release, of one entry.
  task automatic directed_cycle(input logic adv, input logic proto_table, input logic take,
                                input logic drop, input int unsigned entry);
    @(negedge clk);
    check_stage2();
    check_query();
    check_report();
    intake_slot[StageHash] = intake_adv ? intake_slot[StageKey] : intake_slot[StageHash];
    intake_adv = adv;
    intake_slot[StageKey] = '0;
    intake_slot[StageKey].kind = SlotIdle;
    eth_ctl = '0;
    proto_ctl = '0;
    if (proto_table) begin
      proto_ctl.value = proto_value[entry];
      proto_ctl.take = take;
      proto_ctl.drop = drop;
      proto_ctl.code = ProtoCodeW'(entry);
    end else begin
      eth_ctl.value = eth_value[entry];
      eth_ctl.take = take;
      eth_ctl.drop = drop;
      eth_ctl.code = EthCodeW'(entry);
    end
    update_last = take || drop;
    #1;
    expect_query();
    expect_report();
    model_edge();
  endtask

  // PARITY ERRORS
  // A stored bit of one entry is flipped through the hierarchy, once, and
  // traffic runs. An entry that no rule references is zeroed by the block at
  // its first report; otherwise the bit is flipped back afterwards.
  task automatic parity_case(input logic proto_table, input int unsigned entry);
    cycle(30, 0);
    @(posedge clk);
    #1;
    if (!proto_table) begin
      dut.eth_entry_q[entry].parity = ~dut.eth_entry_q[entry].parity;
      eth_bad[entry] = 1'b1;
    end else begin
      dut.proto_entry_q[entry].parity = ~dut.proto_entry_q[entry].parity;
      proto_bad[entry] = 1'b1;
    end
    repeat (200) cycle(30, 0);
    @(posedge clk);
    #1;
    if (eth_bad[entry] && !proto_table) begin
      dut.eth_entry_q[entry].parity = ~dut.eth_entry_q[entry].parity;
      eth_bad[entry] = 1'b0;
    end
    if (proto_bad[entry] && proto_table) begin
      dut.proto_entry_q[entry].parity = ~dut.proto_entry_q[entry].parity;
      proto_bad[entry] = 1'b0;
    end
  endtask

  // A referenced entry with at least two references and no error, picked
  // under random traffic once every take has landed.
  task automatic pick_referenced(input logic proto_table, output int unsigned entry,
                                 output bit found);
    int unsigned guard;
    guard = 0;
    found = 1'b0;
    do begin
      cycle(10, 60);
      // let a take or drop land before the entry is picked and damaged
      if (update_last) cycle(10, 0);
      entry = proto_table ? $urandom_range(NumProtoEntries - 1) : $urandom_range(NumEthEntries - 1);
      guard++;
      if (guard > 5000) begin
        fail("no referenced entry to damage");
        return;
      end
    end while ((proto_table ? (proto_count[entry] < 2) : (eth_count[entry] < 2))
               || (proto_table ? proto_error(entry) : eth_error(entry)));
    found = 1'b1;
  endtask

  // WAY BACK
  // A referenced entry goes bad (its parity bit, or its valid bit) and rules
  // keep being taken and released. Takes of its value must go elsewhere, and
  // the release of its last reference must zero it with good parity.
  task automatic way_back_case(input logic proto_table, input logic valid_bit);
    int unsigned entry;
    int unsigned guard;
    bit found;
    pick_referenced(proto_table, entry, found);
    if (!found) return;
    @(posedge clk);
    #1;
    if (!proto_table && valid_bit) begin
      dut.eth_entry_q[entry].valid = 1'b0;
      eth_valid_flip[entry] = 1'b1;
      eth_bad[entry] = 1'b1;
      drain_eth = entry;
    end else if (!proto_table) begin
      dut.eth_entry_q[entry].parity = ~dut.eth_entry_q[entry].parity;
      eth_bad[entry] = 1'b1;
      drain_eth = entry;
    end else begin
      dut.proto_entry_q[entry].parity = ~dut.proto_entry_q[entry].parity;
      proto_bad[entry] = 1'b1;
      drain_proto = entry;
    end
    guard = 0;
    while (proto_table ? proto_bad[entry] : eth_bad[entry]) begin
      cycle(20, 50);
      guard++;
      if (guard > 20000) begin
        fail("damaged entry never released");
        break;
      end
    end
    drain_eth   = -1;
    drain_proto = -1;
    cycle(20, 0);
    if (!proto_table && dut.eth_entry_q[entry] !== '0) begin
      fail($sformatf("released eth entry %0d holds %h", entry, dut.eth_entry_q[entry]));
    end
    if (proto_table && dut.proto_entry_q[entry] !== '0) begin
      fail($sformatf("released proto entry %0d holds %h", entry, dut.proto_entry_q[entry]));
    end
    repeat (200) cycle(20, 40);
  endtask

  // Both copies hold the model's count with good parity. The model already
  // holds the coming edge, so the entry is read after it, where a take
  // pulsed in the last cycle has been written.
  task automatic check_counts(input logic proto_table, input int unsigned entry);
    @(posedge clk);
    #1;
    if (!proto_table && ((dut.eth_entry_q[entry].count != RefCountW'(eth_count[entry])) ||
        (dut.eth_entry_q[entry].count_copy != RefCountW'(eth_count[entry])) ||
        (^{dut.eth_entry_q[entry].count, dut.eth_entry_q[entry].count_parity}) ||
        (^{dut.eth_entry_q[entry].count_copy, dut.eth_entry_q[entry].copy_parity}))) begin
      fail($sformatf("eth entry %0d count %0d copy %0d after correction, expected %0d", entry,
                     dut.eth_entry_q[entry].count, dut.eth_entry_q[entry].count_copy,
                     eth_count[entry]));
    end
    if (proto_table && ((dut.proto_entry_q[entry].count != RefCountW'(proto_count[entry])) ||
        (dut.proto_entry_q[entry].count_copy != RefCountW'(proto_count[entry])) ||
        (^{dut.proto_entry_q[entry].count, dut.proto_entry_q[entry].count_parity}) ||
        (^{dut.proto_entry_q[entry].count_copy, dut.proto_entry_q[entry].copy_parity}))) begin
      fail($sformatf("proto entry %0d count %0d copy %0d after correction, expected %0d", entry,
                     dut.proto_entry_q[entry].count, dut.proto_entry_q[entry].count_copy,
                     proto_count[entry]));
    end
  endtask

  // One bit of one count copy is flipped, the parity bit for index RefCountW.
  task automatic flip_count_bit(input logic proto_table, input logic copy,
                                input int unsigned bit_index, input int unsigned entry);
    if (!proto_table) begin
      if (copy && bit_index == RefCountW) begin
        dut.eth_entry_q[entry].copy_parity = ~dut.eth_entry_q[entry].copy_parity;
      end else if (copy) begin
        dut.eth_entry_q[entry].count_copy[bit_index] = ~dut.eth_entry_q[entry].count_copy[bit_index];
      end else if (bit_index == RefCountW) begin
        dut.eth_entry_q[entry].count_parity = ~dut.eth_entry_q[entry].count_parity;
      end else begin
        dut.eth_entry_q[entry].count[bit_index] = ~dut.eth_entry_q[entry].count[bit_index];
      end
      eth_count_flip[entry] = 1'b1;
    end else begin
      if (copy && bit_index == RefCountW) begin
        dut.proto_entry_q[entry].copy_parity = ~dut.proto_entry_q[entry].copy_parity;
      end else if (copy) begin
        dut.proto_entry_q[entry].count_copy[bit_index] =
            ~dut.proto_entry_q[entry].count_copy[bit_index];
      end else if (bit_index == RefCountW) begin
        dut.proto_entry_q[entry].count_parity = ~dut.proto_entry_q[entry].count_parity;
      end else begin
        dut.proto_entry_q[entry].count[bit_index] = ~dut.proto_entry_q[entry].count[bit_index];
      end
      proto_count_flip[entry] = 1'b1;
    end
  endtask

  // COUNT ERRORS
  // One bit of one count copy (or of its parity bit) is flipped. The entry is
  // reported with part 1, keys are not flagged, and the copy is rewritten
  // from the other one, so takes and releases keep their true count.
  task automatic count_case(input logic proto_table, input logic copy, input logic referenced);
    int unsigned entry;
    int unsigned bit_index;
    int unsigned guard;
    int unsigned reports_before;
    guard = 0;
    do begin
      cycle(10, 60);
      // let a take or drop land before the entry is picked and damaged
      if (update_last) cycle(10, 0);
      entry = proto_table ? $urandom_range(NumProtoEntries - 1) : $urandom_range(NumEthEntries - 1);
      guard++;
      if (guard > 5000) begin
        fail("no entry to damage");
        return;
      end
    end while ((proto_table ? (proto_count[entry] != 0) : (eth_count[entry] != 0)) != referenced
               || (proto_table ? proto_error(entry) : eth_error(entry)));
    @(posedge clk);
    #1;
    bit_index = $urandom_range(RefCountW);
    flip_count_bit(proto_table, copy, bit_index, entry);

    // no takes or releases until the report has come
    reports_before = count_reports;
    guard = 0;
    while (proto_table ? proto_count_flip[entry] : eth_count_flip[entry]) begin
      cycle(30, 0);
      guard++;
      if (guard > 200) begin
        fail($sformatf("count flip of entry %0d not corrected", entry));
        break;
      end
    end
    if (count_reports == reports_before) fail($sformatf("count flip of entry %0d not reported", entry));
    cycle(10, 0);
    check_counts(proto_table, entry);
    repeat (200) cycle(20, 40);
  endtask

  // A flipped count copy of a referenced entry is rewritten by the next take
  // or release of the entry. The pipeline is held, so no scrub report comes
  // first.
  task automatic count_update_case(input logic proto_table, input logic copy);
    int unsigned entry;
    int unsigned guard;
    int unsigned updates_before;
    bit found;
    pick_referenced(proto_table, entry, found);
    if (!found) return;
    @(posedge clk);
    #1;
    flip_count_bit(proto_table, copy, 0, entry);
    if (proto_table) drain_proto = entry;
    else drain_eth = entry;
    updates_before = count_by_update;
    guard = 0;
    while (proto_table ? proto_count_flip[entry] : eth_count_flip[entry]) begin
      cycle(100, 50);
      guard++;
      if (guard > 300) begin
        fail($sformatf("count flip of entry %0d not rewritten by an update", entry));
        break;
      end
    end
    if (count_by_update == updates_before) fail("the count flip did not meet an update");
    // a few more updates on the entry while held, then its counts
    repeat (20) cycle(100, 50);
    drain_eth   = -1;
    drain_proto = -1;
    cycle(10, 0);
    check_counts(proto_table, entry);
    repeat (200) cycle(20, 40);
  endtask

  // CORRECTION BESIDE A TAKE OR RELEASE
  // A count copy of a referenced entry is flipped and the entry is reported
  // in cycle 0, so its correction falls on the edge that ends cycle 1. One
  // take or release of the same entry is placed around those edges, and
  // both copies must then hold the model's count. Cycle 1 advances too, so
  // the entry is reported a second time while its correction waits.
  typedef enum int unsigned {
    RaceTakeAtReport,  // pulsed in cycle -1, written on the report edge
    RaceTakeAtFix,  // pulsed in cycle 0, written on the correction edge
    RaceTakeAfterFix,  // pulsed in cycle 1, written the edge after
    RaceDropAtReport,  // the same cycles for a release
    RaceDropAtFix,
    RaceDropAfterFix,
    RaceCount
  } race_e;

  task automatic fix_race_case(input logic proto_table, input race_e race);
    int unsigned entry;
    int unsigned reports_before;
    bit found;
    pick_referenced(proto_table, entry, found);
    if (!found) return;
    if (any_eth_error() || any_proto_error()) begin
      fail("a value-map error is left over before the correction case");
      return;
    end

    // idle slots into stage 1, then hold
    directed_cycle(1'b1, proto_table, 1'b0, 1'b0, entry);
    directed_cycle(1'b1, proto_table, 1'b0, 1'b0, entry);
    directed_cycle(1'b0, proto_table, 1'b0, 1'b0, entry);
    @(posedge clk);
    #1;
    flip_count_bit(proto_table, 1'($urandom_range(1)), $urandom_range(RefCountW), entry);

    reports_before = count_reports;
    directed_cycle(1'b0, proto_table, race == RaceTakeAtReport, race == RaceDropAtReport, entry);
    directed_cycle(1'b1, proto_table, race == RaceTakeAtFix, race == RaceDropAtFix, entry);
    directed_cycle(1'b1, proto_table, race == RaceTakeAfterFix, race == RaceDropAfterFix, entry);
    directed_cycle(1'b0, proto_table, 1'b0, 1'b0, entry);
    directed_cycle(1'b0, proto_table, 1'b0, 1'b0, entry);
    if (count_reports == reports_before) fail($sformatf("race %s: no count report", race.name()));
    check_counts(proto_table, entry);
    if (proto_table ? proto_count_flip[entry] : eth_count_flip[entry]) begin
      fail($sformatf("race %s: count flip of entry %0d left", race.name(), entry));
    end
    races++;
    repeat (50) cycle(20, 40);
  endtask

  // BAD BEFORE ITS TAKE LANDS
  // A free entry is picked by a take and a value bit flips before the take
  // is written. The entry is reported as bad with no reference, but the take
  // rewrites it whole at the report edge, so it must not be zeroed after.
  task automatic take_flip_case(input logic proto_table);
    int unsigned entry;
    int unsigned bit_index;
    int unsigned reports_before;
    int unsigned guard;
    logic [EthTypeW-1:0] value;
    guard = 0;
    do begin
      cycle(10, 40);
      if (update_last) cycle(10, 0);
      entry = proto_table ? proto_first_free() : eth_first_free();
      guard++;
      if (guard > 5000) begin
        fail("no free entry to take");
        return;
      end
    end while ((entry >= (proto_table ? NumProtoEntries : NumEthEntries)) || any_eth_error() ||
               any_proto_error());
    do begin
      value = proto_table ? EthTypeW'(ProtoW'($urandom())) : EthTypeW'($urandom());
    end while (proto_table ? (proto_lookup(ProtoW'(value)) < NumProtoEntries) :
               (eth_lookup(value) < NumEthEntries));
    if (proto_table) proto_value[entry] = ProtoW'(value);
    else eth_value[entry] = value;

    // idle slots into stage 1, then hold for the take
    directed_cycle(1'b1, proto_table, 1'b0, 1'b0, entry);
    directed_cycle(1'b1, proto_table, 1'b0, 1'b0, entry);
    directed_cycle(1'b0, proto_table, 1'b1, 1'b0, entry);
    @(posedge clk);
    #1;
    if (proto_table) begin
      bit_index = $urandom_range(ProtoW - 1);
      dut.proto_entry_q[entry].value[bit_index] = ~dut.proto_entry_q[entry].value[bit_index];
      proto_bad[entry] = 1'b1;
    end else begin
      bit_index = $urandom_range(EthTypeW - 1);
      dut.eth_entry_q[entry].value[bit_index] = ~dut.eth_entry_q[entry].value[bit_index];
      eth_bad[entry] = 1'b1;
    end

    reports_before = reports;
    directed_cycle(1'b1, proto_table, 1'b0, 1'b0, entry);
    directed_cycle(1'b1, proto_table, 1'b0, 1'b0, entry);
    directed_cycle(1'b0, proto_table, 1'b0, 1'b0, entry);
    if (reports == reports_before) fail("bad entry under a take: no report");
    check_counts(proto_table, entry);
    if (!proto_table && ((dut.eth_entry_q[entry].valid !== 1'b1) ||
        (dut.eth_entry_q[entry].value !== value))) begin
      fail($sformatf("eth entry %0d holds %h after its take, expected %h", entry,
                     dut.eth_entry_q[entry], value));
    end
    if (proto_table && ((dut.proto_entry_q[entry].valid !== 1'b1) ||
        (dut.proto_entry_q[entry].value !== ProtoW'(value)))) begin
      fail($sformatf("proto entry %0d holds %h after its take, expected %h", entry,
                     dut.proto_entry_q[entry], ProtoW'(value)));
    end
    races++;
    repeat (50) cycle(20, 40);
  endtask

  // BAD ENTRIES IN BOTH MAPS
  // A referenced EtherType entry and a referenced protocol entry go bad and
  // stay bad while keys and scrub reads go on, with no takes or releases.
  // They must be reported in turn, so the EtherType entry cannot keep the
  // protocol entry out of the log.
  task automatic two_map_case();
    int unsigned eth_entry;
    int unsigned proto_entry;
    int unsigned log_start;
    int unsigned eth_reports;
    int unsigned proto_reports;
    int unsigned guard;
    bit found;
    guard = 0;
    do begin
      pick_referenced(1'b0, eth_entry, found);
      if (!found) return;
      pick_referenced(1'b1, proto_entry, found);
      if (!found) return;
      guard++;
      if (guard > 100) begin
        fail("no referenced entries in both maps to damage");
        return;
      end
    end while (eth_count[eth_entry] == 0 || any_eth_error() || any_proto_error());
    @(posedge clk);
    #1;
    dut.eth_entry_q[eth_entry].parity = ~dut.eth_entry_q[eth_entry].parity;
    eth_bad[eth_entry] = 1'b1;
    dut.proto_entry_q[proto_entry].parity = ~dut.proto_entry_q[proto_entry].parity;
    proto_bad[proto_entry] = 1'b1;
    log_start = report_log.size();
    repeat (80) cycle(20, 0);
    eth_reports = 0;
    proto_reports = 0;
    for (int entry = log_start; entry < report_log.size(); entry++) begin
      if (report_log[entry] == eth_entry) eth_reports++;
      else if (report_log[entry] == NumEthEntries + proto_entry) proto_reports++;
      else fail($sformatf("entry %0d reported beside the two bad ones", report_log[entry]));
      if (entry > log_start && report_log[entry] == report_log[entry-1]) begin
        fail($sformatf("entry %0d reported twice in a row", report_log[entry]));
      end
    end
    $display("bad entries in both maps: eth %0d reported %0d times, proto %0d %0d times",
             eth_entry, eth_reports, proto_entry, proto_reports);
    if (eth_reports < 8 || proto_reports < 8) fail("bad entries in both maps not both reported");
    @(posedge clk);
    #1;
    dut.eth_entry_q[eth_entry].parity = ~dut.eth_entry_q[eth_entry].parity;
    eth_bad[eth_entry] = 1'b0;
    dut.proto_entry_q[proto_entry].parity = ~dut.proto_entry_q[proto_entry].parity;
    proto_bad[proto_entry] = 1'b0;
    repeat (50) cycle(20, 40);
  endtask

`ifdef ESN_BUILD_DUAL
  // SECOND LANE
  // Lane 1 draws its own key in every beat and holds it in about half of the
  // key slots. While a lane case steers the keys, the steered lane reads the
  // value of the damaged entry and the other lane any other value.
  int                  steer_lane = -1;  // lane given the steered value, -1 for none
  logic                steer_proto;
  logic [EthTypeW-1:0] steer_value;
  int unsigned         lane_beats;  // key slots with lane 1 holding a key
  int unsigned         one_lane_reads;  // key slots in which only the steered lane reads
  int unsigned         empty_lane_beats;  // key slots with lane 1 empty while steering

  task automatic drive_lanes();
    intake_slot[StageKey].lanes = '0;
    if (intake_slot[StageKey].kind == SlotKey) begin
      intake_slot[StageKey].lanes = {1'($urandom_range(1)), 1'b1};
    end
    intake_key_s0[1].ethertype = ($urandom_range(9) == 0) ? 16'($urandom()) :
        eth_pool[$urandom_range(EthPool-1)];
    intake_key_s0[1].proto = ($urandom_range(9) == 0) ? 8'($urandom()) :
        proto_pool[$urandom_range(ProtoPool-1)];
    if (steer_lane < 0) return;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (steer_proto && (lane == steer_lane)) begin
        intake_key_s0[lane].proto = steer_value[ProtoW-1:0];
      end else if (steer_proto && (intake_key_s0[lane].proto == steer_value[ProtoW-1:0])) begin
        intake_key_s0[lane].proto = ~steer_value[ProtoW-1:0];
      end else if (!steer_proto && (lane == steer_lane)) begin
        intake_key_s0[lane].ethertype = steer_value;
      end else if (!steer_proto && (intake_key_s0[lane].ethertype == steer_value)) begin
        intake_key_s0[lane].ethertype = ~steer_value;
      end
    end
  endtask

  // Called on an advance, before the stage 1 keys move on.
  task automatic count_lane_reads();
    logic [NumLanes-1:0] reads;
    if (intake_slot[StageHash].kind != SlotKey) return;
    if (intake_slot[StageHash].lanes[1]) lane_beats++;
    if (steer_lane < 0) return;
    for (int lane = 0; lane < NumLanes; lane++) begin
      reads[lane] = ((lane == 0) || intake_slot[StageHash].lanes[lane]) && (steer_proto ?
          (model_proto_s1[lane] == steer_value[ProtoW-1:0]) : (model_eth_s1[lane] == steer_value));
    end
    if (reads == (NumLanes'(1) << steer_lane)) one_lane_reads++;
    if (!intake_slot[StageHash].lanes[1]) empty_lane_beats++;
  endtask

  // ONE LANE READS A BAD ENTRY
  // The parity bit of a referenced entry is flipped and key beats run with
  // the entry's value in one lane only. Every lane that holds a key is
  // flagged and still gets the entry's code, an empty lane is never
  // flagged, and the entry is reported as copy 0, one report per slot.
  task automatic lane_case(input logic proto_table, input int lane);
    int unsigned entry;
    int unsigned reports_before;
    bit found;
    pick_referenced(proto_table, entry, found);
    if (!found) return;
    @(posedge clk);
    #1;
    if (!proto_table) begin
      dut.eth_entry_q[entry].parity = ~dut.eth_entry_q[entry].parity;
      eth_bad[entry] = 1'b1;
      steer_value = eth_value[entry];
    end else begin
      dut.proto_entry_q[entry].parity = ~dut.proto_entry_q[entry].parity;
      proto_bad[entry] = 1'b1;
      steer_value = EthTypeW'(proto_value[entry]);
    end
    steer_proto = proto_table;
    steer_lane = lane;
    one_lane_reads = 0;
    empty_lane_beats = 0;
    reports_before = reports;
    repeat (400) cycle(30, 0);
    steer_lane = -1;
    $display("lane case: %s entry %0d in lane %0d, %0d beats read it in that lane alone, %0d with lane 1 empty",
             proto_table ? "proto" : "eth", entry, lane, one_lane_reads, empty_lane_beats);
    if (one_lane_reads < 10 || empty_lane_beats < 10) fail("lane case: too few steered beats");
    if (reports == reports_before) fail("lane case: bad entry not reported");
    @(posedge clk);
    #1;
    if (!proto_table) begin
      dut.eth_entry_q[entry].parity = ~dut.eth_entry_q[entry].parity;
      eth_bad[entry] = 1'b0;
    end else begin
      dut.proto_entry_q[entry].parity = ~dut.proto_entry_q[entry].parity;
      proto_bad[entry] = 1'b0;
    end
    repeat (50) cycle(20, 40);
  endtask
`endif

  // WATCHDOG
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // MAIN
  int unsigned seed;
  int unsigned reports_before;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int i = 0; i < EthPool; i++) eth_pool[i] = 16'($urandom());
    for (int i = 0; i < ProtoPool; i++) proto_pool[i] = 8'($urandom());
    drain_eth = -1;
    drain_proto = -1;
    no_takes = 0;
    zeroed = 0;
    for (int i = 0; i < NumEthEntries; i++) begin
      eth_count[i] = 0;
      eth_value[i] = '0;
      eth_bad[i]   = 1'b0;
      eth_valid_flip[i] = 1'b0;
      eth_count_flip[i] = 1'b0;
    end
    for (int i = 0; i < NumProtoEntries; i++) begin
      proto_count[i] = 0;
      proto_value[i] = '0;
      proto_bad[i]   = 1'b0;
      proto_count_flip[i] = 1'b0;
    end
    model_last_entry = -1;
    count_reports = 0;
    count_fixed = 0;
    count_by_update = 0;
    races = 0;
    query_valid = 1'b0;
    report_valid = 1'b0;
    errors = 0;
    checks = 0;
    takes = 0;
    drops = 0;
    full_seen = 0;
    reports = 0;
    intake_adv = 1'b0;
    intake_slot = '0;
    intake_key_s0 = '0;
    eth_ctl = '0;
    proto_ctl = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      model_eth_s1[lane] = '0;
      model_proto_s1[lane] = '0;
      model_eth_code_s2[lane] = int'(EthCodeOther);
      model_proto_code_s2[lane] = int'(ProtoCodeOther);
      model_error_s2[lane] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill up to full and drain again, with stalls.
    repeat (Cycles / 2) cycle(20, 60);
    repeat (Cycles / 4) cycle(50, 20);
    if (full_seen == 0) fail("the EtherType map never filled");

    // Parity errors in each table, one entry at a time.
    reports_before = reports;
    parity_case(1'b0, $urandom_range(NumEthEntries - 1));
    parity_case(1'b1, $urandom_range(NumProtoEntries - 1));
    parity_case(1'b0, NumEthEntries - 1);
    if (reports == reports_before) fail("no parity report seen");
    repeat (Cycles / 4) cycle(10, 40);

    // Ways back to good parity: free entries are zeroed when reported,
    // referenced ones when their last reference is released.
    begin
      drain_eth = 0;
      drain_proto = 0;
      no_takes = 1;
      while (eth_count[0] != 0 || proto_count[0] != 0) cycle(10, 50);
      no_takes = 0;
      drain_eth = -1;
      drain_proto = -1;
      parity_case(1'b0, 0);
      if (dut.eth_entry_q[0] !== '0) fail("reported free eth entry not zeroed");
      parity_case(1'b1, 0);
      if (dut.proto_entry_q[0] !== '0) fail("reported free proto entry not zeroed");
    end
    way_back_case(1'b0, 1'b0);
    way_back_case(1'b0, 1'b1);
    way_back_case(1'b1, 1'b0);
    if (zeroed < 2) fail("no unreferenced bad entry was zeroed");
    two_map_case();
    two_map_case();

    // Count copies: each copy of each table, referenced and free entries.
    count_case(1'b0, 1'b0, 1'b1);
    count_case(1'b0, 1'b1, 1'b1);
    count_case(1'b1, 1'b0, 1'b1);
    count_case(1'b1, 1'b1, 1'b1);
    count_case(1'b0, 1'b0, 1'b0);
    count_case(1'b1, 1'b1, 1'b0);
    count_update_case(1'b0, 1'b0);
    count_update_case(1'b0, 1'b1);
    count_update_case(1'b1, 1'b0);
    count_update_case(1'b1, 1'b1);
    if (count_fixed < 6) fail("count copies were not rewritten from the scrub");

    // Corrections beside takes and releases, in both tables.
    for (int race = 0; race < RaceCount; race++) begin
      fix_race_case(1'b0, race_e'(race));
      fix_race_case(1'b1, race_e'(race));
    end
    take_flip_case(1'b0);
    take_flip_case(1'b1);
    if (races != 2 * RaceCount + 2) fail("a correction case did not run");

`ifdef ESN_BUILD_DUAL
    // A bad entry read by one lane of a beat, in each lane and each map.
    lane_case(1'b0, 0);
    lane_case(1'b0, 1);
    lane_case(1'b1, 0);
    lane_case(1'b1, 1);
    $display("key slots with lane 1 holding a key %0d", lane_beats);
    if (lane_beats < Cycles / 16) fail("lane 1 held too few keys");
`endif

    $display("checks %0d takes %0d drops %0d full %0d reports %0d zeroed %0d", checks, takes,
             drops, full_seen, reports, zeroed);
    $display("count reports %0d, count copies rewritten by the scrub %0d, by updates %0d",
             count_reports, count_fixed, count_by_update);
    $display("corrections beside a take or release %0d", races);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
