module ntw_bias_tracker
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge
) (
  input logic clk,
  input logic rst_n,
  input logic [AddrWidth-1:0] ctrl_bias_table_base,

  // lookups from bank misses
  input logic [Cfg.num_banks-1:0] bank_bias_req_valid,
  output logic [Cfg.num_banks-1:0] bias_bank_req_ready,
  input bias_req_t [Cfg.num_banks-1:0] bank_bias_req,
  output logic [Cfg.num_banks-1:0] bias_bank_rsp_valid,
  output bias_rsp_t [Cfg.num_banks-1:0] bias_bank_rsp,

  // per-line flip operations
  output logic [Cfg.num_banks-1:0] bias_bank_op_valid,
  input logic [Cfg.num_banks-1:0] bank_bias_op_ready,
  output line_op_t [Cfg.num_banks-1:0] bias_bank_op,
  input logic [Cfg.num_banks-1:0] bank_bias_op_done_valid,
  input logic [Cfg.num_banks-1:0] bank_bias_op_done_owned,

  // host agent: snoop bias lookups and snoop-started flips
  input logic host_bias_req_valid,
  output logic bias_host_req_ready,
  input logic [PageAddrWidth-1:0] host_bias_req_page,
  output logic bias_host_rsp_valid,
  output logic bias_host_rsp_device,
  input logic host_bias_flip_valid,
  output logic bias_host_flip_ready,
  input logic [PageAddrWidth-1:0] host_bias_flip_page,
  output logic bias_host_flip_done,

  // flip commands from control
  input logic ctrl_bias_cmd_valid,
  output logic bias_ctrl_cmd_ready,
  input logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
  input logic ctrl_bias_cmd_to_device,
  output logic bias_ctrl_busy,
  output logic bias_ctrl_done,
  output logic bias_ctrl_event_flip,

  // bias table in device memory, through manager 0
  output logic bias_mem_rd_valid,
  input logic mem_bias_rd_ready,
  output mem_rd_req_t bias_mem_rd,
  input logic mem_bias_rd_valid,
  input mem_rd_rsp_t mem_bias_rd,
  output logic bias_mem_wr_valid,
  input logic mem_bias_wr_ready,
  output mem_wr_req_t bias_mem_wr,
  input logic mem_bias_wr_rsp_valid,
  input mem_wr_rsp_t mem_bias_wr_rsp
);

endmodule
