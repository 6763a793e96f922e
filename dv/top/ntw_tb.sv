module ntw_tb;
  import ntw_pkg::*;
  import ntw_tb_pkg::*;

`ifdef NTW_SMALL
  localparam cfg_t Cfg = CfgSmall;
  localparam string BuildName = "small";
  localparam real HostLinesPerCycle = 0.390625;
`else
  localparam cfg_t Cfg = CfgLarge;
  localparam string BuildName = "large";
  localparam real HostLinesPerCycle = 0.78125;
`endif
  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Managers = Cfg.num_axi;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned SetBits = line_set_bits(Cfg);
  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned OpenBound = 264;

  // address map of the tests
  localparam logic [AddrWidth-1:0] HostBase = 48'h0000_1000_0000;
  localparam logic [AddrWidth-1:0] DevBase = 48'h0000_4000_0000;
  localparam logic [AddrWidth-1:0] DevSize = 48'h0000_4000_0000;
  localparam logic [AddrWidth-1:0] BiasBase = DevBase;
  localparam logic [AddrWidth-1:0] HostBiasBase = DevBase + 48'h0100_0000;
  localparam logic [AddrWidth-1:0] DevBiasBase = DevBase + 48'h0200_0000;
  localparam logic [AddrWidth-1:0] DevBiasSize = 48'h0400_0000;

  typedef enum int {
    CLASS_HOST,
    CLASS_HOST_BIAS,
    CLASS_DEV_BIAS
  } class_e;

  typedef enum int {
    MODE_PREDICT,
    MODE_ORDER,
    MODE_CAPTURE
  } mode_e;

  typedef struct {
    req_t request;
    mode_e mode;
    int slot;
    logic [WordsPerLine-1:0] word_mask;
  } item_t;

  typedef struct {
    item_t item;
    expect_t expected;
    longint unsigned accepted;
  } flight_t;

  // clock, reset and the block
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit selftest = 1'b0;
  logic dut_rst_n;
  assign dut_rst_n = rst_n && !selftest;

  always #1 clk = ~clk;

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

`ifdef NTW_MODELS_ONLY
  // models alone, for their self-test while the block does not build
  assign port_req_ready = '0;
  assign port_rsp_valid = '0;
  assign port_rsp = '0;
  assign host_req_valid = 1'b0;
  assign host_req = '0;
  assign host_wb_valid = 1'b0;
  assign host_wb = '0;
  assign host_rsp_ready = 1'b0;
  assign host_ack_ready = 1'b0;
  assign host_snp_ready = 1'b0;
  assign host_snp_rsp_valid = 1'b0;
  assign host_snp_rsp = '0;
  assign axi_aw_valid = '0;
  assign axi_aw = '0;
  assign axi_w_valid = '0;
  assign axi_w = '0;
  assign axi_b_ready = '0;
  assign axi_ar_valid = '0;
  assign axi_ar = '0;
  assign axi_r_ready = '0;
  assign apb_prdata = '0;
  assign apb_pready = 1'b0;
  assign apb_pslverr = 1'b0;
  assign irq = 1'b0;
