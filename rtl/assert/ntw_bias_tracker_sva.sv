module ntw_bias_tracker_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Banks = Cfg.num_banks,
    localparam int unsigned PendingPages = 2 ** SnoopIdWidth,
    localparam int unsigned PendingCountWidth = $clog2(PendingPages + 1),
    localparam int unsigned HostCountWidth = $clog2(PendingPages + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Banks-1:0] bank_bias_req_valid,
    input logic [Banks-1:0] bias_bank_req_ready,
    input bias_req_t [Banks-1:0] bank_bias_req,
    input logic [PendingPages-1:0] pending_valid,
    input logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page,
    input logic [PendingCountWidth-1:0] pending_free,
    input logic [Banks-1:0] bias_bank_op_valid,
    input logic [Banks-1:0] bank_bias_op_ready,
    input line_op_t [Banks-1:0] bias_bank_op,
    input logic host_bias_req_valid,
    input logic bias_host_req_ready,
    input logic [PageAddrWidth-1:0] host_bias_req_page,
    input logic [SnoopIdWidth-1:0] host_bias_req_id,
    input logic bias_host_rsp_valid,
    input logic bias_host_rsp_device,
    input logic [SnoopIdWidth-1:0] bias_host_rsp_id,
    input logic [HostCountWidth-1:0] host_open_q,
    input logic record_valid,
    input logic [PageAddrWidth-1:0] record_page,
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
    input logic command_flipping,
    input logic command_to_device,
    input logic command_device,
    input logic [PageAddrWidth-1:0] command_page,
    input logic host_room,
    input logic table_reading
);

  // pages under snoop-started flips, as they stood in the previous cycle
  logic [Banks-1:0] bank_page_pending;
  logic record_page_pending;

  always_comb begin
    bank_page_pending = '0;
    record_page_pending = 1'b0;
    for (int unsigned slot = 0; slot < PendingPages; slot++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (pending_valid[slot] && (pending_page[slot] == bank_bias_req[bank].page)) begin
          bank_page_pending[bank] = 1'b1;
        end
      end
      if (pending_valid[slot] && (pending_page[slot] == record_page)) begin
        record_page_pending = 1'b1;
      end
    end
  end

  // a page is recorded once
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> !record_page_pending);
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid ##1 record_valid |-> (record_page != $past(record_page)));

  // snoop checks: every accepted id is answered once, and every check taken has a place in
  // the pending-page list
  logic [PendingPages-1:0] host_open_ids_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_ids_q <= '0;
    end else begin
      if (bias_host_rsp_valid) begin
        host_open_ids_q[bias_host_rsp_id] <= 1'b0;
      end
      if (host_bias_req_valid && bias_host_req_ready) begin
        host_open_ids_q[host_bias_req_id] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      bias_host_rsp_valid |-> host_open_ids_q[bias_host_rsp_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
      host_bias_req_valid && bias_host_req_ready |-> !host_open_ids_q[host_bias_req_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_host_req_ready |-> (PendingCountWidth'(host_open_q) < pending_free));

  // the snoop channel's flow control keeps a place in the record for every check, so a check
  // never waits for room
  assert property (@(posedge clk) disable iff (!rst_n) host_bias_req_valid |-> host_room);

  // a table unit read is passed by at most 64 snoop table reads
  localparam int unsigned PassLimit = 64;
  localparam int unsigned PassWidth = $clog2(PassLimit + 2);
  logic [PassWidth-1:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (!table_reading) begin
      passed_q <= '0;
    end else if (bias_mem_rd_valid && mem_bias_rd_ready && (bias_mem_rd.index != '0)
                 && (passed_q <= PassWidth'(PassLimit))) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) passed_q <= PassWidth'(PassLimit));
  cover property (@(posedge clk) disable iff (!rst_n) passed_q == PassWidth'(PassLimit));

  // the committed page answers device bias to every snoop check taken from the commit on
  logic committed_check;
  logic [PendingPages-1:0] committed_ids_q;

  assign committed_check = host_bias_req_valid && bias_host_req_ready && command_flipping
      && command_to_device && command_device && (host_bias_req_page == command_page);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_ids_q <= '0;
    end else begin
      if (bias_host_rsp_valid) begin
        committed_ids_q[bias_host_rsp_id] <= 1'b0;
      end
      if (committed_check) begin
        committed_ids_q[host_bias_req_id] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      bias_host_rsp_valid && committed_ids_q[bias_host_rsp_id] |-> bias_host_rsp_device);

  // handshakes hold until taken, and no bank lookup is taken for a page that was pending
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_bank_op_valid[bank] && !bank_bias_op_ready[bank]
        |=> bias_bank_op_valid[bank] && $stable(
        bias_bank_op[bank]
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
  assert property (@(posedge clk) disable iff (!rst_n) bias_ctrl_done |-> bias_ctrl_busy);

  // quiet in reset
  assert property (@(posedge clk)
      !rst_n |-> (bias_bank_req_ready == '0) && (bias_bank_op_valid == '0) && !bias_host_req_ready
                 && !bias_ctrl_cmd_ready && !bias_mem_rd_valid && !bias_mem_wr_valid);

  cover property (@(posedge clk) disable iff (!rst_n) ctrl_bias_cmd_valid && !bias_ctrl_cmd_ready);
  cover property (@(posedge clk) disable iff (!rst_n) host_open_q > 1);
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && (pending_valid != '0));

endmodule

bind ntw_bias_tracker ntw_bias_tracker_sva #(.Cfg(Cfg)) u_bias_tracker_sva (.*);
