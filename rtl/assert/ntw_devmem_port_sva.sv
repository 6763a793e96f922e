module ntw_devmem_port_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.num_axi,
    localparam int unsigned CountWidth = $clog2(Cfg.axi_reads + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic [GroupBanks-1:0] bank_mem_rd_valid,
    input logic [GroupBanks-1:0] mem_bank_rd_ready,
    input logic [GroupBanks-1:0] mem_bank_rd_valid,
    input logic [GroupBanks-1:0] bank_mem_wr_valid,
    input logic [GroupBanks-1:0] mem_bank_wr_ready,
    input logic [GroupBanks-1:0] mem_bank_wr_rsp_valid,
    input logic bias_mem_rd_valid,
    input logic mem_bias_rd_ready,
    input logic mem_bias_rd_valid,
    input logic bias_mem_wr_valid,
    input logic mem_bias_wr_ready,
    input logic mem_bias_wr_rsp_valid,
    input logic axi_aw_valid,
    input logic axi_aw_ready,
    input axi_ax_t axi_aw,
    input logic axi_w_valid,
    input logic axi_w_ready,
    input axi_w_t axi_w,
    input logic axi_b_valid,
    input logic axi_b_ready,
    input logic axi_ar_valid,
    input logic axi_ar_ready,
    input axi_ax_t axi_ar,
    input logic axi_r_valid,
    input logic axi_r_ready,
    // only rlast is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input axi_r_t axi_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [CountWidth-1:0] axi_reads_q;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = axi_ar_valid && axi_ar_ready;
  assign r_fire  = axi_r_valid && axi_r_ready;

  // reads between the AR and R transfers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_reads_q <= '0;
    end else if (ar_fire != r_fire) begin
      axi_reads_q <= ar_fire ? axi_reads_q + 1'b1 : axi_reads_q - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) axi_reads_q <= CountWidth'(Cfg.axi_reads));
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> (axi_reads_q != '0) || ar_fire);

  // AXI4 channels hold until the transfer
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ar_valid && !axi_ar_ready |=> axi_ar_valid && $stable(
      axi_ar
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_aw_valid && !axi_aw_ready |=> axi_aw_valid && $stable(
      axi_aw
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_w_valid && !axi_w_ready |=> axi_w_valid && $stable(
      axi_w
  ));

  // single full-line beats
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ar_valid |-> axi_ar.len == 8'd0 && axi_ar.size == 3'd6 && axi_ar.burst == 2'b01
                       && axi_ar.addr[LineOffsetWidth-1:0] == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_aw_valid |-> axi_aw.len == 8'd0 && axi_aw.size == 3'd6 && axi_aw.burst == 2'b01
                       && axi_aw.addr[LineOffsetWidth-1:0] == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_w_valid |-> axi_w.last && (axi_w.strb == '1));
  assert property (@(posedge clk) disable iff (!rst_n) axi_r_valid |-> axi_r.last);

  // a source is taken only while it asks
  assert property (@(posedge clk) disable iff (!rst_n)
      ((mem_bank_rd_ready & ~bank_mem_rd_valid) == '0)
      && (!mem_bias_rd_ready || bias_mem_rd_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
      ((mem_bank_wr_ready & ~bank_mem_wr_valid) == '0)
      && (!mem_bias_wr_ready || bias_mem_wr_valid));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mem_bank_rd_ready, mem_bias_rd_ready}
  ) && $onehot0(
      {mem_bank_wr_ready, mem_bias_wr_ready}
  ));

  // one response routed per cycle and channel
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mem_bank_rd_valid, mem_bias_rd_valid}
  ) && $onehot0(
      {mem_bank_wr_rsp_valid, mem_bias_wr_rsp_valid}
  ));

  // quiet in reset
  assert property (@(posedge clk)
      !rst_n |-> !axi_ar_valid && !axi_aw_valid && !axi_w_valid && !axi_r_ready && !axi_b_ready
                 && (mem_bank_rd_ready == '0) && (mem_bank_wr_ready == '0)
                 && (mem_bank_rd_valid == '0) && (mem_bank_wr_rsp_valid == '0));

  cover property (@(posedge clk) disable iff (!rst_n) axi_reads_q == CountWidth'(Cfg.axi_reads));
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_aw_valid && axi_aw_ready && axi_w_valid && !axi_w_ready);
  cover property (@(posedge clk) disable iff (!rst_n) axi_b_valid && !axi_b_ready);

endmodule

bind ntw_devmem_port ntw_devmem_port_sva #(.Cfg(Cfg)) u_devmem_port_sva (.*);
