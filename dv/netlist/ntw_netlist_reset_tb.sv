`timescale 1ns / 1ps

module ntw_netlist_reset_tb;

  // widths of CfgNetlist: two ports, one AXI manager
  localparam integer Ports = 2;
  localparam integer ResetCycles = 8;
  localparam integer OpenBound = 264;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  wire [Ports-1:0] port_req_ready;
  wire [Ports-1:0] port_rsp_valid;
  wire host_req_valid;
  wire host_wb_valid;
  wire host_rsp_ready;
  wire host_ack_ready;
  wire host_snp_ready;
  wire host_snp_rsp_valid;
  wire axi_aw_valid;
  wire axi_w_valid;
  wire axi_b_ready;
  wire axi_ar_valid;
  wire axi_r_ready;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  // Valid and select inputs are held low and ready inputs high. Every data
  // input is left open, so it is unknown throughout.
  ntw_netlist_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_req_valid({Ports{1'b0}}),
      .port_req_ready(port_req_ready),
      .port_req(),
      .port_rsp_valid(port_rsp_valid),
      .port_rsp_ready({Ports{1'b1}}),
      .port_rsp(),
      .host_req_valid(host_req_valid),
      .host_req_ready(1'b1),
      .host_req(),
      .host_wb_valid(host_wb_valid),
      .host_wb_ready(1'b1),
      .host_wb(),
      .host_rsp_valid(1'b0),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp(),
      .host_ack_valid(1'b0),
      .host_ack_ready(host_ack_ready),
      .host_ack(),
      .host_snp_valid(1'b0),
      .host_snp_ready(host_snp_ready),
      .host_snp(),
      .host_snp_rsp_valid(host_snp_rsp_valid),
      .host_snp_rsp_ready(1'b1),
      .host_snp_rsp(),
      .axi_aw_valid(axi_aw_valid),
      .axi_aw_ready(1'b1),
      .axi_aw(),
      .axi_w_valid(axi_w_valid),
      .axi_w_ready(1'b1),
      .axi_w(),
      .axi_b_valid(1'b0),
      .axi_b_ready(axi_b_ready),
      .axi_b(),
      .axi_ar_valid(axi_ar_valid),
      .axi_ar_ready(1'b1),
      .axi_ar(),
      .axi_r_valid(1'b0),
      .axi_r_ready(axi_r_ready),
      .axi_r(),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(),
      .apb_paddr(),
      .apb_pwdata(),
      .apb_pstrb(),
      .apb_prdata(),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  wire [Ports*2+14-1:0] control = {
    port_req_ready, port_rsp_valid, host_req_valid, host_wb_valid, host_rsp_ready,
    host_ack_ready, host_snp_ready, host_snp_rsp_valid, axi_aw_valid, axi_w_valid,
    axi_b_ready, axi_ar_valid, axi_r_ready, apb_pready, apb_pslverr, irq
  };

  task report_unknown;
    begin
      $display("  port_req_ready %b port_rsp_valid %b", port_req_ready, port_rsp_valid);
      $display("  host req %b wb %b rsp_ready %b ack_ready %b snp_ready %b snp_rsp %b",
               host_req_valid, host_wb_valid, host_rsp_ready, host_ack_ready, host_snp_ready,
               host_snp_rsp_valid);
      $display("  axi aw %b w %b b_ready %b ar %b r_ready %b", axi_aw_valid, axi_w_valid,
               axi_b_ready, axi_ar_valid, axi_r_ready);
      $display("  apb pready %b pslverr %b irq %b", apb_pready, apb_pslverr, irq);
    end
  endtask

  // first cycle after release, then every cycle until the ports open
  integer cycle;
  integer errors;
  initial begin
    errors = 0;
    repeat (ResetCycles) @(posedge clk);
    #2 rst_n = 1'b1;
    for (cycle = 1; cycle <= OpenBound && port_req_ready !== {Ports{1'b1}}; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      if (^control === 1'bx) begin
        if (errors == 0) begin
          $display("ERROR: control output unknown in cycle %0d after reset", cycle);
          report_unknown;
        end
        errors = errors + 1;
      end
    end
    if (cycle == 1) begin
      $display("ERROR: no cycle after reset was checked");
      errors = errors + 1;
    end
    if (port_req_ready !== {Ports{1'b1}}) begin
      $display("ERROR: request ports not open %0d cycles after reset", OpenBound);
      errors = errors + 1;
    end
    $display("cycles checked %0d, cycles with an unknown control output %0d", cycle - 1, errors);
    if (errors == 0) $display("RESET PASSED");
    else $display("RESET FAILED");
    $finish;
  end

endmodule
