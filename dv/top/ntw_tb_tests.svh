  // failures a negative self-check expects; they are taken back afterwards
  int unsigned expected_errors_mark;

  function automatic void expect_errors_begin();
    expected_errors_mark = errors_seen;
  endfunction

  function automatic void expect_errors_end(string what);
    bit raised;
    raised = errors_seen > expected_errors_mark;
    errors_seen = expected_errors_mark;
    check(raised, $sformatf("self-test: %s was not flagged", what));
    $display("self-test: %s flagged as intended", what);
  endfunction

  function automatic word_t word_of(line_t line, logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    return line[64*addr[5:3]+:64];
  endfunction

  task automatic wait_snoops();
    int unsigned waited;
    waited = 0;
    while (u_host.snoop_out.size() + u_host.snoop_list.size() != 0 && waited < 4 * Watchdog) begin
      @(posedge clk);
      waited++;
    end
    check(u_host.snoop_out.size() + u_host.snoop_list.size() == 0,
          $sformatf("%0d snoops never answered", u_host.snoop_out.size() + u_host.snoop_list.size()));
  endtask

  task automatic wait_quiet();
    int unsigned waited;
    drain();
    wait_snoops();
    waited = 0;
    while ((axi_outstanding() != 0 || u_host.waiting.size() != 0 || u_host.ack_line.size() != 0)
           && waited < 4 * Watchdog) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic snoop_and_wait(logic [AddrWidth-1:0] addr, snoop_op_e op);
    u_host.snoop(addr >> LineOffsetWidth, op, 0);
    wait_snoops();
  endtask

  // self-test of the models, with the block held in reset
  task automatic test_selftest();
    word_t new_word;
    word_t old_value;
    expect_t expected;
    req_t request;
    order_checker word_check;
    string why;
    line_addr_t line_addr;
    int unsigned waited;

    selftest = 1'b1;
    model = new;
    model.devmem_base = DevBase;
    model.devmem_size = DevSize;
    u_host.devmem_base = DevBase;
    u_host.devmem_size = DevSize;
    do_reset(4);

    // atomics on one word
    void'(atomic_word(OP_ADD, 1'b1, 0, 64'hFFFF_FFFF_FFFF_FFFE, 64'd5, '0, new_word, old_value));
    check(new_word == 64'd3 && old_value == 64'hFFFF_FFFF_FFFF_FFFE, "self-test: add64 wrap");
    void'(atomic_word(OP_ADD, 1'b0, 4, 64'hFFFF_FFFF_0000_0010, 64'd2, '0, new_word, old_value));
    check(new_word == 64'h0000_0001_0000_0010 && old_value == 64'hFFFF_FFFF,
          "self-test: add32 high lane wraps without carry into the low lane");
    void'(atomic_word(OP_SMIN, 1'b1, 0, 64'd7, 64'hFFFF_FFFF_FFFF_FFFF, '0, new_word, old_value));
    check(new_word == 64'hFFFF_FFFF_FFFF_FFFF, "self-test: smin64 of 7 and -1");
    void'(atomic_word(OP_UMIN, 1'b1, 0, 64'd7, 64'hFFFF_FFFF_FFFF_FFFF, '0, new_word, old_value));
    check(new_word == 64'd7, "self-test: umin64 of 7 and 2^64-1");
    void'(atomic_word(OP_SMAX, 1'b0, 0, 64'h1234_5678_8000_0000, 64'd1, '0, new_word, old_value));
    check(new_word == 64'h1234_5678_0000_0001, "self-test: smax32 low lane");
    void'(atomic_word(OP_SMAX, 1'b1, 0, 64'd100, 64'd20, '0, new_word, old_value));
    void'(atomic_word(OP_SMIN, 1'b1, 0, new_word, 64'd5, '0, new_word, old_value));
    check(new_word == 64'd5, "self-test: min after max with crossed bounds");
    void'(atomic_word(OP_CAS, 1'b1, 0, 64'd9, 64'd1, 64'd9, new_word, old_value));
    check(new_word == 64'd1, "self-test: cas that matches");
    void'(atomic_word(OP_CAS, 1'b1, 0, 64'd9, 64'd1, 64'd8, new_word, old_value));
    check(new_word == 64'd9, "self-test: cas that does not match");

    // reference model over requests
    line_addr = DevBiasBase >> LineOffsetWidth;
    request = make_atomic(OP_CAS, 1'b0, DevBiasBase + 4, 32'h55, 32'(word_of(model.read(line_addr),
                                                                            DevBiasBase) >> 32));
    expected = model.apply(request);
    check(expected.status == ST_OK && word_of(model.read(line_addr), DevBiasBase) >> 32 == 64'h55,
          "self-test: cas32 compare value at offset xor 32");
    expected = model.apply(make_atomic(OP_ADD, 1'b1, DevBiasBase + 2, 64'd1));
    check(expected.status == ST_ERROR && expected.data == 0, "self-test: misaligned add is ERROR");
    expected = model.apply(make_atomic(OP_FADD, 1'b1, DevBiasBase, 64'd1));
    check(expected.status == ST_ERROR, "self-test: fadd64 is ERROR");
    model.set_line(line_addr, '0, 8'h01);
    expected = model.apply(make_write({line_addr, 6'b0}, '1, 64'h0000_0000_0000_FF0F));
    check(expected.status == ST_POISON, "self-test: partial write to a poisoned word");
    check(model.read(line_addr)[63:0] == 0 && model.read(line_addr)[127:64] == '1,
          "self-test: poisoned word unchanged, clean word written");
    expected = model.apply(make_atomic(OP_STORE, 1'b1, {line_addr, 6'b0}, 64'd3));
    check(expected.status == ST_POISON && model.poison_of(line_addr) == 0,
          "self-test: store64 clears poison");

    // order checker: a valid interleaving is found, a corrupted one is refused
    word_check = new(3);
    begin
      word_t value;
      req_t ops[3][$];
      word_t olds[3][$];
      int unsigned positions[3];
      value = 64'd1000;
      for (int i = 0; i < 30; i++) begin
        ops[i % 3].push_back(make_atomic(i % 2 ? OP_ADD : OP_XOR, 1'b1, DevBiasBase,
                                         64'(i * 7 + 1)));
      end
      positions = '{0, 0, 0};
      for (int step = 0; step < 30; step++) begin
        int p;
        line_t reply;
        word_t next;
        p = $urandom % 3;
        while (positions[p] >= ops[p].size()) p = (p + 1) % 3;
        void'(atomic_word(ops[p][positions[p]].op, 1'b1, 0, value, operand_of(ops[p][positions[p]]),
                          '0, next, old_value));
        reply = '0;
        reply[63:0] = old_value;
        word_check.record(p, ops[p][positions[p]], ST_OK, reply, longint'(step));
        positions[p]++;
        value = next;
      end
      check(word_check.search(64'd1000, value, why), {"self-test: order checker misses a valid order ",
                                                  why});
      check(!word_check.search(64'd1000, value + 1, why), "self-test: order checker accepts a wrong final value");
      word_check.ops[1][2].observed ^= 64'h10;
      check(!word_check.search(64'd1000, value, why), "self-test: order checker accepts a wrong reply");
    end

    // order checker on a long mixed-family stream from eight ports
    word_check = new(8);
    begin
      word_t value;
      value = 64'h1234;
      for (int step = 0; step < 8000; step++) begin
        req_t request;
        line_t reply;
        word_t next;
        opcode_e op;
        op = opcode_e'(OP_ADD + $urandom % 8);
        request = make_atomic(op, 1'b1, DevBiasBase, op == OP_ADD ? 64'($urandom % 16)
                                                               : {$urandom, $urandom});
        void'(atomic_word(op, 1'b1, 0, value, operand_of(request), '0, next, old_value));
        reply = '0;
        reply[63:0] = old_value;
        word_check.record($urandom % 8, request, ST_OK, reply, longint'(step));
        value = next;
      end
      check(word_check.search(64'h1234, value, why), {"self-test: mixed stream not ordered ", why});
      $display("self-test: mixed stream of 8000 ops ordered in %0d nodes", word_check.nodes);
    end

    // device memory model through manager 0
    @(posedge clk);
    drive_ar.id <= '{from_bias: 1'b0, bank: 2'd1, index: 5'd3};
    drive_ar.addr <= DevBiasBase;
    drive_ar.len <= '0;
    drive_ar.size <= 3'd6;
    drive_ar.burst <= 2'd1;
    drive_ar_valid <= 1'b1;
    do @(posedge clk); while (!axi_ar_ready[0]);
    drive_ar_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!axi_r_valid[0] && waited < 200);
    check(axi_r_valid[0] && waited >= 31, $sformatf("self-test: read answered after %0d cycles",
                                                     waited));
    check(axi_r[0].data == device_store.read(DevBiasBase >> LineOffsetWidth) && axi_r[0].last,
          "self-test: read data");
    @(posedge clk);
    drive_aw.id <= '{from_bias: 1'b0, bank: 2'd0, index: 5'd1};
    drive_aw.addr <= DevBiasBase + 64;
    drive_aw.len <= '0;
    drive_aw.size <= 3'd6;
    drive_aw.burst <= 2'd1;
    drive_aw_valid <= 1'b1;
    drive_w.data <= {16{32'hCAFE_0001}};
    drive_w.strb <= '1;
    drive_w.last <= 1'b1;
    drive_w.user <= 1'b0;
    drive_w_valid <= 1'b1;
    do @(posedge clk); while (!axi_aw_ready[0]);
    drive_aw_valid <= 1'b0;
    drive_w_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!axi_b_valid[0] && waited < 200);
    check(axi_b_valid[0] && axi_b[0].id.index == 5'd1, "self-test: write response");
    check(device_store.read((DevBiasBase + 64) >> LineOffsetWidth) == {16{32'hCAFE_0001}},
          "self-test: write data stored");

    // two writes to one line are flagged
    expect_errors_begin();
    @(posedge clk);
    drive_aw.addr <= DevBiasBase + 128;
    drive_aw_valid <= 1'b1;
    drive_w_valid <= 1'b1;
    @(posedge clk);
    drive_aw.id.index <= 5'd2;
    @(posedge clk);
    drive_aw_valid <= 1'b0;
    drive_w_valid <= 1'b0;
    wait_cycles(80);
    expect_errors_end("two outstanding writes to one line");

    // host model: a shared read, then a writeback of a line never held writable
    @(posedge clk);
    drive_host_req <= '0;
    drive_host_req.op <= HREQ_RD_SHARED;
    drive_host_req.id <= '{kind: HID_MSHR, bank: 4'd2, index: 5'd7};
    drive_host_req.line_addr <= HostBase >> LineOffsetWidth;
    drive_host_req_valid <= 1'b1;
    do @(posedge clk); while (!host_req_ready);
    drive_host_req_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!host_rsp_valid && waited < 400);
    check(host_rsp_valid && host_rsp.has_data && host_rsp.op == HRSP_GRANT_S && waited >= 159,
          $sformatf("self-test: host grant after %0d cycles", waited));
    check(host_rsp.data == host_store.read(HostBase >> LineOffsetWidth), "self-test: host grant data");
    expect_errors_begin();
    @(posedge clk);
    drive_host_wb <= '0;
    drive_host_wb.id <= '{kind: HID_EVICT, bank: 4'd2, index: 5'd3};
    drive_host_wb.line_addr <= HostBase >> LineOffsetWidth;
    drive_host_wb.has_data <= 1'b1;
    drive_host_wb_valid <= 1'b1;
    do @(posedge clk); while (!host_wb_ready);
    drive_host_wb_valid <= 1'b0;
    wait_cycles(2);
    expect_errors_end("writeback of a line held only shared");
    selftest_maint_models();
    selftest_recover_models();
    minimum_checks = 20;
  endtask

  // plain reads and writes, hits and misses, in each line class
  task automatic test_rw_classes();
    start_test();
    for (int c = 0; c < 3; c++) begin
      class_e line_class;
      int unsigned p;
      line_class = class_e'(c);
      p = c % Ports;
      send(p, make_read(class_addr(line_class, 0)));
      send(p, make_read(class_addr(line_class, 0)));
      send(p, make_write(class_addr(line_class, 1), random_line(), '1));
      send(p, make_read(class_addr(line_class, 1)));
      send(p, make_write(class_addr(line_class, 0), random_line(), {$urandom, $urandom}));
      send(p, make_read(class_addr(line_class, 0)));
      send(p, make_write(class_addr(line_class, 2), random_line(), {$urandom, $urandom}));
      send(p, make_read(class_addr(line_class, 2)));
      send(p, make_write(class_addr(line_class, 3), random_line(), '0));
      send(p, make_read(class_addr(line_class, 3)));
      for (int i = 0; i < 32; i++) begin
        logic [AddrWidth-1:0] addr;
        addr = class_addr(line_class, 8 + $urandom % 16);
        if ($urandom % 2) send(p, make_read(addr));
        else send(p, make_write(addr, random_line(), {$urandom, $urandom}));
      end
      drain();
    end
    read_back();
    minimum_checks = 100;
  endtask

  // every opcode and size alone, in each class, from one port per word
  task automatic test_atomics();
    opcode_e ops[$];
    start_test();
    ops = '{OP_LOAD, OP_STORE, OP_SWAP, OP_ADD, OP_AND, OP_OR, OP_XOR, OP_SMIN, OP_SMAX, OP_UMIN,
            OP_UMAX, OP_CAS};
    for (int c = 0; c < 3; c++) begin
      class_e line_class;
      int unsigned p;
      int unsigned line;
      line_class = class_e'(c);
      line = 0;
      foreach (ops[i]) begin
        for (int size = 0; size < 2; size++) begin
          logic [AddrWidth-1:0] addr;
          word_t current;
          p = (i + size + c) % Ports;
          addr = class_addr(line_class, line) + 48'(size ? 8 * ($urandom % 8) : 4 * ($urandom % 16));
          line++;
          current = word_of(model.read(addr >> LineOffsetWidth), addr);
          if (!size) current = addr[2] ? current >> 32 : current & 64'hFFFF_FFFF;
          if (ops[i] == OP_CAS) begin
            send(p, make_atomic(OP_CAS, size, addr, {$urandom, $urandom}, current));
            send(p, make_atomic(OP_CAS, size, addr, {$urandom, $urandom}, current ^ 1));
          end else begin
            for (int k = 0; k < 4; k++) begin
              word_t operand;
              operand = {$urandom, $urandom};
              if (k == 1) operand = size ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
              if (k == 2) operand = '1;
              send(p, make_atomic(ops[i], size, addr, operand));
            end
          end
          send(p, make_atomic(OP_LOAD, size, addr, '0));
        end
      end

      // errors have no side effect
      p = c % Ports;
      send(p, make_atomic(OP_ADD, 1'b1, class_addr(line_class, 40) + 4, 64'd1));
      send(p, make_atomic(OP_ADD, 1'b0, class_addr(line_class, 40) + 2, 64'd1));
      send(p, make_atomic(OP_FADD, 1'b1, class_addr(line_class, 40), 64'd1));
      begin
        req_t request;
        request = make_atomic(OP_ADD, 1'b1, class_addr(line_class, 40), 64'd1);
        request.op = OP_RSVD;
        send(p, request);
      end
      send(p, make_read(class_addr(line_class, 40)));

      // min after max with crossed bounds, and add wraparound, from one port
      send(p, make_atomic(OP_SMAX, 1'b1, class_addr(line_class, 41), 64'd20));
      send(p, make_atomic(OP_SMIN, 1'b1, class_addr(line_class, 41), 64'd5));
      send(p, make_atomic(OP_LOAD, 1'b1, class_addr(line_class, 41), 64'd0));
      send(p, make_atomic(OP_STORE, 1'b1, class_addr(line_class, 42), 64'hFFFF_FFFF_FFFF_FFFE));
      send(p, make_atomic(OP_ADD, 1'b1, class_addr(line_class, 42), 64'd5));
      send(p, make_atomic(OP_ADD, 1'b0, class_addr(line_class, 42) + 4, 64'hFFFF_FFFF));
      send(p, make_atomic(OP_LOAD, 1'b1, class_addr(line_class, 42), 64'd0));
      drain();
    end
    read_back();
    minimum_checks = 400;
  endtask

  // a group of combinable atomics on one word, presented in one cycle to an idle block
  task automatic present_group(req_t requests[$]);
    longint unsigned first;
    hold_issue = 1'b1;
    foreach (requests[i]) send(i % Ports, requests[i]);
    @(posedge clk);
    hold_issue = 1'b0;
    drain();
    first = accept_cycle[0];
    for (int p = 1; p < requests.size() && p < Ports; p++) begin
      check(accept_cycle[p] == first, $sformatf("group member on port %0d accepted in cycle %0d, port 0 in %0d",
                                                p, accept_cycle[p], first));
    end
  endtask

  task automatic test_groups();
    start_test();
    for (int c = 0; c < 3; c++) begin
      class_e line_class;
      line_class = class_e'(c);
      for (int warm = 0; warm < 2; warm++) begin
        logic [AddrWidth-1:0] base;
        req_t group[$];
        base = class_addr(line_class, 2 * warm);
        if (warm) begin
          send(0, make_read(base));
          send(0, make_read(base + 64));
          drain();
        end

        // add64 wraparound inside the group
        group.delete();
        group.push_back(make_atomic(OP_STORE, 1'b1, base, 64'hFFFF_FFFF_FFFF_FFF0));
        for (int p = 1; p < Ports; p++) group.push_back(make_atomic(OP_ADD, 1'b1, base, 64'd5));
        present_group(group);

        // min after max with crossed bounds
        group.delete();
        group.push_back(make_atomic(OP_SMAX, 1'b1, base + 8, 64'd20));
        group.push_back(make_atomic(OP_SMIN, 1'b1, base + 8, 64'd5));
        for (int p = 2; p < Ports; p++) group.push_back(make_atomic(OP_LOAD, 1'b1, base + 8, 0));
        present_group(group);
        group.delete();
        group.push_back(make_atomic(OP_UMAX, 1'b0, base + 12, 64'd9));
        group.push_back(make_atomic(OP_UMIN, 1'b0, base + 12, 64'd3));
        group.push_back(make_atomic(OP_UMAX, 1'b0, base + 12, 64'd1));
        present_group(group);

        // add64, swap32 of the low half, add64
        group.delete();
        group.push_back(make_atomic(OP_ADD, 1'b1, base + 16, 64'd1));
        group.push_back(make_atomic(OP_SWAP, 1'b0, base + 16, 64'hFFFF_FFFF));
        group.push_back(make_atomic(OP_ADD, 1'b1, base + 16, 64'd1));
        present_group(group);

        // boolean maps at both sizes, both halves
        group.delete();
        for (int p = 0; p < Ports; p++) begin
          opcode_e op;
          op = opcode_e'(OP_AND + p % 3);
          group.push_back(make_atomic(op, p % 2, base + 24 + 48'((p % 2) ? 0 : 4 * (p / 2 % 2)),
                                      {$urandom, $urandom}));
        end
        present_group(group);

        // random mixes, including 32-bit lanes
        for (int round = 0; round < 6; round++) begin
          group.delete();
          for (int p = 0; p < Ports; p++) begin
            opcode_e op;
            bit size64;
            op = opcode_e'(OP_LOAD + $urandom % 11);
            size64 = $urandom % 2;
            group.push_back(make_atomic(op, size64,
                                        base + 64 + 48'(8 * round) + (size64 ? 0 : 48'(4 * ($urandom % 2))),
                                        {$urandom, $urandom}));
          end
          present_group(group);
        end
      end
    end
    read_back();
    minimum_checks = 150;
  endtask

  // every port hammers one word; returns completions per cycle over the window
  task automatic hot_word(class_e line_class, int unsigned family_mix, int unsigned window,
                          int unsigned line, output real rate);
    logic [AddrWidth-1:0] addr;
    longint unsigned start_count;
    int unsigned per_port;
    addr = class_addr(line_class, line) + 16;
    open_slot(1, addr);
    // enough requests to keep every port busy through the window at one per cycle
    per_port = window + 1500;
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < per_port; i++) begin
        opcode_e op;
        word_t operand;
        unique case (family_mix)
          0: begin op = OP_ADD; operand = 64'(p + 1); end
          1: begin op = opcode_e'(OP_AND + $urandom % 3); operand = {$urandom, $urandom}; end
          2: begin op = opcode_e'(OP_SMIN + $urandom % 2); operand = 64'($urandom % 1000); end
          3: begin op = opcode_e'(OP_UMIN + $urandom % 2); operand = 64'($urandom % 1000); end
          default: begin
            op = opcode_e'(OP_ADD + $urandom % 8);
            operand = op == OP_ADD ? 64'($urandom % 16) : {$urandom, $urandom};
          end
        endcase
        send(p, make_atomic(op, 1'b1, addr, operand), MODE_ORDER, 1);
      end
    end
    wait_cycles(1000);
    start_count = completions;
    wait_cycles(window);
    rate = real'(completions - start_count) / real'(window);
    drain();
    close_slot(1);
  endtask

  task automatic test_hot_word();
    real rate;
    start_test();
    hot_word(CLASS_DEV_BIAS, 0, 10000, 3, rate);
`ifdef NTW_SMALL
    result("hot word add completions per cycle, small build", rate, "none stated for the small build");
`else
    result("hot word add completions per cycle", rate, "at least 7.5");
    check(rate >= 7.5, $sformatf("hot word rate %0.3f below 7.5 per cycle", rate));
`endif
    read_back();
    minimum_checks = 20;
  endtask

  task automatic test_hot_word_mixed();
    real rate;
    string names[5];
    names = '{"add", "boolean", "signed clamp", "unsigned clamp", "mixed families"};
    start_test();
    for (int mix = 1; mix < 5; mix++) begin
      hot_word(CLASS_DEV_BIAS, mix, 4000, 4 + mix, rate);
      result($sformatf("hot word %s completions per cycle over 4000 cycles, %s build", names[mix],
                       BuildName), rate, "none stated, printed only");
    end
    read_back();
    minimum_checks = 20;
  endtask

  // more than 32 atomics to a cold word, with the host delaying grants on host lines
  task automatic test_hot_cold();
    start_test();
    u_host.extra_delay_max = 300;
    for (int c = 0; c < 3; c++) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(class_e'(c), 20) + 8;
      open_slot(10 + c, addr);
      hold_issue = 1'b1;
      for (int p = 0; p < Ports; p++) begin
        for (int i = 0; i < 64 / Ports + 2; i++) begin
          send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(100 * p + i + 1)), MODE_ORDER, 10 + c);
        end
      end
      @(posedge clk);
      hold_issue = 1'b0;
      drain();
      close_slot(10 + c);
    end
    read_back();
    minimum_checks = 100;
  endtask

  // each snoop on lines in every state
  task automatic test_snoop_states();
    start_test();
    for (int c = 0; c < 2; c++) begin
      class_e line_class;
      line_class = class_e'(c);
      for (int op = 0; op < 2; op++) begin
        snoop_op_e snoop_op;
        logic [AddrWidth-1:0] addr;
        longint unsigned requests_before;
        snoop_op = snoop_op_e'(op);

        // not held
        addr = class_addr(line_class, 100 + op);
        snoop_and_wait(addr, snoop_op);
        check(!u_host.snoop_data_seen[addr >> LineOffsetWidth], "snoop of a line not held returned data");

        // S
        u_host.exclusive_pct = 0;
        addr = class_addr(line_class, 110 + op);
        send(0, make_read(addr));
        drain();
        snoop_and_wait(addr, snoop_op);
        check(!u_host.snoop_data_seen[addr >> LineOffsetWidth], "snoop of an S line returned data");
        requests_before = u_host.requests_seen;
        send(1 % Ports, make_read(addr));
        drain();
        if (snoop_op == SNP_INV) begin
          check(u_host.requests_seen == requests_before + 1, "read after SNP_INV of an S line sent no request");
        end else begin
          check(u_host.requests_seen == requests_before, "read after SNP_SHARED of an S line went to the host");
        end

        // E, clean
        u_host.exclusive_pct = 100;
        u_host.modified_pct = 0;
        addr = class_addr(line_class, 120 + op);
        send(0, make_read(addr));
        drain();
        snoop_and_wait(addr, snoop_op);
        check(!u_host.snoop_data_seen[addr >> LineOffsetWidth], "snoop of a clean E line returned data");
        send(1 % Ports, make_read(addr));
        drain();

        // M
        u_host.modified_pct = 50;
        addr = class_addr(line_class, 130 + op);
        send(0, make_write(addr, random_line(), '1));
        drain();
        snoop_and_wait(addr, snoop_op);
        check(u_host.snoop_data_seen[addr >> LineOffsetWidth], "snoop of an M line returned no data");
        if (line_class == CLASS_HOST) begin
          check(host_store.read(addr >> LineOffsetWidth) == model.read(addr >> LineOffsetWidth),
                "host memory after the snoop of an M line differs from the written line");
        end
        requests_before = u_host.requests_seen;
        send(1 % Ports, make_atomic(OP_ADD, 1'b1, addr, 64'd1));
        send(1 % Ports, make_read(addr));
        drain();
        check(u_host.requests_seen == requests_before + 1, "atomic after a snoop of an M line sent no request");
        check(u_host.last_request[addr >> LineOffsetWidth] ==
              (snoop_op == SNP_INV ? HREQ_RD_OWN : HREQ_UPGRADE),
              $sformatf("atomic after %s of an M line sent %s", snoop_op.name(),
                        u_host.last_request[addr >> LineOffsetWidth].name()));
      end
    end
    read_back();
    minimum_checks = 60;
  endtask

  // grant then snoop, with a parked write and read (or a cas) from one port
  task automatic grant_then_snoop(int unsigned line, snoop_op_e op, bit with_cas);
    logic [AddrWidth-1:0] addr;
    line_addr_t line_addr;
    int unsigned first;
    int unsigned second;
    first = 1 % Ports;
    second = 2 % Ports;
    addr = class_addr(CLASS_HOST, line);
    line_addr = addr >> LineOffsetWidth;
    u_host.hold_line[line_addr] = 1'b1;
    send(first, make_atomic(OP_ADD, 1'b1, addr, 64'd7));
    wait_cycles(40);
    if (with_cas) begin
      send(second, make_atomic(OP_CAS, 1'b1, addr + 8, 64'd99, word_of(model.read(line_addr), addr + 8)));
    end else begin
      send(second, make_write(addr, random_line(), 64'hFFFF_FFFF_FFFF_FF00));
    end
    send(second, make_read(addr), MODE_PREDICT, 0, 8'hFE);
    wait_cycles(40);
    u_host.snoop_on_grant[line_addr] = op;
    u_host.hold_line.delete(line_addr);
    drain();
    wait_snoops();
  endtask

  task automatic test_grant_snoop();
    start_test();
    u_host.modified_pct = 100;
    grant_then_snoop(200, SNP_SHARED, 1'b0);
    grant_then_snoop(201, SNP_INV, 1'b0);
    grant_then_snoop(202, SNP_SHARED, 1'b1);
    grant_then_snoop(203, SNP_INV, 1'b1);
    read_back();
    minimum_checks = 20;
  endtask

  // read miss, an add joins, GRANT_S, UPGRADE, SNP_INV while the upgrade is outstanding
  task automatic test_upgrade_snoop();
    start_test();
    u_host.exclusive_pct = 0;
    for (int i = 0; i < 4; i++) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(i % 2 ? CLASS_HOST_BIAS : CLASS_HOST, 210 + i);
      u_host.snoop_on_upgrade[addr >> LineOffsetWidth] = i < 2 ? SNP_INV : SNP_SHARED;
      u_host.extra_delay_max = 100;
      send(0, make_read(addr), MODE_PREDICT, 0, 8'hFE);
      send(1 % Ports, make_atomic(OP_ADD, 1'b1, addr, 64'd3));
      drain();
      wait_snoops();
      check(!u_host.snoop_on_upgrade.exists(addr >> LineOffsetWidth),
            $sformatf("no UPGRADE seen for line %h, last request %s", addr,
                      u_host.last_request[addr >> LineOffsetWidth].name()));
    end
    read_back();
    minimum_checks = 12;
  endtask

  // A snoop takes a written line while the host holds the snoop response channel, and an ADD to
  // the line misses 60 to 120 cycles later. Its RD_OWN must wait for the snoop response, so the
  // grant carries the written data and the ADD returns the written word.
  task automatic test_snoop_data_hold_request();
    start_test();
    for (int i = 0; i < 4; i++) begin
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      int unsigned waited;
      longint unsigned requests_before;
      addr = class_addr(i % 2 ? CLASS_HOST_BIAS : CLASS_HOST, 280 + i);
      line_addr = addr >> LineOffsetWidth;
      send(i % Ports, make_write(addr, random_line(), '1));
      drain();

      u_host.snp_rsp_ready_pct = 0;
      u_host.snoop(line_addr, SNP_INV, 0);
      waited = 0;
      while (!u_host.snp_rsp_valid && waited < Watchdog) begin
        @(posedge clk);
        waited++;
      end
      check(u_host.snp_rsp_valid, $sformatf("no snoop answer presented for line %h", line_addr));
      wait_cycles($urandom_range(120, 60));
      requests_before = u_host.requests_seen;
      send(i % Ports, make_atomic(OP_ADD, 1'b1, addr + 8 * $urandom_range(7), word_t'(i + 1)));
      wait_cycles(300);
      check(u_host.requests_seen == requests_before,
            $sformatf("line %h requested while its snoop response with data waits", line_addr));
      u_host.snp_rsp_ready_pct = 100;
      drain();
      wait_snoops();
      check(u_host.snoop_data_seen[line_addr],
            $sformatf("snoop of written line %h answered without data", line_addr));
    end
    read_back();
    minimum_checks = 12;
  endtask

  // A snoop of a shared line is answered at once while its UPGRADE is outstanding, the grant is
  // delivered after the snoop's transfer and before its answer leaves the block, and a write then
  // hits the line. The answer carries no data, so the host's rules leave the line granted.
  task automatic test_upgrade_snoop_crossed();
    start_test();
    u_host.exclusive_pct = 0;
    for (int i = 0; i < 4; i++) begin
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      int unsigned waited;
      bit crossed;
      longint unsigned requests_before;
      addr = class_addr(i % 2 ? CLASS_HOST_BIAS : CLASS_HOST, 240 + i);
      line_addr = addr >> LineOffsetWidth;
      send(0, make_read(addr));
      drain();

      // grant held until the answer is presented, answer held until the grant is delivered
      u_host.hold_line[line_addr] = 1'b1;
      u_host.snoop_on_upgrade[line_addr] = i < 2 ? SNP_SHARED : SNP_INV;
      u_host.snp_rsp_ready_pct = 0;
      send(1 % Ports, make_write(addr, random_line(), '1));
      waited = 0;
      while (!u_host.snp_rsp_valid && waited < Watchdog) begin
        @(posedge clk);
        waited++;
      end
      check(u_host.snp_rsp_valid, $sformatf("no snoop answer presented for line %h", line_addr));
      u_host.hold_line.delete(line_addr);
      crossed = 1'b0;
      waited = 0;
      while (!crossed && waited < Watchdog) begin
        @(posedge clk);
        waited++;
        foreach (u_host.snoop_out[id]) begin
          if (u_host.snoop_out[id].line_addr == line_addr && u_host.snoop_out[id].crossed) begin
            crossed = 1'b1;
          end
        end
      end
      check(crossed, $sformatf("grant of line %h did not cross its snoop", line_addr));
      u_host.snp_rsp_ready_pct = 100;
      drain();
      wait_snoops();
      check(!u_host.snoop_data_seen[line_addr],
            $sformatf("snoop of line %h answered with data, after the fill", line_addr));

      // the line stays granted, so the write hits
      requests_before = u_host.requests_seen;
      send(2 % Ports, make_write(addr, random_line(), '1));
      drain();
      check(u_host.requests_seen == requests_before,
            $sformatf("write to line %h missed after the crossing grant", line_addr));
    end
    read_back();
    minimum_checks = 12;
  endtask

  // a snoop right after a GRANT_S whose fill is pending takes effect after the fill
  task automatic test_snoop_after_grant_s();
    start_test();
    u_host.exclusive_pct = 0;
    for (int i = 0; i < 4; i++) begin
      logic [AddrWidth-1:0] addr;
      longint unsigned requests_before;
      addr = class_addr(i % 2 ? CLASS_HOST_BIAS : CLASS_HOST, 220 + i);
      u_host.snoop_on_grant[addr >> LineOffsetWidth] = SNP_INV;
      u_host.snoop_on_grant_delay = i / 2;
      send(0, make_read(addr));
      drain();
      wait_snoops();
      requests_before = u_host.requests_seen;
      send(0, make_read(addr));
      drain();
      check(u_host.requests_seen == requests_before + 1, "line still held after SNP_INV following GRANT_S");
    end
    read_back();
    minimum_checks = 12;
  endtask

  // an invalidating snoop in the same cycle as a grant whose fill carries a chain
  task automatic test_snoop_fill_chain();
    start_test();
    u_host.modified_pct = 100;
    for (int i = 0; i < 4; i++) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(i % 2 ? CLASS_HOST_BIAS : CLASS_HOST, 230 + i) + 24;
      open_slot(20 + i, addr);
      u_host.hold_line[addr >> LineOffsetWidth] = 1'b1;
      for (int p = 0; p < Ports; p++) begin
        for (int k = 0; k < 3; k++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 1)), MODE_ORDER,
                                         20 + i);
      end
      wait_cycles(60);
      u_host.snoop_with_grant[addr >> LineOffsetWidth] = SNP_INV;
      u_host.hold_line.delete(addr >> LineOffsetWidth);
      drain();
      wait_snoops();
      check(!u_host.snoop_with_grant.exists(addr >> LineOffsetWidth),
            "snoop was not presented with the grant");
      check(u_host.snoop_data_seen[addr >> LineOffsetWidth], "snoop after a chained fill returned no data");
      close_slot(20 + i);
    end
    read_back();
    minimum_checks = 20;
  endtask

  // dirty evictions to device memory and to the host, and reads right after
  task automatic evict_set(class_e line_class, int unsigned bank, int unsigned set, int unsigned extra);
    for (int i = 0; i < Ways + extra; i++) begin
      send(i % Ports, make_write(set_addr(line_class, bank, set, i), random_line(), '1));
    end
    for (int i = 0; i < Ways + extra; i++) begin
      send((i + 1) % Ports, make_read(set_addr(line_class, bank, set, i)));
    end
    drain();
  endtask

  task automatic test_evict();
    longint unsigned writes_before;
    longint unsigned host_before;
    start_test();
    writes_before = axi_write_beats();
    evict_set(CLASS_DEV_BIAS, 1, 5, 4);
    check(axi_write_beats() > writes_before, "no device memory write for dirty device-bias victims");
    host_before = u_host.requests_seen;
    evict_set(CLASS_HOST, 2 % Cfg.num_banks, 6, 4);
    check(u_host.requests_seen > host_before + Ways, "no WRITEBACK for dirty host victims");
    evict_set(CLASS_HOST_BIAS, 3 % Cfg.num_banks, 7, 4);
    read_back();
    minimum_checks = 80;
  endtask

  // ways plus one misses to one set, back to back
  task automatic test_set_conflict();
    start_test();
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < Ways + 1; i++) begin
        send(i % Ports, make_read(set_addr(class_e'(c), 0, 9, i)));
      end
      drain();
      for (int i = 0; i < Ways + 1; i++) begin
        send(i % Ports, make_atomic(OP_ADD, 1'b1, set_addr(class_e'(c), 0, 9, i), 64'(i)));
      end
      drain();
    end
    read_back();
    minimum_checks = 60;
  endtask

  // a request one stage behind a miss to the same line, and to its victim
  task automatic test_stage_behind();
    start_test();
    for (int c = 0; c < 3; c++) begin
      class_e line_class;
      logic [AddrWidth-1:0] addr;
      line_class = class_e'(c);
      addr = class_addr(line_class, 300);
      hold_issue = 1'b1;
      send(0, make_read(addr), MODE_PREDICT, 0, 8'hFD);
      @(posedge clk);
      hold_issue = 1'b0;
      @(posedge clk);
      send(1 % Ports, make_atomic(OP_ADD, 1'b1, addr + 8, 64'd1));
      @(posedge clk);
      send(2 % Ports, make_read(addr), MODE_PREDICT, 0, 8'hFD);
      drain();

      // fill a set with dirty lines, then a miss and reads of every line right behind it
      for (int i = 0; i < Ways; i++) begin
        send(i % Ports, make_write(set_addr(line_class, 1, 20 + c, i), random_line(), '1));
      end
      drain();
      for (int round = 0; round < 3; round++) begin
        send(0, make_read(set_addr(line_class, 1, 20 + c, Ways + round)));
        for (int i = 0; i < Ways + round; i++) begin
          send(1 + i % (Ports - 1), make_read(set_addr(line_class, 1, 20 + c, i)));
        end
        drain();
      end
    end
    read_back();
    minimum_checks = 100;
  endtask

  // a victim chosen while its group is still in the ALU
  task automatic test_victim_in_alu();
    start_test();
    for (int c = 0; c < 3; c++) begin
      class_e line_class;
      line_class = class_e'(c);
      for (int i = 0; i < Ways; i++) begin
        send(i % Ports, make_write(set_addr(line_class, 2, 30 + c, i), random_line(), '1));
      end
      drain();
      for (int round = 0; round < Ways; round++) begin
        logic [AddrWidth-1:0] addr;
        addr = set_addr(line_class, 2, 30 + c, round);
        hold_issue = 1'b1;
        for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 1)));
        for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_ADD, 1'b1, addr + 8, 64'(p + 1)));
        send(Ports - 1, make_read(set_addr(line_class, 2, 30 + c, Ways + round)));
        @(posedge clk);
        hold_issue = 1'b0;
        drain();
      end
    end
    read_back();
    minimum_checks = 100;
  endtask

  // random traffic: private lines per port in every class, shared words checked by order
  task automatic random_traffic(int unsigned requests_per_port, bit shared_words);
    if (shared_words) begin
      open_slot(30, class_addr(CLASS_DEV_BIAS, 500) + 8);
      open_slot(31, class_addr(CLASS_HOST, 500) + 16);
    end
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < requests_per_port; i++) begin
        class_e line_class;
        logic [AddrWidth-1:0] addr;
        int unsigned pick;
        line_class = class_e'($urandom % 3);
        addr = class_addr(line_class, 1000 + 64 * p + $urandom % 24);
        pick = $urandom % 100;
        if (shared_words && pick < 10) begin
          int slot;
          slot = 30 + pick % 2;
          send(p, make_atomic(opcode_e'(OP_ADD + $urandom % 8), 1'b1, slot_addr[slot],
                              pick % 3 == 0 ? 64'($urandom % 64) : {$urandom, $urandom}),
               MODE_ORDER, slot);
        end else if (pick < 40) begin
          send(p, make_read(addr));
        end else if (pick < 65) begin
          send(p, make_write(addr, random_line(), $urandom % 4 == 0 ? '1 : {$urandom, $urandom}));
        end else begin
          opcode_e op;
          bit size64;
          op = opcode_e'(OP_LOAD + $urandom % 12);
          size64 = $urandom % 2;
          addr = addr + 48'(size64 ? 8 * ($urandom % 8) : 4 * ($urandom % 16));
          if ($urandom % 50 == 0) addr = addr + 1;
          send(p, make_atomic(op, size64, addr, {$urandom, $urandom},
                              word_of(model.read(addr >> LineOffsetWidth), addr)));
        end
      end
    end
  endtask

  task automatic test_random();
    start_test(90, 90);
    u_host.random_snoop_pct = 2;
    u_host.extra_delay_max = 200;
    u_host.exclusive_pct = 30;
    random_traffic(600, 1'b1);
    drain();
    wait_snoops();
    close_slot(30);
    close_slot(31);
    read_back();
    minimum_checks = 600;
  endtask

  // backpressure on every channel
  task automatic test_backpressure();
    start_test(60, 30);
    set_axi_ready(40);
    for (int m = 0; m < Managers; m++) begin
      case (m)
        0: g_mem[0].u_mem.latency = 48;
        default: ;
      endcase
    end
    u_host.req_ready_pct = 40;
    u_host.snp_rsp_ready_pct = 50;
    u_host.bound_applies = 1'b0;
    u_host.random_snoop_pct = 2;
    random_traffic(400, 1'b1);
    drain();
    wait_snoops();
    set_axi_ready(100);
    u_host.req_ready_pct = 100;
    close_slot(30);
    close_slot(31);
    read_back();
    $display("snoop bound not checked under snoop-response backpressure; worst %0d cycles",
             u_host.worst_snoop_cycles);
    minimum_checks = 400;
  endtask

  // reset under traffic with the models reset alongside, then traffic from the first cycle
  task automatic test_reset_traffic();
    start_test(90, 80);
    sweep_check = 1'b1;
    u_host.random_snoop_pct = 1;
    random_traffic(2000, 1'b0);
    wait_cycles(1500 + $urandom % 500);
    check(flight_total != 0, "no traffic in flight at the reset");
    do_reset(3);
    for (int p = 0; p < Ports; p++) begin
      accept_cycle[p] = 0;
      issue_pct[p] = 100;
    end
    configure();
    for (int p = 0; p < Ports; p++) begin
      send(p, make_write(class_addr(class_e'(p % 3), 1000 + 64 * p), random_line(), '1));
      send(p, make_read(class_addr(class_e'(p % 3), 1000 + 64 * p)));
    end
    wait_open();
    drain();
    for (int p = 0; p < Ports; p++) begin
      check(first_accept_cycle[p] == open_at, $sformatf("port %0d took its first request after the reset in cycle %0d, opened in %0d",
                                                  p, first_accept_cycle[p], open_at));
      issue_pct[p] = 90;
    end
    random_traffic(300, 1'b0);
    drain();
    wait_snoops();
    read_back();
    minimum_checks = 200;
  endtask

  // an access in the first cycle after the sweep
  longint unsigned open_at;

  always @(posedge clk) begin
    if (rst_n && !ports_open && port_req_ready != 0) open_at <= cycle;
  end

  task automatic test_first_cycle();
    start_test();
    sweep_check = 1'b1;
    for (int round = 0; round < 2; round++) begin
      do_reset(5);
      configure();
      for (int p = 0; p < Ports; p++) send(p, make_read(class_addr(class_e'(p % 3), 700 + p)));
      for (int p = 0; p < Ports; p++) accept_cycle[p] = 0;
      wait_open();
      drain();
      for (int p = 0; p < Ports; p++) begin
        check(first_accept_cycle[p] == open_at, $sformatf("port %0d took its first request in cycle %0d, opened in %0d",
                                                    p, first_accept_cycle[p],
                                                    open_at));
      end
    end
    read_back();
    minimum_checks = 10;
  endtask

  // page flips under pending chains and misses
  task automatic flip(logic [AddrWidth-1:0] page, bit to_device, bit wait_done);
    logic [31:0] status;
    int unsigned waited;
    apb_write(12'h050, page[31:0] & 32'hFFFF_F000);
    apb_write(12'h054, 32'(page[47:32]));
    apb_write(12'h058, {30'b0, to_device, 1'b1});
    if (wait_done) begin
      waited = 0;
      do begin
        apb_read(12'h05C, status);
        waited++;
      end while (status[0] && waited < 4000);
      check(!status[0] && status[1] && !status[2],
            $sformatf("flip of page %h: status %b after %0d polls", page, status[2:0], waited));
    end
  endtask

  task automatic test_flip_chain();
    logic [AddrWidth-1:0] addr;
    start_test();
    u_host.modified_pct = 100;

    // host to device with a chain pending on a held grant
    addr = class_addr(CLASS_HOST_BIAS, 64 * 10) + 8;
    open_slot(40, addr);
    u_host.hold_line[addr >> LineOffsetWidth] = 1'b1;
    for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 1)), MODE_ORDER, 40);
    wait_cycles(50);
    flip(addr, 1'b1, 1'b0);
    wait_cycles(20);
    u_host.hold_line.delete(addr >> LineOffsetWidth);
    flip_wait();
    drain();
    close_slot(40);

    // device to host with a chain pending on a device memory read
    addr = class_addr(CLASS_DEV_BIAS, 64 * 10) + 16;
    open_slot(41, addr);
    for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 1)), MODE_ORDER, 41);
    wait_cycles(4);
    flip(addr, 1'b0, 1'b1);
    drain();
    close_slot(41);
    for (int i = 0; i < 8; i++) send(i % Ports, make_write(addr + 48'(64 * i), random_line(), '1));
    drain();
    read_back();
    minimum_checks = 30;
  endtask

  task automatic flip_wait();
    logic [31:0] status;
    int unsigned waited;
    waited = 0;
    do begin
      apb_read(12'h05C, status);
      waited++;
    end while (status[0] && waited < 4000);
    check(!status[0] && status[1], $sformatf("flip status %b after %0d polls", status[2:0], waited));
  endtask

  // misses to a page in the first cycles of a device-to-host flip
  task automatic test_flip_miss();
    start_test();
    for (int round = 0; round < 2; round++) begin
      logic [AddrWidth-1:0] page;
      page = class_addr(CLASS_DEV_BIAS, 64 * (20 + round));
      send(0, make_write(page + 64, random_line(), '1));
      drain();
      fork
        flip(page, 1'b0, 1'b1);
        begin
          wait_cycles(2 + round);
          for (int p = 0; p < Ports; p++) begin
            send(p, make_atomic(OP_ADD, 1'b1, page + 48'(64 * (p + 2)), 64'(p + 1)));
            send(p, make_read(page + 64));
          end
        end
      join
      drain();
    end
    read_back();
    minimum_checks = 30;
  endtask

  // snoops to a page during a host-to-device flip, and to a device-bias page
  task automatic test_flip_snoop();
    logic [AddrWidth-1:0] page;
    start_test();
    u_host.modified_pct = 100;
    page = class_addr(CLASS_HOST_BIAS, 64 * 30);
    for (int i = 0; i < 8; i++) send(i % Ports, make_write(page + 48'(64 * i), random_line(), '1));
    drain();
    fork
      flip(page, 1'b1, 1'b1);
      begin
        for (int i = 0; i < 4; i++) begin
          wait_cycles(3);
          u_host.snoop((page >> LineOffsetWidth) + 42'(i), SNP_INV, 0);
        end
        wait_snoops();
      end
    join
    wait_snoops();
    read_back();

    // the snoops abort the flip, so the page stays host bias and line 1 went back to the host
    check(!table_bit(page), "a flip to device bias with snoops to the page did not abort");
    snoop_and_wait(page + 64, SNP_INV);
    check(!u_host.snoop_data_seen[(page + 64) >> LineOffsetWidth],
          "snoop of a line the host had taken back answered with data");
    for (int i = 0; i < 8; i++) send(i % Ports, make_atomic(OP_ADD, 1'b1, page + 48'(64 * i), 64'd1));
    drain();
    read_back();
    minimum_checks = 30;
  endtask

  // range flush of a host M line keeps it in E
  task automatic test_range_flush();
    logic [AddrWidth-1:0] addr;
    logic [31:0] status;
    longint unsigned requests_before;
    int unsigned waited;
    start_test();
    u_host.modified_pct = 0;
    addr = class_addr(CLASS_HOST, 400);
    send(0, make_write(addr, random_line(), '1));
    drain();
    apb_write(12'h030, addr[31:0]);
    apb_write(12'h034, 32'(addr[47:32]));
    apb_write(12'h038, addr[31:0] + 64);
    apb_write(12'h03C, 32'(addr[47:32]));
    apb_write(12'h040, 32'h1);
    waited = 0;
    do begin
      apb_read(12'h044, status);
      waited++;
    end while (status[0] && waited < 4000);
    check(!status[0], "range flush never completed");
    wait_quiet();
    check(u_host.writeback_keep.exists(addr >> LineOffsetWidth) &&
          u_host.writeback_keep[addr >> LineOffsetWidth], "range flush sent no WRITEBACK with keep=1");
    check(host_store.read(addr >> LineOffsetWidth) == model.read(addr >> LineOffsetWidth),
          "host memory after the flush differs from the written line");
    requests_before = u_host.requests_seen;
    send(1 % Ports, make_write(addr, random_line(), 64'hFF));
    drain();
    check(u_host.requests_seen == requests_before, "write after a range flush asked the host again");
    read_back();
    minimum_checks = 10;
  endtask

  // two writebacks of one line
  task automatic test_two_writebacks();
    start_test();
    u_host.writeback_latency = 400;
    for (int c = 0; c < 3; c++) begin
      class_e line_class;
      line_class = class_e'(c);
      for (int round = 0; round < 3; round++) begin
        send(0, make_write(set_addr(line_class, 3 % Cfg.num_banks, 40, 0), random_line(), '1));
        for (int i = 1; i <= Ways; i++) begin
          send(i % Ports, make_write(set_addr(line_class, 3 % Cfg.num_banks, 40, i + Ways * round),
                                     random_line(), '1));
        end
      end
      drain();
    end
    read_back();
    minimum_checks = 50;
  endtask

  // a miss to a line whose WRITEBACK cannot leave waits for its WB_ACK, because the
  // request and writeback channels are not ordered against each other
  task automatic test_writeback_held();
    start_test();
    for (int c = 0; c < 2; c++) begin
      class_e line_class;
      logic [AddrWidth-1:0] addr;
      int unsigned bank;
      int unsigned waited;
      longint unsigned requests_before;
      line_class = class_e'(c);
      bank = (c + 1) % Cfg.num_banks;
      addr = set_addr(line_class, bank, 50, 0);

      // the line dirty, then evicted by clean lines of its set
      send(0, make_write(addr, random_line(), '1));
      drain();
      u_host.hold_writebacks = 1'b1;
      for (int i = 1; i <= Ways + 1; i++) begin
        send(i % Ports, make_read(set_addr(line_class, bank, 50, i)));
      end
      drain();
      waited = 0;
      while (!(host_wb_valid && host_wb.line_addr == addr >> LineOffsetWidth) && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      check(host_wb_valid && host_wb.line_addr == addr >> LineOffsetWidth,
            $sformatf("%s line %h: no WRITEBACK presented after its eviction", line_class.name(), addr));

      // a write and a read to the line send nothing while the WRITEBACK is held
      requests_before = u_host.requests_seen;
      send(1 % Ports, make_atomic(OP_ADD, 1'b1, addr + 8, 64'd5));
      send(1 % Ports, make_read(addr));
      wait_cycles(600);
      check(u_host.requests_seen == requests_before,
            $sformatf("%s line %h: %0d host requests while its WRITEBACK was held", line_class.name(),
                      addr, u_host.requests_seen - requests_before));
      check(flight_total != 0, $sformatf("%s line %h: the miss completed before its WB_ACK",
                                         line_class.name(), addr));

      // released: WRITEBACK, WB_ACK, then the miss; a snoop then finds the line owned
      u_host.hold_writebacks = 1'b0;
      drain();
      // the host directory's state 2 is held writable
      check(int'(u_host.state_of(addr >> LineOffsetWidth)) == 2,
            $sformatf("%s line %h: the host does not record the refetched line as owned",
                      line_class.name(), addr));
      u_host.snoop(addr >> LineOffsetWidth, SNP_INV, 0);
      wait_snoops();
    end
    read_back();
    minimum_checks = 20;
  endtask

  // poison from device memory, from the host and from a read error
  task automatic test_poison();
    logic [AddrWidth-1:0] addr;
    req_t group[$];
    start_test();

    addr = class_addr(CLASS_DEV_BIAS, 600);
    device_store.set_poison(addr >> LineOffsetWidth, 1'b1);
    send(0, make_read(addr));
    send(0, make_atomic(OP_ADD, 1'b1, addr + 8, 64'd1));
    send(0, make_write(addr, random_line(), 64'h0000_0000_0000_FF0F));
    send(0, make_atomic(OP_STORE, 1'b1, addr + 16, 64'd77));
    drain();
    send(0, make_atomic(OP_LOAD, 1'b1, addr + 16, 64'd0));
    send(0, make_read(addr));
    send(0, make_write(addr, random_line(), '1));
    drain();
    send(0, make_read(addr));

    addr = class_addr(CLASS_DEV_BIAS, 601);
    inject_read_error(addr >> LineOffsetWidth);
    model.set_line(addr >> LineOffsetWidth, model.read(addr >> LineOffsetWidth), '1);
    send(1 % Ports, make_read(addr));
    send(1 % Ports, make_atomic(OP_CAS, 1'b1, addr, 64'd1, 64'd0));

    addr = class_addr(CLASS_HOST, 602);
    host_store.set_poison(addr >> LineOffsetWidth, 1'b1);
    send(2 % Ports, make_read(addr));
    send(2 % Ports, make_atomic(OP_XOR, 1'b0, addr + 4, 64'd1));
    drain();

    // store combined with add on a poisoned word, in both orders
    for (int order = 0; order < 2; order++) begin
      logic [AddrWidth-1:0] word;
      word_t serial;
      word_t old_value;
      line_t value;
      logic [WordsPerLine-1:0] poison_bits;
      word = class_addr(CLASS_DEV_BIAS, 610 + order) + 24;
      device_store.set_poison(word >> LineOffsetWidth, 1'b1);
      send(0, make_read(word));
      drain();
      hold_issue = 1'b1;
      if (order == 0) begin
        send(0, make_atomic(OP_ADD, 1'b1, word, 64'd5), MODE_CAPTURE, 50);
        send(1 % Ports, make_atomic(OP_STORE, 1'b1, word, 64'd1000), MODE_CAPTURE, 51);
        serial = 64'd1000;
      end else begin
        send(0, make_atomic(OP_STORE, 1'b1, word, 64'd1000), MODE_CAPTURE, 50);
        send(1 % Ports, make_atomic(OP_ADD, 1'b1, word, 64'd5), MODE_CAPTURE, 51);
        serial = 64'd1005;
      end
      @(posedge clk);
      hold_issue = 1'b0;
      drain();
      check(capture_status[50] == ST_POISON && capture_status[51] == ST_POISON,
            $sformatf("group on a poisoned word: replies %s and %s, both must be POISON",
                      capture_status[50].name(), capture_status[51].name()));
      value = model.read(word >> LineOffsetWidth);
      poison_bits = model.poison_of(word >> LineOffsetWidth);
      value[64*word[5:3]+:64] = serial;
      poison_bits[word[5:3]] = 1'b0;
      model.set_line(word >> LineOffsetWidth, value, poison_bits);
      send(0, make_atomic(OP_LOAD, 1'b1, word, 64'd0));
      send(0, make_read(word));
      drain();
    end
    read_back();
    minimum_checks = 20;
  endtask

  // fp32 add against precomputed sums
  task automatic test_fadd();
    logic [31:0] chain[$];
    start_test();
    load_fadd_chain(chain);
    check(fadd_table.size() > 100 && chain.size() >= 32,
          $sformatf("only %0d fp32 vectors and a chain of %0d read", fadd_table.size(),
                    chain.size()));
    for (int c = 0; c < 3; c++) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(class_e'(c), 640) + 4;
      send(c % Ports, make_atomic(OP_STORE, 1'b0, addr, 64'h3F80_0000));
      foreach (chain[i]) send(c % Ports, make_atomic(OP_FADD, 1'b0, addr, 64'(chain[i])));
      send(c % Ports, make_atomic(OP_LOAD, 1'b0, addr, 64'd0));
    end
    drain();
    read_back();
    minimum_checks = 150;
  endtask

  // streaming measurements
  task automatic test_perf_hits();
    longint unsigned start_count;
    int unsigned lines;
    real rate;
    start_test();
    lines = 64 * Ports;
    for (int i = 0; i < lines; i++) send(i % Ports, make_read(class_addr(CLASS_DEV_BIAS, 2000 + i)));
    drain();
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < 6000; i++) send(p, make_read(class_addr(CLASS_DEV_BIAS, 2000 + $urandom % lines)));
    end
    wait_cycles(500);
    start_count = completions;
    wait_cycles(4000);
    rate = real'(completions - start_count) / real'(4000 * Ports);
    drain();
    result($sformatf("uniform random hits, fraction of port bandwidth, %s build", BuildName), rate,
           "at least 0.90");
    check(rate >= 0.90, $sformatf("uniform random hits %0.3f below 0.90", rate));
    minimum_checks = 1000;
  endtask

  // hits from every port to uniformly random lines of a cached set. Each port writes or adds
  // only in its own words of a line, because writes of different ports to one line are
  // unordered and the reference model could not otherwise give the final value.
  localparam int unsigned HitLines = 1024;
  localparam int unsigned HitFirstLine = 3000;

  function automatic logic [ByteEnWidth-1:0] port_bytes(int unsigned p);
    /*verilator no_inline_task*/
    logic [ByteEnWidth-1:0] enables;
    enables = '0;
    for (int w = 0; w < WordsPerLine; w++) if (w % Ports == p) enables[8*w+:8] = '1;
    return enables;
  endfunction

  task automatic hit_stream(opcode_e op, output real rate);
    longint unsigned start_count;
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < 6000; i++) begin
        logic [AddrWidth-1:0] addr;
        int unsigned word;
        addr = class_addr(CLASS_DEV_BIAS, HitFirstLine + $urandom % HitLines);
        word = p + Ports * ($urandom % (WordsPerLine / Ports));
        if (op == OP_WRITE) begin
          send(p, make_write(addr, random_line(), port_bytes(p) & {$urandom, $urandom}));
        end else begin
          send(p, make_atomic(op, 1'b1, addr + 48'(8 * word), {$urandom, $urandom}));
        end
      end
    end
    wait_cycles(500);
    start_count = completions;
    wait_cycles(4000);
    rate = real'(completions - start_count) / real'(4000 * Ports);
    drain();
  endtask

  task automatic test_perf_write_hits();
    real rate;
    start_test();
    for (int i = 0; i < HitLines; i++) begin
      send(i % Ports, make_read(class_addr(CLASS_DEV_BIAS, HitFirstLine + i)));
    end
    drain();
    hit_stream(OP_WRITE, rate);
    result($sformatf("uniform random WRITE hits, fraction of port bandwidth, %s build", BuildName),
           rate, "at least 0.90");
    check(rate >= 0.90, $sformatf("uniform random WRITE hits %0.3f below 0.90", rate));
    hit_stream(OP_ADD, rate);
    result($sformatf("uniform random ADD64 hits, fraction of port bandwidth, %s build", BuildName),
           rate, "printed");
    read_back();
    minimum_checks = 2 * 6000 * Ports;
  endtask

  // streams sit 1 MiB apart, which differs in the bank bits that choose the manager, so at
  // every step the four streams use four different managers (or banks in the small build)
  localparam int unsigned StreamSpacing = 16384;

  task automatic stream_reads(class_e line_class, int unsigned first_line, int unsigned count);
    int unsigned streams;
    streams = Managers < 4 ? 4 : Managers;
    check(first_line % StreamSpacing + count / streams < StreamSpacing,
          $sformatf("%0d streamed lines overlap the next stream", count));
    for (int i = 0; i < count; i++) begin
      int unsigned stream;
      stream = i % streams;
      send(i % Ports, make_read(class_addr(line_class, first_line + stream * StreamSpacing
                                           + i / streams)));
    end
  endtask

  // read and write beats of each manager over a window, to show where a stream is held
  task automatic devmem_window(int unsigned cycles, output real rate);
    longint unsigned reads[4];
    longint unsigned writes[4];
    string line;
    for (int m = 0; m < 4; m++) begin
      reads[m]  = manager_beats(m, 1'b0);
      writes[m] = manager_beats(m, 1'b1);
    end
    wait_cycles(cycles);
    line = "";
    for (int m = 0; m < Managers; m++) begin
      line = {line, $sformatf(" manager %0d reads %0.3f writes %0.3f", m,
                              real'(manager_beats(m, 1'b0) - reads[m]) / real'(cycles),
                              real'(manager_beats(m, 1'b1) - writes[m]) / real'(cycles))};
    end
    $display("beats per cycle:%s", line);
    rate = 0.0;
    for (int m = 0; m < Managers; m++) rate += real'(manager_beats(m, 1'b0) - reads[m]);
    rate = rate / real'(cycles * Managers);
  endtask

  // stream probes: where a miss spends its time and where its read request waits
  localparam int unsigned ProbeStates = 10;
  bit probe_on;
  longint unsigned probe_cycles;
  longint unsigned probe_state[ProbeStates];
  longint unsigned probe_bank_busy[Cfg.num_banks];
  longint unsigned probe_mshr_full[Cfg.num_banks];
  longint unsigned probe_queue_wait[Cfg.num_banks];
  longint unsigned probe_mem_wait[Cfg.num_banks];
  longint unsigned probe_mem_fire[Cfg.num_banks];
  longint unsigned probe_bias_wait[Cfg.num_banks];
  longint unsigned probe_bias_fire[Cfg.num_banks];
  longint unsigned probe_ar_fire[4];
  longint unsigned probe_ar_stall[4];
  longint unsigned probe_ar_limit[4];
  longint unsigned probe_reads[4];
  longint unsigned probe_port_wait[Ports];

  always @(posedge clk) if (probe_on) probe_cycles++;

  // the probes read the block's internals, which the models-only build does not hold
`ifndef NTW_MODELS_ONLY
  for (genvar b = 0; b < Cfg.num_banks; b++) begin : g_probe_bank
    always @(posedge clk) begin
      if (probe_on) begin
        for (int slot = 0; slot < Cfg.num_mshrs; slot++) begin
          probe_state[int'(u_dut.u_top.g_bank[b].u_bank.u_mshr.entry_q[slot].state)]++;
        end
        probe_bank_busy[b] += $countones(u_dut.u_top.g_bank[b].u_bank.u_mshr.valid);
        if (u_dut.u_top.g_bank[b].u_bank.mshr_free_count == 0) probe_mshr_full[b]++;
        if (u_dut.u_top.router_bank_valid[b] && !u_dut.u_top.bank_router_pop[b])
          probe_queue_wait[b]++;
        if (u_dut.u_top.bank_mem_rd_valid[b] && !u_dut.u_top.mem_bank_rd_ready[b])
          probe_mem_wait[b]++;
        if (u_dut.u_top.bank_mem_rd_valid[b] && u_dut.u_top.mem_bank_rd_ready[b])
          probe_mem_fire[b]++;
        if (u_dut.u_top.bank_bias_req_valid[b] && !u_dut.u_top.bias_bank_req_ready[b])
          probe_bias_wait[b]++;
        if (u_dut.u_top.bank_bias_req_valid[b] && u_dut.u_top.bias_bank_req_ready[b])
          probe_bias_fire[b]++;
      end
    end
  end

  for (genvar m = 0; m < Managers; m++) begin : g_probe_manager
    always @(posedge clk) begin
      if (probe_on) begin
        if (axi_ar_valid[m] && axi_ar_ready[m]) probe_ar_fire[m]++;
        if (axi_ar_valid[m] && !axi_ar_ready[m]) probe_ar_stall[m]++;
        if (!u_dut.u_top.g_manager[m].u_devmem_port.read_room) probe_ar_limit[m]++;
        probe_reads[m] += u_dut.u_top.g_manager[m].u_devmem_port.reads_q;
      end
    end
  end
`endif

  for (genvar p = 0; p < Ports; p++) begin : g_probe_port
    always @(posedge clk) if (probe_on && port_req_valid[p] && !port_req_ready[p]) probe_port_wait[p]++;
  end

  task automatic probe_report();
    string line;
    real cycles;
    cycles = real'(probe_cycles);
    line = "";
    for (int s = 0; s < ProbeStates; s++) line = {line, $sformatf(" %0.1f", real'(probe_state[s]) / cycles)};
    $display("probe mshrs by state (idle evict bias_req bias_wait host_req host_wait mem_req mem_wait fill active):%s", line);
    for (int b = 0; b < Cfg.num_banks; b++) begin
      $display("probe bank %0d busy %0.1f full %0.3f queue_wait %0.3f mem_wait %0.3f mem_fire %0.3f bias_wait %0.3f bias_fire %0.3f",
               b, real'(probe_bank_busy[b]) / cycles, real'(probe_mshr_full[b]) / cycles,
               real'(probe_queue_wait[b]) / cycles, real'(probe_mem_wait[b]) / cycles,
               real'(probe_mem_fire[b]) / cycles, real'(probe_bias_wait[b]) / cycles,
               real'(probe_bias_fire[b]) / cycles);
    end
    for (int m = 0; m < Managers; m++) begin
      $display("probe manager %0d ar_fire %0.3f ar_stall %0.3f at_limit %0.3f reads %0.1f", m,
               real'(probe_ar_fire[m]) / cycles, real'(probe_ar_stall[m]) / cycles,
               real'(probe_ar_limit[m]) / cycles, real'(probe_reads[m]) / cycles);
    end
    line = "";
    for (int p = 0; p < Ports; p++) line = {line, $sformatf(" %0.3f", real'(probe_port_wait[p]) / cycles)};
    $display("probe port request waits:%s", line);
  endtask

  task automatic test_perf_devmem();
    real rate;
    start_test();
    stream_reads(CLASS_DEV_BIAS, 4096, 5600 * Managers + 2000);
    wait_cycles(1500);
    probe_on = 1'b1;
    devmem_window(4000, rate);
    probe_on = 1'b0;
    probe_report();
    drain();
    result($sformatf("device memory reads at 100 ns, fraction of AXI4 port beats, %s build",
                     BuildName), rate, "at least 0.90");
    check(rate >= 0.90, $sformatf("device memory read rate %0.3f below 0.90", rate));
    minimum_checks = 1000;
  endtask

  task automatic host_stream_measure(string what);
    longint unsigned start_grants;
    real fraction;
    wait_cycles(2000);
    start_grants = u_host.data_grants;
    wait_cycles(6000);
    fraction = real'(u_host.data_grants - start_grants) * 64.0 * 320.0e6 / 6000.0 / 16.0e9;
`ifdef NTW_SMALL
    result($sformatf("%s, fraction of 16 GB/s, small build (link model at 8 GB/s)", what), fraction,
           "not stated for the small build");
`else
    result($sformatf("%s, fraction of 16 GB/s", what), fraction, "at least 0.85");
    check(fraction >= 0.85, $sformatf("%s %0.3f of 16 GB/s, below 0.85", what, fraction));
`endif
  endtask

  task automatic test_perf_host();
    start_test();
    stream_reads(CLASS_HOST, 4096, 10000);
    host_stream_measure("host reads at 500 ns");
    drain();
    minimum_checks = 1000;
  endtask

  // streaming reads over a cache full of dirty lines
  task automatic fill_dirty(class_e line_class);
    int unsigned lines;
    lines = Cfg.num_banks * Cfg.num_sets * Ways;
    for (int i = 0; i < lines; i++) begin
      send(i % Ports, make_write(class_addr(line_class, 300000 + i), '0, '1));
    end
    drain();
  endtask

  task automatic test_perf_dirty_device();
    real rate;
    start_test();
    fill_dirty(CLASS_DEV_BIAS);
    stream_reads(CLASS_DEV_BIAS, 4096, 5600 * Managers + 2000);
    wait_cycles(1500);
    devmem_window(4000, rate);
    drain();
    result($sformatf("device memory reads over dirty lines, fraction of AXI4 read beats, %s build",
                     BuildName), rate, "at least 0.90");
    check(rate >= 0.90, $sformatf("device reads over dirty lines %0.3f below 0.90", rate));
    minimum_checks = 1000;
  endtask

  task automatic test_perf_dirty_host();
    start_test();
    fill_dirty(CLASS_HOST);
    stream_reads(CLASS_HOST, 4096, 10000);
    host_stream_measure("host reads over dirty lines");
    drain();
    minimum_checks = 1000;
  endtask

  // one initial block per test keeps each test in a C++ function of its own
  bit test_matched;
  bit test_go;
  bit test_done;

  initial begin
    wait (test_go);
    if (test_name == "selftest") begin
      test_matched = 1'b1;
      test_selftest();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "rw_classes") begin
      test_matched = 1'b1;
      test_rw_classes();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "atomics") begin
      test_matched = 1'b1;
      test_atomics();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "groups") begin
      test_matched = 1'b1;
      test_groups();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_word") begin
      test_matched = 1'b1;
      test_hot_word();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_word_mixed") begin
      test_matched = 1'b1;
      test_hot_word_mixed();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_cold") begin
      test_matched = 1'b1;
      test_hot_cold();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_states") begin
      test_matched = 1'b1;
      test_snoop_states();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "grant_snoop") begin
      test_matched = 1'b1;
      test_grant_snoop();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "upgrade_snoop") begin
      test_matched = 1'b1;
      test_upgrade_snoop();
      test_done = 1'b1;
    end
  end
  initial begin
    wait (test_go);
    if (test_name == "snoop_data_hold_request") begin
      test_matched = 1'b1;
      test_snoop_data_hold_request();
      test_done = 1'b1;
    end
  end
  initial begin
    wait (test_go);
    if (test_name == "upgrade_snoop_crossed") begin
      test_matched = 1'b1;
      test_upgrade_snoop_crossed();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_after_grant_s") begin
      test_matched = 1'b1;
      test_snoop_after_grant_s();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_fill_chain") begin
      test_matched = 1'b1;
      test_snoop_fill_chain();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "evict") begin
      test_matched = 1'b1;
      test_evict();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "set_conflict") begin
      test_matched = 1'b1;
      test_set_conflict();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stage_behind") begin
      test_matched = 1'b1;
      test_stage_behind();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "victim_in_alu") begin
      test_matched = 1'b1;
      test_victim_in_alu();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "random") begin
      test_matched = 1'b1;
      test_random();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "backpressure") begin
      test_matched = 1'b1;
      test_backpressure();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reset_traffic") begin
      test_matched = 1'b1;
      test_reset_traffic();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "first_cycle") begin
      test_matched = 1'b1;
      test_first_cycle();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_chain") begin
      test_matched = 1'b1;
      test_flip_chain();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_miss") begin
      test_matched = 1'b1;
      test_flip_miss();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop") begin
      test_matched = 1'b1;
      test_flip_snoop();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "range_flush") begin
      test_matched = 1'b1;
      test_range_flush();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "two_writebacks") begin
      test_matched = 1'b1;
      test_two_writebacks();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "writeback_held") begin
      test_matched = 1'b1;
      test_writeback_held();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "poison") begin
      test_matched = 1'b1;
      test_poison();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "fadd") begin
      test_matched = 1'b1;
      test_fadd();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_hits") begin
      test_matched = 1'b1;
      test_perf_hits();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_write_hits") begin
      test_matched = 1'b1;
      test_perf_write_hits();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_devmem") begin
      test_matched = 1'b1;
      test_perf_devmem();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_host") begin
      test_matched = 1'b1;
      test_perf_host();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_dirty_device") begin
      test_matched = 1'b1;
      test_perf_dirty_device();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_dirty_host") begin
      test_matched = 1'b1;
      test_perf_dirty_host();
      test_done = 1'b1;
    end
  end
