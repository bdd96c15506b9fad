`timescale 1ns / 1ps

module tb_esn_acl;
  import esn_pkg::*;
  import esn_ref_pkg::*;
  import esn_rule_gen_pkg::*;

  // Tasks and functions here and in the test files are called out of line
  // in Verilator (no_inline_task), so that a test or helper is compiled once
  // and not again at every call. They read and write the testbench state.
  // verilator lint_off IMPURE

  localparam int unsigned LatencyLimit = 24;
  localparam int unsigned LatencyGuard = 40;  // res_ready high this long before a key is timed
  localparam int unsigned InitLimit = 300;
  localparam int unsigned UpdateLimit = 8192;
  localparam int unsigned DrainLimit = 20000;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCaps = 12'h008;
  localparam logic [11:0] RegBuild = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegIrqEnable = 12'h018;
  localparam logic [11:0] RegDefaultAction = 12'h01C;
  localparam logic [11:0] RegCmdDequeued = 12'h020;
  localparam logic [11:0] RegStsInfo = 12'h100;
  localparam logic [11:0] RegErrInfo = 12'h120;
  localparam logic [11:0] RegErrPop = 12'h124;
  localparam logic [11:0] RegStsPasses = 12'h12C;

  // CLOCK AND DUT
  logic                  clk;
  logic                  rst_n;
  logic                  key_valid;
  logic                  key_ready;
  logic [NumLanes-1:0]   key_lanes;
  logic [NumLanes-1:0][TagW-1:0] key_tag_beat;
  esn_key_t [NumLanes-1:0] key_beat;
  logic                  res_valid;
  logic                  res_ready;
  logic [NumLanes-1:0]   res_lanes;
  logic [NumLanes-1:0][TagW-1:0] res_tag_beat;
  logic [NumLanes-1:0]   res_hit_beat;
  logic [NumLanes-1:0][RuleW-1:0] res_rule_beat;
  logic [NumLanes-1:0][ActionW-1:0] res_action_beat;
  logic [NumLanes-1:0]   res_error_beat;
  logic                  awvalid;
  logic                  awready;
  logic [AxiAddrW-1:0]   awaddr;
  logic [2:0]            awprot;
  logic                  wvalid;
  logic                  wready;
  logic [AxiDataW-1:0]   wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AxiAddrW-1:0]   araddr;
  logic [2:0]            arprot;
  logic                  rvalid;
  logic                  rready;
  logic [AxiDataW-1:0]   rdata;
  logic [1:0]            rresp;
  logic                  irq;

  // LANE 0
  // Tests that watch the streams themselves see lane 0 under the port names.
  logic [TagW-1:0]       key_tag;
  esn_key_t              key;
  logic [TagW-1:0]       res_tag;
  logic                  res_hit;
  logic [RuleW-1:0]      res_rule;
  logic [ActionW-1:0]    res_action;
  logic                  res_error;

  assign key_tag = key_tag_beat[0];
  assign key = key_beat[0];
  assign res_tag = res_tag_beat[0];
  assign res_hit = res_hit_beat[0];
  assign res_rule = res_rule_beat[0];
  assign res_action = res_action_beat[0];
  assign res_error = res_error_beat[0];

  // rst_n falls after time zero so that the asynchronous resets see an edge
  // even when registers start from random values
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
  end

  always #1 clk = ~clk;

  esn_acl dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .key_valid    (key_valid),
    .key_ready    (key_ready),
`ifdef ESN_BUILD_DUAL
    .key_lane_valid(key_lanes),
`endif
    .key_tag      (key_tag_beat),
    .key          (key_beat),
    .res_valid    (res_valid),
    .res_ready    (res_ready),
`ifdef ESN_BUILD_DUAL
    .res_lane_valid(res_lanes),
`endif
    .res_tag      (res_tag_beat),
    .res_hit      (res_hit_beat),
    .res_rule     (res_rule_beat),
    .res_action   (res_action_beat),
    .res_error    (res_error_beat),
    .s_axi_awvalid(awvalid),
    .s_axi_awready(awready),
    .s_axi_awaddr (awaddr),
    .s_axi_awprot (awprot),
    .s_axi_wvalid (wvalid),
    .s_axi_wready (wready),
    .s_axi_wdata  (wdata),
    .s_axi_wstrb  (wstrb),
    .s_axi_bvalid (bvalid),
    .s_axi_bready (bready),
    .s_axi_bresp  (bresp),
    .s_axi_arvalid(arvalid),
    .s_axi_arready(arready),
    .s_axi_araddr (araddr),
    .s_axi_arprot (arprot),
    .s_axi_rvalid (rvalid),
    .s_axi_rready (rready),
    .s_axi_rdata  (rdata),
    .s_axi_rresp  (rresp),
    .irq          (irq)
  );

`ifndef ESN_BUILD_DUAL
  assign res_lanes = 1'b1;
`endif

  esn_key_source keys (
    .clk      (clk),
    .rst_n    (rst_n),
    .key_valid(key_valid),
    .key_ready(key_ready),
    .key_lanes(key_lanes),
    .key_tag  (key_tag_beat),
    .key      (key_beat)
  );

  esn_result_sink sink (
    .clk      (clk),
    .rst_n    (rst_n),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_lanes(res_lanes)
  );

  esn_axil_host host (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .awaddr (awaddr),
    .awprot (awprot),
    .wvalid (wvalid),
    .wready (wready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .bvalid (bvalid),
    .bready (bready),
    .bresp  (bresp),
    .arvalid(arvalid),
    .arready(arready),
    .araddr (araddr),
    .arprot (arprot),
    .rvalid (rvalid),
    .rready (rready),
    .rdata  (rdata),
    .rresp  (rresp)
  );

`ifdef ESN_FAULT_INJECT
  esn_fault_inject fault ();
