module ntw_top_checker
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge
) (
  input logic clk,
  input logic rst_n,
  input logic [Cfg.num_ports-1:0] port_req_valid,
  input logic [Cfg.num_ports-1:0] port_req_ready,
  input req_t [Cfg.num_ports-1:0] port_req,
  input logic [Cfg.num_ports-1:0] port_rsp_valid,
  input logic [Cfg.num_ports-1:0] port_rsp_ready,
  input rsp_t [Cfg.num_ports-1:0] port_rsp,
  input logic host_req_valid,
  input logic host_req_ready,
  input host_req_t host_req,
  input logic host_wb_valid,
  input logic host_wb_ready,
  input host_wb_t host_wb,
  input logic host_rsp_valid,
  input logic host_rsp_ready,
  input host_rsp_t host_rsp,
  input logic host_ack_valid,
  input logic host_ack_ready,
  input host_ack_t host_ack,
  input logic host_snp_valid,
  input logic host_snp_ready,
  input host_snp_t host_snp,
  input logic host_snp_rsp_valid,
  input logic host_snp_rsp_ready,
  input host_snp_rsp_t host_snp_rsp,
  input logic [Cfg.num_axi-1:0] axi_aw_valid,
  input logic [Cfg.num_axi-1:0] axi_aw_ready,
  input axi_ax_t [Cfg.num_axi-1:0] axi_aw,
  input logic [Cfg.num_axi-1:0] axi_w_valid,
  input logic [Cfg.num_axi-1:0] axi_w_ready,
  input axi_w_t [Cfg.num_axi-1:0] axi_w,
  input logic [Cfg.num_axi-1:0] axi_b_valid,
  input logic [Cfg.num_axi-1:0] axi_b_ready,
  input axi_b_t [Cfg.num_axi-1:0] axi_b,
  input logic [Cfg.num_axi-1:0] axi_ar_valid,
  input logic [Cfg.num_axi-1:0] axi_ar_ready,
  input axi_ax_t [Cfg.num_axi-1:0] axi_ar,
  input logic [Cfg.num_axi-1:0] axi_r_valid,
  input logic [Cfg.num_axi-1:0] axi_r_ready,
  input axi_r_t [Cfg.num_axi-1:0] axi_r,
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pwrite,
  input logic [11:0] apb_paddr,
  input logic [31:0] apb_pwdata,
  input logic [3:0] apb_pstrb,
  input logic [31:0] apb_prdata,
  input logic apb_pready,
  input logic apb_pslverr,
  input logic irq
);

  localparam int unsigned ReadsInFlight = 48;

  // sweep end and apb start after reset release
  logic ports_open_q;
  logic [1:0] apb_age_q;
  logic apb_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else if (|port_req_ready) begin
      ports_open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_age_q <= '0;
    end else if (apb_age_q != 2'd3) begin
      apb_age_q <= apb_age_q + 2'd1;
    end
  end

  assign apb_live = apb_age_q == 2'd3;

  // every handshake output low at each edge where rst_n is sampled low; the edge at time zero is
  // skipped because rst_n starts low there without falling and flops still hold their start value
  logic handshake_quiet;
  logic sweep_quiet;

  assign handshake_quiet = (port_req_ready == '0) && (port_rsp_valid == '0) && !host_req_valid
      && !host_wb_valid && !host_rsp_ready && !host_ack_ready && !host_snp_ready && !host_snp_rsp_valid && (axi_aw_valid == '0)
      && (axi_w_valid == '0) && (axi_ar_valid == '0) && (axi_b_ready == '0) && (axi_r_ready == '0)
      && !apb_pready && !irq;

  // outputs whose logic waits for the tag sweep
  assign sweep_quiet = (port_req_ready == '0) && (port_rsp_valid == '0) && !host_req_valid
      && !host_wb_valid && !host_rsp_ready && !host_ack_ready && !host_snp_ready
      && !host_snp_rsp_valid;

  assert property (@(posedge clk) !rst_n && ntw_tb_pkg::cycle >= 1 |-> handshake_quiet)
  else ntw_tb_pkg::fail($sformatf({"valid or ready high in reset (req_ready %b, rsp_valid %b, host %b,",
                                   " axi aw %b w %b ar %b b %b r %b, pready %b, irq %b)"},
                                  $sampled(port_req_ready), $sampled(port_rsp_valid),
                                  $sampled({host_req_valid, host_wb_valid, host_rsp_ready,
                                            host_ack_ready, host_snp_ready, host_snp_rsp_valid}), $sampled(axi_aw_valid),
                                  $sampled(axi_w_valid), $sampled(axi_ar_valid),
                                  $sampled(axi_b_ready), $sampled(axi_r_ready),
                                  $sampled(apb_pready), $sampled(irq)));

  assert property (@(posedge clk) disable iff (!rst_n) !ports_open_q |-> sweep_quiet || (&port_req_ready))
  else ntw_tb_pkg::fail($sformatf("port or host handshake open before the sweep ended"));

  // sweep holds the ports and the host inputs closed
  assert property (@(posedge clk) disable iff (!rst_n)
                   !ports_open_q && !(|port_req_ready)
                   |-> !host_rsp_ready && !host_ack_ready && !host_snp_ready)
  else ntw_tb_pkg::fail($sformatf("host response or snoop ready before the sweep ended"));

  assert property (@(posedge clk) disable iff (!rst_n) ports_open_q |-> host_rsp_ready)
  else ntw_tb_pkg::fail($sformatf("host_rsp_ready low after the sweep"));

  assert property (@(posedge clk) disable iff (!rst_n) ports_open_q |-> host_ack_ready)
  else ntw_tb_pkg::fail($sformatf("host_ack_ready low after the sweep"));

  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_live && apb_psel && apb_penable |-> apb_pready)
  else ntw_tb_pkg::fail($sformatf("apb_pready low in an access phase"));

  // valid held and payload stable until the transfer
  for (genvar p = 0; p < Cfg.num_ports; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
                     port_rsp_valid[p] && !port_rsp_ready[p]
                     |=> port_rsp_valid[p] && $stable(port_rsp[p]))
    else ntw_tb_pkg::fail($sformatf("port %0d response dropped or changed before the transfer", p));

    assert property (@(posedge clk) disable iff (!rst_n)
                     port_rsp_valid[p] |-> port_rsp[p].status != ST_RSVD)
    else ntw_tb_pkg::fail($sformatf("port %0d response with status code 3", p));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   host_req_valid && !host_req_ready |=> host_req_valid && $stable(host_req))
  else ntw_tb_pkg::fail($sformatf("host request dropped or changed before the transfer"));

  assert property (@(posedge clk) disable iff (!rst_n)
                   host_snp_rsp_valid && !host_snp_rsp_ready
                   |=> host_snp_rsp_valid && $stable(host_snp_rsp))
  else ntw_tb_pkg::fail($sformatf("snoop response dropped or changed before the transfer"));

  assert property (@(posedge clk) disable iff (!rst_n)
                   host_wb_valid && !host_wb_ready |=> host_wb_valid && $stable(host_wb))
  else ntw_tb_pkg::fail($sformatf("host writeback dropped or changed before the transfer"));

  assert property (@(posedge clk) disable iff (!rst_n)
                   host_req_valid |-> host_req.id.kind == HID_MSHR && host_req.op != 2'd3)
  else ntw_tb_pkg::fail($sformatf("host request with id kind %0d or op code 3",
                                  $sampled(host_req.id.kind)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   host_wb_valid |-> host_wb.id.kind == HID_EVICT)
  else ntw_tb_pkg::fail($sformatf("host writeback with id kind %0d", $sampled(host_wb.id.kind)));

  for (genvar m = 0; m < Cfg.num_axi; m++) begin : g_axi
    logic [6:0] reads_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_q <= '0;
      end else if ((axi_ar_valid[m] && axi_ar_ready[m]) != (axi_r_valid[m] && axi_r_ready[m])) begin
        reads_q <= (axi_ar_valid[m] && axi_ar_ready[m]) ? reads_q + 7'd1 : reads_q - 7'd1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) reads_q <= 7'(ReadsInFlight))
    else ntw_tb_pkg::fail($sformatf("axi%0d has %0d reads outstanding", m, reads_q));

    assert property (@(posedge clk) disable iff (!rst_n)
                     axi_aw_valid[m] && !axi_aw_ready[m] |=> axi_aw_valid[m] && $stable(axi_aw[m]))
    else ntw_tb_pkg::fail($sformatf("axi%0d aw dropped or changed before the transfer", m));

    assert property (@(posedge clk) disable iff (!rst_n)
                     axi_w_valid[m] && !axi_w_ready[m] |=> axi_w_valid[m] && $stable(axi_w[m]))
    else ntw_tb_pkg::fail($sformatf("axi%0d w dropped or changed before the transfer", m));

    assert property (@(posedge clk) disable iff (!rst_n)
                     axi_ar_valid[m] && !axi_ar_ready[m] |=> axi_ar_valid[m] && $stable(axi_ar[m]))
    else ntw_tb_pkg::fail($sformatf("axi%0d ar dropped or changed before the transfer", m));

    assert property (@(posedge clk) disable iff (!rst_n)
                     axi_aw_valid[m] |-> axi_aw[m].len == 0 && axi_aw[m].size == 3'd6
                                         && axi_aw[m].burst == 2'd1 && axi_aw[m].addr[5:0] == 0)
    else ntw_tb_pkg::fail($sformatf("axi%0d aw is not one aligned 64-byte INCR beat", m));

    assert property (@(posedge clk) disable iff (!rst_n)
                     axi_ar_valid[m] |-> axi_ar[m].len == 0 && axi_ar[m].size == 3'd6
                                         && axi_ar[m].burst == 2'd1 && axi_ar[m].addr[5:0] == 0)
    else ntw_tb_pkg::fail($sformatf("axi%0d ar is not one aligned 64-byte INCR beat", m));

    assert property (@(posedge clk) disable iff (!rst_n)
                     axi_w_valid[m] |-> axi_w[m].last && axi_w[m].strb == '1)
    else ntw_tb_pkg::fail($sformatf("axi%0d w without last or with partial strobes", m));
  end

endmodule

bind ntw_top ntw_top_checker #(
  .Cfg(Cfg)
) u_top_checker (
  .*
);
