module ntw_host_agent_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Banks = Cfg.num_banks,
    localparam int unsigned IdEntries = 1 << HostIdWidth,
    localparam int unsigned AckSlots = 1 << (BankIdWidth + EvictIdWidth),
    localparam int unsigned SnoopSlots = 1 << SnoopIdWidth
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_host_enable,
    input logic host_req_valid,
    input logic host_req_ready,
    input host_req_t host_req,
    input logic host_wb_valid,
    input logic host_wb_ready,
    input host_wb_t host_wb,
    input logic host_rsp_ready,
    input logic host_ack_ready,
    input logic host_snp_ready,
    input logic host_snp_rsp_valid,
    input logic host_snp_rsp_ready,
    input host_snp_rsp_t host_snp_rsp,
    input logic [Banks-1:0] bank_host_req_valid,
    input logic [Banks-1:0] host_bank_req_ready,
    input logic [Banks-1:0] bank_host_wb_valid,
    input logic [Banks-1:0] host_bank_wb_ready,
    input logic [Banks-1:0] host_bank_ack_valid,
    input logic [Banks-1:0] host_bank_snp_valid,
    input logic [Banks-1:0] bank_host_snp_ready,
    input host_snp_t [Banks-1:0] host_bank_snp,
    input logic [Banks-1:0] bank_host_snp_rsp_valid,
    input logic [Banks-1:0] host_bank_snp_rsp_ready,
    input host_snp_rsp_t [Banks-1:0] bank_host_snp_rsp,
    input logic host_bias_req_valid,
    input logic bias_host_req_ready,
    input logic [SnoopIdWidth-1:0] host_bias_req_id,
    input logic bias_host_rsp_valid,
    input logic [SnoopIdWidth-1:0] bias_host_rsp_id,
    input logic [SnoopSlots-1:0] open_checked_q,
    input logic [SnoopSlots-1:0] open_device_line_q,
    input logic [SnoopSlots-1:0] open_ready_q,
    input logic forward_load,
    input logic [SnoopIdWidth-1:0] forward_id,
    input logic req_load,
    // only the id is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input host_req_t req_next,
    input host_wb_t wb_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic wb_load,
    input logic ack_good,
    input logic [AckSlots-1:0] ack_waiting_q,
    input logic [IdEntries-1:0] waiting_q,
    input logic [SnoopSlots-1:0] open_q,
    input logic [LineAddrWidth-1:0] open_line_q[SnoopSlots]
);

  // the channels hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && !host_req_ready |=> host_req_valid && $stable(
      host_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      host_wb_valid && !host_wb_ready |=> host_wb_valid && $stable(
      host_wb
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      host_snp_rsp_valid && !host_snp_rsp_ready
      |=> host_snp_rsp_valid && $stable(
      host_snp_rsp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      host_bias_req_valid && !bias_host_req_ready |=> host_bias_req_valid);

  // a device memory snoop is checked once and goes to its bank only after its check
  assert property (@(posedge clk) disable iff (!rst_n)
      bias_host_rsp_valid |-> open_q[bias_host_rsp_id] && open_device_line_q[bias_host_rsp_id]
                              && !open_checked_q[bias_host_rsp_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
      host_bias_req_valid |-> open_q[host_bias_req_id] && !open_checked_q[host_bias_req_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_load |-> open_ready_q[forward_id]
                       && (!open_device_line_q[forward_id] || open_checked_q[forward_id]));
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        host_bank_snp_valid[bank] && !bank_host_snp_ready[bank]
        |=> host_bank_snp_valid[bank] && $stable(
        host_bank_snp[bank]
    ));

    // a bank answers only snoops that are open
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_host_snp_rsp_valid[bank] |-> open_q[bank_host_snp_rsp[bank].id]);

    // no request leaves while its line's dirty data waits at the head of a bank's answers
    assert property (@(posedge clk) disable iff (!rst_n)
        host_req_valid && host_req_ready && bank_host_snp_rsp_valid[bank]
        && bank_host_snp_rsp[bank].has_data
        |-> (open_line_q[bank_host_snp_rsp[bank].id] != host_req.line_addr));
  end

  // no request leaves while its line's dirty data waits on the snoop response channel, in the
  // same cycle included, because the two channels are not ordered
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && host_req_ready && host_snp_rsp_valid && host_snp_rsp.has_data
      |-> (open_line_q[host_snp_rsp.id] != host_req.line_addr));

  // the response channel is never blocked once the block is open
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_host_enable |-> host_rsp_ready);
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_host_enable |-> host_ack_ready);

  // writebacks carry eviction ids, and an entry sends again only after its acknowledgement
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_load |-> (wb_next.id.kind == HID_EVICT)
                  && !ack_waiting_q[{wb_next.id.bank, wb_next.id.index[EvictIdWidth-1:0]}]);

  // an acknowledgement reaches exactly one bank, and only a checked one
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_good ? $onehot(host_bank_ack_valid) : (host_bank_ack_valid == '0));

  // a bank never reuses an id that waits for a response
  assert property (@(posedge clk) disable iff (!rst_n) req_load |-> !waiting_q[req_next.id]);

  // requests are taken only while presented
  assert property (@(posedge clk) disable iff (!rst_n)
      ((host_bank_wb_ready & ~bank_host_wb_valid) == '0) && $onehot0(host_bank_wb_ready));
  assert property (@(posedge clk) disable iff (!rst_n)
      ((host_bank_req_ready & ~bank_host_req_valid) == '0)
      && ((host_bank_snp_rsp_ready & ~bank_host_snp_rsp_valid) == '0)
      && $onehot0(
      host_bank_req_ready
  ) && $onehot0(
      host_bank_snp_rsp_ready
  ));

  // quiet in reset
  assert property (@(posedge clk)
      !rst_n |-> !host_req_valid && !host_wb_valid && !host_rsp_ready && !host_ack_ready
                 && !host_snp_ready && !host_snp_rsp_valid && (host_bank_snp_valid == '0)
                 && (host_bank_req_ready == '0) && (host_bank_wb_ready == '0));

  cover property (@(posedge clk) disable iff (!rst_n) host_req_valid && !host_req_ready);
  cover property (@(posedge clk) disable iff (!rst_n) host_wb_valid && !host_wb_ready);
  cover property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && host_req_ready && host_wb_valid && host_wb_ready);
  cover property (@(posedge clk) disable iff (!rst_n) host_snp_rsp_valid && !host_snp_rsp_ready);
  cover property (@(posedge clk) disable iff (!rst_n) $countones(open_q) > 4);

endmodule

bind ntw_host_agent ntw_host_agent_sva #(.Cfg(Cfg)) u_host_agent_sva (.*);
