module ntw_bank
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  parameter int unsigned BankId = 0
) (
  input logic clk,
  input logic rst_n,
  output logic bank_ctrl_sweep_done,

  // window registers
  input logic [LineAddrWidth-1:0] ctrl_bank_devmem_base,
  input logic [LineAddrWidth-1:0] ctrl_bank_devmem_limit,

  // input queue head
  input logic router_bank_valid,
  input bank_entry_t router_bank_entry,
  output logic bank_router_pop,

  // response lanes, one per port
  output logic [Cfg.num_ports-1:0] bank_port_rsp_valid,
  input logic [Cfg.num_ports-1:0] port_bank_rsp_ready,
  output lane_rsp_t [Cfg.num_ports-1:0] bank_port_rsp,

  // host agent
  output logic bank_host_req_valid,
  input logic host_bank_req_ready,
  output host_req_t bank_host_req,
  input logic host_bank_rsp_valid,
  input host_rsp_t host_bank_rsp,
  input logic host_bank_snp_valid,
  output logic bank_host_snp_ready,
  input host_snp_t host_bank_snp,
  output logic bank_host_snp_rsp_valid,
  input logic host_bank_snp_rsp_ready,
  output host_snp_rsp_t bank_host_snp_rsp,

  // device memory
  output logic bank_mem_rd_valid,
  input logic mem_bank_rd_ready,
  output mem_rd_req_t bank_mem_rd,
  input logic mem_bank_rd_valid,
  input mem_rd_rsp_t mem_bank_rd,
  output logic bank_mem_wr_valid,
  input logic mem_bank_wr_ready,
  output mem_wr_req_t bank_mem_wr,
  input logic mem_bank_wr_rsp_valid,
  input mem_wr_rsp_t mem_bank_wr_rsp,

  // bias tracker
  output logic bank_bias_req_valid,
  input logic bias_bank_req_ready,
  output bias_req_t bank_bias_req,
  input logic bias_bank_rsp_valid,
  input bias_rsp_t bias_bank_rsp,
  input logic bias_bank_op_valid,
  output logic bank_bias_op_ready,
  input line_op_t bias_bank_op,
  output logic bank_bias_op_done_valid,
  output logic bank_bias_op_done_owned,

  // maintenance, counters and errors
  input logic ctrl_bank_range_valid,
  output logic bank_ctrl_range_ready,
  input range_op_t ctrl_bank_range,
  output logic bank_ctrl_range_done,
  output bank_events_t bank_ctrl_events,
  output logic bank_ctrl_err_valid,
  output err_rec_t bank_ctrl_err
);

endmodule
