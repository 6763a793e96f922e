// helpers take whole requests and wide serial numbers
/* verilator lint_off UNUSEDSIGNAL */
module tb_req_port;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgLarge;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Cycles = 40000;

  logic clk;
  logic rst_n;
  logic ctrl_port_enable;
  logic port_req_valid;
  logic port_req_ready;
  req_t port_req;
  logic port_rsp_valid;
  logic port_rsp_ready;
  rsp_t port_rsp;
  logic port_router_valid;
  logic router_port_ready;
  req_t port_router_req;
  logic [BankIdWidth-1:0] port_router_bank;
  logic [Banks-1:0] bank_port_rsp_valid;
  logic [Banks-1:0] port_bank_rsp_ready;
  lane_rsp_t [Banks-1:0] bank_port_rsp;

  ntw_req_port #(
    .Cfg(Cfg),
    .PortId(3)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_port_enable(ctrl_port_enable),
    .port_req_valid(port_req_valid),
    .port_req_ready(port_req_ready),
    .port_req(port_req),
    .port_rsp_valid(port_rsp_valid),
    .port_rsp_ready(port_rsp_ready),
    .port_rsp(port_rsp),
    .port_router_valid(port_router_valid),
    .router_port_ready(router_port_ready),
    .port_router_req(port_router_req),
    .port_router_bank(port_router_bank),
    .bank_port_rsp_valid(bank_port_rsp_valid),
    .port_bank_rsp_ready(port_bank_rsp_ready),
    .bank_port_rsp(bank_port_rsp)
  );

  int unsigned checks;
  int unsigned errors;
  int unsigned error_requests;
  int unsigned routed_requests;
  int unsigned lane_responses;

  typedef struct packed {
    req_t req;
    logic [BankIdWidth-1:0] bank;
  } routed_t;

  routed_t routed_expected[$];
  int unsigned rsp_expected[rsp_t];
  int unsigned lane_wait[Banks];

  always #1 clk = !clk;

  function automatic void check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 10) $display("ERROR %s at %0t", what, $time);
    end
  endfunction

  // bank hash written from the placement rule, independently of the package
  function automatic logic [BankIdWidth-1:0] reference_bank(input logic [AddrWidth-1:0] addr);
    logic [BankIdWidth-1:0] bank;
    bank = '0;
    for (int bit_index = 0; bit_index < LineAddrWidth; bit_index++) begin
      if (addr[LineOffsetWidth+bit_index]) bank[bit_index%BankBits] ^= 1'b1;
    end
    return bank;
  endfunction

  function automatic logic reference_error(input req_t req);
    int unsigned op;
    op = 32'(req.op);
    if (op == 15) return 1'b1;
    if (op == 14 && req.size64) return 1'b1;
    if (op >= 2 && op <= 14) begin
      if (req.size64 && req.addr[2:0] != 0) return 1'b1;
      if (!req.size64 && req.addr[1:0] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic req_t random_request(input int unsigned serial);
    req_t req;
    req.op = opcode_e'($urandom_range(15));
    req.size64 = 1'($urandom);
    req.addr = AddrWidth'({$urandom, $urandom});
    // mostly aligned atomics, so both outcomes are common
    if ($urandom_range(3) != 0) req.addr[2:0] = req.size64 ? 3'd0 : {1'($urandom), 2'd0};
    req.tag = ReqTagWidth'(serial);
    for (int word = 0; word < DataWidth / 32; word++) req.data[word*32+:32] = $urandom;
    req.be = {$urandom, $urandom};
    return req;
  endfunction

  function automatic lane_rsp_t random_lane(input int unsigned serial);
    lane_rsp_t rsp;
    rsp.tag = ReqTagWidth'(serial);
    rsp.status = ($urandom_range(7) == 0) ? ST_POISON : ST_OK;
    for (int word = 0; word < DataWidth / 32; word++) rsp.data[word*32+:32] = $urandom;
    return rsp;
  endfunction

  task automatic apply_reset();
    rst_n = 0;
    ctrl_port_enable = 0;
    port_req_valid = 0;
    bank_port_rsp_valid = '0;
    routed_expected.delete();
    rsp_expected.delete();
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1;
  endtask

  task automatic run_traffic(input int unsigned cycles, input int unsigned enable_from,
                             input int unsigned rsp_stall);
    int unsigned serial;
    int unsigned lane_serial;
    logic req_fire;
    logic [Banks-1:0] lane_fire;
    serial = $urandom;
    lane_serial = $urandom;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      ctrl_port_enable = (cycle >= enable_from);
      if (!port_req_valid && $urandom_range(3) != 0) begin
        port_req_valid = 1;
        port_req = random_request(serial++);
      end
      router_port_ready = ($urandom_range(3) != 0);
      port_rsp_ready = ($urandom_range(99) >= rsp_stall);
      for (int bank = 0; bank < Banks; bank++) begin
        if (!bank_port_rsp_valid[bank] && $urandom_range(15) == 0) begin
          bank_port_rsp_valid[bank] = 1;
          bank_port_rsp[bank] = random_lane(lane_serial++);
        end
      end
      #0.5;

      check(!(port_req_ready && !ctrl_port_enable), "ready while disabled");
      if (cycle == enable_from) check(port_req_ready, "not ready in the first enabled cycle");
      req_fire = port_req_valid && port_req_ready;
      lane_fire = bank_port_rsp_valid & port_bank_rsp_ready;
      if (port_router_valid && router_port_ready) begin
        routed_t seen;
        seen.req = port_router_req;
        seen.bank = port_router_bank;
        check(routed_expected.size() != 0 && seen == routed_expected.pop_front(),
              "router request or order");
        routed_requests++;
      end
      if (port_rsp_valid && port_rsp_ready) begin
        check(rsp_expected.exists(port_rsp), "unexpected response");
        if (rsp_expected.exists(port_rsp)) begin
          rsp_expected[port_rsp]--;
          if (rsp_expected[port_rsp] == 0) rsp_expected.delete(port_rsp);
        end
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_port_rsp_valid[bank] && port_bank_rsp_ready[bank]) begin
          rsp_expected[rsp_t'(bank_port_rsp[bank])]++;
          lane_responses++;
          lane_wait[bank] = 0;
        end else if (bank_port_rsp_valid[bank] && port_bank_rsp_ready != '0) begin
          lane_wait[bank]++;
          check(lane_wait[bank] <= Banks + 1, "response lane starved");
        end
      end
      if (port_req_valid && port_req_ready) begin
        if (reference_error(port_req)) begin
          rsp_t error_rsp;
          error_rsp.tag = port_req.tag;
          error_rsp.status = ST_ERROR;
          error_rsp.data = '0;
          rsp_expected[error_rsp]++;
          error_requests++;
        end else begin
          routed_t want;
          want.req = port_req;
          want.bank = reference_bank(port_req.addr);
          routed_expected.push_back(want);
        end
      end

      @(posedge clk);
      #0.1;
      if (req_fire) port_req_valid = 0;
      bank_port_rsp_valid &= ~lane_fire;
    end
  endtask

  task automatic drain();
    port_req_valid = 0;
    bank_port_rsp_valid = '0;
    router_port_ready = 1;
    port_rsp_ready = 1;
    repeat (40) begin
      #0.5;
      if (port_router_valid) begin
        routed_t seen;
        seen.req = port_router_req;
        seen.bank = port_router_bank;
        check(routed_expected.size() != 0 && seen == routed_expected.pop_front(), "drain order");
      end
      if (port_rsp_valid) begin
        check(rsp_expected.exists(port_rsp), "unexpected response in drain");
        if (rsp_expected.exists(port_rsp)) begin
          rsp_expected[port_rsp]--;
          if (rsp_expected[port_rsp] == 0) rsp_expected.delete(port_rsp);
        end
      end
      @(posedge clk);
      #0.1;
    end
    check(routed_expected.size() == 0, "requests lost");
    check(rsp_expected.size() == 0, "responses lost");
  endtask

  initial begin
    clk = 0;
    checks = 0;
    errors = 0;
    error_requests = 0;
    routed_requests = 0;
    lane_responses = 0;
    router_port_ready = 0;
    port_rsp_ready = 0;
    port_req = '0;
    for (int bank = 0; bank < Banks; bank++) bank_port_rsp[bank] = '0;
    apply_reset();

    // disabled for the first cycles, then light and heavy response backpressure
    run_traffic(Cycles / 2, 64, 10);

    // reset in mid-traffic, then a request in the first cycle after it
    apply_reset();
    run_traffic(200, 0, 0);
    apply_reset();
    run_traffic(Cycles / 2, 20, 70);
    drain();

    $display("checks %0d errors %0d routed %0d error %0d lane %0d", checks, errors,
             routed_requests, error_requests, lane_responses);
    if (errors == 0 && checks > 0 && error_requests > 1000 && routed_requests > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
