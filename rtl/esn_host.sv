// AXI4-Lite register file, command and status queues, interrupt.
module esn_host
  import esn_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  // AXI4-LITE SLAVE
  input  logic                          s_axi_awvalid,
  output logic                          s_axi_awready,
  input  logic [AxiAddrW-1:0]           s_axi_awaddr,
  input  logic [2:0]                    s_axi_awprot,
  input  logic                          s_axi_wvalid,
  output logic                          s_axi_wready,
  input  logic [AxiDataW-1:0]           s_axi_wdata,
  input  logic [AxiDataW/8-1:0]         s_axi_wstrb,
  output logic                          s_axi_bvalid,
  input  logic                          s_axi_bready,
  output logic [1:0]                    s_axi_bresp,
  input  logic                          s_axi_arvalid,
  output logic                          s_axi_arready,
  input  logic [AxiAddrW-1:0]           s_axi_araddr,
  input  logic [2:0]                    s_axi_arprot,
  output logic                          s_axi_rvalid,
  input  logic                          s_axi_rready,
  output logic [AxiDataW-1:0]           s_axi_rdata,
  output logic [1:0]                    s_axi_rresp,
  output logic                          irq,
  // BLOCK SIDE
  input  logic                          intake_init_done,
  output logic [ActionW-1:0]            host_default_action,
  output esn_cmd_t                      host_update_cmd,
  output logic                          host_update_cmd_valid,
  input  logic                          update_host_cmd_ready,
  input  esn_sts_t                      update_host_sts,
  input  logic                          update_host_sts_valid,
  output logic                          host_update_sts_ready,
  input  logic                          update_host_busy,
  input  esn_err_rpt_t                  scrub_host_log_head,
  output logic                          host_scrub_log_pop,
  input  logic [LogOverflowW-1:0]       scrub_host_overflow,
  output logic                          host_scrub_overflow_clear,
  input  logic                          scrub_host_logged,
  output logic [ColW-1:0]               host_resolve_column,
  input  esn_col_info_t                 resolve_host_column_info
);

  // PLACEHOLDER until the unit lands
  assign s_axi_awready = '0;
  assign s_axi_wready = '0;
  assign s_axi_bvalid = '0;
  assign s_axi_bresp = '0;
  assign s_axi_arready = '0;
  assign s_axi_rvalid = '0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = '0;
  assign irq = '0;
  assign host_default_action = '0;
  assign host_update_cmd = '0;
  assign host_update_cmd_valid = '0;
  assign host_update_sts_ready = '0;
  assign host_scrub_log_pop = '0;
  assign host_scrub_overflow_clear = '0;
  assign host_resolve_column = '0;

endmodule
