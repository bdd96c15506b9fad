// Unit testbench of the stride and range tables and their column pass.
module tb_esn_bvmem;
  import esn_pkg::*;

  // TABLES
  // Table numbers are the error-log table identifiers, 0 to 18 in the stride
  // unit and 19 to 22 in the range unit.
  localparam int NumStrideTables = 19;
  localparam int NumTables = 23;
  localparam int MaxParts = 8;
  localparam int NumRows = 512;
  localparam int LastStep = 512;
  localparam int NumSteps = 513;
  localparam int InitRows = 256;
  localparam int NumRuleOps = 40;
  localparam longint WatchdogCycles = 2_000_000;

  function automatic bit table_wide(input int table_index);
    return (table_index <= 4) || ((table_index >= 8) && (table_index <= 15));
  endfunction

  function automatic int table_columns(input int table_index);
    return ((table_index >= 8) && (table_index <= 18)) ? NumMacCols : NumCols;
  endfunction

  function automatic int table_column_bits(input int table_index);
    if ((table_index == 19) || (table_index == 21)) return 3;
    if ((table_index == 20) || (table_index == 22)) return 2;
    return 1;
  endfunction

  function automatic int table_parts(input int table_index);
    return (table_columns(table_index) * table_column_bits(table_index) + 127) / 128;
  endfunction

  // CLOCK, RESET AND SEED
  logic clk = 1'b0;
  logic rst_n;
  longint cycle_count = 0;
  longint unsigned rng_state;

  always #1 clk = ~clk;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  // DUT PORTS
  logic                          intake_adv;
  esn_slot_t    [ NumStages-1:0] intake_slot;
  esn_key_t     [  NumLanes-1:0] intake_key_s0;
  logic         [  NumLanes-1:0][  EthCodeW-1:0] vmap_eth_code_s2;
  logic         [  NumLanes-1:0][ProtoCodeW-1:0] vmap_proto_code_s2;
  logic         [  NumLanes-1:0][    LabelW-1:0] pfx_sip_label_s5;
  logic         [  NumLanes-1:0][    LabelW-1:0] pfx_dip_label_s5;
  esn_pass_t                     update_pass;
  logic         [ NumLabels-1:0] sip_cover;
  logic         [ NumLabels-1:0] dip_cover;
  logic         [   NumCols-1:0] valid_mask;
  logic         [  NumLanes-1:0][NumCols-1:0] bvmem_match_s6;
  logic         [  NumLanes-1:0] bvmem_error_s6;
  esn_err_rpt_t                  bvmem_report;
  logic         [  NumLanes-1:0][NumCols-1:0] range_match_s6;
  logic         [  NumLanes-1:0] range_error_s6;
  esn_err_rpt_t                  range_report;
  esn_target_t                   repair_target;
  logic         [   NumCols-1:0] written_mask;
  logic                          repair_clear;
  logic                          bvmem_repair_ok;
  logic                          range_repair_ok;
  esn_heal_sts_t                 bvmem_heal_sts;
  esn_heal_sts_t                 range_heal_sts;

  // KEYS AS THE TESTBENCH SEES THEM
  typedef struct packed {
    logic [EthCodeW-1:0]   eth;
    logic [ProtoCodeW-1:0] proto;
    logic [LabelW-1:0]     sip_label;
    logic [LabelW-1:0]     dip_label;
    logic [SmallW-1:0]     small_fields;
    logic [MacW-1:0]       mac;
    logic [L4PortW-1:0]    sport;
    logic [L4PortW-1:0]    dport;
  } tb_key_t;

  tb_key_t key_pipe[NumLanes][NumStages];

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_key
    assign vmap_eth_code_s2[lane]   = key_pipe[lane][2].eth;
    assign vmap_proto_code_s2[lane] = key_pipe[lane][2].proto;
    assign pfx_sip_label_s5[lane]   = key_pipe[lane][5].sip_label;
    assign pfx_dip_label_s5[lane]   = key_pipe[lane][5].dip_label;
  end

  function automatic esn_key_t to_key(input tb_key_t key);
    esn_key_t full;
    full = '0;
    full.sip = {rand32(), rand32(), rand32(), rand32()};
    full.dip = {rand32(), rand32(), rand32(), rand32()};
    full.ethertype = rand32();
    full.proto = rand32();
    full.pkt_len = rand32();
    {full.policy, full.key_type, full.in_port, full.vlan, full.pcp, full.dscp} = key.small_fields;
    {full.dmac, full.smac} = key.mac;
    full.sport = key.sport;
    full.dport = key.dport;
    return full;
  endfunction

  // DUTS
  esn_bvmem dut_bvmem (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .intake_adv              (intake_adv),
      .intake_slot             (intake_slot),
      .intake_key_s0           (intake_key_s0),
      .vmap_bvmem_eth_code_s2  (vmap_eth_code_s2),
      .vmap_bvmem_proto_code_s2(vmap_proto_code_s2),
      .pfx_bvmem_sip_label_s5  (pfx_sip_label_s5),
      .pfx_bvmem_dip_label_s5  (pfx_dip_label_s5),
      .update_pass             (update_pass),
      .pfxmgr_bvmem_sip_cover  (sip_cover),
      .pfxmgr_bvmem_dip_cover  (dip_cover),
      .resolve_valid           (valid_mask),
      .update_written          (written_mask),
      .update_repair_target    (repair_target),
      .update_repair_clear     (repair_clear),
      .bvmem_update_repair_ok  (bvmem_repair_ok),
      .bvmem_update_heal_sts   (bvmem_heal_sts),
      .bvmem_resolve_match_s6  (bvmem_match_s6),
      .bvmem_resolve_error_s6  (bvmem_error_s6),
      .bvmem_scrub_err         (bvmem_report)
  );

  esn_range dut_range (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .intake_adv            (intake_adv),
      .intake_slot           (intake_slot),
      .intake_key_s0         (intake_key_s0),
      .update_pass           (update_pass),
      .resolve_valid         (valid_mask),
      .update_written        (written_mask),
      .update_repair_target  (repair_target),
      .update_repair_clear   (repair_clear),
      .range_update_repair_ok(range_repair_ok),
      .range_update_heal_sts (range_heal_sts),
      .range_resolve_match_s6(range_match_s6),
      .range_resolve_error_s6(range_error_s6),
      .range_scrub_err       (range_report)
  );

  // RULE MODEL
  // Column contents as the last finished pass left them.
  typedef struct packed {
    logic                  present;
    logic [EthCodeW-1:0]   eth_code;
    logic                  eth_any;
    logic [ProtoCodeW-1:0] proto_code;
    logic                  proto_any;
    logic [SmallW-1:0]     small_value;
    logic [SmallW-1:0]     small_mask;
    logic [MacW-1:0]       mac_value;
    logic [MacW-1:0]       mac_mask;
    logic [NumLabels-1:0]  sip_cover;
    logic [NumLabels-1:0]  dip_cover;
    logic [L4PortW-1:0]    sport_lo;
    logic [L4PortW-1:0]    sport_hi;
    logic [L4PortW-1:0]    dport_lo;
    logic [L4PortW-1:0]    dport_hi;
  } tb_rule_t;

  tb_rule_t content[NumCols];
  tb_rule_t ghost  [NumCols];  // rule a pass has zeroed, for keys that must now miss

  // columns that may hold data: valid ones and those freed since the last pass
  always_comb begin
    for (int column = 0; column < NumCols; column++) begin
      written_mask[column] = valid_mask[column] || content[column].present;
    end
  end

  function automatic bit rule_match_bits(input tb_rule_t rule, input tb_key_t key,
                                         input int column);
    if (!rule.present) return 1'b0;
    if (!rule.eth_any && (rule.eth_code != key.eth)) return 1'b0;
    if (!rule.proto_any && (rule.proto_code != key.proto)) return 1'b0;
    if (!rule.sip_cover[key.sip_label]) return 1'b0;
    if (!rule.dip_cover[key.dip_label]) return 1'b0;
    if (((key.small_fields ^ rule.small_value) & rule.small_mask) != '0) return 1'b0;
    if ((column < NumMacCols) && (((key.mac ^ rule.mac_value) & rule.mac_mask) != '0)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit rule_match_ports(input tb_rule_t rule, input tb_key_t key);
    if (!rule.present) return 1'b0;
    if ((key.sport < rule.sport_lo) || (key.sport > rule.sport_hi)) return 1'b0;
    if ((key.dport < rule.dport_lo) || (key.dport > rule.dport_hi)) return 1'b0;
    return 1'b1;
  endfunction

  // PARITY MODEL
  // One bit per copy, table, row and part: the part reads back with bad parity.
  bit [MaxParts-1:0] bad_parts  [NumCopies][NumTables][NumRows];
  bit [MaxParts-1:0] copy_parts;

  // parts bad in every copy, which is what an update writes back as bad
  function automatic bit [MaxParts-1:0] bad_everywhere(input int table_index, input int row);
    bit [MaxParts-1:0] parts;
    parts = '1;
    for (int copy = 0; copy < NumCopies; copy++) parts &= bad_parts[copy][table_index][row];
    return parts;
  endfunction

  task automatic set_bad(input int table_index, input int row, input bit [MaxParts-1:0] parts);
    for (int copy = 0; copy < NumCopies; copy++) bad_parts[copy][table_index][row] = parts;
  endtask

  function automatic int key_row(input int table_index, input tb_key_t key);
    case (table_index)
      0: return int'({key.eth, key.proto});
      1: return int'(key.sip_label);
      2: return int'(key.dip_label);
      3: return int'(key.small_fields[41:33]);
      4: return int'(key.small_fields[32:24]);
      5: return int'(key.small_fields[23:16]);
      6: return int'(key.small_fields[15:8]);
      7: return int'(key.small_fields[7:0]);
      16: return int'(key.mac[23:16]);
      17: return int'(key.mac[15:8]);
      18: return int'(key.mac[7:0]);
      19: return int'(key.sport[15:8]);
      20: return int'(key.sport[7:0]);
      21: return int'(key.dport[15:8]);
      22: return int'(key.dport[7:0]);
      default: return int'(key.mac[95-9*(table_index-8)-:9]);
    endcase
  endfunction

  function automatic bit part_holds(input int table_index, input int part, input int column);
    int bits;
    bits = table_column_bits(table_index);
    if (column >= table_columns(table_index)) return 1'b0;
    return ((column * bits + bits - 1) >= part * 128) && ((column * bits) < (part + 1) * 128);
  endfunction

  // column bits of the valid mask and the target that fall into a part
  function automatic bit part_touched(input int table_index, input int part, input int target);
    for (int column = 0; column < table_columns(table_index); column++) begin
      if ((valid_mask[column] || (column == target)) && part_holds(table_index, part, column)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Round-robin pointers of the report picks, reset to start at the lowest.
  // A unit picks among its tables and copies, source table * copies + copy.
  int last_part[NumCopies][NumTables] = '{default: 31};
  int last_table[2] = '{default: 1023};

  function automatic esn_err_rpt_t expected_report(input int first, input int last,
                                                   input int rows[NumCopies][NumTables],
                                                   input bit [NumCopies-1:0] copies_read);
    esn_err_rpt_t report;
    int unit;
    int pick;
    int source;
    int pick_part[NumCopies*NumTables];
    unit = (first == 0) ? 0 : 1;
    report = '0;
    pick = -1;
    for (int index = first; index <= last; index++) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        if (copies_read[copy] && (bad_parts[copy][index][rows[copy][index]] != '0)) begin
          int part_pick;
          part_pick = -1;
          for (int part = MaxParts - 1; part >= 0; part--) begin
            if (bad_parts[copy][index][rows[copy][index]][part]) part_pick = part;
          end
          for (int part = MaxParts - 1; part >= 0; part--) begin
            if (bad_parts[copy][index][rows[copy][index]][part] &&
                (part > last_part[copy][index])) begin
              part_pick = part;
            end
          end
          last_part[copy][index] = part_pick;
          source = (index - first) * NumCopies + copy;
          pick_part[source] = part_pick;
          if ((pick < 0) || ((pick <= last_table[unit]) && (source > last_table[unit]))) begin
            pick = source;
          end
        end
      end
    end
    if (pick >= 0) begin
      report.valid = 1'b1;
      report.copy = CopyW'(pick % NumCopies);
      report.table_id = 6'(first + pick / NumCopies);
      report.row = ErrRowW'(rows[pick%NumCopies][first+pick/NumCopies]);
      report.part = ErrPartW'(pick_part[pick]);
      last_table[unit] = pick;
    end
    return report;
  endfunction

  // a lane's key reads a bad part in its own copy
  function automatic bit lane_error(input int first, input int last, input int copy,
                                    input int rows[NumCopies][NumTables]);
    for (int index = first; index <= last; index++) begin
      if (bad_parts[copy][index][rows[copy][index]] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // SLOT SOURCE
  esn_slot_t update_queue[$];
  int idle_queue[$];
  tb_key_t key_queue[$];
  tb_key_t lane_queue[$];  // keys of lane 1 in the dual-lane build
  int lane_percent = 60;
  int update_gap = 1;  // an update slot needs this many other slots after one
  int update_skip = 3;  // one in this many chances to issue an update is passed over
  int init_issued;
  int scrub_row;
  bit last_update;
  int adv_percent = 85;
  int key_percent = 70;
  int update_exits = 0;
  int init_exits = 0;

  // pass and row copy in flight: free columns and the copied row are not compared
  bit pass_busy = 1'b0;
  bit copy_busy = 1'b0;
  int copy_engine;
  int copy_row;

  // STAGE 6 EXPECTATION
  // per lane; an empty lane expects no error and no compare
  bit expect_key;
  bit [NumLanes-1:0] expect_lane;
  bit [NumLanes-1:0] expect_bits_compare;
  bit [NumLanes-1:0] expect_ports_compare;
  logic [NumCols-1:0] expect_mask;
  logic [NumLanes-1:0][NumCols-1:0] expect_bits;
  logic [NumLanes-1:0][NumCols-1:0] expect_ports;
  bit [NumLanes-1:0] expect_bvmem_error;
  bit [NumLanes-1:0] expect_range_error;
  esn_err_rpt_t expect_bvmem_report;
  esn_err_rpt_t expect_range_report;

  // REPORTS DUE
  // A report leaves the units in the cycle after the advance that moves its
  // slot out of stage 6, whether or not that cycle advances.
  esn_err_rpt_t due_bvmem_report = '0;
  esn_err_rpt_t due_range_report = '0;
  esn_slot_kind_e due_kind;
  logic [SlotArgW-1:0] due_arg;

  // REPAIR WRITE EFFECT
  // Set before a rebuild or heal write is queued and applied to the parity
  // model when the write slot reads stage 5.
  bit pending_valid = 1'b0;
  int pending_table;
  int pending_row;
  int pending_part;
  bit [NumCopies-1:0] pending_bad;

  // CHECK COUNTS
  int keys_checked = 0;
  int hits_checked = 0;
  int errors_checked = 0;
  int reports_checked = 0;
  int op_counts[4] = '{0, 0, 0, 0};  // writes, deletes, copy passes, row copies

  // keys of the directed copy case
  int watch_column = -1;
  int watch_hits = 0;
  int watch_errors = 0;

  function automatic tb_key_t random_key();
    tb_key_t key;
    key.eth = rand32();
    key.proto = rand32();
    key.sip_label = rand32();
    key.dip_label = rand32();
    key.small_fields = {rand32(), rand32()};
    key.mac = {rand32(), rand32(), rand32()};
    key.sport = rand32();
    key.dport = rand32();
    return key;
  endfunction

  function automatic logic [L4PortW-1:0] port_near(input logic [L4PortW-1:0] low,
                                                   input logic [L4PortW-1:0] high);
    case (rand_range(
        0, 5
    ))
      0: return low;
      1: return high;
      2: return low - 1;
      3: return high + 1;
      default: return low + L4PortW'(rand32() % (32'(high - low) + 1));
    endcase
  endfunction

  // key that reads the rows of one rule, now and then off by a bit
  function automatic tb_key_t key_for_rule(input tb_rule_t rule);
    tb_key_t key;
    int      flip;
    key = random_key();
    if (!rule.eth_any) key.eth = rule.eth_code;
    if (!rule.proto_any) key.proto = rule.proto_code;
    key.small_fields = (rule.small_value & rule.small_mask) | (key.small_fields & ~rule.small_mask);
    key.mac = (rule.mac_value & rule.mac_mask) | (key.mac & ~rule.mac_mask);
    for (int attempt = 0; attempt < 16; attempt++) begin
      if (rule.sip_cover[key.sip_label]) break;
      key.sip_label = rand32();
    end
    for (int attempt = 0; attempt < 16; attempt++) begin
      if (rule.dip_cover[key.dip_label]) break;
      key.dip_label = rand32();
    end
    key.sport = port_near(rule.sport_lo, rule.sport_hi);
    key.dport = port_near(rule.dport_lo, rule.dport_hi);
    if (rand_range(0, 7) == 0) begin
      flip = rand_range(0, SmallW - 1);
      key.small_fields[flip] ^= 1'b1;
    end
    return key;
  endfunction

  function automatic tb_key_t next_key();
    int column;
    if (key_queue.size() != 0) return key_queue.pop_front();
    column = rand_range(0, NumCols - 1);
    case (rand_range(
        0, 7
    ))
      0, 1: ;
      2: begin
        for (int step = 0; step < NumCols; step++) begin
          if (ghost[(column+step)%NumCols].present)
            return key_for_rule(ghost[(column+step)%NumCols]);
        end
      end
      default: begin
        for (int step = 0; step < NumCols; step++) begin
          if (content[(column+step)%NumCols].present)
            return key_for_rule(content[(column+step)%NumCols]);
        end
      end
    endcase
    return random_key();
  endfunction

  // REPORT CHECK
  task automatic check_reports();
    if (bvmem_report !== due_bvmem_report) begin
      $fatal(1, "stride report %p, expected %p (slot kind %0d arg %0d)", bvmem_report,
             due_bvmem_report, due_kind, due_arg);
    end
    if (range_report !== due_range_report) begin
      $fatal(1, "range report %p, expected %p (slot kind %0d arg %0d)", range_report,
             due_range_report, due_kind, due_arg);
    end
    if (due_bvmem_report.valid || due_range_report.valid) reports_checked++;
    due_bvmem_report = '0;
    due_range_report = '0;
  endtask

  // STAGE 6 CHECK
  task automatic check_stage6();
    esn_slot_t slot;
    slot = intake_slot[StageStrideCheck];

    due_bvmem_report = expect_bvmem_report;
    due_range_report = expect_range_report;
    due_kind = slot.kind;
    due_arg = slot.arg;

    if (slot.kind == SlotKey) begin
      if (!expect_key) $fatal(1, "testbench lost a key");
      for (int lane = 0; lane < NumLanes; lane++) begin
        if ((bvmem_error_s6[lane] !== expect_bvmem_error[lane]) ||
            (range_error_s6[lane] !== expect_range_error[lane])) begin
          $fatal(1, "lane %0d key error %b %b, expected %b %b", lane, bvmem_error_s6[lane],
                 range_error_s6[lane], expect_bvmem_error[lane], expect_range_error[lane]);
        end
        if (!expect_lane[lane]) continue;
        if (expect_bvmem_error[lane] || expect_range_error[lane]) errors_checked++;
        if (expect_bits_compare[lane] &&
            ((bvmem_match_s6[lane] & expect_mask) !== (expect_bits[lane] & expect_mask))) begin
          for (int column = 0; column < NumCols; column++) begin
            if (expect_mask[column] && (bvmem_match_s6[lane][column] !== expect_bits[lane][column])) begin
              $fatal(1, "lane %0d stride match of column %0d is %b, expected %b (cycle %0d)", lane,
                     column, bvmem_match_s6[lane][column], expect_bits[lane][column], cycle_count);
            end
          end
        end
        if (expect_ports_compare[lane] &&
            ((range_match_s6[lane] & expect_mask) !== (expect_ports[lane] & expect_mask))) begin
          for (int column = 0; column < NumCols; column++) begin
            if (expect_mask[column] && (range_match_s6[lane][column] !== expect_ports[lane][column])) begin
              $fatal(1, "lane %0d range match of column %0d is %b, expected %b (cycle %0d)", lane,
                     column, range_match_s6[lane][column], expect_ports[lane][column], cycle_count);
            end
          end
        end
        if (expect_bits_compare[lane] && expect_ports_compare[lane]) begin
          keys_checked++;
          if ((expect_bits[lane] & expect_ports[lane] & expect_mask) != '0) hits_checked++;
        end
      end
      if (watch_column >= 0) begin
        if (expect_bvmem_error[0] || expect_range_error[0]) watch_errors++;
        if (expect_bits_compare[0] && expect_ports_compare[0] && expect_mask[watch_column] &&
            expect_bits[0][watch_column] && expect_ports[0][watch_column]) begin
          watch_hits++;
        end
      end
    end

    if (slot.kind == SlotUpdate) update_exits++;
    if (slot.kind == SlotInit) init_exits++;
  endtask

  // STAGE 5 MODEL
  // Expectations are taken when the slot reads; table writes of the slot
  // update the parity model at the same advance. An update reads every copy
  // and writes a part back bad only where it reads bad in every copy.
  task automatic model_stage5();
    esn_slot_t slot;
    tb_key_t   key;
    int        rows       [NumCopies][NumTables];
    bit        [NumCopies-1:0] copies_read;
    int        step;
    int        row;
    bit        source_lost;
    bit        [MaxParts-1:0] parts;
    slot = intake_slot[StageStrideRead];

    expect_key = 1'b0;
    expect_lane = '0;
    expect_bits_compare = '0;
    expect_ports_compare = '0;
    expect_bvmem_error = '0;
    expect_range_error = '0;
    expect_bvmem_report = '0;
    expect_range_report = '0;

    if ((slot.kind == SlotKey) || (slot.kind == SlotIdle)) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        copies_read[copy] = (slot.kind == SlotIdle) || (copy == 0) || slot.lanes[copy];
        key = key_pipe[copy][StageStrideRead];
        for (int index = 0; index < NumTables; index++) begin
          if (slot.kind == SlotKey) begin
            rows[copy][index] = key_row(index, key);
          end else begin
            rows[copy][index] = table_wide(index) ? int'(slot.arg[8:0]) : int'(slot.arg[7:0]);
          end
        end
      end
      expect_bvmem_report = expected_report(0, NumStrideTables - 1, rows, copies_read);
      expect_range_report = expected_report(NumStrideTables, NumTables - 1, rows, copies_read);
    end

    if (slot.kind == SlotKey) begin
      expect_key  = 1'b1;
      expect_mask = pass_busy ? valid_mask : '1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!copies_read[lane]) continue;
        key = key_pipe[lane][StageStrideRead];
        expect_lane[lane] = 1'b1;
        expect_bvmem_error[lane] = lane_error(0, NumStrideTables - 1, lane, rows);
        expect_range_error[lane] = lane_error(NumStrideTables, NumTables - 1, lane, rows);
        expect_bits_compare[lane] = !expect_bvmem_error[lane];
        expect_ports_compare[lane] = !expect_range_error[lane];
        if (copy_busy && (((copy_engine == 0) && (int'(key.sip_label) == copy_row)) ||
                          ((copy_engine == 1) && (int'(key.dip_label) == copy_row)))) begin
          expect_bits_compare[lane] = 1'b0;
        end
        for (int column = 0; column < NumCols; column++) begin
          expect_bits[lane][column]  = rule_match_bits(content[column], key, column);
          expect_ports[lane][column] = rule_match_ports(content[column], key);
        end
      end
    end

    if (slot.kind == SlotInit) begin
      for (int index = 0; index < NumTables; index++) begin
        set_bad(index, int'(slot.arg[7:0]), '0);
        set_bad(index, 256 + int'(slot.arg[7:0]), '0);
      end
    end

    if ((slot.kind == SlotUpdate) && (slot.uop == UopPass)) begin
      step = int'(slot.arg);
      for (int index = 0; index < NumTables; index++) begin
        row = -1;
        if (table_wide(index) && (step >= 1) && (step <= LastStep)) begin
          row = (((step - 1) % 2) * 256) + ((step - 1) / 2);
        end else if (!table_wide(index) && (step % 2 == 1) && (step < LastStep)) begin
          row = step / 2;
        end
        if (row >= 0) begin
          source_lost = update_pass.mode == PassCopy;
          for (int copy = 0; copy < NumCopies; copy++) begin
            bit source_bad;
            source_bad = 1'b0;
            for (int part = 0; part < table_parts(index); part++) begin
              if (bad_parts[copy][index][row][part] && part_holds(
                      index, part, int'(update_pass.source)
                  )) begin
                source_bad = 1'b1;
              end
            end
            source_lost &= source_bad;
          end
          parts = bad_everywhere(index, row);
          for (int part = 0; part < table_parts(index); part++) begin
            if (parts[part] && !part_touched(index, part, int'(update_pass.column))) begin
              parts[part] = 1'b0;
            end
          end

          // a copy out of a part bad in every copy leaves every part of the target bad
          if (source_lost) begin
            for (int part = 0; part < table_parts(index); part++) begin
              if (part_holds(index, part, int'(update_pass.column))) begin
                parts[part] = 1'b1;
              end
            end
          end
          set_bad(index, row, parts);
        end
      end
    end

    if ((slot.kind == SlotUpdate) && ((slot.uop == UopRepWrite) || (slot.uop == UopHeal)) &&
        slot.arg[0] && pending_valid) begin
      set_bad(pending_table, pending_row, bad_everywhere(pending_table, pending_row));
      for (int copy = 0; copy < NumCopies; copy++) begin
        bad_parts[copy][pending_table][pending_row][pending_part] = pending_bad[copy];
      end
      pending_valid = 1'b0;
    end

    if ((slot.kind == SlotUpdate) && (slot.uop == UopRowRead)) begin
      copy_parts = bad_everywhere(1 + int'(slot.engine), int'(slot.arg[8:0]));
    end
    if ((slot.kind == SlotUpdate) && (slot.uop == UopRowWrite)) begin
      set_bad(1 + int'(slot.engine), int'(slot.arg[8:0]), copy_parts);
    end
  endtask

  // SLOT ISSUE
  int since_update = 0;

  task automatic issue_slot();
    esn_slot_t slot;
    tb_key_t   key        [NumLanes];
    slot = '0;
    slot.parity = !intake_slot[0].parity;
    for (int lane = 0; lane < NumLanes; lane++) key[lane] = random_key();
    if (init_issued < InitRows) begin
      slot.kind = SlotInit;
      slot.arg  = SlotArgW'(init_issued);
      init_issued++;
      last_update = 1'b0;
    end else if ((update_queue.size() != 0) && (since_update >= update_gap) &&
                 (rand_range(0, update_skip) != 0)) begin
      slot = update_queue.pop_front();
      slot.parity = !intake_slot[0].parity;
      last_update = 1'b1;
    end else begin
      last_update = 1'b0;
      if (idle_queue.size() != 0) begin
        slot.kind = SlotIdle;
        slot.arg  = SlotArgW'(idle_queue.pop_front());
      end else if ((key_queue.size() != 0) || (lane_queue.size() != 0) ||
                   (rand_range(0, 99) < key_percent)) begin
        slot.kind = SlotKey;
        key[0] = next_key();
        if (NumLanes > 1) begin
          slot.lanes[0] = 1'b1;
          if (lane_queue.size() != 0) begin
            slot.lanes[1] = 1'b1;
            key[1] = lane_queue.pop_front();
          end else if (rand_range(0, 99) < lane_percent) begin
            slot.lanes[1] = 1'b1;
            key[1] = next_key();
          end
        end
      end else begin
        slot.kind = SlotIdle;
        slot.arg  = SlotArgW'(scrub_row);
        scrub_row = (scrub_row + 1) % NumRows;
      end
    end
    since_update = last_update ? 0 : since_update + 1;
    intake_slot <= {intake_slot[NumStages-2:0], slot};
    for (int lane = 0; lane < NumLanes; lane++) begin
      intake_key_s0[lane] <= to_key(key[lane]);
      for (int stage = NumStages - 1; stage > 0; stage--) begin
        key_pipe[lane][stage] <= key_pipe[lane][stage-1];
      end
      key_pipe[lane][0] <= key[lane];
    end
  endtask

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) $fatal(1, "watchdog expired");
    if (rst_n) begin
      check_reports();
      if (intake_adv) begin
        check_stage6();
        model_stage5();
        issue_slot();
      end
      intake_adv <= rand_range(0, 99) < adv_percent;
    end
  end

  // UPDATE TASKS
  task automatic wait_updates(input int target);
    while (update_exits < target) @(negedge clk);
  endtask

  task automatic run_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_queues_empty();
    while ((idle_queue.size() != 0) || (key_queue.size() != 0) || (lane_queue.size() != 0)) begin
      @(negedge clk);
    end
    run_cycles(40);
  endtask

  task automatic push_pass();
    esn_slot_t slot;
    for (int step = 0; step < NumSteps; step++) begin
      slot = '0;
      slot.kind = SlotUpdate;
      slot.uop = UopPass;
      slot.arg = SlotArgW'(step);
      update_queue.push_back(slot);
    end
  endtask

  function automatic logic [NumLabels-1:0] random_cover();
    logic [NumLabels-1:0] cover_bits;
    for (int word = 0; word < NumLabels / 32; word++) cover_bits[word*32+:32] = rand32();
    return cover_bits;
  endfunction

  function automatic logic [2*L4PortW-1:0] random_port_range(input int kind);
    logic [L4PortW-1:0] low;
    logic [L4PortW-1:0] high;
    logic [7:0] byte_value;
    low  = rand32();
    high = rand32();
    case (kind)
      0: begin
        low  = 16'h00ff;
        high = 16'h0100;
      end
      1: high = low;
      2: begin
        low  = 16'h0000;
        high = 16'hffff;
      end
      3: begin
        byte_value = rand32();
        low[15:8]  = byte_value;
        high[15:8] = byte_value;
      end
      4: begin
        byte_value = 8'(rand_range(0, 254));
        low[15:8]  = byte_value;
        high[15:8] = byte_value + 8'd1;
      end
      5: high = (low > 16'hfe00) ? 16'hffff : low + 16'(rand_range(0, 600));
      default: ;
    endcase
    if (low > high) return {high, low};
    return {low, high};
  endfunction

  function automatic tb_rule_t random_rule(input int column, input int port_kind);
    tb_rule_t rule;
    rule = '0;
    rule.present = 1'b1;
    rule.eth_any = rand_range(0, 2) == 0;
    rule.eth_code = rand32();
    rule.proto_any = rand_range(0, 2) == 0;
    rule.proto_code = rand32();
    rule.small_value = {rand32(), rand32()};
    rule.small_mask = {rand32(), rand32()} & {rand32(), rand32()} & {rand32(), rand32()};
    if ((column < NumMacCols) && (rand_range(0, 1) == 1)) begin
      rule.mac_value = {rand32(), rand32(), rand32()};
      rule.mac_mask = {rand32(), rand32(), rand32()} & {rand32(), rand32(), rand32()} &
          {rand32(), rand32(), rand32()};
    end
    rule.sip_cover = random_cover();
    rule.dip_cover = random_cover();
    {rule.sport_lo, rule.sport_hi} = random_port_range(port_kind);
    {rule.dport_lo, rule.dport_hi} = random_port_range(rand_range(0, 6));
    return rule;
  endfunction

  // pass to completion, then the model takes the new column contents
  task automatic run_pass(input esn_pass_t pass, input logic [NumLabels-1:0] sip,
                          input logic [NumLabels-1:0] dip, input tb_rule_t written);
    int target;
    @(negedge clk);
    update_pass = pass;
    sip_cover = sip;
    dip_cover = dip;
    pass_busy = 1'b1;
    target = update_exits + NumSteps;
    push_pass();
    wait_updates(target);
    @(negedge clk);
    for (int column = 0; column < NumCols; column++) begin
      if (column == int'(pass.column)) begin
        content[column] = written;
      end else if (!valid_mask[column]) begin
        if (content[column].present) ghost[column] = content[column];
        content[column] = '0;
      end
    end
    pass_busy = 1'b0;
  endtask

  function automatic esn_pass_t rule_pass(input int column, input tb_rule_t rule);
    esn_pass_t pass;
    pass = '0;
    pass.mode = PassWrite;
    pass.column = ColW'(column);
    pass.source = ColW'(rand32());
    pass.eth_code = rule.eth_code;
    pass.eth_any = rule.eth_any;
    pass.proto_code = rule.proto_code;
    pass.proto_any = rule.proto_any;
    pass.small_value = rule.small_value;
    pass.small_mask = rule.small_mask;
    pass.mac_value = rule.mac_value;
    pass.mac_mask = rule.mac_mask;
    pass.sport_lo = rule.sport_lo;
    pass.sport_hi = rule.sport_hi;
    pass.dport_lo = rule.dport_lo;
    pass.dport_hi = rule.dport_hi;
    return pass;
  endfunction

  task automatic write_column(input int column, input tb_rule_t rule);
    run_pass(rule_pass(column, rule), rule.sip_cover, rule.dip_cover, rule);
  endtask

  // copy mode ignores every descriptor field but the columns
  task automatic copy_column(input int source, input int column);
    esn_pass_t pass;
    tb_rule_t  copied;
    copied = content[source];
    if (source >= NumMacCols) copied.mac_mask = '0;
    pass = '0;
    pass.mode = PassCopy;
    pass.column = ColW'(column);
    pass.source = ColW'(source);
    pass.eth_code = rand32();
    pass.proto_code = rand32();
    pass.small_value = {rand32(), rand32()};
    pass.small_mask = {rand32(), rand32()};
    pass.mac_mask = {rand32(), rand32(), rand32()};
    pass.sport_lo = rand32();
    pass.sport_hi = rand32();
    pass.dport_lo = rand32();
    pass.dport_hi = rand32();
    run_pass(pass, random_cover(), random_cover(), copied);
  endtask

  task automatic row_copy(input int engine, input int source, input int destination);
    esn_slot_t slot;
    tb_key_t   key;
    int        target;
    @(negedge clk);
    copy_busy = 1'b1;
    copy_engine = engine;
    copy_row = destination;
    target = update_exits + 2;
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = UopRowRead;
    slot.engine = 1'(engine);
    slot.arg = SlotArgW'(source);
    update_queue.push_back(slot);
    slot.uop = UopRowWrite;
    slot.arg = SlotArgW'(destination);
    update_queue.push_back(slot);
    wait_updates(target);
    @(negedge clk);
    for (int column = 0; column < NumCols; column++) begin
      if (engine == 0) begin
        content[column].sip_cover[destination] = content[column].sip_cover[source];
      end else begin
        content[column].dip_cover[destination] = content[column].dip_cover[source];
      end
    end
    copy_busy = 1'b0;

    // keys on the copied row
    for (int count = 0; count < 16; count++) begin
      key = next_key();
      if (engine == 0) key.sip_label = LabelW'(destination);
      else key.dip_label = LabelW'(destination);
      key_queue.push_back(key);
    end
  endtask

  function automatic int free_column(input int low, input int high);
    int column;
    column = rand_range(low, high);
    for (int step = 0; step <= high - low; step++) begin
      if (!valid_mask[low+(column-low+step)%(high-low+1)])
        return low + (column - low + step) % (high - low + 1);
    end
    return -1;
  endfunction

  function automatic int valid_column(input int low, input int high);
    int column;
    column = rand_range(low, high);
    for (int step = 0; step <= high - low; step++) begin
      if (valid_mask[low+(column-low+step)%(high-low+1)])
        return low + (column - low + step) % (high - low + 1);
    end
    return -1;
  endfunction

  // FORCED FLIPS
  // The paths follow the reduced build's wrapper mapping: 256-bit rows sit in
  // one 256x256 macro, 768-bit rows in three, and parity arrays in flops.
  task automatic flip_data(input int table_index, input int row, input int bit_index);
    case (table_index)
      0: begin
        if (row >= 256) begin
          dut_bvmem.gen_full[0].u_stride.gen_bank[1].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256.u_macro.mem[row%256][bit_index] ^= 1'b1;
        end else begin
          dut_bvmem.gen_full[0].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index] ^= 1'b1;
        end
      end
      5:
      dut_bvmem.gen_full[5].u_stride.gen_bank[0].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index] ^= 1'b1;
      19: begin
        if (bit_index < 256) begin
          dut_range.gen_port[0].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index] ^= 1'b1;
        end else if (bit_index < 512) begin
          dut_range.gen_port[0].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[1].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index-256] ^= 1'b1;
        end else begin
          dut_range.gen_port[0].u_high.gen_bank[0].u_data.g_row.u_row.g_tile[2].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index-512] ^= 1'b1;
        end
      end
      default: $fatal(1, "no data flip path for table %0d", table_index);
    endcase
    bad_parts[0][table_index][row][bit_index/128] ^= 1'b1;
  endtask

  task automatic flip_parity(input int table_index, input int row, input int part);
    case (table_index)
      1: begin
        if (row >= 256) begin
          dut_bvmem.gen_full[1].u_stride.gen_bank[1].u_parity.g_flops.u_flops.mem_q[row%256][part] ^= 1'b1;
        end else begin
          dut_bvmem.gen_full[1].u_stride.gen_bank[0].u_parity.g_flops.u_flops.mem_q[row][part] ^= 1'b1;
        end
      end
      17:
      dut_bvmem.gen_mac[9].u_stride.gen_bank[0].u_parity.g_flops.u_flops.mem_q[row][part] ^= 1'b1;
      22: dut_range.gen_port[1].u_low.gen_bank[0].u_parity.g_flops.u_flops.mem_q[row][part] ^= 1'b1;
      default: $fatal(1, "no parity flip path for table %0d", table_index);
    endcase
    bad_parts[0][table_index][row][part] ^= 1'b1;
  endtask

  // idle slots on chosen rows, compared by the stage 6 check
  task automatic scrub_rows(input int rows[$]);
    foreach (rows[index]) idle_queue.push_back(rows[index]);
    wait_queues_empty();
  endtask

  // COPY FROM A BAD PART
  // A rule in part 0 is moved out of a row whose source bit was flipped, and
  // part 0 is then freed and rewritten. Keys on that row must still see the
  // error in the target part, or in part 0 when the target shares it.
  task automatic copy_from_bad_part(input bit same_part);
    tb_rule_t                rule;
    tb_key_t                 probe;
    int                      move_source;
    int                      move_target;
    int                      other;
    int                      code_row;
    int                      high_row;
    bit       [MaxParts-1:0] code_parts;
    bit       [MaxParts-1:0] high_parts;

    for (int index = 0; index < NumCols / 2; index++) valid_mask[index] = 1'b0;
    move_source = rand_range(0, 41);
    rule = random_rule(move_source, 2);
    rule.eth_any = 1'b1;
    rule.proto_any = 1'b0;
    write_column(move_source, rule);
    valid_mask[move_source] = 1'b1;

    // flipped rows must not be bad already
    code_row = -1;
    high_row = -1;
    for (int attempt = 0; attempt < 64; attempt++) begin
      if (code_row < 0) begin
        code_row = int'({EthCodeW'(rand32()), rule.proto_code});
        if (bad_parts[0][0][code_row] != '0) code_row = -1;
      end
      if (high_row < 0) begin
        high_row = rand_range(0, 255);
        if (bad_parts[0][19][high_row] != '0) high_row = -1;
      end
    end
    if ((code_row < 0) || (high_row < 0)) $fatal(1, "scenario: no clean row to flip");

    @(negedge clk);
    flip_data(0, code_row, move_source);
    flip_data(19, high_row, 3 * move_source + rand_range(0, 2));

    // move, commit, then a pass that rewrites part 0
    move_target = same_part ? free_column(0, 41) : free_column(NumCols / 2, NumCols - 1);
    if (move_target < 0) $fatal(1, "scenario: no free target column");
    copy_column(move_source, move_target);
    valid_mask[move_target] = 1'b1;
    valid_mask[move_source] = 1'b0;
    other = free_column(NumCols / 2, NumCols - 1);
    if (other < 0) $fatal(1, "scenario: no free column in the upper half");
    write_column(other, random_rule(other, rand_range(0, 6)));
    valid_mask[other] = 1'b1;

    code_parts = '0;
    high_parts = '0;
    for (int part = 0; part < MaxParts; part++) begin
      code_parts[part] = part_holds(0, part, move_target);
      high_parts[part] = part_holds(19, part, move_target);
    end
    if ((bad_parts[0][0][code_row] != code_parts) || (bad_parts[0][19][high_row] != high_parts)) begin
      $fatal(1, "scenario: flipped rows end with parts %b and %b", bad_parts[0][0][code_row],
             bad_parts[0][19][high_row]);
    end

    // keys on the flipped code row, the flipped high row and neither
    watch_column = move_target;
    watch_hits   = 0;
    watch_errors = 0;
    for (int count = 0; count < 48; count++) begin
      probe = key_for_rule(content[move_target]);
      if (count % 3 == 0) begin
        {probe.eth, probe.proto} = code_row[EthCodeW+ProtoCodeW-1:0];
      end else begin
        probe.eth = code_row[EthCodeW+ProtoCodeW-1-:EthCodeW] ^ EthCodeW'(rand_range(1, 31));
      end
      if (count % 3 == 1) begin
        probe.sport[15:8] = high_row[7:0];
      end else if (probe.sport[15:8] == high_row[7:0]) begin
        probe.sport[15:8] ^= 8'h01;
      end
      key_queue.push_back(probe);
    end
    wait_queues_empty();
    scrub_rows('{code_row, high_row});
    if ((watch_errors < 32) || (watch_hits == 0)) begin
      $fatal(1, "too little was checked after the copy: %0d errors, %0d hits", watch_errors,
             watch_hits);
    end
    $display("tb_esn_bvmem: copy from part 0 to part %0d, %0d key errors, %0d hits",
             move_target / 128, watch_errors, watch_hits);
    watch_column = -1;
  endtask

  // PART REPAIR AND HEAL
  // The code bits a column holds in one row, from the rule as the testbench
  // keeps it and the encodings of the part layout.
  function automatic logic [2:0] column_code(input int table_index, input int row,
                                             input tb_rule_t rule);
    logic [8:0] slice;
    logic [8:0] value;
    logic [8:0] mask;
    logic [L4PortW-1:0] low;
    logic [L4PortW-1:0] high;
    int width;
    case (table_index)
      0: begin
        return 3'((rule.eth_any || (row[8:4] == rule.eth_code)) &&
                  (rule.proto_any || (row[3:0] == rule.proto_code)));
      end
      1: return 3'(rule.sip_cover[row]);
      2: return 3'(rule.dip_cover[row]);
      19, 20, 21, 22: begin
        low  = (table_index < 21) ? rule.sport_lo : rule.dport_lo;
        high = (table_index < 21) ? rule.sport_hi : rule.dport_hi;
        if ((table_index == 20) || (table_index == 22)) begin
          return {1'b0, 8'(row) <= high[7:0], 8'(row) >= low[7:0]};
        end
        if ((8'(row) > low[15:8]) && (8'(row) < high[15:8])) return 3'b111;
        if ((8'(row) == high[15:8]) && (high[15:8] > low[15:8])) return 3'b100;
        if ((8'(row) == low[15:8]) && (low[15:8] < high[15:8])) return 3'b001;
        if ((8'(row) == low[15:8]) && (low[15:8] == high[15:8])) return 3'b010;
        return 3'b000;
      end
      default: begin
        width = 8;
        case (table_index)
          3: begin
            value = rule.small_value[41:33];
            mask  = rule.small_mask[41:33];
            width = 9;
          end
          4: begin
            value = rule.small_value[32:24];
            mask  = rule.small_mask[32:24];
            width = 9;
          end
          5: begin
            value = rule.small_value[23:16];
            mask  = rule.small_mask[23:16];
          end
          6: begin
            value = rule.small_value[15:8];
            mask  = rule.small_mask[15:8];
          end
          7: begin
            value = rule.small_value[7:0];
            mask  = rule.small_mask[7:0];
          end
          16: begin
            value = rule.mac_value[23:16];
            mask  = rule.mac_mask[23:16];
          end
          17: begin
            value = rule.mac_value[15:8];
            mask  = rule.mac_mask[15:8];
          end
          18: begin
            value = rule.mac_value[7:0];
            mask  = rule.mac_mask[7:0];
          end
          default: begin
            value = rule.mac_value[95-9*(table_index-8)-:9];
            mask  = rule.mac_mask[95-9*(table_index-8)-:9];
            width = 9;
          end
        endcase
        slice = 9'(row);
        if (width == 8) begin
          value[8] = 1'b0;
          mask[8]  = 1'b0;
        end
        return 3'(((slice ^ value) & mask) == '0);
      end
    endcase
  endfunction

  // the part a repair rebuilds from the listed columns
  function automatic logic [127:0] rebuilt_part(input int table_index, input int row, input int part,
                                                input bit columns[int]);
    logic [127:0] bits;
    logic [2:0] code;
    int width;
    int column;
    width = table_column_bits(table_index);
    bits = '0;
    for (int index = 0; index < 128; index++) begin
      column = (128 * part + index) / width;
      if (columns.exists(column) && (column < table_columns(table_index))) begin
        code = column_code(table_index, row, content[column]);
        bits[index] = code[(128*part+index)%width];
      end
    end
    return bits;
  endfunction

  task automatic run_update(input esn_uop_e uop, input bit write);
    esn_slot_t slot;
    int        target;
    @(negedge clk);
    slot = '0;
    slot.kind = SlotUpdate;
    slot.uop = uop;
    slot.arg = SlotArgW'(write);
    target = update_exits + 1;
    update_queue.push_back(slot);
    wait_updates(target);
    run_cycles(4);
  endtask

  task automatic open_part(input int table_index, input int part, input int row);
    @(negedge clk);
    repair_target = '{table_id: 6'(table_index), part: ErrPartW'(part), row: ErrRowW'(row)};
    repair_clear = 1'b1;
    @(negedge clk);
    repair_clear = 1'b0;
  endtask

  task automatic supply_column(input int column, input tb_rule_t rule);
    @(negedge clk);
    update_pass = rule_pass(column, rule);
    sip_cover = rule.sip_cover;
    dip_cover = rule.dip_cover;
    run_update(UopRepAcc, 1'b0);
  endtask

  function automatic logic [127:0] accumulator(input int table_index);
    return (table_index >= NumStrideTables) ? dut_range.repair_acc : dut_bvmem.repair_acc;
  endfunction

  function automatic logic repair_ok(input int table_index);
    return (table_index >= NumStrideTables) ? range_repair_ok : bvmem_repair_ok;
  endfunction

  // Rebuilds one part from its valid columns, first with one stale column,
  // which must be refused, then with the right ones, which must write. The
  // stale round needs the flipped bit in another valid column: a stale bit
  // next to a flipped parity bit or freed-column bit, or equal to the flipped
  // bit, is one bit from the stored part and is accepted by design.
  task automatic repair_part(input int table_index, input int part, input int row,
                             input int stale_column, input bit try_stale);
    bit          columns[int];
    tb_rule_t    stale;
    logic [127:0] expected;
    columns.delete();
    for (int column = 0; column < table_columns(table_index); column++) begin
      if (valid_mask[column] && part_holds(table_index, part, column)) columns[column] = 1;
    end
    if (!columns.exists(stale_column)) $fatal(1, "scenario: column %0d not in the part", stale_column);

    // stale spec: another random rule in one column, differing where this row reads it
    if (try_stale) begin
      open_part(table_index, part, row);
      foreach (columns[column]) begin
        stale = content[column];
        if (column == stale_column) begin
          for (int attempt = 0; attempt < 64; attempt++) begin
            stale = random_rule(column, rand_range(0, 6));
            stale.eth_any = 1'b0;
            stale.eth_code = row[8:4];
            stale.proto_any = rand_range(0, 1) == 0;
            if (column_code(table_index, row, stale) != column_code(table_index, row, content[column]))
              break;
          end
          if (column_code(table_index, row, stale) == column_code(table_index, row, content[column]))
            $fatal(1, "scenario: no stale rule found");
        end
        supply_column(column, stale);
      end
      run_update(UopRepWrite, 1'b0);
      if (repair_ok(table_index) !== 1'b0) $fatal(1, "a stale rebuild of table %0d part %0d was accepted",
                                                   table_index, part);
      run_update(UopRepWrite, 1'b1);
      scrub_rows('{row});
    end

    // right specs, supplied in a random order and one of them twice
    open_part(table_index, part, row);
    foreach (columns[column]) supply_column(column, content[column]);
    supply_column(stale_column, content[stale_column]);
    expected = rebuilt_part(table_index, row, part, columns);
    if (accumulator(table_index) !== expected) begin
      $fatal(1, "table %0d part %0d row %0d accumulated %h, expected %h", table_index, part, row,
             accumulator(table_index), expected);
    end
    run_update(UopRepWrite, 1'b0);
    if (repair_ok(table_index) !== 1'b1) $fatal(1, "the rebuild of table %0d part %0d was refused",
                                                 table_index, part);
    @(negedge clk);
    pending_valid = 1'b1;
    pending_table = table_index;
    pending_row = row;
    pending_part = part;
    pending_bad = '0;
    run_update(UopRepWrite, 1'b1);
    if (pending_valid) $fatal(1, "testbench: the write slot was not seen");
    scrub_rows('{row});

    // the repaired part now reads good, so the same rebuild differs in no bit
    open_part(table_index, part, row);
    foreach (columns[column]) supply_column(column, content[column]);
    run_update(UopRepWrite, 1'b0);
    if (repair_ok(table_index) !== 1'b0) begin
      $fatal(1, "a rebuild equal to table %0d part %0d was accepted", table_index, part);
    end
  endtask

  task automatic heal_part(input int table_index, input int part, input int row, input bit heals);
    open_part(table_index, part, row);
    run_update(UopHeal, 1'b0);
    @(negedge clk);
    pending_valid = heals;
    pending_table = table_index;
    pending_row = row;
    pending_part = part;
    pending_bad = '0;
    run_update(UopHeal, 1'b1);
    scrub_rows('{row});
  endtask

  // keys that read one row of the code table
  task automatic keys_on_code_row(input int row);
    tb_key_t probe;
    for (int count = 0; count < 24; count++) begin
      probe = next_key();
      {probe.eth, probe.proto} = row[EthCodeW+ProtoCodeW-1:0];
      key_queue.push_back(probe);
    end
    wait_queues_empty();
  endtask

  task automatic repair_scenarios();
    int row;
    int keep;
    int other_row;
    int free_low;
    int straddle_other;
    int freed;
    int keep_high;

    // free the upper half and let a pass zero it
    for (int index = NumCols / 2; index < NumCols; index++) valid_mask[index] = 1'b0;
    if (!valid_mask[42]) begin
      write_column(42, random_rule(42, 4));
      valid_mask[42] = 1'b1;
    end
    keep = valid_column(0, 41);
    if (keep < 0) $fatal(1, "scenario: no valid column below 42");
    free_low = free_column(0, NumCols / 2 - 1);
    write_column(free_low, random_rule(free_low, 1));
    valid_mask[free_low] = 1'b1;
    straddle_other = valid_column(43, 84);
    if (straddle_other < 0) begin
      straddle_other = free_column(43, 84);
      write_column(straddle_other, random_rule(straddle_other, 5));
      valid_mask[straddle_other] = 1'b1;
    end

    // small stride 2, part 0 with a flipped rule bit; part 1 of the row stays bad
    row = rand_range(0, 255);
    @(negedge clk);
    flip_data(5, row, keep);
    flip_data(5, row, rand_range(NumCols / 2, NumCols - 1));
    scrub_rows('{row});
    repair_part(5, 0, row, free_low, 1'b1);
    if (bad_parts[0][5][row] != 8'b10) $fatal(1, "scenario: small row parts %b", bad_parts[0][5][row]);
    heal_part(5, 1, row, 1'b1);
    if (bad_parts[0][5][row] != '0) $fatal(1, "scenario: small row not healed");

    // high sport part 1, bit 2 of straddling column 42; column 85 straddles
    // into part 2, and the row is picked so that its bits there differ from
    // column 42's bit in part 1
    if (!valid_mask[85]) begin
      write_column(85, random_rule(85, 3));
      valid_mask[85] = 1'b1;
    end
    row = -1;
    for (int attempt = 0; attempt < 256; attempt++) begin
      int candidate;
      logic [2:0] code_42;
      logic [2:0] code_85;
      candidate = rand_range(0, 255);
      code_42 = column_code(19, candidate, content[42]);
      code_85 = column_code(19, candidate, content[85]);
      if ((bad_parts[0][19][candidate] == '0) && (code_42[2] != code_85[1])) row = candidate;
    end
    if (row < 0) $fatal(1, "scenario: no row tells columns 42 and 85 apart");
    @(negedge clk);
    flip_data(19, row, 128);
    scrub_rows('{row});
    repair_part(19, 1, row, straddle_other, 1'b1);
    if (bad_parts[0][19][row] != '0) $fatal(1, "scenario: high range row parts %b", bad_parts[0][19][row]);

    // code table: a free bit of a part with rules heals, a rule bit does not
    row = 256 + rand_range(0, 255);
    other_row = rand_range(0, 255);
    @(negedge clk);
    flip_data(0, row, free_column(0, NumCols / 2 - 1));
    flip_data(0, other_row, keep);
    keys_on_code_row(row);
    heal_part(0, 0, row, 1'b1);
    keys_on_code_row(row);
    heal_part(0, 0, other_row, 1'b0);
    if (bad_parts[0][0][other_row] == '0) $fatal(1, "scenario: a rule bit was healed");
    repair_part(0, 0, other_row, free_low, 1'b1);

    // A column freed since the last pass keeps its bits: a flip there is not
    // healed, and a repair leaves its bits out of the compare. Keys compare
    // valid columns only until the next pass zeroes the freed column.
    freed = valid_column(0, 41);
    if ((freed < 0) || (freed == keep)) freed = free_low;
    row = rand_range(0, 255);
    @(negedge clk);
    pass_busy = 1'b1;
    valid_mask[freed] = 1'b0;
    flip_data(5, row, freed);
    heal_part(5, 0, row, 1'b0);
    if (bad_parts[0][5][row] == '0) $fatal(1, "scenario: a freed column's bit was healed");
    repair_part(5, 0, row, keep, 1'b0);
    column = free_column(0, NumCols / 2 - 1);
    write_column(column, random_rule(column, 2));
    valid_mask[column] = 1'b1;

    // The same in part 1, whose freed bits the stride picks by the repair
    // part. A valid column keeps the heal from zeroing the whole part.
    keep_high = free_column(NumCols / 2, NumCols - 1);
    write_column(keep_high, random_rule(keep_high, 2));
    valid_mask[keep_high] = 1'b1;
    freed = free_column(NumCols / 2, NumCols - 1);
    write_column(freed, random_rule(freed, 3));
    valid_mask[freed] = 1'b1;
    row = rand_range(0, 255);
    @(negedge clk);
    pass_busy = 1'b1;
    valid_mask[freed] = 1'b0;
    flip_data(5, row, freed);
    heal_part(5, 1, row, 1'b0);
    if (bad_parts[0][5][row][1] == 1'b0) $fatal(1, "scenario: a freed column's bit in part 1 was healed");
    repair_part(5, 1, row, keep_high, 1'b0);

    // part 1 is freed again, and the next pass zeroes it
    valid_mask[keep_high] = 1'b0;
    column = free_column(0, NumCols / 2 - 1);
    write_column(column, random_rule(column, 2));
    valid_mask[column] = 1'b1;

    // a parity flip in a part with no rule heals to zeros
    row = rand_range(0, NumLabels - 1);
    @(negedge clk);
    flip_parity(1, row, 1);
    heal_part(1, 1, row, 1'b1);
    $display("tb_esn_bvmem: part repairs and heals done");
  endtask

`ifdef ESN_BUILD_DUAL
  // DUAL-LANE CASES
  // Flips in one copy only, on the reduced build's tiling. Copy 1 sits beside
  // copy 0 in each bank.
  task automatic flip_copy(input int copy, input int table_index, input int row,
                           input int bit_index);
    if (copy == 0) begin
      flip_data(table_index, row, bit_index);
      return;
    end
    case (table_index)
      5:
      dut_bvmem.gen_full[5].u_stride.gen_bank[0].gen_copy[1].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index] ^= 1'b1;
      19: begin
        if (bit_index < 256) begin
          dut_range.gen_port[0].u_high.gen_bank[0].gen_copy[1].u_data.g_row.u_row.g_tile[0].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index] ^= 1'b1;
        end else if (bit_index < 512) begin
          dut_range.gen_port[0].u_high.gen_bank[0].gen_copy[1].u_data.g_row.u_row.g_tile[1].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index-256] ^= 1'b1;
        end else begin
          dut_range.gen_port[0].u_high.gen_bank[0].gen_copy[1].u_data.g_row.u_row.g_tile[2].g_macro.u_tile.g_256x256.u_macro.mem[row][bit_index-512] ^= 1'b1;
        end
      end
      default: $fatal(1, "no copy 1 flip path for table %0d", table_index);
    endcase
    bad_parts[1][table_index][row][bit_index/128] ^= 1'b1;
  endtask

  // heal statuses as the units give them
  esn_heal_sts_t seen_heal_sts;
  int            heal_sts_count = 0;
  int            lane_errors   [NumLanes] = '{default: 0};

  always @(posedge clk) begin
    if (rst_n && bvmem_heal_sts.valid) begin
      seen_heal_sts = bvmem_heal_sts;
      heal_sts_count++;
    end
    if (rst_n && range_heal_sts.valid) begin
      seen_heal_sts = range_heal_sts;
      heal_sts_count++;
    end
    if (rst_n && intake_adv && (intake_slot[StageStrideCheck].kind == SlotKey)) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (expect_bvmem_error[lane] || expect_range_error[lane]) lane_errors[lane]++;
      end
    end
  end

  function automatic bit row_clean(input int table_index, input int row);
    for (int copy = 0; copy < NumCopies; copy++) begin
      if (bad_parts[copy][table_index][row] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int clean_row(input int table_index);
    int row;
    for (int attempt = 0; attempt < 256; attempt++) begin
      row = rand_range(0, 255);
      if (row_clean(table_index, row)) return row;
    end
    $fatal(1, "scenario: no clean row in table %0d", table_index);
    return 0;
  endfunction

  // keys on one row of small stride 2 in the given lane
  task automatic keys_on_small_row(input int lane, input int row, input int count);
    tb_key_t probe;
    for (int index = 0; index < count; index++) begin
      probe = next_key();
      probe.small_fields[23:16] = 8'(row);
      if (lane == 0) key_queue.push_back(probe);
      else lane_queue.push_back(probe);
    end
  endtask

  task automatic heal_copies(input int table_index, input int part, input int row,
                             input bit [NumCopies-1:0] after_bad, input bit healed,
                             input bit unhealed);
    int count;
    open_part(table_index, part, row);
    run_update(UopHeal, 1'b0);
    @(negedge clk);
    pending_valid = 1'b1;
    pending_table = table_index;
    pending_row = row;
    pending_part = part;
    pending_bad = after_bad;
    count = heal_sts_count;
    run_update(UopHeal, 1'b1);
    if ((heal_sts_count != count + 1) || (seen_heal_sts.healed !== healed) ||
        (seen_heal_sts.unhealed !== unhealed)) begin
      $fatal(1, "heal of table %0d part %0d row %0d: %0d statuses, last %p, expected healed %b unhealed %b",
             table_index, part, row, heal_sts_count - count, seen_heal_sts, healed, unhealed);
    end
    scrub_rows('{row});
  endtask

  task automatic dual_scenarios();
    int keep;
    int other;
    int spare;
    int free_bit;
    int row;
    int lane_errors_before[NumLanes];

    // two valid columns in part 0, and a column free of any rule bits
    for (int index = NumCols / 2; index < NumCols; index++) valid_mask[index] = 1'b0;
    keep = free_column(0, 41);
    write_column(keep, random_rule(keep, 3));
    valid_mask[keep] = 1'b1;
    other = free_column(0, 41);
    write_column(other, random_rule(other, 2));
    valid_mask[other] = 1'b1;
    spare = free_column(0, 127);
    write_column(spare, random_rule(spare, 1));
    valid_mask[spare] = 1'b1;
    free_bit = free_column(0, 127);
    if ((keep < 0) || (other < 0) || (spare < 0) || (free_bit < 0)) $fatal(1, "scenario: no columns");

    // A pass reads a row bad in copy 0 only and writes copy 1's part to both.
    // Pass slots come two advances apart with no keys.
    row = clean_row(5);
    @(negedge clk);
    flip_copy(0, 5, row, keep);
    flip_copy(0, 19, row, 3 * keep + 1);
    scrub_rows('{row});
    key_percent = 0;
    update_skip = 100000;
    adv_percent = 100;
    valid_mask[spare] = 1'b0;
    write_column(spare, random_rule(spare, 4));
    valid_mask[spare] = 1'b1;
    key_percent = 70;
    update_skip = 3;
    adv_percent = 85;
    if (!row_clean(5, row) || !row_clean(19, row)) $fatal(1, "scenario: the pass kept a copy 0 flip");
    scrub_rows('{row});
    keys_on_small_row(0, row, 12);
    keys_on_small_row(1, row, 12);
    wait_queues_empty();
    $display("tb_esn_bvmem: pass picked copy 1 for a part bad in copy 0");

    // Lane k's keys are flagged for copy k's flip only.
    row = clean_row(5);
    @(negedge clk);
    flip_copy(1, 5, row, keep);
    lane_errors_before = lane_errors;
    keys_on_small_row(0, row, 12);
    keys_on_small_row(1, row, 12);
    wait_queues_empty();
    if ((lane_errors[1] - lane_errors_before[1] < 12) ||
        (lane_errors[0] != lane_errors_before[0])) begin
      $fatal(1, "scenario: lane errors %0d and %0d on a copy 1 flip", lane_errors[0] -
             lane_errors_before[0], lane_errors[1] - lane_errors_before[1]);
    end
    scrub_rows('{row});

    // Part repair of a part bad in copy 1 only: the stale rebuild is refused,
    // the right one writes both copies.
    repair_part(5, 0, row, other, 1'b1);
    if (!row_clean(5, row)) $fatal(1, "scenario: the repair left a copy bad");
    keys_on_small_row(1, row, 8);
    wait_queues_empty();

    // Heal of a part bad in copy 0 only, in a committed column.
    row = clean_row(5);
    @(negedge clk);
    flip_copy(0, 5, row, keep);
    scrub_rows('{row});
    heal_copies(5, 0, row, '0, 1'b1, 1'b0);

    // Copy 0 flips a committed column, copy 1 a free one of the same part.
    // Copy 1's healed part reads good and is written to both.
    row = clean_row(5);
    @(negedge clk);
    flip_copy(0, 5, row, keep);
    flip_copy(1, 5, row, free_bit);
    scrub_rows('{row});
    heal_copies(5, 0, row, '0, 1'b1, 1'b0);
    keys_on_small_row(0, row, 8);
    keys_on_small_row(1, row, 8);
    wait_queues_empty();

    // Committed columns flipped in both copies: each keeps its own, unhealed.
    row = clean_row(5);
    @(negedge clk);
    flip_copy(0, 5, row, keep);
    flip_copy(1, 5, row, other);
    scrub_rows('{row});
    heal_copies(5, 0, row, '1, 1'b0, 1'b1);

    // range table: a heal of a part bad in copy 1 only
    row = clean_row(19);
    @(negedge clk);
    flip_copy(1, 19, row, 3 * keep + 2);
    scrub_rows('{row});
    heal_copies(19, (3 * keep + 2) / 128, row, '0, 1'b1, 1'b0);
    $display("tb_esn_bvmem: dual-lane copy cases done, lane errors %0d %0d", lane_errors[0],
             lane_errors[1]);
  endtask
`endif

  // TEST
  int      seed;
  int      column;
  int      source;
  int      kind;
  int      rule_ops;
  int      row_code_heal;
  int      row_code_keep;
  int      row_small_keep;
  int      row_range_heal;
  int      row_range_keep;
  int      row_mac;
  int      label_source;
  int      label_copy;
  int      column_keep;
  int      column_free;
  tb_key_t key;

  initial begin
    // without +seed the simulator's own seed picks one
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom & 32'h7fff_ffff);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    void'(rand32());
    $display("tb_esn_bvmem: seed %0d", seed);
`ifndef ESN_BUILD_SMALL
    // the forced flips follow the reduced build's macro tiling
    $display("TEST SKIPPED");
    $finish;
`endif

    rst_n = 1'b0;
    intake_adv = 1'b0;
    intake_slot = '0;
    intake_key_s0 = '0;
    update_pass = '0;
    repair_target = '0;
    repair_clear = 1'b0;
    sip_cover = '0;
    dip_cover = '0;
    valid_mask = '0;
    init_issued = 0;
    scrub_row = 0;
    last_update = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int stage = 0; stage < NumStages; stage++) key_pipe[lane][stage] = '0;
    end
    expect_key = 1'b0;
    expect_bits_compare = '0;
    expect_ports_compare = '0;
    expect_bvmem_error = '0;
    expect_range_error = '0;
    expect_bvmem_report = '0;
    expect_range_report = '0;
    for (int index = 0; index < NumCols; index++) begin
      content[index] = '0;
      ghost[index]   = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // INIT AND EMPTY TABLES
    while (init_exits < InitRows) @(negedge clk);
    for (int row = 0; row < NumRows; row++) idle_queue.push_back(row);
    wait_queues_empty();
    run_cycles(1200);

    // RULES, MOVES, DELETES AND ROW COPIES
    for (rule_ops = 0; rule_ops < NumRuleOps; rule_ops++) begin
      kind = (rule_ops < 6) ? 0 : (rule_ops < 10) ? rule_ops : rand_range(0, 9);
      if (kind <= 5) begin
        column = (rand_range(0, 2) == 0) ? free_column(0, NumMacCols - 1) :
            free_column(0, NumCols - 1);
        write_column(column, random_rule(column, (rule_ops < 3) ? rule_ops : rand_range(0, 6)));
        op_counts[0]++;
        if (rand_range(0, 4) != 0) valid_mask[column] = 1'b1;
      end else if (kind == 6) begin
        column = valid_column(0, NumCols - 1);
        if (column >= 0) valid_mask[column] = 1'b0;
        op_counts[1]++;
      end else if (kind <= 8) begin
        source = valid_column(0, NumCols - 1);
        column =
            free_column((kind == 7) ? 0 : NumMacCols, (kind == 7) ? NumMacCols - 1 : NumCols - 1);
        if (source >= 0) begin
          copy_column(source, column);
          op_counts[2]++;
          valid_mask[column] = 1'b1;
          valid_mask[source] = 1'b0;
        end
      end else begin
        row_copy(rand_range(0, 1), rand_range(0, NumLabels - 1), rand_range(0, NumLabels - 1));
        op_counts[3]++;
      end
      run_cycles(rand_range(50, 400));
    end
    $display("tb_esn_bvmem: %0d writes, %0d deletes, %0d copy passes, %0d row copies",
             op_counts[0], op_counts[1], op_counts[2], op_counts[3]);
    if ((op_counts[2] == 0) || (op_counts[3] == 0)) $fatal(1, "no copy pass or no row copy ran");

`ifdef ESN_BUILD_DUAL
    dual_scenarios();
    run_cycles(2000);
    if ((keys_checked == 0) || (hits_checked == 0) || (errors_checked == 0) || (reports_checked == 0)) begin
      $fatal(1, "too little was checked: %0d keys, %0d hits, %0d errors, %0d reports",
             keys_checked, hits_checked, errors_checked, reports_checked);
    end
    $display("tb_esn_bvmem: %0d keys checked, %0d with hits, %0d key errors, %0d reports",
             keys_checked, hits_checked, errors_checked, reports_checked);
    $display("TEST PASSED");
    $finish;
`endif

    // PARITY
    // Free the upper half so its parts hold no valid column, and keep one
    // valid rule low enough to sit in part 0 of every table.
    for (int index = NumCols / 2; index < NumCols; index++) valid_mask[index] = 1'b0;
    column_keep = free_column(0, 40);
    write_column(column_keep, random_rule(column_keep, 3));
    valid_mask[column_keep] = 1'b1;
    column_free = free_column(0, NumCols / 2 - 1);
    if (column_free < 0) $fatal(1, "no free column in the lower half");

    row_code_heal = 256 + rand_range(0, 255);
    row_code_keep = rand_range(0, 255);
    row_small_keep = rand_range(0, 255);
    row_range_heal = rand_range(0, 255);
    row_range_keep = rand_range(0, 255);
    row_mac = rand_range(0, 255);
    label_source = rand_range(1, NumLabels - 1);
    label_copy = (label_source + rand_range(1, NumLabels - 2)) % NumLabels;

    @(negedge clk);
    flip_data(0, row_code_heal, rand_range(NumCols / 2, NumCols - 1));
    flip_data(0, row_code_keep, column_keep);
    flip_data(5, row_small_keep, column_free);
    flip_data(19, row_range_heal, 3 * (NumCols - 1) - rand_range(0, 30));
    flip_parity(22, row_range_keep, 0);
    flip_parity(17, row_mac, 0);
    flip_parity(1, label_source, 0);

    // flipped rows through keys and scrub
    key = random_key();
    key.eth = row_code_heal[8:4];
    key.proto = row_code_heal[3:0];
    key_queue.push_back(key);
    key = key_for_rule(content[column_keep]);
    key.eth = row_code_keep[8:4];
    key.proto = row_code_keep[3:0];
    key_queue.push_back(key);
    key = key_for_rule(content[column_keep]);
    key.dport[7:0] = row_range_keep[7:0];
    key_queue.push_back(key);
    scrub_rows('{row_code_heal, row_code_keep, row_small_keep, row_range_heal, row_range_keep,
               row_mac, label_source});

    // row copy moves parity verbatim
    row_copy(0, label_source, label_copy);
    if (bad_parts[0][1][label_copy] == '0) $fatal(1, "scenario: copied row is not marked bad");
    scrub_rows('{label_copy, label_source});

    // pass on a low free column, then the upper parts heal and the rest stay bad
    column = free_column(0, NumCols / 2 - 1);
    write_column(column, random_rule(column, rand_range(0, 6)));
    valid_mask[column] = 1'b1;
    if (bad_parts[0][0][row_code_heal] != '0) $fatal(1, "scenario: code row did not heal");
    if (bad_parts[0][19][row_range_heal] != '0) $fatal(1, "scenario: range row did not heal");
    if (bad_parts[0][0][row_code_keep] == '0) $fatal(1, "scenario: code error was lost");
    if (bad_parts[0][5][row_small_keep] == '0) $fatal(1, "scenario: small error was lost");
    if (bad_parts[0][22][row_range_keep] == '0) $fatal(1, "scenario: range error was lost");
    scrub_rows('{row_code_heal, row_code_keep, row_small_keep, row_range_heal, row_range_keep,
               row_mac, label_source, label_copy});

    copy_from_bad_part(1'b0);
    copy_from_bad_part(1'b1);
    repair_scenarios();
    run_cycles(2000);

    if ((keys_checked == 0) || (hits_checked == 0) || (errors_checked == 0) || (reports_checked == 0)) begin
      $fatal(1, "too little was checked: %0d keys, %0d hits, %0d errors, %0d reports",
             keys_checked, hits_checked, errors_checked, reports_checked);
    end
    $display("tb_esn_bvmem: %0d keys checked, %0d with hits, %0d key errors, %0d reports",
             keys_checked, hits_checked, errors_checked, reports_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
