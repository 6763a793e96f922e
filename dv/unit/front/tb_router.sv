// helpers take whole requests and entries
/* verilator lint_off UNUSEDSIGNAL */
module tb_router #(
  parameter bit Small = 0
);
  import ntw_pkg::*;

  localparam cfg_t Cfg = Small ? CfgSmall : CfgLarge;
  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Depth = Cfg.queue_depth;

  logic clk;
  logic rst_n;
  logic [Ports-1:0] port_router_valid;
  logic [Ports-1:0] router_port_ready;
  req_t [Ports-1:0] port_router_req;
  logic [Ports-1:0][BankIdWidth-1:0] port_router_bank;
  logic [Banks-1:0] router_bank_valid;
  bank_entry_t [Banks-1:0] router_bank_entry;
  logic [Banks-1:0] bank_router_pop;
  logic [Ports-1:0] router_ctrl_read;
  logic [Ports-1:0] router_ctrl_write;
  logic [Ports-1:0] router_ctrl_atomic;
  logic [Ports-1:0][3:0] router_ctrl_group_size;

  ntw_bank_router #(
    .Cfg(Cfg)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .port_router_valid(port_router_valid),
    .router_port_ready(router_port_ready),
    .port_router_req(port_router_req),
    .port_router_bank(port_router_bank),
    .router_bank_valid(router_bank_valid),
    .router_bank_entry(router_bank_entry),
    .bank_router_pop(bank_router_pop),
    .router_ctrl_read(router_ctrl_read),
    .router_ctrl_write(router_ctrl_write),
    .router_ctrl_atomic(router_ctrl_atomic),
    .router_ctrl_group_size(router_ctrl_group_size)
  );

  typedef struct {
    req_t req;
    longint unsigned cycle;
  } sent_t;

  int unsigned checks;
  int unsigned errors;
  longint unsigned cycle_count;
  int unsigned entries_seen;
  int unsigned groups_seen;
  int unsigned members_seen;
  int unsigned max_wait;
  int unsigned max_group;
  sent_t expected[Ports][Banks][$];
  // ports of the combinable requests taken per cycle and word
  logic [Ports-1:0] word_members[string];
  int unsigned waited[Ports];
  int unsigned pop_percent;
  int unsigned event_reads;
  int unsigned event_atomics;
  int unsigned event_group_members;
  int unsigned sent_reads;
  int unsigned sent_atomics;
  int unsigned sent_combinable;

  always #1 clk = !clk;

  function automatic void check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 10) $display("ERROR %s at cycle %0d", what, cycle_count);
    end
  endfunction

  function automatic logic [BankIdWidth-1:0] reference_bank(input logic [AddrWidth-1:0] addr);
    logic [BankIdWidth-1:0] bank;
    bank = '0;
    for (int bit_index = 0; bit_index < LineAddrWidth; bit_index++) begin
      if (addr[LineOffsetWidth+bit_index]) bank[bit_index%BankBits] ^= 1'b1;
    end
    return bank;
  endfunction

  function automatic logic reference_combinable(input opcode_e op);
    return (32'(op) >= 2) && (32'(op) <= 12);
  endfunction

  function automatic string word_key(input longint unsigned cycle, input logic [AddrWidth-1:0] addr);
    return $sformatf("%0d:%0h", cycle, addr[AddrWidth-1:3]);
  endfunction

  // legal request: the router never sees an ERROR case
  function automatic req_t make_request(input opcode_e op, input logic size64,
                                        input logic [AddrWidth-1:0] addr,
                                        input int unsigned tag);
    req_t req;
    req.op = op;
    req.size64 = (op == OP_FADD) ? 1'b0 : size64;
    req.addr = addr;
    if (op != OP_READ && op != OP_WRITE) begin
      req.addr[1:0] = 2'd0;
      if (req.size64) req.addr[2] = 1'b0;
    end
    req.tag = ReqTagWidth'(tag);
    for (int word = 0; word < DataWidth / 32; word++) req.data[word*32+:32] = $urandom;
    req.be = {$urandom, $urandom};
    return req;
  endfunction

  logic [AddrWidth-1:0] line_pool[6];

  function automatic req_t random_request(input int unsigned tag);
    opcode_e op;
    logic [AddrWidth-1:0] addr;
    op = opcode_e'($urandom_range(14));
    if ($urandom_range(4) == 0) begin
      addr = AddrWidth'({$urandom, $urandom});
    end else begin
      addr = line_pool[$urandom_range(5)];
      addr[5:0] = {1'b0, 1'($urandom_range(1)), 4'($urandom)};
    end
    return make_request(op, 1'($urandom), addr, tag);
  endfunction

  // one cycle: sample, score, advance
  task automatic step();
    logic [Ports-1:0] fire;
    logic [Banks-1:0] pop_fire;
    logic [Banks-1:0] bank_took;
    for (int bank = 0; bank < Banks; bank++) begin
      bank_router_pop[bank] = ($urandom_range(99) < pop_percent);
    end
    #0.5;
    fire = port_router_valid & router_port_ready;
    pop_fire = router_bank_valid & bank_router_pop;
    bank_took = '0;

    for (int port = 0; port < Ports; port++) begin
      if (fire[port]) begin
        sent_t sent;
        int bank;
        bank = int'(port_router_bank[port]);
        bank_took[bank] = 1'b1;
        sent.req = port_router_req[port];
        sent.cycle = cycle_count;
        expected[port][bank].push_back(sent);
        if (reference_combinable(sent.req.op)) begin
          string key;
          key = word_key(cycle_count, sent.req.addr);
          if (!word_members.exists(key)) word_members[key] = '0;
          word_members[key][port] = 1'b1;
          sent_combinable++;
        end
        if (sent.req.op == OP_READ) sent_reads++;
        if (32'(sent.req.op) >= 2) sent_atomics++;
      end
    end

    // a waiting port sees its bank take fewer than a full round of others
    for (int port = 0; port < Ports; port++) begin
      if (port_router_valid[port] && !fire[port] && bank_took[int'(port_router_bank[port])]) begin
        waited[port]++;
        check(waited[port] < Ports, "port starved");
        if (waited[port] > max_wait) max_wait = waited[port];
      end else if (fire[port]) begin
        waited[port] = 0;
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      if (pop_fire[bank]) score_entry(bank, router_bank_entry[bank]);
    end

    for (int port = 0; port < Ports; port++) begin
      if (router_ctrl_read[port]) event_reads++;
      if (router_ctrl_atomic[port]) event_atomics++;
      event_group_members += 32'(router_ctrl_group_size[port]);
    end

    @(posedge clk);
    #0.1;
    cycle_count++;
    port_router_valid &= ~fire;
  endtask

  function automatic void score_entry(input int bank, input bank_entry_t entry);
    logic [Ports-1:0] members;
    longint unsigned first_cycle;
    logic [AddrWidth-1:0] first_addr;
    members = '0;
    entries_seen++;
    for (int port = 0; port < Ports; port++) begin
      if (entry.member[port].valid) members[port] = 1'b1;
    end
    for (int port = Ports; port < MaxPorts; port++) begin
      check(!entry.member[port].valid, "member beyond the port count");
    end
    check(members != '0, "entry without members");
    if (!entry.is_group) begin
      check($onehot(members) && members[int'(entry.port)], "single entry members");
    end else begin
      groups_seen++;
      if ($countones(members) > max_group) max_group = $countones(members);
    end
    for (int port = 0; port < Ports; port++) begin
      if (members[port]) begin
        sent_t sent;
        check(expected[port][bank].size() != 0, "entry member never sent");
        if (expected[port][bank].size() == 0) continue;
        sent = expected[port][bank].pop_front();
        members_seen++;
        if (entry.member[port].tag != sent.req.tag) begin
          $display("port %0d bank %0d got tag %0h op %0d, sent tag %0h op %0d cycle %0d", port, bank,
                   entry.member[port].tag, entry.member[port].op, sent.req.tag, sent.req.op, sent.cycle);
        end
        check(entry.member[port].op == sent.req.op && entry.member[port].tag == sent.req.tag &&
              entry.member[port].size64 == sent.req.size64 &&
              entry.member[port].half == sent.req.addr[2], "member fields or port order");
        check(entry.line_addr == sent.req.addr[AddrWidth-1:6], "entry line");
        check(entry.is_group == reference_combinable(sent.req.op), "group flag");
        if (entry.is_group) begin
          check(entry.word_idx == sent.req.addr[5:3], "group word");
          check(entry.data[port*64+:64] == sent.req.data[sent.req.addr[5:3]*64+:64],
                "group operand lane");
          check(entry.be[port*8+:8] == sent.req.be[sent.req.addr[5:3]*8+:8], "group enables");
          if (port == int'(entry.port)) begin
            first_cycle = sent.cycle;
            first_addr = sent.req.addr;
          end
        end else begin
          check(entry.data == sent.req.data && entry.be == sent.req.be, "single data");
        end
      end
    end
    // a group holds exactly the combinable requests taken for its word in its cycle
    if (entry.is_group) begin
      string key;
      check(members[int'(entry.port)], "group head is a member");
      key = word_key(first_cycle, first_addr);
      check(word_members.exists(key) && word_members[key] == members, "group membership");
      if (word_members.exists(key) && word_members[key] == members) word_members.delete(key);
    end
  endfunction

  task automatic apply_reset();
    rst_n = 0;
    port_router_valid = '0;
    for (int port = 0; port < Ports; port++) begin
      for (int bank = 0; bank < Banks; bank++) expected[port][bank].delete();
      waited[port] = 0;
    end
    word_members.delete();
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1;
  endtask

  task automatic present(input int port, input req_t req);
    port_router_valid[port] = 1'b1;
    port_router_req[port] = req;
    port_router_bank[port] = reference_bank(req.addr);
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) step();
  endtask

  // directed grouping cases on an idle router
  task automatic run_directed();
    logic [AddrWidth-1:0] line;
    int unsigned groups_before;
    int unsigned entries_before;
    pop_percent = 100;
    line = line_pool[0];

    // every port adds to one word: one group of all ports
    groups_before = groups_seen;
    entries_before = entries_seen;
    for (int port = 0; port < Ports; port++) begin
      present(port, make_request(OP_ADD, 1'(port % 2), line | 48'h8 | (port % 2 == 1 ? 48'h4 : 48'h0), port));
    end
    settle(8);
    check(groups_seen - groups_before == 1 && entries_seen - entries_before == 1, "one full group");
    check(max_group == Ports, "full group size");

    // CAS and FADD to one word are never grouped
    entries_before = entries_seen;
    groups_before = groups_seen;
    for (int port = 0; port < Ports; port++) begin
      present(port, make_request((port % 2 == 1) ? OP_CAS : OP_FADD, 1'b0, line | 48'h10, 100 + port));
    end
    settle(Ports + 6);
    check(entries_seen - entries_before == Ports && groups_seen == groups_before, "CAS and FADD single");

    // different words of one line are not grouped
    entries_before = entries_seen;
    for (int port = 0; port < Ports; port++) begin
      present(port, make_request(OP_OR, 1'b1, line | 48'(port * 8), 200 + port));
    end
    settle(Ports + 6);
    check(entries_seen - entries_before == Ports, "different words split");

    // mixed: even ports combine, odd ports CAS on the same word
    entries_before = entries_seen;
    groups_before = groups_seen;
    for (int port = 0; port < Ports; port++) begin
      present(port, make_request((port % 2 == 1) ? OP_CAS : OP_SMAX, 1'b1, line | 48'h20, 300 + port));
    end
    settle(Ports + 6);
    check(groups_seen - groups_before == 1 && entries_seen - entries_before == 1 + Ports / 2,
          "mixed group and singles");
  endtask

  // random traffic with bank stalls; saturate keeps every port busy
  task automatic run_random(input int unsigned cycles, input bit saturate, input int unsigned pop);
    int unsigned tag;
    tag = 0;
    pop_percent = pop;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      for (int port = 0; port < Ports; port++) begin
        if (!port_router_valid[port] && (saturate || $urandom_range(2) == 0)) begin
          present(port, random_request(tag++));
        end
      end
      step();
    end
  endtask

  // presented requests are kept until taken, as the handshake requires
  task automatic drain();
    pop_percent = 100;
    for (int cycle = 0; cycle < 100 && port_router_valid != '0; cycle++) step();
    check(port_router_valid == '0, "presented requests taken");
    settle(Depth + 8);
    for (int port = 0; port < Ports; port++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        check(expected[port][bank].size() == 0, "request lost");
      end
    end
    check(word_members.size() == 0, "group never seen");
  endtask

  // a port streaming to one bank that always pops is never held back by credits
  task automatic run_stream();
    int unsigned taken;
    req_t req;
    pop_percent = 100;
    taken = 0;
    for (int unsigned cycle = 0; cycle < 200; cycle++) begin
      if (!port_router_valid[0]) begin
        req = make_request(OP_READ, 1'b0, line_pool[1], cycle);
        present(0, req);
      end
      if (port_router_valid[0] && router_port_ready[0]) taken++;
      step();
    end
    $display("RESULT stream acceptance %0d of 200 cycles", taken);
    check(taken >= 199, "stream throughput");
  endtask

  // cycles from a pop on a full queue to the next request taken for that bank
  task automatic run_credit_loop();
    int unsigned wait_cycles;
    pop_percent = 0;
    for (int unsigned cycle = 0; cycle < 3 * Depth; cycle++) begin
      if (!port_router_valid[0]) present(0, make_request(OP_READ, 1'b0, line_pool[2], cycle));
      step();
    end
    check(!router_port_ready[0], "queue full holds the port");
    pop_percent = 100;
    step();
    pop_percent = 0;
    wait_cycles = 0;
    while (!(port_router_valid[0] && router_port_ready[0]) && wait_cycles < 20) begin
      wait_cycles++;
      step();
    end
    $display("RESULT credit return %0d cycles after the pop", wait_cycles);
    check(wait_cycles <= 3, "credit return latency");
  endtask

  initial begin
    clk = 0;
    checks = 0;
    errors = 0;
    cycle_count = 0;
    entries_seen = 0;
    groups_seen = 0;
    members_seen = 0;
    max_wait = 0;
    max_group = 0;
    event_reads = 0;
    event_atomics = 0;
    event_group_members = 0;
    sent_reads = 0;
    sent_atomics = 0;
    sent_combinable = 0;
    pop_percent = 100;
    bank_router_pop = '0;
    port_router_bank = '0;
    for (int port = 0; port < Ports; port++) port_router_req[port] = '0;
    for (int index = 0; index < 6; index++) begin
      line_pool[index] = AddrWidth'({$urandom, $urandom}) & ~48'h3f;
    end
    apply_reset();

    run_directed();
    run_random(10000, 0, 70);
    run_random(10000, 1, 40);
    run_random(5000, 1, 100);
    drain();
    run_stream();
    drain();
    check(event_reads == sent_reads && event_atomics == sent_atomics, "class events");
    check(event_group_members == sent_combinable, "group size events");

    // reset with traffic in flight, then a request in the first cycle after it
    run_random(300, 1, 50);
    apply_reset();
    present(0, make_request(OP_WRITE, 1'b0, line_pool[3], 1));
    #0.5;
    check(router_port_ready[0], "request taken in the first cycle after reset");
    step();
    run_random(3000, 1, 60);
    drain();
    run_credit_loop();
    drain();

    $display("checks %0d errors %0d entries %0d groups %0d members %0d max wait %0d max group %0d",
             checks, errors, entries_seen, groups_seen, members_seen, max_wait, max_group);
    if (errors == 0 && checks > 0 && groups_seen > 100 && max_group == Ports) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
