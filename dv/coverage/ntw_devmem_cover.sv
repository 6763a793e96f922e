module ntw_devmem_cover
  import ntw_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   axi_r_valid,
    input logic   axi_r_ready,
    input axi_r_t axi_r,
    input logic   axi_b_valid,
    input logic   axi_b_ready,
    input axi_b_t axi_b
);

  logic read_beat;
  logic write_response;

  assign read_beat = axi_r_valid && axi_r_ready;
  assign write_response = axi_b_valid && axi_b_ready;

  // error and poison kinds on the manager
  axi_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) read_beat && (axi_r.resp == AXI_SLVERR));
  axi_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) read_beat && (axi_r.resp == AXI_DECERR));
  axi_read_poison :
  cover property (@(posedge clk) disable iff (!rst_n) read_beat && axi_r.user);
  axi_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) write_response && (axi_b.resp == AXI_SLVERR));
  axi_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) write_response && (axi_b.resp == AXI_DECERR));

endmodule

bind ntw_devmem_port ntw_devmem_cover u_devmem_cover (.*);
