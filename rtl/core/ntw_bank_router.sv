module ntw_bank_router
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge
) (
  input logic clk,
  input logic rst_n,

  input logic [Cfg.num_ports-1:0] port_router_valid,
  output logic [Cfg.num_ports-1:0] router_port_ready,
  input req_t [Cfg.num_ports-1:0] port_router_req,
  input logic [Cfg.num_ports-1:0][BankIdWidth-1:0] port_router_bank,

  // queue heads; a pop returns the entry's credit
  output logic [Cfg.num_banks-1:0] router_bank_valid,
  output bank_entry_t [Cfg.num_banks-1:0] router_bank_entry,
  input logic [Cfg.num_banks-1:0] bank_router_pop
);

endmodule
