// AXI4-Lite register file, command and status queues, interrupt.
module esn_host
  import esn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // AXI4-LITE SLAVE
    input  logic                             s_axi_awvalid,
    output logic                             s_axi_awready,
    input  logic          [    AxiAddrW-1:0] s_axi_awaddr,
    input  logic          [             2:0] s_axi_awprot,
    input  logic                             s_axi_wvalid,
    output logic                             s_axi_wready,
    input  logic          [    AxiDataW-1:0] s_axi_wdata,
    input  logic          [  AxiDataW/8-1:0] s_axi_wstrb,
    output logic                             s_axi_bvalid,
    input  logic                             s_axi_bready,
    output logic          [             1:0] s_axi_bresp,
    input  logic                             s_axi_arvalid,
    output logic                             s_axi_arready,
    input  logic          [    AxiAddrW-1:0] s_axi_araddr,
    input  logic          [             2:0] s_axi_arprot,
    output logic                             s_axi_rvalid,
    input  logic                             s_axi_rready,
    output logic          [    AxiDataW-1:0] s_axi_rdata,
    output logic          [             1:0] s_axi_rresp,
    output logic                             irq,
    // BLOCK SIDE
    input  logic                             intake_init_done,
    output logic          [     ActionW-1:0] host_default_action,
    output esn_cmd_t                         host_update_cmd,
    output logic                             host_update_cmd_valid,
    input  logic                             update_host_cmd_ready,
    input  esn_sts_t                         update_host_sts,
    input  logic                             update_host_sts_valid,
    output logic                             host_update_sts_ready,
    input  logic                             update_host_busy,
    input  esn_err_rpt_t                     scrub_host_log_head,
    output logic                             host_scrub_log_pop,
    input  logic          [LogOverflowW-1:0] scrub_host_overflow,
    output logic                             host_scrub_overflow_clear,
    input  logic                             scrub_host_logged,
    input  logic                             scrub_host_log_healed,
    output logic          [        ColW-1:0] host_resolve_column,
    input  esn_col_info_t                    resolve_host_column_info
);

  // REGISTER MAP
  localparam int unsigned WordW = AxiAddrW - 2;
  localparam int unsigned StrbW = AxiDataW / 8;
  localparam logic [WordW-1:0] WordId = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] WordVersion = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] WordCaps = WordW'('h008 >> 2);
  localparam logic [WordW-1:0] WordBuild = WordW'('h00C >> 2);
  localparam logic [WordW-1:0] WordStatus = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] WordIrqStatus = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] WordIrqEnable = WordW'('h018 >> 2);
  localparam logic [WordW-1:0] WordDefaultAction = WordW'('h01C >> 2);
  localparam logic [WordW-1:0] WordCmdDequeued = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] WordCmdOp = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] WordCmdPush = WordW'('h04C >> 2);
  localparam logic [WordW-1:0] WordStsInfo = WordW'('h100 >> 2);
  localparam logic [WordW-1:0] WordStsSeq = WordW'('h104 >> 2);
  localparam logic [WordW-1:0] WordStsPacketsLo = WordW'('h108 >> 2);
  localparam logic [WordW-1:0] WordStsPacketsHi = WordW'('h10C >> 2);
  localparam logic [WordW-1:0] WordStsBytesLo = WordW'('h110 >> 2);
  localparam logic [WordW-1:0] WordStsBytesHi = WordW'('h114 >> 2);
  localparam logic [WordW-1:0] WordStsPop = WordW'('h118 >> 2);
  localparam logic [WordW-1:0] WordStsColumn = WordW'('h11C >> 2);
  localparam logic [WordW-1:0] WordErrInfo = WordW'('h120 >> 2);
  localparam logic [WordW-1:0] WordErrPop = WordW'('h124 >> 2);
  localparam logic [WordW-1:0] WordErrOverflow = WordW'('h128 >> 2);
  localparam logic [WordW-1:0] WordStsPasses = WordW'('h12C >> 2);
  localparam logic [WordW-1:0] WordColumnSelect = WordW'('h130 >> 2);
  localparam logic [WordW-1:0] WordColumnInfo = WordW'('h134 >> 2);

  localparam logic [AxiDataW-1:0] IdValue = 32'h4553_4E41;
  localparam logic [AxiDataW-1:0] VersionValue = 32'h0001_0003;
  localparam logic [AxiDataW-1:0] CapsValue = {
    8'(NumMacCols / BlockCols), 8'(NumGroups), 16'(NumRules)
  };
  localparam logic [AxiDataW-1:0] BuildValue = AxiDataW'(NumLanes);

  // STAGING WORDS
  // CMD_OP to CMD_TARGET sit in one array indexed from CMD_OP. The CMD_PUSH
  // word is in the array too, with no writable bit.
  localparam int unsigned NumStageWords = 38;
  localparam int unsigned StageIndexW = $clog2(NumStageWords);
  localparam int unsigned StagePriority = 1;
  localparam int unsigned StageAction = 2;
  localparam int unsigned StagePush = 3;
  localparam int unsigned StagePolicy = 4;
  localparam int unsigned StageKeyType = 5;
  localparam int unsigned StageInPort = 6;
  localparam int unsigned StageVlan = 7;
  localparam int unsigned StagePcpDscp = 8;
  localparam int unsigned StageEthertype = 9;
  localparam int unsigned StageProto = 10;
  localparam int unsigned StageSport = 11;
  localparam int unsigned StageDport = 12;
  localparam int unsigned StageDmac = 13;  // value lo, hi, mask lo, hi
  localparam int unsigned StageSmac = 17;
  localparam int unsigned StageSipValue = 21;  // bits 31:0 first
  localparam int unsigned StageSipMask = 25;
  localparam int unsigned StageDipValue = 29;
  localparam int unsigned StageDipMask = 33;
  localparam int unsigned StageTarget = 37;  // CMD_TARGET

  localparam int unsigned NumIrqBits = 4;
  localparam int unsigned IrqStsPosted = 0;
  localparam int unsigned IrqErrLogged = 1;
  localparam int unsigned IrqCmdDropped = 2;
  localparam int unsigned IrqLogOverflow = 3;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  localparam int unsigned CmdLevelW = $clog2(CmdQueueDepth + 1);
  localparam int unsigned StsLevelW = $clog2(StsQueueDepth + 1);
  localparam int unsigned CmdW = $bits(esn_cmd_t);
  localparam int unsigned StsW = $bits(esn_sts_t);

  function automatic logic [AxiDataW-1:0] stage_mask(input int unsigned index);
    case (index)
      0: return 32'h03FF_010F;
      StagePriority: return 32'h0000_FFFF;
      StagePush: return 32'h0000_0000;
      StagePolicy: return 32'h000F_000F;
      StageKeyType: return 32'h0001_0001;
      StageVlan: return 32'h0FFF_0FFF;
      StagePcpDscp: return 32'h3F3F_0077;
      StageTarget: return 32'h3F1F_0FFF;
      StageProto: return 32'h0000_FFFF;
      StageDmac + 1, StageDmac + 3, StageSmac + 1, StageSmac + 3: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // WRITE CHANNELS
  logic                aw_held_q;
  logic [   WordW-1:0] aw_word_q;
  logic                w_held_q;
  logic [AxiDataW-1:0] w_data_q;
  logic [   StrbW-1:0] w_strb_q;
  logic                awready_q;
  logic                wready_q;
  logic                bvalid_q;
  logic [         1:0] bresp_q;
  logic                aw_take;
  logic                w_take;
  logic                aw_held_d;
  logic                w_held_d;
  logic                bvalid_d;
  logic                write_do;
  logic                write_mapped;
  logic                write_any;
  logic [AxiDataW-1:0] write_bytes;

  assign aw_take = s_axi_awvalid && awready_q;
  assign w_take = s_axi_wvalid && wready_q;
  assign write_do = aw_held_q && w_held_q;
  assign aw_held_d = aw_take || (aw_held_q && !write_do);
  assign w_held_d = w_take || (w_held_q && !write_do);
  assign bvalid_d = write_do || (bvalid_q && !s_axi_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
    end else begin
      aw_held_q <= aw_held_d;
      w_held_q  <= w_held_d;
      awready_q <= !aw_held_d && !bvalid_d;
      wready_q  <= !w_held_d && !bvalid_d;
      bvalid_q  <= bvalid_d;
      if (write_do) begin
        bresp_q <= write_mapped ? RespOkay : RespSlverr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_word_q <= s_axi_awaddr[AxiAddrW-1:2];
    end
    if (w_take) begin
      w_data_q <= s_axi_wdata;
      w_strb_q <= s_axi_wstrb;
    end
  end

  // byte lanes of the write
  always_comb begin
    for (int lane = 0; lane < StrbW; lane++) begin
      write_bytes[lane*8+:8] = {8{w_strb_q[lane]}};
    end
  end

  assign write_any = write_do && (w_strb_q != '0);

  // WRITE DECODE
  logic                   stage_hit;
  logic [      WordW-1:0] stage_offset;
  logic [StageIndexW-1:0] stage_index;
  logic                   write_stage;
  logic                   write_irq_status;
  logic                   write_irq_enable;
  logic                   write_default_action;
  logic                   write_column_select;
  logic                   cmd_push_req;
  logic                   sts_pop_req;

  assign stage_offset = aw_word_q - WordCmdOp;
  assign stage_index = stage_offset[StageIndexW-1:0];
  assign stage_hit = (aw_word_q >= WordCmdOp) && (stage_offset < WordW'(NumStageWords));

  always_comb begin
    case (aw_word_q)
      WordId, WordVersion, WordCaps, WordBuild, WordStatus, WordIrqStatus, WordIrqEnable,
      WordDefaultAction, WordCmdDequeued, WordStsInfo, WordStsSeq, WordStsPacketsLo, WordStsPacketsHi,
      WordStsBytesLo, WordStsBytesHi, WordStsPop, WordStsColumn, WordErrInfo, WordErrPop,
      WordErrOverflow, WordStsPasses, WordColumnSelect, WordColumnInfo:
      write_mapped = 1'b1;
      default: write_mapped = stage_hit;
    endcase
  end

  assign write_stage = write_do && stage_hit;
  assign write_irq_status = write_do && (aw_word_q == WordIrqStatus);
  assign write_irq_enable = write_do && (aw_word_q == WordIrqEnable);
  assign write_default_action = write_do && (aw_word_q == WordDefaultAction);
  assign write_column_select = write_do && (aw_word_q == WordColumnSelect);
  assign cmd_push_req = write_any && (aw_word_q == WordCmdPush);
  assign sts_pop_req = write_any && (aw_word_q == WordStsPop);
  assign host_scrub_log_pop = write_any && (aw_word_q == WordErrPop);
  assign host_scrub_overflow_clear = write_do && (aw_word_q == WordErrOverflow) && w_strb_q[0] &&
      w_data_q[0];

  // RW REGISTERS
  logic [AxiDataW-1:0] stage_q[NumStageWords];
  logic [NumIrqBits-1:0] irq_enable_q;
  logic [ActionW-1:0] default_action_q;
  logic [ColW-1:0] column_select_q;
  logic [ColW-1:0] column_select_next;

  assign column_select_next = write_column_select ? ((column_select_q & ~write_bytes[ColW-1:0]) |
      (w_data_q[ColW-1:0] & write_bytes[ColW-1:0])) : column_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NumStageWords; index++) begin
        stage_q[index] <= '0;
      end
      irq_enable_q <= '0;
      default_action_q <= '0;
      column_select_q <= '0;
    end else begin
      for (int index = 0; index < NumStageWords; index++) begin
        if (write_stage && (stage_index == StageIndexW'(index))) begin
          stage_q[index] <= ((stage_q[index] & ~write_bytes) | (w_data_q & write_bytes)) &
              stage_mask(index);
        end
      end
      if (write_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~write_bytes[NumIrqBits-1:0]) |
            (w_data_q[NumIrqBits-1:0] & write_bytes[NumIrqBits-1:0]);
      end
      if (write_default_action) begin
        default_action_q <= (default_action_q & ~write_bytes) | (w_data_q & write_bytes);
      end
      if (write_column_select) begin
        column_select_q <= column_select_next;
      end
    end
  end

  assign host_default_action = default_action_q;
  // The resolve unit registers the column info, so it is sent the column
  // that COLUMN_SELECT holds from the next cycle.
  assign host_resolve_column = column_select_next;

  // COMMAND ASSEMBLY
  esn_cmd_t staged_cmd;
  logic [SeqW-1:0] cmd_seq_q;

  always_comb begin
    staged_cmd = '0;
    staged_cmd.seq = cmd_seq_q;
    staged_cmd.opcode = stage_q[0][3:0];
    staged_cmd.clear = stage_q[0][8];
    staged_cmd.rule = stage_q[0][25:16];
    staged_cmd.prio = stage_q[StagePriority][PrioW-1:0];
    staged_cmd.action = stage_q[StageAction];
    staged_cmd.spec.policy_value = stage_q[StagePolicy][3:0];
    staged_cmd.spec.policy_mask = stage_q[StagePolicy][19:16];
    staged_cmd.spec.key_type_value = stage_q[StageKeyType][0];
    staged_cmd.spec.key_type_mask = stage_q[StageKeyType][16];
    staged_cmd.spec.in_port_value = stage_q[StageInPort][15:0];
    staged_cmd.spec.in_port_mask = stage_q[StageInPort][31:16];
    staged_cmd.spec.dmac_value = {stage_q[StageDmac+1][15:0], stage_q[StageDmac]};
    staged_cmd.spec.dmac_mask = {stage_q[StageDmac+3][15:0], stage_q[StageDmac+2]};
    staged_cmd.spec.smac_value = {stage_q[StageSmac+1][15:0], stage_q[StageSmac]};
    staged_cmd.spec.smac_mask = {stage_q[StageSmac+3][15:0], stage_q[StageSmac+2]};
    staged_cmd.spec.ethertype_value = stage_q[StageEthertype][15:0];
    staged_cmd.spec.ethertype_mask = stage_q[StageEthertype][31:16];
    staged_cmd.spec.vlan_value = stage_q[StageVlan][11:0];
    staged_cmd.spec.vlan_mask = stage_q[StageVlan][27:16];
    staged_cmd.spec.pcp_value = stage_q[StagePcpDscp][2:0];
    staged_cmd.spec.pcp_mask = stage_q[StagePcpDscp][6:4];
    staged_cmd.spec.sip_value = {
      stage_q[StageSipValue+3],
      stage_q[StageSipValue+2],
      stage_q[StageSipValue+1],
      stage_q[StageSipValue]
    };
    staged_cmd.spec.sip_mask = {
      stage_q[StageSipMask+3],
      stage_q[StageSipMask+2],
      stage_q[StageSipMask+1],
      stage_q[StageSipMask]
    };
    staged_cmd.spec.dip_value = {
      stage_q[StageDipValue+3],
      stage_q[StageDipValue+2],
      stage_q[StageDipValue+1],
      stage_q[StageDipValue]
    };
    staged_cmd.spec.dip_mask = {
      stage_q[StageDipMask+3],
      stage_q[StageDipMask+2],
      stage_q[StageDipMask+1],
      stage_q[StageDipMask]
    };
    staged_cmd.spec.proto_value = stage_q[StageProto][7:0];
    staged_cmd.spec.proto_mask = stage_q[StageProto][15:8];
    staged_cmd.spec.dscp_value = stage_q[StagePcpDscp][21:16];
    staged_cmd.spec.dscp_mask = stage_q[StagePcpDscp][29:24];
    staged_cmd.spec.sport_lo = stage_q[StageSport][15:0];
    staged_cmd.spec.sport_hi = stage_q[StageSport][31:16];
    staged_cmd.spec.dport_lo = stage_q[StageDport][15:0];
    staged_cmd.spec.dport_hi = stage_q[StageDport][31:16];
    staged_cmd.target.table_id = stage_q[StageTarget][29:24];
    staged_cmd.target.part = stage_q[StageTarget][20:16];
    staged_cmd.target.row = stage_q[StageTarget][11:0];
  end

  // COMMAND QUEUE
  logic                 cmd_push;
  logic                 cmd_full;
  logic                 cmd_pop;
  logic [     CmdW-1:0] cmd_head;
  logic                 cmd_head_valid;
  logic [CmdLevelW-1:0] cmd_level;

  assign cmd_push = cmd_push_req && !cmd_full;
  assign cmd_pop  = cmd_head_valid && update_host_cmd_ready;

  esn_fifo #(
      .Depth(CmdQueueDepth),
      .Width(CmdW)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (cmd_push),
      .push_data (staged_cmd),
      .pop       (cmd_pop),
      .head_data (cmd_head),
      .head_valid(cmd_head_valid),
      .full      (cmd_full),
      .level     (cmd_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_seq_q <= '0;
    end else if (cmd_push) begin
      cmd_seq_q <= cmd_seq_q + 1'b1;
    end
  end

  // DEQUEUE COUNT
  // Counts on the edge that takes the command from the queue, so it is the
  // sequence number of the next command to be dequeued.
  logic [SeqW-1:0] cmd_dequeued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_dequeued_q <= '0;
    end else if (cmd_pop) begin
      cmd_dequeued_q <= cmd_dequeued_q + 1'b1;
    end
  end

  // Unwritten queue entries are undefined, so the head is forced to zero while empty.
  assign host_update_cmd = cmd_head_valid ? esn_cmd_t'(cmd_head) : '0;
  assign host_update_cmd_valid = cmd_head_valid;

  // STATUS QUEUE
  // A status is registered on its way in and pushed in the next cycle, so the
  // engine's status logic and the queue's write enables, which fan out to
  // every entry bit, do not share a cycle. The ready counts the registered
  // status, which always finds room when it is pushed.
  logic                     sts_in_valid_q;
  esn_sts_t                 sts_in_q;
  logic                     sts_push;
  logic                     sts_full;
  logic                     sts_pop;
  logic     [     StsW-1:0] sts_head_data;
  logic                     sts_head_valid;
  logic     [StsLevelW-1:0] sts_level;
  esn_sts_t                 sts_head;

  assign host_update_sts_ready = (sts_level + StsLevelW'(sts_in_valid_q)) !=
      StsLevelW'(StsQueueDepth);
  assign sts_push = sts_in_valid_q && !sts_full;
  assign sts_pop = sts_pop_req && sts_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_in_valid_q <= 1'b0;
    end else begin
      sts_in_valid_q <= update_host_sts_valid && host_update_sts_ready;
    end
  end

  always_ff @(posedge clk) begin
    sts_in_q <= update_host_sts;
  end

  esn_fifo #(
      .Depth(StsQueueDepth),
      .Width(StsW)
  ) u_sts_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (sts_push),
      .push_data (sts_in_q),
      .pop       (sts_pop),
      .head_data (sts_head_data),
      .head_valid(sts_head_valid),
      .full      (sts_full),
      .level     (sts_level)
  );

  assign sts_head = sts_head_valid ? esn_sts_t'(sts_head_data) : '0;

  // INTERRUPT
  logic [NumIrqBits-1:0] irq_status_q;
  logic [NumIrqBits-1:0] irq_set;
  logic [NumIrqBits-1:0] irq_clear;
  logic [LogOverflowW-1:0] overflow_seen_q;
  logic irq_q;

  // Only a move to a nonzero value is a new drop. The seen count is zeroed by
  // a clear, because the scrubber loads the drops of the clear's cycle in place
  // of the old count, and these can equal it.
  always_comb begin
    irq_set = '0;
    irq_set[IrqStsPosted] = sts_push;
    irq_set[IrqErrLogged] = scrub_host_logged;
    irq_set[IrqCmdDropped] = cmd_push_req && cmd_full;
    irq_set[IrqLogOverflow] = (scrub_host_overflow != overflow_seen_q) &&
        (scrub_host_overflow != '0);
  end

  assign irq_clear = write_irq_status ? (w_data_q[NumIrqBits-1:0] & write_bytes[NumIrqBits-1:0]) :
      '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      overflow_seen_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      overflow_seen_q <= host_scrub_overflow_clear ? '0 : scrub_host_overflow;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // READ CHANNEL
  // The read address is registered while ARVALID waits, and ARREADY rises in
  // the next cycle, so the port's input delay does not reach the read decode.
  // The address is held stable until the handshake, and the data still comes
  // from the registers of the cycle that accepts the read.
  logic                   arready_q;
  logic                   rvalid_q;
  logic [   AxiDataW-1:0] rdata_q;
  logic [            1:0] rresp_q;
  logic [      WordW-1:0] ar_word_q;
  logic                   ar_take;
  logic                   ar_wait;
  logic                   rvalid_d;
  logic [      WordW-1:0] read_stage_offset;
  logic [StageIndexW-1:0] read_stage_index;
  logic                   read_mapped;
  logic [   AxiDataW-1:0] read_data;
  logic [   AxiDataW-1:0] status_word;

  assign ar_take = s_axi_arvalid && arready_q;
  assign rvalid_d = ar_take || (rvalid_q && !s_axi_rready);
  assign ar_wait = s_axi_arvalid && !ar_take && !rvalid_d;
  assign read_stage_offset = ar_word_q - WordCmdOp;
  assign read_stage_index = read_stage_offset[StageIndexW-1:0];

  always_comb begin
    status_word = '0;
    status_word[0] = intake_init_done;
    status_word[1] = update_host_busy;
    status_word[2] = cmd_full;
    status_word[3] = sts_head_valid;
    status_word[4] = scrub_host_log_head.valid;
    status_word[11:8] = 4'(cmd_level);
    status_word[15:12] = 4'(sts_level);
  end

  always_comb begin
    read_mapped = 1'b1;
    read_data   = '0;
    case (ar_word_q)
      WordId: read_data = IdValue;
      WordVersion: read_data = VersionValue;
      WordCaps: read_data = CapsValue;
      WordBuild: read_data = BuildValue;
      WordStatus: read_data = status_word;
      WordIrqStatus: read_data = AxiDataW'(irq_status_q);
      WordIrqEnable: read_data = AxiDataW'(irq_enable_q);
      WordDefaultAction: read_data = default_action_q;
      WordCmdDequeued: read_data = AxiDataW'(cmd_dequeued_q);
      WordStsInfo: begin
        read_data[31] = sts_head_valid;
        read_data[19:16] = sts_head.opcode;
        read_data[7:0] = sts_head.code;
      end
      WordStsSeq: begin
        read_data[15:0]  = sts_head.seq;
        read_data[25:16] = sts_head.rule;
      end
      WordStsPacketsLo: read_data = sts_head.packets[31:0];
      WordStsPacketsHi: read_data[3:0] = sts_head.packets[35:32];
      WordStsBytesLo: read_data = sts_head.bytes[31:0];
      WordStsBytesHi: read_data[15:0] = sts_head.bytes[47:32];
      WordStsPop: read_data = '0;
      WordStsColumn: begin
        read_data[31]  = sts_head.owed_valid;
        read_data[9:0] = sts_head.owed_column;
      end
      WordErrInfo: begin
        if (scrub_host_log_head.valid) begin
          read_data[31] = 1'b1;
          read_data[30] = scrub_host_log_healed;
          read_data[29:24] = scrub_host_log_head.table_id;
          read_data[21] = scrub_host_log_head.copy;
          read_data[20:16] = scrub_host_log_head.part;
          read_data[11:0] = scrub_host_log_head.row;
        end
      end
      WordErrPop: read_data = '0;
      WordErrOverflow: read_data = AxiDataW'(scrub_host_overflow);
      WordStsPasses: begin
        read_data[16]   = sts_head.evicted;
        read_data[15:0] = 16'(sts_head.passes);
      end
      WordColumnSelect: read_data = AxiDataW'(column_select_q);
      WordColumnInfo: begin
        read_data[31] = resolve_host_column_info.valid;
        read_data[25:16] = resolve_host_column_info.rule;
        read_data[15:0] = resolve_host_column_info.prio;
      end
      // staging words under one-hot selects
      default: begin
        read_mapped = (ar_word_q >= WordCmdOp) && (read_stage_offset < WordW'(NumStageWords));
        for (int index = 0; index < NumStageWords; index++) begin
          read_data = read_data | (stage_q[index] & {AxiDataW{read_mapped &&
              (read_stage_index == StageIndexW'(index))}});
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RespOkay;
    end else begin
      arready_q <= ar_wait;
      rvalid_q  <= rvalid_d;
      if (ar_take) begin
        rdata_q <= read_data;
        rresp_q <= read_mapped ? RespOkay : RespSlverr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_wait) begin
      ar_word_q <= s_axi_araddr[AxiAddrW-1:2];
    end
  end

  // OUTPUTS
  assign s_axi_awready = awready_q;
  assign s_axi_wready  = wready_q;
  assign s_axi_bvalid  = bvalid_q;
  assign s_axi_bresp   = bresp_q;
  assign s_axi_arready = arready_q;
  assign s_axi_rvalid  = rvalid_q;
  assign s_axi_rdata   = rdata_q;
  assign s_axi_rresp   = rresp_q;

  // prot and the byte offset are ignored
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awprot, s_axi_arprot, s_axi_awaddr[1:0], s_axi_araddr[1:0]};

endmodule
