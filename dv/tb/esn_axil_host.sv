`timescale 1ns / 1ps

module esn_axil_host
  import esn_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  output logic                  awvalid,
  input  logic                  awready,
  output logic [AxiAddrW-1:0]   awaddr,
  output logic [2:0]            awprot,
  output logic                  wvalid,
  input  logic                  wready,
  output logic [AxiDataW-1:0]   wdata,
  output logic [AxiDataW/8-1:0] wstrb,
  input  logic                  bvalid,
  output logic                  bready,
  input  logic [1:0]            bresp,
  output logic                  arvalid,
  input  logic                  arready,
  output logic [AxiAddrW-1:0]   araddr,
  output logic [2:0]            arprot,
  input  logic                  rvalid,
  output logic                  rready,
  input  logic [AxiDataW-1:0]   rdata,
  input  logic [1:0]            rresp
);

  // Tasks are called out of line and use the module state.
  // verilator lint_off IMPURE

  // REGISTER OFFSETS
  localparam logic [11:0] RegCmdOp = 12'h040;
  localparam logic [11:0] RegCmdPriority = 12'h044;
  localparam logic [11:0] RegCmdAction = 12'h048;
  localparam logic [11:0] RegCmdPush = 12'h04C;
  localparam logic [11:0] RegSpecFirst = 12'h050;
  localparam int unsigned NumSpecRegs = 33;  // 0x050 to 0x0D0
  localparam logic [11:0] RegStsInfo = 12'h100;
  localparam logic [11:0] RegStsSeq = 12'h104;
  localparam logic [11:0] RegStsPacketsLo = 12'h108;
  localparam logic [11:0] RegStsPacketsHi = 12'h10C;
  localparam logic [11:0] RegStsBytesLo = 12'h110;
  localparam logic [11:0] RegStsBytesHi = 12'h114;
  localparam logic [11:0] RegStsPop = 12'h118;

  int unsigned max_delay;  // random delay per channel, 0 for none
  bit          abort;  // ends a transaction waiting on a response, used around resets
  int unsigned bad_responses;
  longint unsigned cycle;

  // TRANSFER QUEUES
  // One write and one read may be in progress at once. Each direction has
  // one server process that takes its callers in the order they asked, so
  // every handshake is compiled once rather than at each call.
  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } write_request_t;

  typedef struct {
    logic [31:0]     data;
    logic [1:0]      resp;
    longint unsigned ar_cycle;
  } read_answer_t;

  write_request_t write_queue[$];
  logic [1:0]     write_answers[int unsigned];
  int unsigned    write_ticket;
  int unsigned    write_served;
  event           write_asked;
  event           write_done;

  logic [11:0]    read_queue[$];
  read_answer_t   read_answers[int unsigned];
  int unsigned    read_ticket;
  int unsigned    read_served;
  event           read_asked;
  event           read_done;

  // staged command shadow, so unchanged registers are not written again
  logic [AxiDataW-1:0] staged[64];
  bit                  staged_known[64];

  initial begin
    awvalid = 1'b0;
    awaddr = '0;
    awprot = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    arprot = '0;
    rready = 1'b0;
    max_delay = 0;
    abort = 0;
    cycle = 0;
    write_ticket = 0;
    write_served = 0;
    read_ticket = 0;
    read_served = 0;
    bad_responses = 0;
    forget_staging();
  end

  function automatic void forget_staging();
    /* verilator no_inline_task */
    foreach (staged_known[i]) staged_known[i] = 0;
  endfunction

  function automatic int unsigned delay();
    /* verilator no_inline_task */
    return (max_delay == 0) ? 0 : $urandom_range(max_delay, 0);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // WRITE SERVER
  // AW and W start after their own random delays, so either may lead.
  initial begin
    write_request_t request;
    int unsigned aw_delay, w_delay, b_delay;
    forever begin
      if (write_queue.size() == 0) @(write_asked);
      request = write_queue.pop_front();
      aw_delay = delay();
      w_delay = delay();
      b_delay = delay();
      fork
        begin
          repeat (aw_delay) @(posedge clk);
          awvalid <= 1'b1;
          awaddr <= request.addr;
          do @(posedge clk); while (!awready && !abort);
          awvalid <= 1'b0;
        end
        begin
          repeat (w_delay) @(posedge clk);
          wvalid <= 1'b1;
          wdata <= request.data;
          wstrb <= request.strb;
          do @(posedge clk); while (!wready && !abort);
          wvalid <= 1'b0;
        end
      join
      repeat (b_delay) @(posedge clk);
      bready <= 1'b1;
      do @(posedge clk); while (!bvalid && !abort);
      write_answers[write_served] = abort ? 2'b11 : bresp;
      bready <= 1'b0;
      write_served++;
      ->write_done;
    end
  end

  // READ SERVER
  // ar_cycle is the edge of the AR handshake, counted from time zero like
  // the cycle count of the testbench.
  initial begin
    read_answer_t answer;
    logic [11:0]  addr;
    int unsigned  ar_delay, r_delay;
    forever begin
      if (read_queue.size() == 0) @(read_asked);
      addr = read_queue.pop_front();
      ar_delay = delay();
      r_delay = delay();
      repeat (ar_delay) @(posedge clk);
      arvalid <= 1'b1;
      araddr <= addr;
      do @(posedge clk); while (!arready && !abort);
      answer.ar_cycle = cycle;
      arvalid <= 1'b0;
      repeat (r_delay) @(posedge clk);
      rready <= 1'b1;
      do @(posedge clk); while (!rvalid && !abort);
      answer.data = rdata;
      answer.resp = abort ? 2'b11 : rresp;
      read_answers[read_served] = answer;
      rready <= 1'b0;
      read_served++;
      ->read_done;
    end
  end

  // SINGLE WRITE
  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    /* verilator no_inline_task */
    int unsigned ticket;
    ticket = write_ticket++;
    write_queue.push_back('{addr: addr, data: data, strb: strb});
    ->write_asked;
    while (write_served <= ticket) @(write_done);
    resp = write_answers[ticket];
    write_answers.delete(ticket);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    write_strb(addr, data, 4'hF, resp);
    if (resp != 2'b00 && !abort) begin
      bad_responses++;
      $error("write 0x%03h: response %0d", addr, resp);
    end
  endtask

  // SINGLE READ
  task automatic read_timed(input logic [11:0] addr, output logic [31:0] data,
                            output logic [1:0] resp, output longint unsigned ar_cycle);
    /* verilator no_inline_task */
    int unsigned ticket;
    ticket = read_ticket++;
    read_queue.push_back(addr);
    ->read_asked;
    while (read_served <= ticket) @(read_done);
    data = read_answers[ticket].data;
    resp = read_answers[ticket].resp;
    ar_cycle = read_answers[ticket].ar_cycle;
    read_answers.delete(ticket);
  endtask

  task automatic read_resp(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    /* verilator no_inline_task */
    longint unsigned ar_cycle;
    read_timed(addr, data, resp, ar_cycle);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != 2'b00 && !abort) begin
      bad_responses++;
      $error("read 0x%03h: response %0d", addr, resp);
    end
  endtask

  // COMMAND STAGING
  function automatic void spec_words(input esn_spec_t s, output logic [31:0] words[NumSpecRegs]);
    /* verilator no_inline_task */
    words[0] = {12'b0, s.policy_mask, 12'b0, s.policy_value};
    words[1] = {15'b0, s.key_type_mask, 15'b0, s.key_type_value};
    words[2] = {s.in_port_mask, s.in_port_value};
    words[3] = {4'b0, s.vlan_mask, 4'b0, s.vlan_value};
    words[4] = {2'b0, s.dscp_mask, 2'b0, s.dscp_value, 9'b0, s.pcp_mask, 1'b0, s.pcp_value};
    words[5] = {s.ethertype_mask, s.ethertype_value};
    words[6] = {16'b0, s.proto_mask, s.proto_value};
    words[7] = {s.sport_hi, s.sport_lo};
    words[8] = {s.dport_hi, s.dport_lo};
    words[9] = s.dmac_value[31:0];
    words[10] = {16'b0, s.dmac_value[47:32]};
    words[11] = s.dmac_mask[31:0];
    words[12] = {16'b0, s.dmac_mask[47:32]};
    words[13] = s.smac_value[31:0];
    words[14] = {16'b0, s.smac_value[47:32]};
    words[15] = s.smac_mask[31:0];
    words[16] = {16'b0, s.smac_mask[47:32]};
    for (int i = 0; i < 4; i++) begin
      words[17 + i] = s.sip_value[32*i+:32];
      words[21 + i] = s.sip_mask[32*i+:32];
      words[25 + i] = s.dip_value[32*i+:32];
      words[29 + i] = s.dip_mask[32*i+:32];
    end
  endfunction

  task automatic stage_word(input logic [11:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    int unsigned slot;
    slot = addr[7:2];
    if (staged_known[slot] && staged[slot] == data) return;
    write(addr, data);
    staged[slot] = data;
    staged_known[slot] = 1;
  endtask

  task automatic stage_cmd(input esn_cmd_t cmd);
    /* verilator no_inline_task */
    logic [31:0] words[NumSpecRegs];
    stage_word(RegCmdOp, {6'b0, cmd.rule, 7'b0, cmd.clear, 4'b0, cmd.opcode});
    stage_word(RegCmdPriority, {16'b0, cmd.prio});
    stage_word(RegCmdAction, cmd.action);
    spec_words(cmd.spec, words);
    for (int i = 0; i < NumSpecRegs; i++) stage_word(RegSpecFirst + 12'(4 * i), words[i]);
  endtask

  task automatic push();
    /* verilator no_inline_task */
    write(RegCmdPush, 32'h1);
  endtask

  // STATUS AND COUNTERS
  task automatic pop_status(output bit valid, output esn_sts_t sts);
    /* verilator no_inline_task */
    logic [31:0] info, seq, packets_lo, packets_hi, bytes_lo, bytes_hi;
    read(RegStsInfo, info);
    valid = info[31];
    sts = '0;
    if (!valid) return;
    read(RegStsSeq, seq);
    read(RegStsPacketsLo, packets_lo);
    read(RegStsPacketsHi, packets_hi);
    read(RegStsBytesLo, bytes_lo);
    read(RegStsBytesHi, bytes_hi);
    write(RegStsPop, 32'h1);
    sts.seq = seq[15:0];
    sts.rule = seq[25:16];
    sts.opcode = info[19:16];
    sts.code = esn_status_e'(info[7:0]);
    sts.packets = {packets_hi[3:0], packets_lo};
    sts.bytes = {bytes_hi[15:0], bytes_lo};
  endtask

  task automatic push_cmd(input esn_cmd_t cmd);
    /* verilator no_inline_task */
    stage_cmd(cmd);
    push();
  endtask

endmodule
