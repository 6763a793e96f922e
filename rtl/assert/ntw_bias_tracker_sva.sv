module ntw_bias_tracker_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Banks = Cfg.num_banks
) (
    input logic clk,
    input logic rst_n,
    input logic [Banks-1:0] bank_bias_req_valid,
    input logic [Banks-1:0] bias_bank_req_ready,
    input logic [Banks-1:0] bias_bank_op_valid,
    input logic [Banks-1:0] bank_bias_op_ready,
    input line_op_t [Banks-1:0] bias_bank_op,
    input logic host_bias_req_valid,
    input logic bias_host_req_ready,
    input logic host_bias_flip_valid,
    input logic bias_host_flip_ready,
    input logic bias_host_flip_done,
    input logic ctrl_bias_cmd_valid,
    input logic bias_ctrl_cmd_ready,
    input logic bias_ctrl_busy,
    input logic bias_ctrl_done,
    input logic bias_mem_rd_valid,
    input logic mem_bias_rd_ready,
    input mem_rd_req_t bias_mem_rd,
    input logic bias_mem_wr_valid,
    input logic mem_bias_wr_ready,
    input mem_wr_req_t bias_mem_wr,
    input logic host_miss_push,
    input logic host_miss_valid_q,
    input logic command_flipping,
    input logic snoop_flipping,
    input logic command_hold,
    input logic command_updating,
    input logic [PageAddrWidth-1:0] command_page,
    input logic [PageAddrWidth-1:0] host_bias_req_page,
    input logic bias_host_rsp_valid,
    input logic bias_host_rsp_device
);

  // no snoop lookup of a page is taken while its completion step holds it, and one taken while
  // its table word is written goes the device-bias way
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_host_req_ready |-> !(command_hold && (host_bias_req_page == command_page)));

  assert property (@(posedge clk) disable iff (!rst_n)
      bias_host_req_ready && command_updating && (host_bias_req_page == command_page)
      |=> bias_host_rsp_valid && bias_host_rsp_device);

  // handshakes hold until taken
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_bank_op_valid[bank] && !bank_bias_op_ready[bank]
        |=> bias_bank_op_valid[bank] && $stable(
        bias_bank_op[bank]
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      bias_mem_rd_valid && !mem_bias_rd_ready |=> bias_mem_rd_valid && $stable(
      bias_mem_rd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_mem_wr_valid && !mem_bias_wr_ready |=> bias_mem_wr_valid && $stable(
      bias_mem_wr
  ));

  // one table access at a time
  assert property (@(posedge clk) disable iff (!rst_n) !(bias_mem_rd_valid && bias_mem_wr_valid));

  // requests are taken only while presented
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bias_bank_req_ready & ~bank_bias_req_valid) == '0)
      && (!bias_host_req_ready || host_bias_req_valid));
  assert property (@(posedge clk) disable iff (!rst_n) bias_ctrl_cmd_ready |-> !command_flipping);
  assert property (@(posedge clk) disable iff (!rst_n) bias_host_flip_done |-> snoop_flipping);
  assert property (@(posedge clk) disable iff (!rst_n) bias_ctrl_done |-> bias_ctrl_busy);

  // the host agent has one lookup open at a time, so its miss slot never overflows
  assert property (@(posedge clk) disable iff (!rst_n) host_miss_push |-> !host_miss_valid_q);

  // quiet in reset
  assert property (@(posedge clk)
      !rst_n |-> (bias_bank_req_ready == '0) && (bias_bank_op_valid == '0) && !bias_host_req_ready
                 && !bias_host_flip_ready && !bias_ctrl_cmd_ready && !bias_mem_rd_valid
                 && !bias_mem_wr_valid);

  cover property (@(posedge clk) disable iff (!rst_n) command_flipping && snoop_flipping);
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_bias_cmd_valid && !bias_ctrl_cmd_ready);
  cover property (@(posedge clk) disable iff (!rst_n)
      host_bias_flip_valid && bias_host_flip_ready && snoop_flipping);

endmodule

bind ntw_bias_tracker ntw_bias_tracker_sva #(.Cfg(Cfg)) u_bias_tracker_sva (.*);
