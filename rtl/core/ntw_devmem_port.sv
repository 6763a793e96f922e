module ntw_devmem_port
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  parameter int unsigned ManagerId = 0,
  localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.num_axi
) (
  input logic clk,
  input logic rst_n,

  // banks of this group
  input logic [GroupBanks-1:0] bank_mem_rd_valid,
  output logic [GroupBanks-1:0] mem_bank_rd_ready,
  input mem_rd_req_t [GroupBanks-1:0] bank_mem_rd,
  output logic [GroupBanks-1:0] mem_bank_rd_valid,
  output mem_rd_rsp_t [GroupBanks-1:0] mem_bank_rd,
  input logic [GroupBanks-1:0] bank_mem_wr_valid,
  output logic [GroupBanks-1:0] mem_bank_wr_ready,
  input mem_wr_req_t [GroupBanks-1:0] bank_mem_wr,
  output logic [GroupBanks-1:0] mem_bank_wr_rsp_valid,
  output mem_wr_rsp_t [GroupBanks-1:0] mem_bank_wr_rsp,

  // bias table traffic, used on manager 0 only
  input logic bias_mem_rd_valid,
  output logic mem_bias_rd_ready,
  input mem_rd_req_t bias_mem_rd,
  output logic mem_bias_rd_valid,
  output mem_rd_rsp_t mem_bias_rd,
  input logic bias_mem_wr_valid,
  output logic mem_bias_wr_ready,
  input mem_wr_req_t bias_mem_wr,
  output logic mem_bias_wr_rsp_valid,
  output mem_wr_rsp_t mem_bias_wr_rsp,

  // write errors for the log
  output logic mem_ctrl_err_valid,
  output err_rec_t mem_ctrl_err,

  // AXI4 manager
  output logic axi_aw_valid,
  input logic axi_aw_ready,
  output axi_ax_t axi_aw,
  output logic axi_w_valid,
  input logic axi_w_ready,
  output axi_w_t axi_w,
  input logic axi_b_valid,
  output logic axi_b_ready,
  input axi_b_t axi_b,
  output logic axi_ar_valid,
  input logic axi_ar_ready,
  output axi_ax_t axi_ar,
  input logic axi_r_valid,
  output logic axi_r_ready,
  input axi_r_t axi_r
);

endmodule
