module ntw_top_cover
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk,
    input logic rst_n,
    input logic [Cfg.num_ports-1:0] port_req_valid,
    input logic [Cfg.num_ports-1:0] port_rsp_valid
);

  // traffic in the cycle before, sampled without reset so that it survives the reset edge
  logic traffic_q;

  always_ff @(posedge clk) begin
    traffic_q <= (port_req_valid != '0) || (port_rsp_valid != '0);
  end

  reset_mid_traffic :
  cover property (@(posedge clk) !rst_n && traffic_q);

endmodule

bind ntw_top ntw_top_cover #(.Cfg(Cfg)) u_top_cover (.*);