`elsif NTW_SMALL
  ntw_small u_dut (
`else
  ntw_large u_dut (
`endif
`ifndef NTW_MODELS_ONLY
    .clk(clk),
    .rst_n(dut_rst_n),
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
`endif

  // model side of the channels; the self-test drives manager 0 and the host link itself
  logic [Managers-1:0] mem_aw_valid;
  axi_ax_t [Managers-1:0] mem_aw;
  logic [Managers-1:0] mem_w_valid;
  axi_w_t [Managers-1:0] mem_w;
  logic [Managers-1:0] mem_b_ready;
  logic [Managers-1:0] mem_ar_valid;
  axi_ax_t [Managers-1:0] mem_ar;
  logic [Managers-1:0] mem_r_ready;
  logic drive_aw_valid;
  axi_ax_t drive_aw;
  logic drive_w_valid;
  axi_w_t drive_w;
  logic drive_ar_valid;
  axi_ax_t drive_ar;
  logic drive_host_req_valid;
  host_req_t drive_host_req;
  logic drive_host_wb_valid;
  host_wb_t drive_host_wb;
  logic drive_snp_rsp_valid;
  host_snp_rsp_t drive_snp_rsp;
  logic model_host_req_valid;
  host_req_t model_host_req;
  logic model_host_wb_valid;
  host_wb_t model_host_wb;
  logic model_rsp_ready;
  logic model_ack_ready;
  logic model_snp_ready;
  logic model_snp_rsp_valid;
  host_snp_rsp_t model_snp_rsp;

  always_comb begin
    mem_aw_valid = axi_aw_valid;
    mem_aw = axi_aw;
    mem_w_valid = axi_w_valid;
    mem_w = axi_w;
    mem_b_ready = axi_b_ready;
    mem_ar_valid = axi_ar_valid;
    mem_ar = axi_ar;
    mem_r_ready = axi_r_ready;
    model_host_req_valid = host_req_valid;
    model_host_req = host_req;
    model_host_wb_valid = host_wb_valid;
    model_host_wb = host_wb;
    model_rsp_ready = host_rsp_ready;
    model_ack_ready = host_ack_ready;
    model_snp_ready = host_snp_ready;
    model_snp_rsp_valid = host_snp_rsp_valid;
    model_snp_rsp = host_snp_rsp;
    if (selftest) begin
      mem_aw_valid[0] = drive_aw_valid;
      mem_aw[0] = drive_aw;
      mem_w_valid[0] = drive_w_valid;
      mem_w[0] = drive_w;
      mem_b_ready[0] = 1'b1;
      mem_ar_valid[0] = drive_ar_valid;
      mem_ar[0] = drive_ar;
      mem_r_ready[0] = 1'b1;
      model_host_req_valid = drive_host_req_valid;
      model_host_req = drive_host_req;
      model_host_wb_valid = drive_host_wb_valid;
      model_host_wb = drive_host_wb;
      model_rsp_ready = 1'b1;
      model_ack_ready = 1'b1;
      model_snp_ready = 1'b1;
      model_snp_rsp_valid = drive_snp_rsp_valid;
      model_snp_rsp = drive_snp_rsp;
    end
  end

  for (genvar m = 0; m < Managers; m++) begin : g_mem
    ntw_tb_axi_mem #(
      .Index(m)
    ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(mem_aw_valid[m]),
      .aw_ready(axi_aw_ready[m]),
      .aw(mem_aw[m]),
      .w_valid(mem_w_valid[m]),
      .w_ready(axi_w_ready[m]),
      .w(mem_w[m]),
      .b_valid(axi_b_valid[m]),
      .b_ready(mem_b_ready[m]),
      .b(axi_b[m]),
      .ar_valid(mem_ar_valid[m]),
      .ar_ready(axi_ar_ready[m]),
      .ar(mem_ar[m]),
      .r_valid(axi_r_valid[m]),
      .r_ready(mem_r_ready[m]),
      .r(axi_r[m])
    );
  end

  ntw_tb_host u_host (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(model_host_req_valid),
    .req_ready(host_req_ready),
    .req(model_host_req),
    .wb_valid(model_host_wb_valid),
    .wb_ready(host_wb_ready),
    .wb(model_host_wb),
    .rsp_valid(host_rsp_valid),
    .rsp_ready(model_rsp_ready),
    .rsp(host_rsp),
    .ack_valid(host_ack_valid),
    .ack_ready(model_ack_ready),
    .ack(host_ack),
    .snp_valid(host_snp_valid),
    .snp_ready(model_snp_ready),
    .snp(host_snp),
    .snp_rsp_valid(model_snp_rsp_valid),
    .snp_rsp_ready(host_snp_rsp_ready),
    .snp_rsp(model_snp_rsp)
  );

  // knobs for every memory model at once
  task automatic set_axi_ready(int unsigned pct);
    for (int m = 0; m < Managers; m++) begin
      case (m)
        0: begin g_mem[0].u_mem.aw_ready_pct = pct; g_mem[0].u_mem.w_ready_pct = pct;
                 g_mem[0].u_mem.ar_ready_pct = pct; end
`ifndef NTW_SMALL
        1: begin g_mem[1].u_mem.aw_ready_pct = pct; g_mem[1].u_mem.w_ready_pct = pct;
                 g_mem[1].u_mem.ar_ready_pct = pct; end
        2: begin g_mem[2].u_mem.aw_ready_pct = pct; g_mem[2].u_mem.w_ready_pct = pct;
                 g_mem[2].u_mem.ar_ready_pct = pct; end
        3: begin g_mem[3].u_mem.aw_ready_pct = pct; g_mem[3].u_mem.w_ready_pct = pct;
                 g_mem[3].u_mem.ar_ready_pct = pct; end
`endif
        default: ;
      endcase
    end
  endtask

  function automatic longint unsigned axi_read_beats();
    longint unsigned total;
    total = g_mem[0].u_mem.read_beats;
`ifndef NTW_SMALL
    total += g_mem[1].u_mem.read_beats + g_mem[2].u_mem.read_beats + g_mem[3].u_mem.read_beats;
`endif
    return total;
  endfunction

  function automatic longint unsigned manager_beats(int unsigned manager, bit write);
    unique case (manager)
      0: return write ? g_mem[0].u_mem.write_beats : g_mem[0].u_mem.read_beats;
`ifndef NTW_SMALL
      1: return write ? g_mem[1].u_mem.write_beats : g_mem[1].u_mem.read_beats;
      2: return write ? g_mem[2].u_mem.write_beats : g_mem[2].u_mem.read_beats;
      3: return write ? g_mem[3].u_mem.write_beats : g_mem[3].u_mem.read_beats;
`endif
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned axi_write_beats();
    longint unsigned total;
    total = g_mem[0].u_mem.write_beats;
`ifndef NTW_SMALL
    total += g_mem[1].u_mem.write_beats + g_mem[2].u_mem.write_beats + g_mem[3].u_mem.write_beats;
`endif
    return total;
  endfunction

  function automatic int unsigned axi_outstanding();
    int unsigned total;
    total = g_mem[0].u_mem.outstanding();
`ifndef NTW_SMALL
    total += g_mem[1].u_mem.outstanding() + g_mem[2].u_mem.outstanding()
           + g_mem[3].u_mem.outstanding();
`endif
    return total;
  endfunction

  function automatic void inject_read_error(line_addr_t line_addr);
    for (int m = 0; m < Managers; m++) begin
      case (m)
        0: g_mem[0].u_mem.read_error_line[line_addr] = 1'b1;
`ifndef NTW_SMALL
        1: g_mem[1].u_mem.read_error_line[line_addr] = 1'b1;
        2: g_mem[2].u_mem.read_error_line[line_addr] = 1'b1;
        3: g_mem[3].u_mem.read_error_line[line_addr] = 1'b1;
`endif
        default: ;
      endcase
    end
  endfunction

  // cluster models, one per port
  ref_model model;
  counter_model counts;
  err_log_model error_log;
  order_checker checkers[int];
  item_t port_queue[Ports][$];
  flight_t in_flight[Ports][logic [ReqTagWidth-1:0]];
  item_t presented[Ports];
  logic [ReqTagWidth-1:0] next_tag[Ports];
  int unsigned issue_pct[Ports];
  int unsigned rsp_ready_pct[Ports];
  bit hold_issue;
  line_t capture_data[int];
  status_e capture_status[int];
  longint unsigned completions;
  longint unsigned accepted_total;
  longint unsigned last_progress;
  longint unsigned accept_cycle[Ports];
  longint unsigned first_accept_cycle[Ports];
  int unsigned flight_total;

  function automatic bit chance(int unsigned pct);
    /*verilator no_inline_task*/
    return pct >= 100 || ($urandom % 100) < pct;
  endfunction

  function automatic void finish(bit force_fail);
    if (force_fail) errors_seen++;
    $display("checks run %0d, errors %0d", checks_run, errors_seen);
    if (u_host.snoops_answered != 0) begin
      $display("snoops answered %0d, slowest %0d cycles", u_host.snoops_answered,
               u_host.worst_snoop_cycles);
    end
    if (errors_seen == 0 && checks_run >= minimum_checks) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      if (checks_run < minimum_checks) begin
        $display("too few checks: %0d of at least %0d", checks_run, minimum_checks);
      end
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
  endfunction

  int unsigned minimum_checks = 1;

  function automatic void accept(int unsigned p);
    flight_t entry;
    entry.item = presented[p];
    entry.accepted = cycle;
    entry.expected.status = ST_OK;
    entry.expected.data = '0;
    entry.expected.known = 1'b1;
    if (presented[p].mode == MODE_PREDICT) entry.expected = model.apply(presented[p].request);
    counts.note_request(presented[p].request, cycle);
    in_flight[p][presented[p].request.tag] = entry;
    accept_cycle[p] = cycle;
    if (first_accept_cycle[p] == 0) first_accept_cycle[p] = cycle;
    accepted_total++;
    flight_total++;
  endfunction

  function automatic void respond(int unsigned p, rsp_t message);
    flight_t entry;
    req_t request;
    if (!in_flight[p].exists(message.tag)) begin
      fail($sformatf("port %0d: response with tag %0d that is not outstanding", p, message.tag));
      return;
    end
    entry = in_flight[p][message.tag];
    in_flight[p].delete(message.tag);
    flight_total--;
    completions++;
    last_progress = cycle;
    request = entry.item.request;
    check(message.status != ST_RSVD, $sformatf("port %0d tag %0d: status code 3", p, message.tag));
    unique case (entry.item.mode)
      MODE_PREDICT: begin
        check(entry.expected.known, $sformatf("port %0d: no reference value for %s at %h, operand %h",
                                              p, request.op.name(), request.addr,
                                              operand_of(request)));
        check(message.status == entry.expected.status,
              $sformatf("port %0d %s %h tag %0d: status %s, expected %s", p, request.op.name(),
                        request.addr, message.tag, message.status.name(),
                        entry.expected.status.name()));
        if (entry.expected.status != ST_POISON && message.status != ST_POISON) begin
          bit same;
          same = 1'b1;
          for (int w = 0; w < WordsPerLine; w++) begin
            if (entry.item.word_mask[w] &&
                message.data[64*w+:64] !== entry.expected.data[64*w+:64]) begin
              same = 1'b0;
            end
          end
          if (!same) begin
            $display("  seen     %h", message.data);
            $display("  expected %h", entry.expected.data);
          end
          check(same, $sformatf("port %0d %s%s %h tag %0d: data differs", p, request.op.name(),
                                request.size64 ? "64" : "32", request.addr, message.tag));
        end
      end
      MODE_ORDER: begin
        line_t lane;
        int unsigned offset;
        offset = request.addr[5:0];
        lane = '0;
        if (request.size64) lane[8*offset+:64] = '1;
        else lane[8*offset+:32] = '1;
        check(message.status == ST_OK, $sformatf("port %0d %s %h: status %s", p, request.op.name(),
                                                 request.addr, message.status.name()));
        check((message.data & ~lane) == 0,
              $sformatf("port %0d %s %h: reply bits outside the lane", p, request.op.name(),
                        request.addr));
        checkers[entry.item.slot].record(p, request, message.status, message.data,
                                         entry.accepted);
      end
      default: begin
        capture_data[entry.item.slot] = message.data;
        capture_status[entry.item.slot] = message.status;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_req_valid <= '0;
      port_rsp_ready <= '0;
      port_req <= '0;
      for (int p = 0; p < Ports; p++) begin
        in_flight[p].delete();
        port_queue[p].delete();
      end
      flight_total = 0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (port_rsp_valid[p] && port_rsp_ready[p]) respond(p, port_rsp[p]);
      end
      for (int p = 0; p < Ports; p++) begin
        bit valid_now;
        valid_now = port_req_valid[p];
        if (port_req_valid[p] && port_req_ready[p]) begin
          accept(p);
          valid_now = 1'b0;
        end
        if (!valid_now && !hold_issue && port_queue[p].size() != 0 && chance(issue_pct[p])
            && in_flight[p].size() < (1 << ReqTagWidth) - 1) begin
          item_t item;
          item = port_queue[p].pop_front();
          while (in_flight[p].exists(next_tag[p])) next_tag[p]++;
          item.request.tag = next_tag[p];
          next_tag[p]++;
          presented[p] = item;
          valid_now = 1'b1;
          port_req[p] <= item.request;
        end
        port_req_valid[p] <= valid_now;
        port_rsp_ready[p] <= chance(rsp_ready_pct[p]);
      end
      if (flight_total == 0) begin
        last_progress = cycle;
      end else if (cycle - last_progress > Watchdog) begin
        fail($sformatf("watchdog: %0d requests outstanding and no response for %0d cycles",
                       flight_total, Watchdog));
        for (int p = 0; p < Ports; p++) begin
          foreach (in_flight[p][tag]) begin
            $display("  port %0d tag %0d %s %h accepted at %0d", p, tag,
                     in_flight[p][tag].item.request.op.name(), in_flight[p][tag].item.request.addr,
                     in_flight[p][tag].accepted);
            break;
          end
        end
        finish(1'b1);
      end
    end
  end

  // reset release: every port opens in one cycle, no later than the stated bound
  longint unsigned cycles_since_release;
  longint unsigned open_cycle;
  bit ports_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_release <= 0;
      ports_open <= 1'b0;
    end else if (!selftest) begin
      cycles_since_release <= cycles_since_release + 1;
      if (!ports_open && port_req_ready != 0) begin
        ports_open <= 1'b1;
        open_cycle <= cycles_since_release + 1;
        check(&port_req_ready, $sformatf("ports opened one at a time (%b)", port_req_ready));
        check(cycles_since_release + 1 <= OpenBound,
              $sformatf("ports opened in cycle %0d, after cycle %0d", cycles_since_release + 1,
                        OpenBound));
      end
      if (!ports_open && cycles_since_release + 1 > OpenBound + 100) begin
        fail($sformatf("ports still closed %0d cycles after reset", cycles_since_release));
        finish(1'b1);
      end
    end
  end

  // apb driver
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready && waited < 64);
    check(apb_pready, $sformatf("apb access to %h never completed", addr));
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    apb_access(1'b1, addr, data, rdata, slverr);
    check(!slverr, $sformatf("apb write %h = %h got PSLVERR", addr, data));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    check(!slverr, $sformatf("apb read %h got PSLVERR", addr));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // reset of the block and every model together
  task automatic do_reset(int unsigned cycles_low);
    rst_n = 1'b0;
    hold_issue = 1'b0;
    model.forget_cache();
    counts.clear();
    error_log.clear();
    foreach (checkers[slot]) checkers[slot].clear();
    foreach (first_accept_cycle[p]) first_accept_cycle[p] = 0;
    repeat (cycles_low) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_open();
    int unsigned waited;
    waited = 0;
    while (!ports_open && waited < OpenBound + 200) begin
      @(posedge clk);
      waited++;
    end
    check(ports_open, "request ports never opened after reset");
  endtask

  function automatic logic [AddrWidth-1:0] class_base(class_e line_class);
    /*verilator no_inline_task*/
    unique case (line_class)
      CLASS_HOST: return HostBase;
      CLASS_HOST_BIAS: return HostBiasBase;
      default: return DevBiasBase;
    endcase
  endfunction

  function automatic logic [AddrWidth-1:0] class_addr(class_e line_class, int unsigned line);
    /*verilator no_inline_task*/
    return class_base(line_class) + 48'(line) * 64;
  endfunction

  // a line of the class in a chosen bank and set
  function automatic logic [AddrWidth-1:0] set_addr(class_e line_class, int unsigned bank,
                                                   int unsigned set, int unsigned index);
    /*verilator no_inline_task*/
    line_addr_t base_line;
    logic [MaxLineTagWidth-1:0] tag;
    base_line = class_base(line_class) >> LineOffsetWidth;
    tag = tag_of(base_line, BankBits, SetBits) + MaxLineTagWidth'(index) + 1;
    return {line_of(BankIdWidth'(bank), SetIdxWidth'(set), tag, BankBits, SetBits), 6'b0};
  endfunction

  function automatic void set_bias(logic [AddrWidth-1:0] addr, bit device_bias);
    /*verilator no_inline_task*/
    int unsigned page;
    logic [AddrWidth-1:0] word_addr;
    line_t line;
    page = (addr - DevBase) >> PageOffsetWidth;
    word_addr = BiasBase + 48'(8 * (page / 64));
    line = device_store.read(word_addr >> LineOffsetWidth);
    line[8*word_addr[5:0] + page % 64] = device_bias;
    device_store.write(word_addr >> LineOffsetWidth, line, '1);
  endfunction

  task automatic configure();
    line_t zero;
    zero = '0;
    model.devmem_base = DevBase;
    model.devmem_size = DevSize;
    u_host.devmem_base = DevBase;
    u_host.devmem_size = DevSize;
    u_host.lines_per_cycle = HostLinesPerCycle;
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
    wait_cycles(4);
    apb_write(12'h010, DevBase[31:0]);
    apb_write(12'h014, 32'(DevBase[47:32]));
    apb_write(12'h018, DevSize[31:0]);
    apb_write(12'h01C, 32'(DevSize[47:32]));
    apb_write(12'h020, BiasBase[31:0]);
    apb_write(12'h024, 32'(BiasBase[47:32]));
  endtask

  // request helpers
  function automatic req_t make_read(logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    req_t request;
    request = '0;
    request.op = OP_READ;
    request.addr = addr;
    return request;
  endfunction

  function automatic req_t make_write(logic [AddrWidth-1:0] addr, line_t data,
                                      logic [ByteEnWidth-1:0] enables);
    /*verilator no_inline_task*/
    req_t request;
    request = '0;
    request.op = OP_WRITE;
    request.addr = addr;
    request.data = data;
    request.be = enables;
    return request;
  endfunction

  function automatic req_t make_atomic(opcode_e op, bit size64, logic [AddrWidth-1:0] addr,
                                       word_t operand, word_t compare = '0);
    /*verilator no_inline_task*/
    req_t request;
    int unsigned offset;
    request = '0;
    request.op = op;
    request.size64 = size64;
    request.addr = addr;
    offset = addr[5:0];
    if (size64) request.data[8*offset+:64] = operand;
    else request.data[8*offset+:32] = operand[31:0];
    if (op == OP_CAS) begin
      offset = offset ^ 32;
      if (size64) request.data[8*offset+:64] = compare;
      else request.data[8*offset+:32] = compare[31:0];
    end
    return request;
  endfunction

  function automatic line_t random_line();
    /*verilator no_inline_task*/
    line_t value;
    for (int w = 0; w < WordsPerLine; w++) value[64*w+:64] = {$urandom, $urandom};
    return value;
  endfunction

  function automatic void send(int unsigned p, req_t request, mode_e mode = MODE_PREDICT,
                               int slot = 0, logic [WordsPerLine-1:0] mask = '1);
    item_t item;
    item.request = request;
    item.mode = mode;
    item.slot = slot;
    item.word_mask = mask;
    port_queue[p].push_back(item);
  endfunction

  function automatic int unsigned queued();
    int unsigned total;
    total = 0;
    for (int p = 0; p < Ports; p++) total += port_queue[p].size() + (port_req_valid[p] ? 1 : 0);
    return total;
  endfunction

  task automatic drain();
    while (queued() != 0 || flight_total != 0) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic release_group();
    /*verilator no_inline_task*/
    hold_issue = 1'b0;
    @(posedge clk);
    hold_issue = 1'b1;
    @(posedge clk);
    hold_issue = 1'b0;
  endtask

  // every line the reference model holds, read back and compared
  task automatic read_back(int unsigned p = 0);
    line_addr_t lines[$];
    foreach (model.contents[line_addr]) lines.push_back(line_addr);
    foreach (lines[i]) send(p, make_read({lines[i], 6'b0}));
    drain();
  endtask

  // an order-checked word: slot state and the final search
  word_t slot_initial[int];
  logic [AddrWidth-1:0] slot_addr[int];

  function automatic void open_slot(int slot, logic [AddrWidth-1:0] addr);
    line_t value;
    checkers[slot] = new(Ports);
    value = model.read(addr >> LineOffsetWidth);
    slot_initial[slot] = value[64*addr[5:3]+:64];
    slot_addr[slot] = {addr[AddrWidth-1:3], 3'b0};
  endfunction

  task automatic close_slot(int slot);
    string why;
    bit found;
    line_t value;
    logic [WordsPerLine-1:0] poison_bits;
    word_t final_value;
    logic [AddrWidth-1:0] addr;
    addr = slot_addr[slot];
    send(0, make_read(addr), MODE_CAPTURE, slot);
    drain();
    check(capture_status.exists(slot) && capture_status[slot] == ST_OK,
          $sformatf("final read of word %h did not return OK", addr));
    final_value = capture_data[slot][64*addr[5:3]+:64];
    found = checkers[slot].search(slot_initial[slot], final_value, why);
    check(found, $sformatf("order check of word %h over %0d replies: %s", addr,
                           checkers[slot].total(), why));
    value = model.read(addr >> LineOffsetWidth);
    poison_bits = model.poison_of(addr >> LineOffsetWidth);
    value[64*addr[5:3]+:64] = final_value;
    model.set_line(addr >> LineOffsetWidth, value, poison_bits);
  endtask

  // start of every test
  task automatic start_test(int unsigned port_issue_pct = 100, int unsigned port_rsp_pct = 100);
    model = new;
    for (int p = 0; p < Ports; p++) begin
      issue_pct[p] = port_issue_pct;
      rsp_ready_pct[p] = port_rsp_pct;
      next_tag[p] = '0;
    end
    do_reset(8);
    configure();
    wait_open();
    u_host.check_rsp_ready = 1'b1;
  endtask

  function automatic void result(string what, real value, string target);
    /*verilator no_inline_task*/
    $display("RESULT %s: %0.3f (target %s)", what, value, target);
  endfunction

  string test_name;
  int unsigned seed;

  `include "ntw_tb_tests.svh"
  `include "ntw_tb_tests_maint.svh"
  `include "ntw_tb_tests_chain.svh"
  `include "ntw_tb_tests_flip.svh"
  `include "ntw_tb_tests_flip_acquire.svh"
  `include "ntw_tb_tests_flip_commit.svh"
  `include "ntw_tb_tests_flip_limits.svh"
  `include "ntw_tb_tests_hot.svh"
  `include "ntw_tb_tests_bounds.svh"
  `include "ntw_tb_tests_hold.svh"
  `include "ntw_tb_tests_flip_time.svh"
  `include "ntw_tb_tests_marks.svh"
  `include "ntw_tb_tests_faults.svh"
  `include "ntw_tb_tests_update.svh"
  `include "ntw_tb_tests_table_fail.svh"
  `include "ntw_tb_tests_table_recover.svh"

  // test selection

  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    drive_aw_valid = 1'b0;
    drive_w_valid = 1'b0;
    drive_ar_valid = 1'b0;
    drive_host_req_valid = 1'b0;
    drive_host_wb_valid = 1'b0;
    drive_snp_rsp_valid = 1'b0;
    drive_aw = '0;
    drive_w = '0;
    drive_ar = '0;
    drive_host_req = '0;
    drive_host_wb = '0;
    drive_snp_rsp = '0;
    hold_issue = 1'b0;
    device_store = new(1'b0);
    host_store = new(1'b1);
    model = new;
    counts = new;
    error_log = new;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) begin
      $display("no +test=<name> given");
      finish(1'b1);
    end
    $display("test %s, build %s, seed %0d", test_name, BuildName, seed);
    test_go = 1'b1;
    #1;
    if (!test_matched) begin
      $display("unknown test %s", test_name);
      finish(1'b1);
    end
    wait (test_done);
    finish(1'b0);
  end

endmodule
