module ntw_host_agent
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge
) (
  input logic clk,
  input logic rst_n,
  input logic [LineAddrWidth-1:0] ctrl_host_devmem_base,
  input logic [LineAddrWidth-1:0] ctrl_host_devmem_limit,

  // host link
  output logic host_req_valid,
  input logic host_req_ready,
  output host_req_t host_req,
  input logic host_rsp_valid,
  output logic host_rsp_ready,
  input host_rsp_t host_rsp,
  input logic host_snp_valid,
  output logic host_snp_ready,
  input host_snp_t host_snp,
  output logic host_snp_rsp_valid,
  input logic host_snp_rsp_ready,
  output host_snp_rsp_t host_snp_rsp,

  // banks
  input logic [Cfg.num_banks-1:0] bank_host_req_valid,
  output logic [Cfg.num_banks-1:0] host_bank_req_ready,
  input host_req_t [Cfg.num_banks-1:0] bank_host_req,
  output logic [Cfg.num_banks-1:0] host_bank_rsp_valid,
  output host_rsp_t [Cfg.num_banks-1:0] host_bank_rsp,
  output logic [Cfg.num_banks-1:0] host_bank_snp_valid,
  input logic [Cfg.num_banks-1:0] bank_host_snp_ready,
  output host_snp_t [Cfg.num_banks-1:0] host_bank_snp,
  input logic [Cfg.num_banks-1:0] bank_host_snp_rsp_valid,
  output logic [Cfg.num_banks-1:0] host_bank_snp_rsp_ready,
  input host_snp_rsp_t [Cfg.num_banks-1:0] bank_host_snp_rsp,

  // bias of snooped device-memory pages
  output logic host_bias_req_valid,
  input logic bias_host_req_ready,
  output logic [PageAddrWidth-1:0] host_bias_req_page,
  input logic bias_host_rsp_valid,
  input logic bias_host_rsp_device,
  output logic host_bias_flip_valid,
  input logic bias_host_flip_ready,
  output logic [PageAddrWidth-1:0] host_bias_flip_page,
  input logic bias_host_flip_done,

  // errors and counters
  output logic host_ctrl_err_valid,
  output err_rec_t host_ctrl_err,
  output logic host_ctrl_event_message,
  output logic host_ctrl_event_snoop
);

endmodule
