module ntw_netlist_top
  import ntw_pkg::*;
  import ntw_netlist_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CfgNetlist.num_ports-1:0] port_req_valid,
    output logic [CfgNetlist.num_ports-1:0] port_req_ready,
    input req_t [CfgNetlist.num_ports-1:0] port_req,
    output logic [CfgNetlist.num_ports-1:0] port_rsp_valid,
    input logic [CfgNetlist.num_ports-1:0] port_rsp_ready,
    output rsp_t [CfgNetlist.num_ports-1:0] port_rsp,
    output logic host_req_valid,
    input logic host_req_ready,
    output host_req_t host_req,
    output logic host_wb_valid,
    input logic host_wb_ready,
    output host_wb_t host_wb,
    input logic host_rsp_valid,
    output logic host_rsp_ready,
    input host_rsp_t host_rsp,
    input logic host_ack_valid,
    output logic host_ack_ready,
    input host_ack_t host_ack,
    input logic host_snp_valid,
    output logic host_snp_ready,
    input host_snp_t host_snp,
    output logic host_snp_rsp_valid,
    input logic host_snp_rsp_ready,
    output host_snp_rsp_t host_snp_rsp,
    output logic [CfgNetlist.num_axi-1:0] axi_aw_valid,
    input logic [CfgNetlist.num_axi-1:0] axi_aw_ready,
    output axi_ax_t [CfgNetlist.num_axi-1:0] axi_aw,
    output logic [CfgNetlist.num_axi-1:0] axi_w_valid,
    input logic [CfgNetlist.num_axi-1:0] axi_w_ready,
    output axi_w_t [CfgNetlist.num_axi-1:0] axi_w,
    input logic [CfgNetlist.num_axi-1:0] axi_b_valid,
    output logic [CfgNetlist.num_axi-1:0] axi_b_ready,
    input axi_b_t [CfgNetlist.num_axi-1:0] axi_b,
    output logic [CfgNetlist.num_axi-1:0] axi_ar_valid,
    input logic [CfgNetlist.num_axi-1:0] axi_ar_ready,
    output axi_ax_t [CfgNetlist.num_axi-1:0] axi_ar,
    input logic [CfgNetlist.num_axi-1:0] axi_r_valid,
    output logic [CfgNetlist.num_axi-1:0] axi_r_ready,
    input axi_r_t [CfgNetlist.num_axi-1:0] axi_r,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic irq
);

  ntw_top #(
      .Cfg(CfgNetlist)
  ) u_top (
      .*
  );

endmodule