`endif

  // TEST STATE
  esn_ref_model    model;
  esn_rule_gen     gen;
  string           test_name;
  int unsigned     seed;
  longint unsigned cycle;

  // commands pushed and not yet resolved, in push order
  esn_cmd_t        cmd_pending[$];
  int unsigned     cmd_push_key[$];  // keys accepted when the push started
  int unsigned     cmd_push_result[$];  // results taken when the push started
  longint unsigned cmd_push_cycle[$];
  int unsigned     cmds_pushed;
  int unsigned     status_seen;
  logic [SeqW-1:0] next_seq;
  string           cmd_log[$];
  int unsigned     code_count[32];
  esn_status_e     last_code;
  longint unsigned last_status_cycle;
  bit              poller_on;
  bit              poller_idle;  // both pollers idle, safe to reset
  bit              status_idle;
  bit              dequeue_idle;
  esn_cmd_t        cmd_requests[$];
  int unsigned     cmd_requests_taken;
  int unsigned     cmd_requests_done;
  bit              passes_register;  // STS_PASSES answers OKAY in this design
  int unsigned     passes_checked;
  int unsigned     passes_open;  // OK placements the model's map does not fix

  // SCOREBOARD STATE
  typedef struct {
    int unsigned     index;
    esn_key_t        key;
    logic [TagW-1:0] tag;
    longint unsigned cycle;
    int unsigned     low;  // first version allowed
    int unsigned     high;  // last version allowed
    bit              presented;
    int unsigned     lane;
    logic [NumLanes-1:0] lanes;  // lanes of the key's beat
  } flight_t;

  typedef struct {
    flight_t            flight;
    logic               hit;
    logic [RuleW-1:0]   rule;
    logic [ActionW-1:0] action;
    logic               error;
    bit                 held;  // res_ready was low while the key was in flight
  } observed_t;

  typedef struct {
    logic [RuleW-1:0]      rule;
    int unsigned           low;
    int unsigned           high;
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
    bit                    clear;
  } counter_read_t;

  // A read of CMD_DEQUEUED whose AR handshake is at edge c bounds from
  // above the window of every key accepted at or before edge c.
  typedef struct {
    longint unsigned cycle;
    int unsigned     count;
  } dequeue_sample_t;

  bit              dequeue_register;  // CMD_DEQUEUED answers OKAY in this design
  bit              dequeue_polling;  // samples arrive, so keys wait for one
  dequeue_sample_t dequeue_samples[$];
  int unsigned     dequeue_reads;
  int unsigned     dequeue_tightened;  // keys whose window the register shortened

  flight_t         flight[$];
  observed_t       to_check[$];
  counter_read_t   counter_reads[$];
  int unsigned     keys_accepted;
  int unsigned     results_taken;
  int unsigned     results_checked;
  int unsigned     model_hits;
  int unsigned     model_misses;
  int              latency;
  int unsigned     latency_samples;
  longint unsigned last_ready_low;
  bit              errors_allowed;
  int              error_slice;  // small stride 0 slice that must read as an error, or -1
  int unsigned     error_first_key;  // first key held to error_slice
  int unsigned     rule_hits[NumRules];
  longint unsigned rule_bytes[NumRules];
  longint unsigned last_duration;  // push to status of the last command, in cycles
  int unsigned     error_results;
  longint unsigned counter_packets_read;
  longint unsigned counter_bytes_read;
  logic            prev_res_valid;
  logic            prev_res_ready;
  logic [NumLanes*(TagW+RuleW+ActionW+3)-1:0] prev_res_data;
  int unsigned     lane_hits[NumLanes];  // hits checked, per lane
  int unsigned     lane_rule_hits[NumLanes][NumRules];
  int unsigned     lane_keys[NumLanes];  // keys accepted, per lane
  int              lane_latency[NumLanes];
  int unsigned     lane_latency_samples[NumLanes];
  int unsigned     wide_beats;  // beats of two keys judged over two or more versions

  // TRAFFIC STATE
  typedef enum int {
    KeysMixed,
    KeysHot,
    KeysList
  } key_mode_e;

  key_mode_e       key_mode;
  bit              traffic_on;
  bit              traffic_idle;
  esn_spec_t       hot_spec;
  esn_key_t        key_list[$];
  int unsigned     key_list_next;
  int unsigned     hit_percent;
  int unsigned     key_budget;  // beats left to send, 0 for no limit
  logic [TagW-1:0] next_tag;  // lane 0
  logic [TagW-1:0] lane_tag[NumLanes];  // lanes above 0
  int unsigned     lane_percent;  // chance of a key in each lane above 0

  // COVERAGE
  // Field kind times three forms, without the partial form of key type,
  // EtherType and protocol, which the spec rules out.
  covergroup cg_field with function sample (int kind_form);
    field_kind_form: coverpoint kind_form {bins combos[] = {[0 : 4], [6 : 16], [18 : 37], [39 : 47]};}
  endgroup

  covergroup cg_command with function sample (int opcode, int code, bit stalled);
    command_op: coverpoint opcode {
      bins ops[] = {[1 : 9]};
      bins bad_op = {0, [10 : 15]};
    }
    status_code: coverpoint code {bins codes[] = {[0 : 16]};}
    stall_during: coverpoint stalled;
  endgroup

  covergroup cg_result with function sample (bit hit, bit error, bit held);
    result_hit: coverpoint hit;
    result_error: coverpoint error;
    result_held: coverpoint held;
  endgroup


  // Shift count of a placement, from STS_PASSES
  covergroup cg_placement with function sample (int shifts, bit evicted);
    // A shift walk stays inside one block, so its count is below BlockCols.
    shift_count: coverpoint shifts {
      bins shifts[] = {[0 : 3]};
      bins four_to_seven = {[4 : 7]};
      bins eight_to_fifteen = {[8 : 15]};
      bins sixteen_to_thirty_one = {[16 : 31]};
      bins thirty_two_to_sixty_three = {[32 : 63]};
    }
    eviction: coverpoint evicted {bins evicted = {1};}
  endgroup

  // Table kind named by an accepted REPAIR_OPEN
  covergroup cg_repair with function sample (int table_id);
    repair_table: coverpoint table_id {
      bins code = {0};
      bins label = {[1 : 2]};
      bins small_field = {[3 : 7]};
      bins mac = {[8 : 18]};
      bins port_range = {[19 : 22]};
    }
  endgroup

  covergroup cg_table_error with function sample (bit from_metadata);
    table_error: coverpoint from_metadata {bins metadata = {1};}
  endgroup

  covergroup cg_cuckoo with function sample (int moves);
    cuckoo_path: coverpoint moves {
      bins one = {1};
      bins two = {2};
      bins three_or_more = {[3 : 1000]};
    }
  endgroup

  cg_field       field_cover;
  cg_command     command_cover;
  cg_result      result_cover;
  cg_placement   placement_cover;
  cg_repair      repair_cover;
  cg_table_error table_error_cover;
  cg_cuckoo      cuckoo_cover;
  bit            stall_in_command;
  int unsigned   cover_hits[string];  // bins hit, named as in the coverage data

  // COVER SAMPLES
  // Every sample also counts its bin under the name that Verilator gives it
  // (array bins numbered from 0), and pass() prints the counts. The
  // simulator writes no coverage data that Verilator's merge can read, so the
  // coverage report takes simulator runs from these lines and checks them
  // against the data of every Verilator run.
  function automatic void note_cover(input string name);
    /* verilator no_inline_task */
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  function automatic void cover_field(input int kind_form);
    /* verilator no_inline_task */
    field_cover.sample(kind_form);
    if (kind_form inside {[0 : 4], [6 : 16], [18 : 37], [39 : 47]})
      note_cover($sformatf("cg_field.field_kind_form.combos[%0d]",
                           kind_form - (kind_form > 5) - (kind_form > 17) - (kind_form > 38)));
  endfunction

  function automatic void cover_command(input int opcode, input int code, input bit stalled);
    /* verilator no_inline_task */
    command_cover.sample(opcode, code, stalled);
    if (opcode inside {[1 : 9]}) note_cover($sformatf("cg_command.command_op.ops[%0d]", opcode - 1));
    else if (opcode inside {0, [10 : 15]}) note_cover("cg_command.command_op.bad_op");
    if (code inside {[0 : 16]}) note_cover($sformatf("cg_command.status_code.codes[%0d]", code));
    note_cover($sformatf("cg_command.stall_during.auto_%0d", stalled));
  endfunction

  function automatic void cover_result(input bit hit, input bit error, input bit held);
    result_cover.sample(hit, error, held);
    note_cover($sformatf("cg_result.result_hit.auto_%0d", hit));
    note_cover($sformatf("cg_result.result_error.auto_%0d", error));
    note_cover($sformatf("cg_result.result_held.auto_%0d", held));
  endfunction

  function automatic void cover_placement(input int shifts, input bit evicted);
    /* verilator no_inline_task */
    placement_cover.sample(shifts, evicted);
    case (shifts) inside
      [0 : 3]: note_cover($sformatf("cg_placement.shift_count.shifts[%0d]", shifts));
      [4 : 7]: note_cover("cg_placement.shift_count.four_to_seven");
      [8 : 15]: note_cover("cg_placement.shift_count.eight_to_fifteen");
      [16 : 31]: note_cover("cg_placement.shift_count.sixteen_to_thirty_one");
      [32 : 63]: note_cover("cg_placement.shift_count.thirty_two_to_sixty_three");
      default: ;
    endcase
    if (evicted) note_cover("cg_placement.eviction.evicted");
  endfunction

  function automatic void cover_repair_table(input int table_id);
    /* verilator no_inline_task */
    string kind;
    repair_cover.sample(table_id);
    case (table_id) inside
      0: kind = "code";
      [1 : 2]: kind = "label";
      [3 : 7]: kind = "small_field";
      [8 : 18]: kind = "mac";
      [19 : 22]: kind = "port_range";
      default: kind = "";
    endcase
    if (kind != "") note_cover({"cg_repair.repair_table.", kind});
  endfunction

  // A test calls this with the code of a command that it expects to end
  // with TABLE_ERROR because of bad column metadata.
  function automatic void cover_meta_table_error(input esn_status_e code);
    /* verilator no_inline_task */
    table_error_cover.sample(code == StTableError);
    if (code == StTableError) note_cover("cg_table_error.table_error.metadata");
  endfunction

  // A cuckoo test calls this with the moves of a displacement path that its
  // own copy of the bucket hashes found.
  function automatic void cover_cuckoo_path(input int moves);
    /* verilator no_inline_task */
    cuckoo_cover.sample(moves);
    case (moves) inside
      1: note_cover("cg_cuckoo.cuckoo_path.one");
      2: note_cover("cg_cuckoo.cuckoo_path.two");
      [3 : 1000]: note_cover("cg_cuckoo.cuckoo_path.three_or_more");
      default: ;
    endcase
  endfunction

  function automatic void print_cover();
    /* verilator no_inline_task */
    /* verilator unroll_disable */
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    $display("COVER END %0d", cover_hits.num());
  endfunction

  // FAILURE
  function automatic void fail(input string what);
    /* verilator no_inline_task */
    $display("FAIL %s seed %0d cycle %0d", test_name, seed, cycle);
    $display("  %s", what);
    $display("  last commands:");
    /* verilator unroll_disable */
    foreach (cmd_log[i]) $display("    %s", cmd_log[i]);
    $fatal(1, "%s: %s", test_name, what);
  endfunction

  // CYCLE COUNT AND MONITORS
  // Every check samples the values that held before the edge, so a key or
  // result counted at edge c was transferred in the cycle ending at c. The
  // keys of a beat sit in flight one after the other, lane 0 first.
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      last_ready_low = cycle;
    end else begin
      if (!res_ready) last_ready_low = cycle;
      if (!res_ready && cmd_pending.size() > 0) stall_in_command = 1;

      // stream rules: a held result keeps valid and data
      if (prev_res_valid && !prev_res_ready) begin
        if (!res_valid || prev_res_data != result_data())
          fail("result changed while res_valid was high and res_ready low");
      end

      // latency of the oldest beat
      if (res_valid && flight.size() > 0 && !flight[0].presented) begin
        int unsigned beat_keys;
        beat_keys = $countones(flight[0].lanes);
        for (int i = 0; i < int'(beat_keys) && i < flight.size(); i++) flight[i].presented = 1;
        if (last_ready_low + LatencyGuard < flight[0].cycle) begin
          int measured;
          measured = int'(cycle - flight[0].cycle);
          if (latency < 0) latency = measured;
          if (measured != latency)
            fail($sformatf("latency %0d cycles for key %0d, earlier keys took %0d", measured,
                           flight[0].index, latency));
          if (measured > LatencyLimit)
            fail($sformatf("latency %0d cycles exceeds %0d", measured, LatencyLimit));
          latency_samples++;
          for (int i = 0; i < int'(beat_keys) && i < flight.size(); i++)
            note_lane_latency(flight[i].lane, int'(cycle - flight[i].cycle), flight[i].index);
        end
      end

      // result beat taken
      if (res_valid && res_ready) begin
        logic [NumLanes-1:0] lanes;
        if (flight.size() == 0) fail("result with no key in flight");
        lanes = flight[0].lanes;
        if (res_lanes !== lanes)
          fail($sformatf("result lanes %b, expected %b for the beat of key %0d", res_lanes, lanes,
                         flight[0].index));
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (lanes[lane]) take_result(lane);
          else if ({res_tag_beat[lane], res_hit_beat[lane], res_rule_beat[lane],
                    res_action_beat[lane], res_error_beat[lane]} !== '0)
            fail($sformatf("empty lane %0d of the beat of key %0d has tag 0x%02h hit %b rule %0d action 0x%08h error %b",
                           lane, flight[0].index, res_tag_beat[lane], res_hit_beat[lane],
                           res_rule_beat[lane], res_action_beat[lane], res_error_beat[lane]));
        end
      end

      // key beat accepted
      if (key_valid && key_ready) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (key_lanes[lane]) begin
            flight_t f;
            f.index = keys_accepted;
            f.key = key_beat[lane];
            f.tag = key_tag_beat[lane];
            f.cycle = cycle;
            f.low = status_seen;
            f.high = cmds_pushed;
            f.presented = 0;
            f.lane = lane;
            f.lanes = key_lanes;
            flight.push_back(f);
            keys_accepted++;
            lane_keys[lane]++;
          end
        end
      end

      check_results();
    end

    prev_res_valid = res_valid && rst_n;
    prev_res_ready = res_ready;
    prev_res_data = result_data();
  end

  function automatic logic [NumLanes*(TagW+RuleW+ActionW+3)-1:0] result_data();
    return {res_lanes, res_tag_beat, res_hit_beat, res_rule_beat, res_action_beat, res_error_beat};
  endfunction

  function automatic string lane_text(input int unsigned lane);
    return (NumLanes > 1) ? $sformatf(" (lane %0d)", lane) : "";
  endfunction

  // Both lanes of a beat are presented together, so a lane whose latency
  // differs from lane 0 points at a result out of its beat.
  function automatic void note_lane_latency(input int unsigned lane, input int measured,
                                            input int unsigned index);
    if (lane_latency[lane] < 0) lane_latency[lane] = measured;
    if (measured != lane_latency[lane] || measured != latency)
      fail($sformatf("latency %0d cycles for key %0d in lane %0d, lane %0d keys took %0d and lane 0 keys %0d",
                     measured, index, lane, lane, lane_latency[lane], latency));
    lane_latency_samples[lane]++;
  endfunction

  function automatic void take_result(input int unsigned lane);
    observed_t obs;
    if (flight.size() == 0) fail("result with no key in flight");
    obs.flight = flight.pop_front();
    if (obs.flight.lane != lane)
      fail($sformatf("result in lane %0d for key %0d of lane %0d", lane, obs.flight.index,
                     obs.flight.lane));
    if (!obs.flight.presented) fail("result taken before it was presented");
    if (res_tag_beat[lane] !== obs.flight.tag)
      fail($sformatf("result tag 0x%02h, expected 0x%02h for key %0d%s", res_tag_beat[lane],
                     obs.flight.tag, obs.flight.index, lane_text(lane)));
    obs.hit = res_hit_beat[lane];
    obs.rule = res_rule_beat[lane];
    obs.action = res_action_beat[lane];
    obs.error = res_error_beat[lane];
    obs.held = last_ready_low >= obs.flight.cycle;
    if ($isunknown({obs.hit, obs.rule, obs.action, obs.error}))
      fail($sformatf("unknown result bits for key %0d%s", obs.flight.index, lane_text(lane)));
    to_check.push_back(obs);
    results_taken++;
  endfunction

  // RESULT CHECK
  // A result is checked once every command that might be visible to its key
  // has a status, and must equal the model at one version of its window.
  // The keys of a beat are checked together, and every key without an error
  // must match the model at one version common to the beat.
  // The functions that only the monitor calls stay inline, because the
  // ordering of a clocked block does not look into calls out of line.
  function automatic void check_results();
    while (to_check.size() > 0) begin
      observed_t   obs;
      ref_result_t seen;
      ref_result_t wanted;
      bit          matched;
      string       expected_text;
      int unsigned high;
      int unsigned beat_keys;
      bit          common[$];  // versions of the window that every clean key of the beat matched
      int unsigned clean_keys;
      observed_t   beat[$];

      beat_keys = $countones(to_check[0].flight.lanes);
      if (to_check.size() < beat_keys) break;

      // the pushed count is the bound until a dequeue sample follows the key
      high = to_check[0].flight.high;
      while (dequeue_samples.size() > 0 && dequeue_samples[0].cycle < to_check[0].flight.cycle)
        void'(dequeue_samples.pop_front());
      if (dequeue_samples.size() > 0) begin
        if (dequeue_samples[0].count < high) begin
          high = dequeue_samples[0].count;
          dequeue_tightened += beat_keys;
        end
      end else if (dequeue_polling) begin
        break;
      end
      if (high > model.version) break;
      for (int unsigned v = to_check[0].flight.low; v <= high; v++) common.push_back(1);
      clean_keys = 0;

      repeat (beat_keys) begin
        obs = to_check.pop_front();
        obs.flight.high = high;
        beat.push_back(obs);
        seen.hit = obs.hit;
        seen.rule = obs.rule;
        seen.action = obs.action;
        matched = 0;
        for (int unsigned v = obs.flight.low; v <= obs.flight.high; v++) begin
          wanted = model.classify_at(obs.flight.key, v);
          if (wanted == seen) matched = 1;
          else if (!obs.error) common[v - obs.flight.low] = 0;
          if (v == obs.flight.high) begin
            if (wanted.hit) model_hits++;
            else model_misses++;
          end
        end
        if (obs.error) begin
          error_results++;
          if (!errors_allowed)
            fail($sformatf("res_error for key %0d%s %s", obs.flight.index, lane_text(obs.flight.lane),
                           key_text(obs.flight.key)));
          if (obs.hit || obs.rule != 0 || obs.action != model.default_action)
            fail($sformatf("error result for key %0d has %s, default action 0x%08h",
                           obs.flight.index, result_text(seen), model.default_action));
        end else if (error_slice >= 0 && obs.flight.index >= error_first_key &&
                     int'(small_bits(obs.flight.key)[SmallW-1-:9]) == error_slice) begin
          fail($sformatf("key %0d reads the flipped row %0d but has no res_error",
                         obs.flight.index, error_slice));
        end else if (!matched) begin
          expected_text = "";
          for (int unsigned v = obs.flight.low; v <= obs.flight.high; v++)
            expected_text = {expected_text, $sformatf(" [version %0d: %s]", v,
                                                      result_text(model.classify_at(obs.flight.key, v)))};
          fail($sformatf("key %0d%s accepted at cycle %0d, versions %0d to %0d\n  key %s\n  seen %s\n  expected%s",
                         obs.flight.index, lane_text(obs.flight.lane), obs.flight.cycle,
                         obs.flight.low, obs.flight.high, key_text(obs.flight.key),
                         result_text(seen), expected_text));
        end else begin
          clean_keys++;
        end
        if (obs.hit && !obs.error) begin
          model.count_hit(obs.rule, obs.flight.index, obs.flight.key.pkt_len, obs.flight.low);
          rule_hits[obs.rule]++;
          rule_bytes[obs.rule] += obs.flight.key.pkt_len;
          lane_hits[obs.flight.lane]++;
          lane_rule_hits[obs.flight.lane][obs.rule]++;
          sample_fields(model.rule_at(obs.rule, obs.flight.high).spec);
        end
        cover_result(obs.hit, obs.error, obs.held);
        results_checked++;
      end

      // one rule set for the whole beat
      if (clean_keys > 1) begin
        bit shared;
        shared = 0;
        foreach (common[v]) if (common[v]) shared = 1;
        if (!shared) begin
          expected_text = "";
          foreach (beat[i]) begin
            expected_text = {expected_text, $sformatf("\n  lane %0d key %0d %s\n    seen %s\n    expected",
                                                      beat[i].flight.lane, beat[i].flight.index,
                                                      key_text(beat[i].flight.key),
                                                      result_text(ref_result_t'({beat[i].hit, beat[i].rule, beat[i].action})))};
            for (int unsigned v = beat[i].flight.low; v <= beat[i].flight.high; v++)
              expected_text = {expected_text, $sformatf(" [version %0d: %s]", v,
                                                        result_text(model.classify_at(beat[i].flight.key, v)))};
          end
          fail($sformatf("the keys of the beat accepted at cycle %0d match no common version of %0d to %0d%s",
                         beat[0].flight.cycle, beat[0].flight.low, beat[0].flight.high, expected_text));
        end
        if (common.size() > 1) wide_beats++;
      end
    end

    while (counter_reads.size() > 0 && results_checked >= counter_reads[0].high) begin
      counter_read_t r;
      string why;
      r = counter_reads.pop_front();
      if (!model.check_counter_read(r.rule, r.low, r.high, r.packets, r.bytes, r.clear, why))
        fail({"counter read: ", why});
      counter_packets_read += r.packets;
      counter_bytes_read += r.bytes;
    end
  endfunction

  function automatic void sample_fields(esn_spec_t s);
    int form[16];
    form[0] = (s.policy_mask == 0) ? 0 : (&s.policy_mask) ? 1 : 2;
    form[1] = s.key_type_mask;
    form[2] = (s.in_port_mask == 0) ? 0 : (&s.in_port_mask) ? 1 : 2;
    form[3] = (s.dmac_mask == 0) ? 0 : (&s.dmac_mask) ? 1 : 2;
    form[4] = (s.smac_mask == 0) ? 0 : (&s.smac_mask) ? 1 : 2;
    form[5] = (s.ethertype_mask == 0) ? 0 : 1;
    form[6] = (s.vlan_mask == 0) ? 0 : (&s.vlan_mask) ? 1 : 2;
    form[7] = (s.pcp_mask == 0) ? 0 : (&s.pcp_mask) ? 1 : 2;
    form[8] = (!s.key_type_mask || s.key_type_value || s.sip_mask == 0) ? 0 :
              (prefix_length(s.sip_mask) == 32) ? 1 : 2;
    form[9] = (!s.key_type_mask || !s.key_type_value || s.sip_mask == 0) ? 0 :
              (prefix_length(s.sip_mask) == 128) ? 1 : 2;
    form[10] = (!s.key_type_mask || s.key_type_value || s.dip_mask == 0) ? 0 :
               (prefix_length(s.dip_mask) == 32) ? 1 : 2;
    form[11] = (!s.key_type_mask || !s.key_type_value || s.dip_mask == 0) ? 0 :
               (prefix_length(s.dip_mask) == 128) ? 1 : 2;
    form[12] = (s.proto_mask == 0) ? 0 : 1;
    form[13] = (s.dscp_mask == 0) ? 0 : (&s.dscp_mask) ? 1 : 2;
    form[14] = (s.sport_lo == 0 && s.sport_hi == 16'hFFFF) ? 0 : (s.sport_lo == s.sport_hi) ? 1 : 2;
    form[15] = (s.dport_lo == 0 && s.dport_hi == 16'hFFFF) ? 0 : (s.dport_lo == s.dport_hi) ? 1 : 2;
    for (int i = 0; i < 16; i++) cover_field(3 * i + form[i]);
  endfunction

  // COMMANDS
  // The count of pushed commands rises before staging starts, so a key
  // accepted while the command is written is given the wider window.
  task automatic push_cmd(input esn_cmd_t cmd);
    /* verilator no_inline_task */
    cmd.seq = next_seq;
    cmd_pending.push_back(cmd);
    cmd_push_key.push_back(keys_accepted);
    cmd_push_result.push_back(results_taken);
    cmd_push_cycle.push_back(cycle);
    cmds_pushed++;
    next_seq++;
    cmd_log.push_back(cmd_text(cmd));
    if (cmd_log.size() > 12) void'(cmd_log.pop_front());
    host.push_cmd(cmd);
  endtask

  // Queues a command for the command server and returns once it is pushed.
  task automatic push_when_room(input esn_cmd_t cmd);
    /* verilator no_inline_task */
    int unsigned ticket;
    cmd_requests.push_back(cmd);
    ticket = cmd_requests_taken + cmd_requests.size();
    while (cmd_requests_done < ticket) @(posedge clk);
  endtask

  // Every queued command is pushed from here, once the command queue has
  // room. Only this testbench pushes, so the queue cannot fill between the
  // read and the push.
  task automatic command_server();
    /* verilator no_inline_task */
    logic [31:0] status;
    esn_cmd_t cmd;
    forever begin
      if (cmd_requests.size() == 0) begin
        @(posedge clk);
        continue;
      end
      host.read(RegStatus, status);
      if (status[2]) begin
        repeat (8) @(posedge clk);
        continue;
      end
      cmd = cmd_requests.pop_front();
      cmd_requests_taken++;
      push_cmd(cmd);
      cmd_requests_done++;
    end
  endtask

  function automatic bit placement_op(input logic [OpcodeW-1:0] opcode);
    /* verilator no_inline_task */
    return opcode inside {OpInsert, OpModify, OpMove};
  endfunction

  // STATUS CHECK
  // Every status goes through here, whichever path popped it. The code must
  // be one that the model allows before it applies the command. passes is
  // the STS_PASSES word of the status, or -1 when it was not read.
  function automatic void check_status(input esn_cmd_t cmd, input esn_sts_t sts, input int unsigned push_key,
                                       input longint passes = -1, input int push_result = -1);
    /* verilator no_inline_task */
    ref_codes_t allowed;
    bit         checked;
    string      why;
    if (sts.seq != cmd.seq || sts.rule != cmd.rule || sts.opcode != cmd.opcode)
      fail($sformatf("status seq %0d rule %0d opcode %0d, expected seq %0d rule %0d opcode %0d",
                     sts.seq, sts.rule, sts.opcode, cmd.seq, cmd.rule, cmd.opcode));
    allowed = model.expected_codes(cmd);
    if (sts.code > 31 || !allowed[sts.code[4:0]])
      fail($sformatf("status %0d for %s%s, allowed codes 0x%08h", sts.code, cmd_text(cmd),
                     cmd.opcode inside {[OpRepairOpen : OpRebuildLabel]} ? {" ", target_text(cmd.target)} : "",
                     allowed));
    if (passes >= 0) begin
      if (!model.check_passes(cmd, sts.code, 32'(passes), checked, why))
        fail($sformatf("STS_PASSES 0x%08h for %s with status %0d: %s", 32'(passes), cmd_text(cmd),
                       sts.code, why));
      if (checked) passes_checked++;
      else passes_open++;
    end
    model.apply(cmd, sts.code, push_key, push_result);
    code_count[sts.code[4:0]]++;
    last_code = sts.code;
    last_status_cycle = cycle;
    cover_command(int'(cmd.opcode), int'(sts.code), stall_in_command);
    stall_in_command = 0;
    if (passes >= 0 && sts.code == StOk && placement_op(cmd.opcode))
      cover_placement(int'(passes[15:0]) - 1 - int'(passes[16]), passes[16]);
    if (cmd.opcode == OpRepairOpen && sts.code inside {StOk, StRepairOwed, StMismatch})
      cover_repair_table(int'(cmd.target.table_id));
  endfunction

  task automatic resolve_status(input esn_sts_t sts, input int unsigned seen_keys,
                                input longint passes = -1);
    /* verilator no_inline_task */
    esn_cmd_t    cmd;
    int unsigned push_key;
    int unsigned push_result;
    if (cmd_pending.size() == 0) fail($sformatf("status %0d with no command pending", sts.code));
    cmd = cmd_pending.pop_front();
    push_key = cmd_push_key.pop_front();
    push_result = cmd_push_result.pop_front();
    last_duration = cycle - cmd_push_cycle.pop_front();
    check_status(cmd, sts, push_key, passes, int'(push_result));
    if (sts.code == StOk && cmd.opcode == OpCounters)
      counter_reads.push_back('{cmd.rule, push_result, seen_keys, sts.packets, sts.bytes, cmd.clear});
  endtask

  // Pops and resolves every status while poller_on is set. A status counts as
  // seen once its pop returns, which only widens the windows.
  task automatic status_poller();
    /* verilator no_inline_task */
    esn_sts_t    sts;
    bit          valid;
    logic [31:0] info;
    logic [31:0] passes_word;
    longint      passes;
    forever begin
      if (!poller_on || cmd_pending.size() == 0) begin
        status_idle = 1;
        poller_idle = dequeue_idle;
        @(posedge clk);
        continue;
      end
      status_idle = 0;
      poller_idle = 0;
      passes = -1;
      if (passes_register && placement_op(cmd_pending[0].opcode)) begin
        host.read(RegStsInfo, info);
        if (!info[31]) begin
          repeat (4) @(posedge clk);
          continue;
        end
        host.read(RegStsPasses, passes_word);
        passes = longint'(passes_word);
      end
      host.pop_status(valid, sts);
      if (!valid) begin
        repeat (4) @(posedge clk);
        continue;
      end
      status_seen++;
      resolve_status(sts, keys_accepted, passes);
    end
  endtask

  function automatic bit keys_about();
    /* verilator no_inline_task */
    return traffic_on || !traffic_idle || keys.pending() > 0 || flight.size() > 0 ||
        to_check.size() > 0;
  endfunction

  // Reads CMD_DEQUEUED over and over while poller_on is set and a key is
  // queued, in flight or unchecked. The count is unwrapped against the
  // pushes, and can never lag the statuses popped before the read or run
  // ahead of the pushes.
  // With no key about, a read bounds no window, so the register is then read
  // once after each status only. Reads back to back took a quarter of the
  // processor time of a full-size load with no traffic.
  task automatic dequeue_poller();
    /* verilator no_inline_task */
    logic [31:0]     value;
    logic [1:0]      resp;
    longint unsigned ar_cycle;
    int unsigned     popped;
    int unsigned     behind;
    int unsigned     count;
    int unsigned     read_status;  // status_seen at the start of the last read
    read_status = 0;
    forever begin
      if (!poller_on || !dequeue_register) begin
        dequeue_polling = 0;
        dequeue_idle = 1;
        poller_idle = status_idle;
        @(posedge clk);
        continue;
      end
      if (status_seen == read_status && !keys_about()) begin
        dequeue_idle = 1;
        poller_idle = status_idle;
        @(posedge clk);
        continue;
      end
      dequeue_idle = 0;
      poller_idle = 0;
      popped = status_seen;
      read_status = popped;
      host.read_timed(RegCmdDequeued, value, resp, ar_cycle);
      if (resp != 2'b00) fail($sformatf("CMD_DEQUEUED read with response %0d", resp));
      behind = int'(16'(cmds_pushed) - value[15:0]);
      count = cmds_pushed - behind;
      if (behind > CmdQueueDepth + 3 || count < popped)
        fail($sformatf("CMD_DEQUEUED reads %0d with %0d commands pushed and %0d statuses popped",
                       value[15:0], cmds_pushed, popped));
      dequeue_samples.push_back('{ar_cycle, count});
      dequeue_reads++;
      dequeue_polling = 1;
      @(posedge clk);
    end
  endtask

  task automatic wait_commands(input int unsigned limit = 2000000);
    /* verilator no_inline_task */
    longint unsigned start;
    start = cycle;
    while (cmd_pending.size() > 0 || cmd_requests.size() > 0 || cmd_requests_done < cmd_requests_taken) begin
      if (cycle - start > limit)
        fail($sformatf("%0d commands still without status", cmd_pending.size() + cmd_requests.size()));
      @(posedge clk);
    end
  endtask

  // Pushes one command and waits for its status. Returns the code.
  task automatic run_cmd(input esn_cmd_t cmd, output esn_status_e code);
    /* verilator no_inline_task */
    push_when_room(cmd);
    wait_commands();
    code = last_code;
  endtask

  function automatic esn_cmd_t make_cmd(input logic [OpcodeW-1:0] opcode, input int unsigned rule,
                                        input logic [PrioW-1:0] prio, input logic [ActionW-1:0] action,
                                        input esn_spec_t spec);
    /* verilator no_inline_task */
    esn_cmd_t c;
    c = '0;
    c.opcode = opcode;
    c.rule = RuleW'(rule);
    c.prio = prio;
    c.action = action;
    c.spec = spec;
    return c;
  endfunction

  task automatic insert_rule(input int unsigned rule, input logic [PrioW-1:0] prio,
                             input logic [ActionW-1:0] action, input esn_spec_t spec);
    /* verilator no_inline_task */
    push_when_room(make_cmd(OpInsert, rule, prio, action, spec));
  endtask

  task automatic read_counters(input int unsigned rule, input bit clear);
    /* verilator no_inline_task */
    esn_cmd_t c;
    c = make_cmd(OpCounters, rule, 0, 0, any_spec());
    c.clear = clear;
    push_when_room(c);
    wait_commands();
  endtask

  function automatic logic [ActionW-1:0] action_of(int unsigned rule);
    /* verilator no_inline_task */
    return {8'hAC, 8'(seed), 16'(rule)};
  endfunction

  // TRAFFIC
  // The live rules are listed again only when the model changes, which
  // keeps a key cheap at 1,024 rules.
  int unsigned live_rules[$];
  int          live_version;

  function automatic esn_key_t next_key();
    /* verilator no_inline_task */
    esn_key_t k;
    case (key_mode)
      KeysHot: k = gen.key_for_spec(hot_spec);
      KeysList: begin
        k = key_list[key_list_next];
        key_list_next = (key_list_next + 1) % key_list.size();
      end
      default: begin
        if (live_version != int'(model.version)) begin
          live_rules.delete();
          /* verilator unroll_disable */
          foreach (model.rules[i]) if (model.rules[i].valid) live_rules.push_back(i);
          live_version = int'(model.version);
        end
        if (live_rules.size() > 0 && chance(hit_percent))
          k = gen.key_for_spec(model.rules[live_rules[pick(live_rules.size())]].spec);
        else k = gen.random_key();
      end
    endcase
    k.pkt_len = PktLenW'($urandom_range(9000, 40));
    return k;
  endfunction

  // Lane 0 carries a key in every beat, and each lane above it one with
  // lane_percent chance. An empty lane is given a key of the same kind as
  // well, which the block must ignore.
  task automatic traffic();
    /* verilator no_inline_task */
    bit taken;
    esn_key_t k;
    esn_key_t [NumLanes-1:0]       beat_keys;
    logic [NumLanes-1:0][TagW-1:0] beat_tags;
    logic [NumLanes-1:0]           beat_lanes;
    forever begin
      if (!traffic_on) begin
        traffic_idle = 1;
        @(posedge clk);
        continue;
      end
      traffic_idle = 0;
      k = next_key();
      if (NumLanes > 1) begin
        beat_keys[0] = k;
        beat_tags[0] = next_tag;
        beat_lanes[0] = 1'b1;
        for (int lane = 1; lane < NumLanes; lane++) begin
          beat_keys[lane] = next_key();
          beat_tags[lane] = lane_tag[lane];
          beat_lanes[lane] = chance(lane_percent);
        end
        keys.send_beat(beat_keys, beat_tags, beat_lanes, taken);
        if (taken)
          for (int lane = 1; lane < NumLanes; lane++) if (beat_lanes[lane]) lane_tag[lane]++;
      end else begin
        keys.send(k, next_tag, taken);
      end
      if (taken) begin
        next_tag++;
        if (key_budget > 0) begin
          key_budget--;
          if (key_budget == 0) traffic_on = 0;
        end
      end
    end
  endtask

  task automatic start_traffic(input key_mode_e mode, input int unsigned count = 0);
    /* verilator no_inline_task */
    key_mode = mode;
    key_budget = count;
    key_list_next = 0;
    keys.abort = 0;
    traffic_on = 1;
  endtask

  task automatic stop_traffic();
    /* verilator no_inline_task */
    traffic_on = 0;
    while (!traffic_idle || keys.pending() > 0) @(posedge clk);
  endtask

  task automatic wait_keys_sent();
    /* verilator no_inline_task */
    while (traffic_on || !traffic_idle || keys.pending() > 0) @(posedge clk);
  endtask

  // Waits until every accepted key has a checked result and every command
  // has a status.
  task automatic drain();
    /* verilator no_inline_task */
    longint unsigned start;
    stop_traffic();
    sink.stall_cycles = 0;
    sink.ready_percent = 100;
    start = cycle;
    wait_commands();
    while (flight.size() > 0 || to_check.size() > 0 || counter_reads.size() > 0 ||
           keys.pending() > 0) begin
      if (cycle - start > DrainLimit)
        fail($sformatf("%0d keys without result, %0d results unchecked after %0d cycles",
                       flight.size(), to_check.size(), DrainLimit));
      @(posedge clk);
    end
  endtask

  // RESET
  task automatic clear_tb_state();
    /* verilator no_inline_task */
    flight.delete();
    to_check.delete();
    counter_reads.delete();
    cmd_pending.delete();
    cmd_push_key.delete();
    cmd_push_result.delete();
    cmd_push_cycle.delete();
    cmds_pushed = 0;
    status_seen = 0;
    next_seq = '0;
    keys_accepted = 0;
    results_taken = 0;
    results_checked = 0;
    host.forget_staging();
    live_version = -1;
    dequeue_samples.delete();
    dequeue_polling = 0;
    keys.clear_log();
    model.reset();
    /* verilator unroll_disable */
    foreach (code_count[i]) code_count[i] = 0;
    model_hits = 0;
    model_misses = 0;
    foreach (lane_hits[lane]) begin
      lane_hits[lane] = 0;
      lane_keys[lane] = 0;
      keys.lane_accepted[lane] = 0;
      sink.lane_taken[lane] = 0;
      keys.accepted = 0;
    end
    /* verilator unroll_disable */
    foreach (rule_hits[i]) begin
      rule_hits[i] = 0;
      rule_bytes[i] = 0;
      for (int lane = 0; lane < NumLanes; lane++) lane_rule_hits[lane][i] = 0;
    end
  endtask

  // Holds reset for some cycles, then waits for key_ready. Returns the
  // cycles from the rise of rst_n to the first key_ready.
  task automatic apply_reset(input int unsigned low_cycles, output int unsigned ready_after);
    /* verilator no_inline_task */
    longint unsigned rise;
    poller_on = 0;
    while (!poller_idle) @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (low_cycles) @(posedge clk);
    clear_tb_state();
    rst_n <= 1'b1;
    @(posedge clk);
    rise = cycle;
    while (!key_ready) begin
      if (cycle - rise > InitLimit + 10) break;
      @(posedge clk);
    end
    ready_after = int'(cycle - rise);
  endtask

  // Without CMD_DEQUEUED (a read of it answers SLVERR) a window ends at the
  // pushed commands.
  task automatic start_up();
    /* verilator no_inline_task */
    int unsigned ready_after;
    logic [31:0] value;
    logic [1:0]  resp;
    apply_reset(4, ready_after);
    if (ready_after > InitLimit)
      fail($sformatf("key_ready rose %0d cycles after reset, limit %0d", ready_after, InitLimit));
    host.read_resp(RegCmdDequeued, value, resp);
    dequeue_register = (resp == 2'b00);
    if (dequeue_register && value != 0)
      fail($sformatf("CMD_DEQUEUED reads %0d after reset", value));
    if (!dequeue_register)
      $display("%s: CMD_DEQUEUED answers SLVERR, key windows end at the pushed commands", test_name);
    host.read_resp(RegStsPasses, value, resp);
    passes_register = (resp == 2'b00);
    if (!passes_register) $display("%s: STS_PASSES answers SLVERR, shift counts not covered", test_name);
    host.max_delay = 2;
    poller_on = 1;
  endtask

  task automatic set_default_action(input logic [ActionW-1:0] action);
    /* verilator no_inline_task */
    host.write(RegDefaultAction, action);
    model.default_action = action;
  endtask

  function automatic void print_lanes();
    /* verilator no_inline_task */
    for (int lane = 0; lane < NumLanes; lane++) begin
      $display("%s: lane %0d: %0d keys, %0d hits, %0d results taken, latency %0d cycles over %0d keys",
               test_name, lane, lane_keys[lane], lane_hits[lane], sink.lane_taken[lane],
               lane_latency[lane], lane_latency_samples[lane]);
    end
    $display("%s: %0d key beats, %0d beats of two keys judged over more than one version",
             test_name, keys.accepted, wide_beats);
  endfunction

  task automatic pass();
    /* verilator no_inline_task */
    drain();
    $display("%s: %0d keys, %0d hits and %0d misses in the model, %0d commands", test_name,
             keys_accepted, model_hits, model_misses, model.version);
    $display("%s: status codes ok %0d, rejected %0d, placement rejects %0d", test_name,
             code_count[StOk], code_count.sum() - code_count[StOk], model.placement_rejects);
    if (dequeue_register)
      $display("%s: %0d CMD_DEQUEUED reads shortened %0d key windows", test_name, dequeue_reads,
               dequeue_tightened);
    if (passes_register)
      $display("%s: STS_PASSES checked for %0d statuses, %0d placements not predicted%s", test_name,
               passes_checked, passes_open,
               (model.placement_lost != "") ? {", map last lost at ", model.placement_lost} : "");
    if (latency >= 0)
      $display("%s: latency %0d cycles over %0d keys", test_name, latency, latency_samples);
    else $display("%s: latency not measured (no key with res_ready held high)", test_name);
    if (NumLanes > 1) print_lanes();
    print_cover();
    $display("TEST PASSED");
    $finish;
  endtask

  // LOADING
  // Inserts rules in priority order, highest first, so every insert finds a
  // free column in place and no neighbour has to move.
  task automatic load_rules(input int unsigned indices[$], input esn_spec_t specs[$],
                            input logic [PrioW-1:0] prios[$]);
    /* verilator no_inline_task */
    longint unsigned order[$];
    int unsigned n;
    /* verilator unroll_disable */
    foreach (specs[i]) order.push_back({16'b0, 16'(~prios[i]), 16'(indices[i]), 16'(i)});
    order.sort();
    /* verilator unroll_disable */
    foreach (order[i]) begin
      n = order[i][15:0];
      insert_rule(indices[n], prios[n], action_of(indices[n]), specs[n]);
    end
  endtask

  // TEST GROUPS
  // A file list may build the testbench for a subset of the test groups.
  // Tests and their helpers carry no_inline_task. A task without it is
  // copied into every caller, and with every helper copied each test was
  // tens of thousands of lines of C++. The dispatch tasks stay inline and
  // fork each test in Verilator, so that a test without the metacomment is
  // still a function of its own. Other simulators call the test directly,
  // because there a fork gives the test a random stream of its own and so
  // other stimulus. A blocking write to design flops must stay inline up to
  // its process, because a called task may not make it (BLKANDNBLK), and the
  // fault injector makes such flips in blocks of its own. Loops over
  // columns, rules and blocks carry unroll_disable, because an unrolled body
  // is copied again into every inlined call.
`ifndef ESN_TESTS_GROUP
`define ESN_TESTS_LOOKUP
`define ESN_TESTS_PROTECTION
`define ESN_TESTS_CUCKOO
`define ESN_TESTS_REPAIR
`define ESN_TESTS_FAULTS
`define ESN_TESTS_FULL
`endif

`ifdef VERILATOR
`define ESN_RUN_TEST(test) fork test(); join
`else
`define ESN_RUN_TEST(test) test();
`endif

  `include "esn_tests.svh"
  `include "esn_tests_faults.svh"
  `include "esn_tests_place.svh"
  `include "esn_tests_update.svh"
  `include "esn_tests_hidden.svh"
  `include "esn_tests_short.svh"
  `include "esn_tests_powerup.svh"
`ifdef ESN_BUILD_DUAL
  `include "esn_tests_dual.svh"
  `include "esn_tests_dual_faults.svh"
  `include "esn_tests_dual_heal.svh"
`endif

  task automatic run_lookup_test(input string name, output bit found);
    found = 1;
    case (name)
      "ref_model": `ESN_RUN_TEST(test_ref_model)
      "smoke": `ESN_RUN_TEST(test_smoke)
      "random": `ESN_RUN_TEST(test_random)
      "adversarial": `ESN_RUN_TEST(test_adversarial)
      "updates": `ESN_RUN_TEST(test_updates)
      "nested_prefix": `ESN_RUN_TEST(test_nested_prefix)
      "port_ranges": `ESN_RUN_TEST(test_port_ranges)
      "prefix_edges": `ESN_RUN_TEST(test_prefix_edges)
      "zero_address": `ESN_RUN_TEST(test_zero_address)
      "modify_hot": `ESN_RUN_TEST(test_modify_hot)
      "delete_hot": `ESN_RUN_TEST(test_delete_hot)
      "counters_hot": `ESN_RUN_TEST(test_counters_hot)
      "rejects": `ESN_RUN_TEST(test_rejects)
      "queue_full": `ESN_RUN_TEST(test_queue_full)
      "reset_traffic": `ESN_RUN_TEST(test_reset_traffic)
      "throughput": `ESN_RUN_TEST(test_throughput)
      "insert_time": `ESN_RUN_TEST(test_insert_time)
      default: found = 0;
    endcase
  endtask

  task automatic run_protection_test(input string name, output bit found);
    found = 1;
    case (name)
      "parity_flip": `ESN_RUN_TEST(test_parity_flip)
      "stash_full": `ESN_RUN_TEST(test_stash_full)
      "field_forms": `ESN_RUN_TEST(test_field_forms)
      "mac_evict": `ESN_RUN_TEST(test_mac_evict)
      "heal_free": `ESN_RUN_TEST(test_heal_free)
      "vmap_parity": `ESN_RUN_TEST(test_vmap_parity)
      "stash_parity": `ESN_RUN_TEST(test_stash_parity)
      "stash_free_flip": `ESN_RUN_TEST(test_stash_free_flip)
      "log_stall": `ESN_RUN_TEST(test_log_stall)
      "cover_parity": `ESN_RUN_TEST(test_cover_parity)
      "default_action_traffic": `ESN_RUN_TEST(test_default_action_traffic)
      "place_model": `ESN_RUN_TEST(test_place_model)
      "place_near_side": `ESN_RUN_TEST(test_place_near_side)
      "place_later_block": `ESN_RUN_TEST(test_place_later_block)
      "place_one_block": `ESN_RUN_TEST(test_place_one_block)
      "place_evict_blocks": `ESN_RUN_TEST(test_place_evict_blocks)
      "place_evict_tie": `ESN_RUN_TEST(test_place_evict_tie)
      "place_meta_bad": `ESN_RUN_TEST(test_place_meta_bad)
      "log_same_row": `ESN_RUN_TEST(test_log_same_row)
      "log_same_row_parts": `ESN_RUN_TEST(test_log_same_row_parts)
      default: found = 0;
    endcase
  endtask

  // MAIN
  initial begin
    bit found;

    model = new();
    gen = new();
    cycle = 0;
    cmds_pushed = 0;
    status_seen = 0;
    next_seq = '0;
    poller_on = 0;
    poller_idle = 1;
    status_idle = 1;
    dequeue_idle = 1;
    dequeue_register = 0;
    passes_register = 0;
    passes_checked = 0;
    passes_open = 0;
    dequeue_polling = 0;
    dequeue_reads = 0;
    dequeue_tightened = 0;
    cmd_requests_taken = 0;
    cmd_requests_done = 0;
    traffic_on = 0;
    traffic_idle = 1;
    key_mode = KeysMixed;
    hit_percent = 50;
    key_budget = 0;
    next_tag = '0;
    latency = -1;
    latency_samples = 0;
    lane_percent = 50;
    wide_beats = 0;
    foreach (lane_tag[lane]) begin
      lane_tag[lane] = TagW'(lane) << (TagW - 2);
      lane_latency[lane] = -1;
      lane_latency_samples[lane] = 0;
    end
    last_ready_low = 0;
    errors_allowed = 0;
    error_slice = -1;
    error_first_key = 0;
    last_duration = 0;
    error_results = 0;
    model_hits = 0;
    model_misses = 0;
    counter_packets_read = 0;
    counter_bytes_read = 0;
    prev_res_valid = 0;
    prev_res_ready = 0;
    prev_res_data = '0;
    stall_in_command = 0;
    last_code = StOk;
    last_status_cycle = 0;
    /* verilator unroll_disable */
    foreach (code_count[i]) code_count[i] = 0;
    model.table_error_allowed = 0;
    clear_tb_state();
    field_cover = new();
    command_cover = new();
    result_cover = new();
    placement_cover = new();
    repair_cover = new();
    table_error_cover = new();
    cuckoo_cover = new();

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d NumRules %0d NumGroups %0d", test_name, seed, NumRules, NumGroups);

    fork
      status_poller();
      dequeue_poller();
      command_server();
      traffic();
    join_none

    found = 0;
`ifdef ESN_BUILD_DUAL
    if (!found) run_dual_test(test_name, found);
    if (!found) run_dual_fault_test(test_name, found);
    if (!found) run_dual_heal_test(test_name, found);
`endif
`ifdef ESN_TESTS_LOOKUP
    if (!found) run_lookup_test(test_name, found);
    if (!found) run_powerup_test(test_name, found);
`endif
`ifdef ESN_TESTS_PROTECTION
    if (!found) run_protection_test(test_name, found);
`endif
`ifdef ESN_TESTS_CUCKOO
    if (!found) run_cuckoo_test(test_name, found);
`endif
`ifdef ESN_TESTS_REPAIR
    if (!found) run_repair_test(test_name, found);
`endif
`ifdef ESN_TESTS_FAULTS
    if (!found) run_fault_test(test_name, found);
    if (!found) run_update_test(test_name, found);
    if (!found) run_hidden_test(test_name, found);
`endif
`ifdef ESN_TESTS_FULL
    if (!found) run_full_test(test_name, found);
    if (!found) run_short_test(test_name, found);
`endif
    if (!found) $fatal(1, "unknown test %s", test_name);
  end

  // WATCHDOG
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3000000;
    wait (cycle > limit);
    fail($sformatf("no end after %0d cycles", limit));
  end

endmodule
