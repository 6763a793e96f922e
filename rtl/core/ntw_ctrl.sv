module ntw_ctrl
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge
) (
  input logic clk,
  input logic rst_n,

  // APB4
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pwrite,
  input logic [11:0] apb_paddr,
  input logic [31:0] apb_pwdata,
  input logic [3:0] apb_pstrb,
  output logic [31:0] apb_prdata,
  output logic apb_pready,
  output logic apb_pslverr,
  output logic irq,

  // configuration
  input logic [Cfg.num_banks-1:0] bank_ctrl_sweep_done,
  output logic ctrl_port_enable,
  output logic [LineAddrWidth-1:0] ctrl_devmem_base,
  output logic [LineAddrWidth-1:0] ctrl_devmem_limit,
  output logic [AddrWidth-1:0] ctrl_bias_table_base,

  // range operations
  output logic [Cfg.num_banks-1:0] ctrl_bank_range_valid,
  input logic [Cfg.num_banks-1:0] bank_ctrl_range_ready,
  output range_op_t ctrl_bank_range,
  input logic [Cfg.num_banks-1:0] bank_ctrl_range_done,

  // bias flips
  output logic ctrl_bias_cmd_valid,
  input logic bias_ctrl_cmd_ready,
  output logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
  output logic ctrl_bias_cmd_to_device,
  input logic bias_ctrl_busy,
  input logic bias_ctrl_done,
  input logic bias_ctrl_event_flip,

  // counters and error log
  input bank_events_t [Cfg.num_banks-1:0] bank_ctrl_events,
  input logic [Cfg.num_banks-1:0] bank_ctrl_err_valid,
  input err_rec_t [Cfg.num_banks-1:0] bank_ctrl_err,
  input logic host_ctrl_err_valid,
  input err_rec_t host_ctrl_err,
  input logic host_ctrl_event_message,
  input logic host_ctrl_event_snoop,
  input logic [Cfg.num_axi-1:0] mem_ctrl_err_valid,
  input err_rec_t [Cfg.num_axi-1:0] mem_ctrl_err
);

endmodule
