module ntw_netlist_tb;
  import ntw_pkg::*;
  import ntw_tb_pkg::*;
  import ntw_netlist_pkg::*;

  localparam cfg_t Cfg = CfgNetlist;
  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Managers = Cfg.num_axi;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned OpenBound = 264;

  // address map, as in the top-level testbench
  localparam logic [AddrWidth-1:0] HostBase = 48'h0000_1000_0000;
  localparam logic [AddrWidth-1:0] DevBase = 48'h0000_4000_0000;
  localparam logic [AddrWidth-1:0] DevSize = 48'h0000_4000_0000;
  localparam logic [AddrWidth-1:0] BiasBase = DevBase;
  localparam logic [AddrWidth-1:0] HostBiasBase = DevBase + 48'h0100_0000;
  localparam logic [AddrWidth-1:0] DevBiasBase = DevBase + 48'h0200_0000;
  localparam logic [AddrWidth-1:0] DevBiasSize = 48'h0400_0000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic [Ports-1:0] port_req_valid;
  logic [Ports-1:0] port_req_ready;
  req_t [Ports-1:0] port_req;
  logic [Ports-1:0] port_rsp_valid;
  logic [Ports-1:0] port_rsp_ready;
  rsp_t [Ports-1:0] port_rsp;
  logic host_req_valid;
  logic host_req_ready;
  host_req_t host_req;
  logic host_wb_valid;
  logic host_wb_ready;
  host_wb_t host_wb;
  logic host_rsp_valid;
  logic host_rsp_ready;
  host_rsp_t host_rsp;
  logic host_ack_valid;
  logic host_ack_ready;
  host_ack_t host_ack;
  logic host_snp_valid;
  logic host_snp_ready;
  host_snp_t host_snp;
  logic host_snp_rsp_valid;
  logic host_snp_rsp_ready;
  host_snp_rsp_t host_snp_rsp;
  logic [Managers-1:0] axi_aw_valid;
  logic [Managers-1:0] axi_aw_ready;
  axi_ax_t [Managers-1:0] axi_aw;
  logic [Managers-1:0] axi_w_valid;
  logic [Managers-1:0] axi_w_ready;
  axi_w_t [Managers-1:0] axi_w;
  logic [Managers-1:0] axi_b_valid;
  logic [Managers-1:0] axi_b_ready;
  axi_b_t [Managers-1:0] axi_b;
  logic [Managers-1:0] axi_ar_valid;
  logic [Managers-1:0] axi_ar_ready;
  axi_ax_t [Managers-1:0] axi_ar;
  logic [Managers-1:0] axi_r_valid;
  logic [Managers-1:0] axi_r_ready;
  axi_r_t [Managers-1:0] axi_r;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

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

  // memory and host models of the top-level testbench
  for (genvar m = 0; m < Managers; m++) begin : g_mem
    ntw_tb_axi_mem #(
        .Index(m)
    ) u_mem (
        .clk(clk),
        .rst_n(rst_n),
        .aw_valid(axi_aw_valid[m]),
        .aw_ready(axi_aw_ready[m]),
        .aw(axi_aw[m]),
        .w_valid(axi_w_valid[m]),
        .w_ready(axi_w_ready[m]),
        .w(axi_w[m]),
        .b_valid(axi_b_valid[m]),
        .b_ready(axi_b_ready[m]),
        .b(axi_b[m]),
        .ar_valid(axi_ar_valid[m]),
        .ar_ready(axi_ar_ready[m]),
        .ar(axi_ar[m]),
        .r_valid(axi_r_valid[m]),
        .r_ready(axi_r_ready[m]),
        .r(axi_r[m])
    );
  end

  ntw_tb_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(host_req_valid),
      .req_ready(host_req_ready),
      .req(host_req),
      .wb_valid(host_wb_valid),
      .wb_ready(host_wb_ready),
      .wb(host_wb),
      .rsp_valid(host_rsp_valid),
      .rsp_ready(host_rsp_ready),
      .rsp(host_rsp),
      .ack_valid(host_ack_valid),
      .ack_ready(host_ack_ready),
      .ack(host_ack),
      .snp_valid(host_snp_valid),
      .snp_ready(host_snp_ready),
      .snp(host_snp),
      .snp_rsp_valid(host_snp_rsp_valid),
      .snp_rsp_ready(host_snp_rsp_ready),
      .snp_rsp(host_snp_rsp)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ref_model model;
  logic [ReqTagWidth-1:0] next_tag;

  // vectors for the gate-level replay
  //
  // Every cycle, at the falling edge, the inputs of the design, its outputs and a mask of
  // the outputs that are defined in that cycle are written to one line. Data outputs count
  // only while their valid is high, and nothing counts while reset is asserted.
  localparam int unsigned InputBits = $bits({
    rst_n, port_req_valid, port_req, port_rsp_ready, host_req_ready, host_wb_ready,
    host_rsp_valid, host_rsp, host_ack_valid, host_ack, host_snp_valid, host_snp,
    host_snp_rsp_ready, axi_aw_ready, axi_w_ready, axi_b_valid, axi_b, axi_ar_ready,
    axi_r_valid, axi_r, apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb
  });
  localparam int unsigned OutputBits = $bits({
    port_req_ready, port_rsp_valid, port_rsp, host_req_valid, host_req, host_wb_valid, host_wb,
    host_rsp_ready, host_ack_ready, host_snp_ready, host_snp_rsp_valid, host_snp_rsp,
    axi_aw_valid, axi_aw, axi_w_valid, axi_w, axi_b_ready, axi_ar_valid, axi_ar, axi_r_ready,
    apb_prdata, apb_pready, apb_pslverr, irq
  });

  int vector_file;
  int expect_file;
  logic [InputBits-1:0] vector_in;
  logic [OutputBits-1:0] vector_out;
  logic [OutputBits-1:0] vector_care;
  rsp_t [Ports-1:0] port_rsp_care;
  axi_ax_t [Managers-1:0] axi_aw_care;
  axi_w_t [Managers-1:0] axi_w_care;
  axi_ax_t [Managers-1:0] axi_ar_care;

  assign vector_in = {
    rst_n, port_req_valid, port_req, port_rsp_ready, host_req_ready, host_wb_ready,
    host_rsp_valid, host_rsp, host_ack_valid, host_ack, host_snp_valid, host_snp,
    host_snp_rsp_ready, axi_aw_ready, axi_w_ready, axi_b_valid, axi_b, axi_ar_ready,
    axi_r_valid, axi_r, apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb
  };
  assign vector_out = {
    port_req_ready, port_rsp_valid, port_rsp, host_req_valid, host_req, host_wb_valid, host_wb,
    host_rsp_ready, host_ack_ready, host_snp_ready, host_snp_rsp_valid, host_snp_rsp,
    axi_aw_valid, axi_aw, axi_w_valid, axi_w, axi_b_ready, axi_ar_valid, axi_ar, axi_r_ready,
    apb_prdata, apb_pready, apb_pslverr, irq
  };

  always_comb begin
    for (int p = 0; p < Ports; p++) port_rsp_care[p] = port_rsp_valid[p] ? '1 : '0;
    for (int m = 0; m < Managers; m++) begin
      axi_aw_care[m] = axi_aw_valid[m] ? '1 : '0;
      axi_w_care[m]  = axi_w_valid[m] ? '1 : '0;
      axi_ar_care[m] = axi_ar_valid[m] ? '1 : '0;
    end
    vector_care = {
      {Ports{1'b1}}, {Ports{1'b1}}, port_rsp_care, 1'b1, {$bits(host_req){host_req_valid}},
      1'b1, {$bits(host_wb){host_wb_valid}}, 1'b1, 1'b1, 1'b1, 1'b1,
      {$bits(host_snp_rsp){host_snp_rsp_valid}}, {Managers{1'b1}}, axi_aw_care,
      {Managers{1'b1}}, axi_w_care, {Managers{1'b1}}, {Managers{1'b1}}, axi_ar_care,
      {Managers{1'b1}}, {32{apb_psel && apb_penable && apb_pready && !apb_pwrite}}, 1'b1,
      {apb_psel && apb_penable && apb_pready}, 1'b1
    };
    if (!rst_n) vector_care = '0;
  end

  always @(negedge clk) begin
    if (vector_file != 0) $fdisplay(vector_file, "%h %h %h", vector_in, vector_out, vector_care);
  end

  // port widths for the replay bench, which cannot read the package
  task automatic write_widths(string path);
    int file;
    file = $fopen(path, "w");
    $fdisplay(file, "localparam integer Ports = %0d;", Ports);
    $fdisplay(file, "localparam integer Managers = %0d;", Managers);
    $fdisplay(file, "localparam integer InputBits = %0d;", InputBits);
    $fdisplay(file, "localparam integer OutputBits = %0d;", OutputBits);
    $fdisplay(file, "localparam integer ReqBits = %0d;", $bits(req_t));
    $fdisplay(file, "localparam integer RspBits = %0d;", $bits(rsp_t));
    $fdisplay(file, "localparam integer HostReqBits = %0d;", $bits(host_req));
    $fdisplay(file, "localparam integer HostWbBits = %0d;", $bits(host_wb));
    $fdisplay(file, "localparam integer HostRspBits = %0d;", $bits(host_rsp));
    $fdisplay(file, "localparam integer HostAckBits = %0d;", $bits(host_ack));
    $fdisplay(file, "localparam integer HostSnpBits = %0d;", $bits(host_snp));
    $fdisplay(file, "localparam integer HostSnpRspBits = %0d;", $bits(host_snp_rsp));
    $fdisplay(file, "localparam integer AxiAxBits = %0d;", $bits(axi_ax_t));
    $fdisplay(file, "localparam integer AxiWBits = %0d;", $bits(axi_w_t));
    $fdisplay(file, "localparam integer AxiBBits = %0d;", $bits(axi_b_t));
    $fdisplay(file, "localparam integer AxiRBits = %0d;", $bits(axi_r_t));
    $fclose(file);
  endtask

  final begin
    if (vector_file != 0) $fclose(vector_file);
    if (expect_file != 0) $fclose(expect_file);
  end

  // apb driver
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    int unsigned waited;
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b1;
    apb_paddr <= addr;
    apb_pwdata <= data;
    apb_pstrb <= 4'hF;
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready && waited < 64);
    check(apb_pready, $sformatf("apb write to %h never completed", addr));
    check(!apb_pslverr, $sformatf("apb write %h = %h got PSLVERR", addr, data));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // device window and bias table, as the top-level testbench sets them up
  task automatic configure();
    line_t zero;
    zero = '0;
    model.devmem_base = DevBase;
    model.devmem_size = DevSize;
    u_host.devmem_base = DevBase;
    u_host.devmem_size = DevSize;
    for (int unsigned line = 0; line < (DevSize >> PageOffsetWidth) / 512; line++) begin
      device_store.write((BiasBase >> LineOffsetWidth) + 42'(line), zero, '1);
    end
    for (int unsigned page = 0; page < DevBiasSize >> PageOffsetWidth; page += 64) begin
      line_t table_line;
      logic [AddrWidth-1:0] word_addr;
      word_addr = BiasBase + 48'(8 * ((((DevBiasBase - DevBase) >> PageOffsetWidth) + page) / 64));
      table_line = device_store.read(word_addr >> LineOffsetWidth);
      table_line[8*word_addr[5:0]+:64] = '1;
      device_store.write(word_addr >> LineOffsetWidth, table_line, '1);
    end
    repeat (4) @(posedge clk);
    apb_write(12'h010, DevBase[31:0]);
    apb_write(12'h014, 32'(DevBase[47:32]));
    apb_write(12'h018, DevSize[31:0]);
    apb_write(12'h01C, 32'(DevSize[47:32]));
    apb_write(12'h020, BiasBase[31:0]);
    apb_write(12'h024, 32'(BiasBase[47:32]));
  endtask

  // one request on port p, checked against the reference model
  task automatic run_request(int unsigned p, req_t request);
    expect_t expected;
    int unsigned waited;
    request.tag = next_tag;
    next_tag++;
    port_req[p] <= request;
    port_req_valid[p] <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!port_req_ready[p] && waited < Watchdog);
    port_req_valid[p] <= 1'b0;
    expected = model.apply(request);
    waited = 0;
    while (!port_rsp_valid[p] && waited < Watchdog) begin
      @(posedge clk);
      waited++;
    end
    if (!port_rsp_valid[p]) begin
      fail($sformatf("port %0d %s %h: no response in %0d cycles", p, request.op.name(),
                     request.addr, Watchdog));
      return;
    end
    check(port_rsp[p].tag == request.tag,
          $sformatf("port %0d: tag %0d, expected %0d", p, port_rsp[p].tag, request.tag));
    check(port_rsp[p].status == expected.status,
          $sformatf("port %0d %s %h: status %s, expected %s", p, request.op.name(), request.addr,
                    port_rsp[p].status.name(), expected.status.name()));
    check(port_rsp[p].data === expected.data,
          $sformatf("port %0d %s %h: data %h, expected %h", p, request.op.name(), request.addr,
                    port_rsp[p].data, expected.data));
    if (expect_file != 0) begin
      rsp_t wanted;
      wanted.tag = request.tag;
      wanted.status = expected.status;
      wanted.data = expected.data;
      $fdisplay(expect_file, "%0d %h", p, wanted);
    end
    @(posedge clk);
  endtask

  function automatic req_t make_request(opcode_e op, logic [AddrWidth-1:0] addr);
    req_t request;
    request = '0;
    request.op = op;
    request.addr = addr;
    if (op == OP_WRITE) begin
      for (int w = 0; w < WordsPerLine; w++) request.data[64*w+:64] = {$urandom, $urandom};
      request.be = {$urandom, $urandom};
    end
    return request;
  endfunction

  // reads and writes in the host, host-bias and device-bias classes
  initial begin
    logic [AddrWidth-1:0] bases[3];
    line_addr_t written[$];
    int unsigned seed;
    int unsigned requests;
    int unsigned tag_step;
    string vector_path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", requests)) requests = 24;
    // With +alias the three lines of a set index differ in set index bits 2 and 3 instead of
    // the tag, so below 16 sets they are told apart only by the bits above the set count.
    tag_step = $test$plusargs("alias") ? 4 : 256;
    vector_file = 0;
    expect_file = 0;
    if ($value$plusargs("vectors=%s", vector_path)) begin
      write_widths({vector_path, ".svh"});
      vector_file = $fopen({vector_path, ".vec"}, "w");
      expect_file = $fopen({vector_path, ".rsp"}, "w");
    end
    void'($urandom(seed));
    bases = '{HostBase, HostBiasBase, DevBiasBase};
    device_store = new(1'b0);
    host_store = new(1'b1);
    model = new;
    next_tag = '0;
    rst_n = 1'b0;
    port_req_valid = '0;
    port_req = '0;
    port_rsp_ready = '1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    configure();
    u_host.check_rsp_ready = 1'b1;

    begin
      int unsigned waited;
      waited = 0;
      while (port_req_ready != '1 && waited < OpenBound) begin
        @(posedge clk);
        waited++;
      end
      check(port_req_ready == '1, "request ports never opened after reset");
    end

    for (int c = 0; c < 3; c++) begin
      int unsigned p;
      p = c % Ports;
      for (int i = 0; i < int'(requests); i++) begin
        logic [AddrWidth-1:0] addr;
        int unsigned line;
        // twelve lines over four sets, three to a set at any set count
        line = $urandom % 12;
        addr = bases[c] + 48'(64 * (line % 4 + tag_step * (line / 4)));
        if ($urandom % 2) begin
          run_request(p, make_request(OP_WRITE, addr));
          written.push_back(addr >> LineOffsetWidth);
        end else begin
          run_request(p, make_request(OP_READ, addr));
        end
      end
    end
    foreach (written[i]) run_request(i % Ports, make_request(OP_READ, {written[i], 6'b0}));

    $display("checks run %0d, errors %0d", checks_run, errors_seen);
    if (errors_seen == 0 && checks_run >= 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
