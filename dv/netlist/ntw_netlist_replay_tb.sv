`timescale 1ns / 1ps

module ntw_netlist_replay_tb;

`include "replay.svh"

  localparam integer MaxResponses = 4096;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg [InputBits-1:0] vector_in;
  reg [OutputBits-1:0] rtl_out;
  reg [OutputBits-1:0] care;
  wire [OutputBits-1:0] vector_out;

  // inputs, in the order of the vector file
  wire rst_n;
  wire [Ports-1:0] port_req_valid;
  wire [Ports*ReqBits-1:0] port_req;
  wire [Ports-1:0] port_rsp_ready;
  wire host_req_ready;
  wire host_wb_ready;
  wire host_rsp_valid;
  wire [HostRspBits-1:0] host_rsp;
  wire host_ack_valid;
  wire [HostAckBits-1:0] host_ack;
  wire host_snp_valid;
  wire [HostSnpBits-1:0] host_snp;
  wire host_snp_rsp_ready;
  wire [Managers-1:0] axi_aw_ready;
  wire [Managers-1:0] axi_w_ready;
  wire [Managers-1:0] axi_b_valid;
  wire [Managers*AxiBBits-1:0] axi_b;
  wire [Managers-1:0] axi_ar_ready;
  wire [Managers-1:0] axi_r_valid;
  wire [Managers*AxiRBits-1:0] axi_r;
  wire apb_psel;
  wire apb_penable;
  wire apb_pwrite;
  wire [11:0] apb_paddr;
  wire [31:0] apb_pwdata;
  wire [3:0] apb_pstrb;

  assign {
    rst_n, port_req_valid, port_req, port_rsp_ready, host_req_ready, host_wb_ready,
    host_rsp_valid, host_rsp, host_ack_valid, host_ack, host_snp_valid, host_snp,
    host_snp_rsp_ready, axi_aw_ready, axi_w_ready, axi_b_valid, axi_b, axi_ar_ready,
    axi_r_valid, axi_r, apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb
  } = vector_in;

  // outputs
  wire [Ports-1:0] port_req_ready;
  wire [Ports-1:0] port_rsp_valid;
  wire [Ports*RspBits-1:0] port_rsp;
  wire host_req_valid;
  wire [HostReqBits-1:0] host_req;
  wire host_wb_valid;
  wire [HostWbBits-1:0] host_wb;
  wire host_rsp_ready;
  wire host_ack_ready;
  wire host_snp_ready;
  wire host_snp_rsp_valid;
  wire [HostSnpRspBits-1:0] host_snp_rsp;
  wire [Managers-1:0] axi_aw_valid;
  wire [Managers*AxiAxBits-1:0] axi_aw;
  wire [Managers-1:0] axi_w_valid;
  wire [Managers*AxiWBits-1:0] axi_w;
  wire [Managers-1:0] axi_b_ready;
  wire [Managers-1:0] axi_ar_valid;
  wire [Managers*AxiAxBits-1:0] axi_ar;
  wire [Managers-1:0] axi_r_ready;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  assign vector_out = {
    port_req_ready, port_rsp_valid, port_rsp, host_req_valid, host_req, host_wb_valid, host_wb,
    host_rsp_ready, host_ack_ready, host_snp_ready, host_snp_rsp_valid, host_snp_rsp,
    axi_aw_valid, axi_aw, axi_w_valid, axi_w, axi_b_ready, axi_ar_valid, axi_ar, axi_r_ready,
    apb_prdata, apb_pready, apb_pslverr, irq
  };

  ntw_netlist_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_req_valid(port_req_valid),
      .port_req_ready(port_req_ready),
      .port_req(port_req),
      .port_rsp_valid(port_rsp_valid),
      .port_rsp_ready(port_rsp_ready),
      .port_rsp(port_rsp),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req(host_req),
      .host_wb_valid(host_wb_valid),
      .host_wb_ready(host_wb_ready),
      .host_wb(host_wb),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp(host_rsp),
      .host_ack_valid(host_ack_valid),
      .host_ack_ready(host_ack_ready),
      .host_ack(host_ack),
      .host_snp_valid(host_snp_valid),
      .host_snp_ready(host_snp_ready),
      .host_snp(host_snp),
      .host_snp_rsp_valid(host_snp_rsp_valid),
      .host_snp_rsp_ready(host_snp_rsp_ready),
      .host_snp_rsp(host_snp_rsp),
      .axi_aw_valid(axi_aw_valid),
      .axi_aw_ready(axi_aw_ready),
      .axi_aw(axi_aw),
      .axi_w_valid(axi_w_valid),
      .axi_w_ready(axi_w_ready),
      .axi_w(axi_w),
      .axi_b_valid(axi_b_valid),
      .axi_b_ready(axi_b_ready),
      .axi_b(axi_b),
      .axi_ar_valid(axi_ar_valid),
      .axi_ar_ready(axi_ar_ready),
      .axi_ar(axi_ar),
      .axi_r_valid(axi_r_valid),
      .axi_r_ready(axi_r_ready),
      .axi_r(axi_r),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // reference model responses, in the order the RTL run checked them
  reg [RspBits-1:0] wanted_rsp[0:MaxResponses-1];
  integer wanted_port[0:MaxResponses-1];
  integer wanted_count;
  integer next_wanted[0:Ports-1];

  integer vector_file;
  integer rsp_file;
  integer cycle;
  integer mismatches;
  integer rsp_checked;
  integer rsp_errors;
  integer fields;
  integer port;
  integer idx;
  reg [RspBits-1:0] rsp_word;
  reg [OutputBits-1:0] difference;
  reg done;

  // differing output bits, numbered from the last output (irq) up
  integer bit_index;
  integer shown;

  task report_mismatch;
    begin
      $display("ERROR cycle %0d: outputs differ from the RTL run", cycle);
      shown = 0;
      for (bit_index = 0; bit_index < OutputBits; bit_index = bit_index + 1) begin
        if (care[bit_index] && vector_out[bit_index] !== rtl_out[bit_index] && shown < 8) begin
          $display("  output bit %0d: netlist %b, rtl %b", bit_index, vector_out[bit_index],
                   rtl_out[bit_index]);
          shown = shown + 1;
        end
      end
    end
  endtask

  initial begin
    mismatches = 0;
    rsp_checked = 0;
    rsp_errors = 0;
    wanted_count = 0;
    done = 1'b0;
    for (port = 0; port < Ports; port = port + 1) next_wanted[port] = 0;

    rsp_file = $fopen(`NTW_REPLAY_RSP, "r");
    vector_file = $fopen(`NTW_REPLAY_VEC, "r");
    if (rsp_file == 0 || vector_file == 0) begin
      $display("ERROR: cannot open %s or %s", `NTW_REPLAY_VEC, `NTW_REPLAY_RSP);
      $display("REPLAY FAILED");
      $finish;
    end
    fields = $fscanf(rsp_file, "%d %h\n", port, rsp_word);
    while (fields == 2 && wanted_count < MaxResponses) begin
      wanted_port[wanted_count] = port;
      wanted_rsp[wanted_count] = rsp_word;
      wanted_count = wanted_count + 1;
      fields = $fscanf(rsp_file, "%d %h\n", port, rsp_word);
    end
    $fclose(rsp_file);

    // reset is asserted from time 0, as in the RTL run
    vector_in = {InputBits{1'b0}};
    cycle = 0;
    while (!done) begin
      @(negedge clk);
      fields = $fscanf(vector_file, "%h %h %h\n", vector_in, rtl_out, care);
      if (fields != 3) begin
        done = 1'b1;
      end else begin
        cycle = cycle + 1;
        #1;
        difference = (vector_out ^ rtl_out) & care;
        if (difference !== {OutputBits{1'b0}}) begin
          if (mismatches < 10) report_mismatch;
          mismatches = mismatches + 1;
        end

        // every response taken is checked against the next one of its port
        for (port = 0; port < Ports; port = port + 1) begin
          if (port_rsp_valid[port] === 1'b1 && port_rsp_ready[port] === 1'b1) begin
            idx = next_wanted[port];
            while (idx < wanted_count && wanted_port[idx] != port) idx = idx + 1;
            if (idx >= wanted_count) begin
              $display("ERROR cycle %0d: port %0d response %h beyond the reference model's",
                       cycle, port, port_rsp[port*RspBits+:RspBits]);
              rsp_errors = rsp_errors + 1;
            end else begin
              if (port_rsp[port*RspBits+:RspBits] !== wanted_rsp[idx]) begin
                if (rsp_errors < 10) begin
                  $display("ERROR cycle %0d: port %0d response %h, reference model %h", cycle,
                           port, port_rsp[port*RspBits+:RspBits], wanted_rsp[idx]);
                end
                rsp_errors = rsp_errors + 1;
              end
              rsp_checked = rsp_checked + 1;
              next_wanted[port] = idx + 1;
            end
          end
        end
      end
    end
    $fclose(vector_file);

    $display("cycles %0d, cycles differing from the RTL run %0d", cycle, mismatches);
    $display("responses checked %0d of %0d, wrong %0d", rsp_checked, wanted_count, rsp_errors);
    if (mismatches == 0 && rsp_errors == 0 && rsp_checked == wanted_count && wanted_count > 0
        && wanted_count < MaxResponses && cycle > 0) begin
      $display("REPLAY PASSED");
    end else begin
      $display("REPLAY FAILED");
    end
    $finish;
  end

endmodule
