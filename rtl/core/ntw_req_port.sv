module ntw_req_port
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  parameter int unsigned PortId = 0
) (
  input logic clk,
  input logic rst_n,
  input logic ctrl_port_enable,

  // cluster side
  input logic port_req_valid,
  output logic port_req_ready,
  input req_t port_req,
  output logic port_rsp_valid,
  input logic port_rsp_ready,
  output rsp_t port_rsp,

  // router side, registered
  output logic port_router_valid,
  input logic router_port_ready,
  output req_t port_router_req,
  output logic [BankIdWidth-1:0] port_router_bank,

  // response lanes from every bank
  input logic [Cfg.num_banks-1:0] bank_port_rsp_valid,
  output logic [Cfg.num_banks-1:0] port_bank_rsp_ready,
  input lane_rsp_t [Cfg.num_banks-1:0] bank_port_rsp
);

endmodule
