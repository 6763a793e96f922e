module ntw_bias_tracker_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Banks = Cfg.num_banks,
    localparam int unsigned PendingPages = 2 ** SnoopIdWidth
) (
    input logic clk,
    input logic rst_n,
    input logic [Banks-1:0] bank_bias_req_valid,
    input logic [Banks-1:0] bias_bank_req_ready,
    input bias_req_t [Banks-1:0] bank_bias_req,
    input logic [Banks-1:0] bias_bank_snoop_valid,
    input logic [Banks-1:0] bank_bias_snoop_ready,
    input snoop_flush_t [Banks-1:0] bias_bank_snoop,
    input logic [PendingPages-1:0] pending_valid,
    input logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page,
    input logic [Banks-1:0] bias_bank_op_valid,
    input logic [Banks-1:0] bank_bias_op_ready,
    input line_op_t [Banks-1:0] bias_bank_op,
    input logic host_bias_req_valid,
    input logic bias_host_req_ready,
    input logic host_bias_flip_valid,
    input logic bias_host_flip_ready,
    input logic [PageAddrWidth-1:0] host_bias_flip_page,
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

  // pages under snoop-started flips, as they stood in the previous cycle
  logic [Banks-1:0] bank_page_pending;
  logic flip_page_pending;
  logic [PageAddrWidth-1:0] accepted_page_q;
  logic accepted_page_pending;

  always_ff @(posedge clk) begin
    accepted_page_q <= host_bias_flip_page;
  end

  always_comb begin
    bank_page_pending = '0;
    flip_page_pending = 1'b0;
    accepted_page_pending = 1'b0;
    for (int unsigned slot = 0; slot < PendingPages; slot++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (pending_valid[slot] && (pending_page[slot] == bank_bias_req[bank].page)) begin
          bank_page_pending[bank] = 1'b1;
        end
      end
      if (pending_valid[slot] && (pending_page[slot] == host_bias_flip_page)) begin
        flip_page_pending = 1'b1;
      end
      if (pending_valid[slot] && (pending_page[slot] == accepted_page_q)) begin
        accepted_page_pending = 1'b1;
      end
    end
  end

  // handshakes hold until taken, and no bank lookup is taken for a page that was pending
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_bank_op_valid[bank] && !bank_bias_op_ready[bank]
        |=> bias_bank_op_valid[bank] && $stable(
        bias_bank_op[bank]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_bank_snoop_valid[bank] && !bank_bias_snoop_ready[bank]
        |=> bias_bank_snoop_valid[bank] && $stable(
        bias_bank_snoop[bank]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) bias_bank_req_ready[bank] |-> !$past(
        bank_page_pending[bank]
    ) || ($past(
        bank_bias_req[bank].page
    ) != bank_bias_req[bank].page));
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
  assert property (@(posedge clk) disable iff (!rst_n)
      host_bias_flip_valid && bias_host_flip_ready |=> accepted_page_pending);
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
  cover property (@(posedge clk) disable iff (!rst_n)
      host_bias_flip_valid && bias_host_flip_ready && flip_page_pending);

endmodule

bind ntw_bias_tracker ntw_bias_tracker_sva #(.Cfg(Cfg)) u_bias_tracker_sva (.*);
