  // fill timing seen at the block's edges, to place a group against the fill
  longint unsigned read_issued[line_addr_t];
  longint unsigned grant_taken[line_addr_t];

  always @(negedge clk) begin
    for (int m = 0; m < Managers; m++) begin
      if (axi_ar_valid[m] && axi_ar_ready[m]) read_issued[axi_ar[m].addr >> LineOffsetWidth] = cycle;
    end
    if (host_rsp_valid && host_rsp_ready && u_host.send_line.size() != 0) begin
      grant_taken[u_host.send_line[0]] = cycle;
    end
  end

  // family streams: 0 add, 1 boolean, 2 signed clamp, 3 unsigned clamp, 4 mixed families,
  // 5 two-lane add32, 6 two-lane mixed families at 32 bits
  function automatic string family_name(int unsigned family);
    /*verilator no_inline_task*/
    unique case (family)
      0: return "ADD64";
      1: return "AND, OR and XOR";
      2: return "SMIN and SMAX";
      3: return "UMIN and UMAX";
      4: return "mixed families";
      5: return "two-lane ADD32";
      default: return "two-lane mixed families at 32 bits";
    endcase
  endfunction

  function automatic req_t family_request(int unsigned family, logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    opcode_e op;
    word_t operand;
    bit size64;
    logic [AddrWidth-1:0] where;
    size64 = family < 5;
    where = size64 ? addr : addr + 48'(4 * ($urandom % 2));
    unique case (family)
      0: begin
        op = OP_ADD;
        operand = 64'($urandom % 1000 + 1);
      end
      1: begin
        op = opcode_e'(OP_AND + $urandom % 3);
        operand = {$urandom, $urandom};
      end
      2: begin
        op = opcode_e'(OP_SMIN + $urandom % 2);
        operand = 64'(longint'($urandom % 2001) - 1000);
      end
      3: begin
        op = opcode_e'(OP_UMIN + $urandom % 2);
        operand = 64'($urandom % 100000);
      end
      5: begin
        op = OP_ADD;
        operand = 64'($urandom % 1000 + 1);
      end
      default: begin
        op = opcode_e'(OP_ADD + $urandom % 8);
        operand = op == OP_ADD ? 64'($urandom % 16) : {$urandom, $urandom};
        if (op inside {OP_SMIN, OP_SMAX}) operand = 64'(longint'($urandom % 2001) - 1000);
      end
    endcase
    return make_atomic(op, size64, where, operand);
  endfunction

  // every port streams one family to one word; rate over the window after a warm-up
  task automatic hot_stream(int unsigned family, logic [AddrWidth-1:0] addr, int unsigned window,
                            int slot, output real rate);
    longint unsigned start_count;
    open_slot(slot, addr);
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < window + 1500; i++) send(p, family_request(family, addr), MODE_ORDER, slot);
    end
    wait_cycles(1000);
    start_count = completions;
    wait_cycles(window);
    rate = real'(completions - start_count) / real'(window);

    // stop the streams so a slow family does not run on for tens of thousands of cycles
    for (int p = 0; p < Ports; p++) port_queue[p].delete();
    drain();
    close_slot(slot);
  endtask

  task automatic test_hot_family(int unsigned family, bit held_m);
    real rate;
    logic [AddrWidth-1:0] addr;
    longint unsigned requests_before;
    string what;
    start_test();
    if (held_m) begin
      addr = class_addr(CLASS_HOST, 700 + family) + 8;
      send(0, make_write(addr, random_line(), '1));
      drain();
      what = "on a host line held M";
    end else begin
      addr = class_addr(CLASS_DEV_BIAS, 700 + family) + 8;
      what = "on a device-bias line";
    end
    requests_before = u_host.requests_seen;
    hot_stream(family, addr, 10000, 70, rate);
    if (held_m) begin
      check(u_host.requests_seen == requests_before,
            $sformatf("hot word on a line held M sent %0d host requests",
                      u_host.requests_seen - requests_before));
    end
`ifdef NTW_SMALL
    result($sformatf("hot word %s %s, completions per cycle, small build", family_name(family), what),
           rate, "none stated for the small build");
`else
    result($sformatf("hot word %s %s, completions per cycle", family_name(family), what), rate,
           "at least 7.5");
    check(rate >= 7.5, $sformatf("hot word %s %s: %0.3f completions per cycle, below 7.5",
                                 family_name(family), what, rate));
`endif
    read_back();
    minimum_checks = 20;
  endtask

  task automatic test_hot_mixed_lanes();
    real rate;
    start_test();
    for (int family = 4; family < 7; family++) begin
      hot_stream(family, class_addr(CLASS_DEV_BIAS, 720 + family) + 16, 4000, 72 + family, rate);
      result($sformatf("hot word %s, completions per cycle over 4000 cycles, %s build",
                       family_name(family), BuildName), rate, "none stated, printed only");
    end
    read_back();
    minimum_checks = 20;
  endtask

  // groups split into segments at every place the specification allows
  int unsigned segment_word;

  function automatic logic [AddrWidth-1:0] fresh_word();
    logic [AddrWidth-1:0] addr;
    addr = class_addr(CLASS_DEV_BIAS, 740 + segment_word / 8) + 48'(8 * (segment_word % 8));
    if (segment_word % 8 == 0) send(0, make_read(addr));
    segment_word++;
    return addr;
  endfunction

  // segment kinds in an order where neighbours never share a key
  function automatic req_t segment_request(int unsigned kind, logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    logic [AddrWidth-1:0] lane;
    lane = addr + 48'(4 * ($urandom % 2));
    unique case (kind % 8)
      0: return make_atomic(OP_ADD, 1'b1, addr, {$urandom, $urandom});
      1: return make_atomic(opcode_e'(OP_AND + $urandom % 3), 1'b1, addr, {$urandom, $urandom});
      2: return make_atomic(opcode_e'(OP_SMIN + $urandom % 2), 1'b1, addr, {$urandom, $urandom});
      3: return make_atomic(opcode_e'(OP_UMIN + $urandom % 2), 1'b1, addr, {$urandom, $urandom});
      4: return make_atomic(OP_ADD, 1'b0, lane, 64'($urandom));
      5: return make_atomic(opcode_e'(OP_SMIN + $urandom % 2), 1'b0, lane, 64'($urandom));
      6: return make_atomic(opcode_e'(OP_UMIN + $urandom % 2), 1'b0, lane, 64'($urandom));
      default: return make_atomic(opcode_e'(OP_AND + $urandom % 3), 1'b0, lane, 64'($urandom));
    endcase
  endfunction

  task automatic segmented_group(int unsigned boundaries, int unsigned first_kind);
    req_t group[$];
    logic [AddrWidth-1:0] addr;
    int unsigned segment;
    addr = fresh_word();
    drain();
    segment = 0;
    for (int p = 0; p < Ports; p++) begin
      if (p > 0 && boundaries[p-1]) segment++;
      group.push_back(segment_request(first_kind + segment, addr));
    end
    present_group(group);
  endtask

  task automatic test_segment_groups();
    req_t group[$];
    logic [AddrWidth-1:0] addr;
    start_test();
    segment_word = 0;

    // two, three and one segment per port
    for (int count = 2; count <= 3; count++) begin
      for (int first = 0; first < 8; first++) begin
        int unsigned boundaries;
        boundaries = 0;
        for (int s = 1; s < count; s++) boundaries[(s * Ports) / count - 1] = 1'b1;
        segmented_group(boundaries, first);
      end
    end
    for (int first = 0; first < 8; first++) segmented_group((1 << (Ports - 1)) - 1, first);

    // every set of boundary positions
    for (int unsigned boundaries = 0; boundaries < (1 << (Ports - 1)); boundaries++) begin
      segmented_group(boundaries, boundaries % 8);
    end

    // 32-bit swap between 64-bit adds, near the carry out of the low half
    for (int variant = 0; variant < 5; variant++) begin
      addr = fresh_word();
      drain();
      send(0, make_atomic(OP_STORE, 1'b1, addr, 64'h0000_0001_FFFF_FFFE));
      drain();
      group.delete();
      unique case (variant)
        0: begin
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd1));
          group.push_back(make_atomic(OP_SWAP, 1'b0, addr, 64'd5));
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd1));
        end
        1: begin
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd3));
          group.push_back(make_atomic(OP_SWAP, 1'b0, addr + 4, 64'hFFFF_FFFF));
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd3));
        end
        2: begin
          group.push_back(make_atomic(OP_SWAP, 1'b0, addr, 64'hFFFF_FFFF));
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd1));
        end
        3: begin
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd2));
          group.push_back(make_atomic(OP_SWAP, 1'b0, addr, 64'hFFFF_FFFF));
          group.push_back(make_atomic(OP_SWAP, 1'b0, addr + 4, 64'd7));
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd1));
        end
        default: begin
          group.push_back(make_atomic(OP_ADD, 1'b0, addr, 64'd4));
          group.push_back(make_atomic(OP_SWAP, 1'b0, addr, 64'hFFFF_FFFD));
          group.push_back(make_atomic(OP_ADD, 1'b1, addr, 64'd9));
          group.push_back(make_atomic(OP_ADD, 1'b0, addr + 4, 64'd1));
        end
      endcase
      present_group(group);
      send(0, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));
      drain();
    end
    read_back();
    minimum_checks = 400;
  endtask

  // groups on a poisoned word; every reply is POISON and the word follows the segment rule
  task automatic poison_group(logic [AddrWidth-1:0] addr, req_t requests[$], string what);
    word_op_t ops[$];
    bit cleared;
    int unsigned segments;
    word_t value;
    line_t line;
    logic [WordsPerLine-1:0] poison_bits;
    line_addr_t line_addr;
    longint unsigned first;
    line_addr = addr >> LineOffsetWidth;
    capture_status.delete();
    hold_issue = 1'b1;
    foreach (requests[i]) begin
      send(i, requests[i], MODE_CAPTURE, 80 + i);
      ops.push_back(word_op_of(requests[i]));
    end
    @(posedge clk);
    hold_issue = 1'b0;
    drain();
    first = accept_cycle[0];
    foreach (requests[i]) begin
      check(accept_cycle[i] == first, $sformatf("%s: member on port %0d accepted apart", what, i));
      check(capture_status.exists(80 + i) && capture_status[80 + i] == ST_POISON,
            $sformatf("%s: reply of port %0d is %s, every reply must be POISON", what, i,
                      capture_status.exists(80 + i) ? capture_status[80 + i].name() : "missing"));
    end
    line = model.read(line_addr);
    poison_bits = model.poison_of(line_addr);
    value = poisoned_group_value(ops, line[64*addr[5:3]+:64], cleared, segments);
    if (cleared) begin
      line[64*addr[5:3]+:64] = value;
      poison_bits[addr[5:3]] = 1'b0;
      model.set_line(line_addr, line, poison_bits);
    end
    $display("%s: %0d segments, word %s", what, segments,
             cleared ? $sformatf("takes %h", value) : "stays poisoned");
    send(0, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));
    drain();
  endtask

  task automatic test_poison_constant();
    logic [AddrWidth-1:0] base;
    req_t group[$];
    start_test();
    base = class_addr(CLASS_DEV_BIAS, 780);
    device_store.set_poison(base >> LineOffsetWidth, 1'b1);
    device_store.set_poison((base >> LineOffsetWidth) + 1, 1'b1);
    send(0, make_read(base));
    send(0, make_read(base + 64));
    drain();

    group.delete();
    group.push_back(make_atomic(OP_SMAX, 1'b1, base, 64'd20));
    group.push_back(make_atomic(OP_SMIN, 1'b1, base, 64'd5));
    for (int p = 2; p < Ports; p++) group.push_back(make_atomic(OP_LOAD, 1'b1, base, 64'd0));
    poison_group(base, group, "SMAX 20 then SMIN 5");

    group.delete();
    group.push_back(make_atomic(OP_SMAX, 1'b1, base + 8, 64'd5));
    group.push_back(make_atomic(OP_SMIN, 1'b1, base + 8, 64'd20));
    poison_group(base + 8, group, "SMAX 5 then SMIN 20");

    group.delete();
    group.push_back(make_atomic(OP_UMAX, 1'b0, base + 16, 64'd9));
    group.push_back(make_atomic(OP_UMIN, 1'b0, base + 16, 64'd3));
    poison_group(base + 16, group, "UMAX32 9 then UMIN32 3 on the low half");

    group.delete();
    group.push_back(make_atomic(OP_SMAX, 1'b0, base + 24, 64'd5));
    group.push_back(make_atomic(OP_SMIN, 1'b0, base + 24, 64'd3));
    group.push_back(make_atomic(OP_SMAX, 1'b0, base + 28, 64'd5));
    group.push_back(make_atomic(OP_SMIN, 1'b0, base + 28, 64'd3));
    poison_group(base + 24, group, "SMAX32 5 then SMIN32 3 on both halves");

    group.delete();
    group.push_back(make_atomic(OP_AND, 1'b1, base + 32, 64'd0));
    poison_group(base + 32, group, "AND 0 alone");

    group.delete();
    group.push_back(make_atomic(OP_ADD, 1'b1, base + 40, 64'd5));
    group.push_back(make_atomic(OP_STORE, 1'b1, base + 40, 64'd100));
    group.push_back(make_atomic(OP_ADD, 1'b1, base + 40, 64'd7));
    poison_group(base + 40, group, "ADD 5, STORE 100, ADD 7");

    group.delete();
    group.push_back(make_atomic(OP_SMAX, 1'b1, base + 48, 64'd5));
    group.push_back(make_atomic(OP_SMIN, 1'b1, base + 48, 64'd3));
    group.push_back(make_atomic(OP_ADD, 1'b1, base + 48, 64'd1));
    poison_group(base + 48, group, "SMAX 5, SMIN 3, ADD 1");

    group.delete();
    group.push_back(make_atomic(OP_SMAX, 1'b1, base + 56, 64'd5));
    group.push_back(make_atomic(OP_ADD, 1'b1, base + 56, 64'd1));
    group.push_back(make_atomic(OP_SMIN, 1'b1, base + 56, 64'd3));
    poison_group(base + 56, group, "SMAX 5, ADD 1, SMIN 3");

    group.delete();
    group.push_back(make_atomic(OP_ADD, 1'b1, base + 64, 64'd1));
    group.push_back(make_atomic(OP_SWAP, 1'b0, base + 64, 64'd7));
    group.push_back(make_atomic(OP_SWAP, 1'b0, base + 68, 64'd9));
    poison_group(base + 64, group, "ADD 1, SWAP32 7 low, SWAP32 9 high");

    group.delete();
    group.push_back(make_atomic(OP_XOR, 1'b1, base + 72, 64'h0123_4567_89AB_CDEF));
    group.push_back(make_atomic(OP_OR, 1'b1, base + 72, '1));
    poison_group(base + 72, group, "XOR then OR with all ones");

    group.delete();
    group.push_back(make_atomic(OP_UMIN, 1'b1, base + 80, 64'd0));
    poison_group(base + 80, group, "UMIN 0 alone");

    group.delete();
    group.push_back(make_atomic(OP_SMIN, 1'b1, base + 88, 64'd3));
    poison_group(base + 88, group, "SMIN 3 alone");
    read_back();
    minimum_checks = 60;
  endtask

  // completions of a burst of atomics, from its release to its last reply
  task automatic burst_rate(int unsigned count, longint unsigned released, output real rate);
    longint unsigned target;
    int unsigned waited;
    target = completions + count;
    waited = 0;
    while (completions < target && waited < 4 * Watchdog) begin
      @(posedge clk);
      waited++;
    end
    rate = real'(count) / real'(cycle - released);
  endtask

  // every port on one word of a line that misses, in each class
  task automatic test_chain_classes();
    string names[4];
    names = '{"cold host memory line", "host memory line held S", "cold host-bias line",
              "device-bias line that misses"};
    start_test();
    u_host.extra_delay_max = 200;
    u_host.exclusive_pct = 0;
    for (int c = 0; c < 4; c++) begin
      class_e line_class;
      logic [AddrWidth-1:0] addr;
      longint unsigned requests_before;
      longint unsigned released;
      real rate;
      int unsigned count;
      line_class = c < 2 ? CLASS_HOST : (c == 2 ? CLASS_HOST_BIAS : CLASS_DEV_BIAS);
      addr = class_addr(line_class, 760 + c) + 16;
      if (c == 1) begin
        send(0, make_read(addr));
        drain();
      end
      requests_before = u_host.requests_seen;
      open_slot(90 + c, addr);
      hold_issue = 1'b1;
      count = 0;
      for (int p = 0; p < Ports; p++) begin
        for (int i = 0; i < 64 / Ports; i++) begin
          send(p, make_atomic(i % 4 == 3 ? OP_LOAD : OP_ADD, 1'b1, addr, 64'(100 * p + i + 1)),
               MODE_ORDER, 90 + c);
          count++;
        end
      end
      @(posedge clk);
      released = cycle;
      hold_issue = 1'b0;
      burst_rate(count, released, rate);
      drain();
      result($sformatf("%0d atomics to one word of a %s, completions per cycle across the miss, %s build",
                       count, names[c], BuildName), rate, "none stated, printed only");
      if (c == 3) begin
        check(u_host.requests_seen == requests_before, "atomics on a device-bias line sent host requests");
      end else begin
        check(u_host.last_request.exists(addr >> LineOffsetWidth) &&
              u_host.last_request[addr >> LineOffsetWidth] == (c == 1 ? HREQ_UPGRADE : HREQ_RD_OWN),
              $sformatf("atomics on a %s sent %s", names[c],
                        u_host.last_request.exists(addr >> LineOffsetWidth) ?
                        u_host.last_request[addr >> LineOffsetWidth].name() : "nothing"));
      end
      close_slot(90 + c);
    end
    read_back();
    minimum_checks = 40;
  endtask

  // a read miss, then every port's atomics of one family to the same cold word, on each class;
  // each family has a line of its own so that each fill carries one chain
  task automatic test_chain_after_read();
    class_e classes[3];
    string names[3];
    int unsigned families[4];
    int unsigned per_port;
    longint unsigned expected[ChainBuckets];
    longint unsigned value;
    classes = '{CLASS_HOST, CLASS_HOST_BIAS, CLASS_DEV_BIAS};
    names = '{"host memory line", "host-bias line", "device-bias line"};
    families = '{0, 1, 2, 3};
    per_port = 2;
    start_test();
    counters_clear();
    set_axi_latency(300);
    u_host.exclusive_pct = 0;
    u_host.extra_delay_max = 100;
    foreach (expected[b]) expected[b] = 0;
    foreach (classes[c]) begin
      foreach (families[f]) begin
        logic [AddrWidth-1:0] addr;
        line_addr_t line_addr;
        longint unsigned requests_before;
        int slot;
        addr = class_addr(classes[c], 1700 + 8 * c + f) + 48'(8 * ((3 * c + f) % WordsPerLine));
        line_addr = addr >> LineOffsetWidth;
        slot = 150 + 4 * c + f;
        requests_before = u_host.requests_seen;
        open_slot(slot, addr);

        // the read reaches the bank well ahead of the atomics, which all arrive before the fill
        send(0, make_read(addr));
        while (queued() != 0) @(posedge clk);
        wait_cycles(24);
        hold_issue = 1'b1;
        for (int p = 0; p < Ports; p++) begin
          for (int k = 0; k < int'(per_port); k++) begin
            send(p, family_request(families[f], addr), MODE_ORDER, slot);
          end
        end
        @(posedge clk);
        hold_issue = 1'b0;
        drain();
        close_slot(slot);
        expected[chain_bucket(Ports * per_port)]++;

        if (classes[c] == CLASS_DEV_BIAS) begin
          check(u_host.requests_seen == requests_before,
                $sformatf("%s after a read of a %s sent host requests", family_name(families[f]),
                          names[c]));
        end else begin
          check(u_host.requests_seen == requests_before + 2
                && u_host.last_request.exists(line_addr)
                && u_host.last_request[line_addr] == HREQ_UPGRADE,
                $sformatf("%s after a read of a %s: %0d host requests, the last %s, where RD_SHARED and UPGRADE are expected",
                          family_name(families[f]), names[c], u_host.requests_seen - requests_before,
                          u_host.last_request.exists(line_addr) ?
                          u_host.last_request[line_addr].name() : "none"));
        end
      end
    end
    set_axi_latency(32);
    for (int b = 0; b < ChainBuckets; b++) begin
      read_counter(RegCntChain + 12'(8 * b), value);
      check_counter($sformatf("CNT_CHAIN_%0d", b), value, expected[b]);
    end
    read_back();
    minimum_checks = 12 * Ports * per_port + 24;
  endtask

  // a chain on a held grant, then a snoop with the grant (delay < 0) or after it
  task automatic chain_then_snoop(class_e line_class, int unsigned line, snoop_op_e op, int delay,
                                  int slot);
    logic [AddrWidth-1:0] addr;
    line_addr_t line_addr;
    word_t expected_word;
    line_t expected_line;
    string what;
    addr = class_addr(line_class, line) + 8;
    line_addr = addr >> LineOffsetWidth;
    what = $sformatf("%s of line %h %s", op.name(), addr,
                     delay < 0 ? "with the grant" : $sformatf("%0d cycles after the grant", delay));
    open_slot(slot, addr);
    expected_word = slot_initial[slot];
    u_host.hold_line[line_addr] = 1'b1;
    for (int p = 0; p < Ports; p++) begin
      for (int k = 0; k < 3; k++) begin
        word_t operand;
        operand = 64'(1000 * p + 10 * k + 1);
        send(p, make_atomic(OP_ADD, 1'b1, addr, operand), MODE_ORDER, slot);
        expected_word += operand;
      end
    end
    while (queued() != 0) @(posedge clk);
    wait_cycles(40);

    // taken before the snoop, because the host model stores the snoop's data as memory
    expected_line = model.read(line_addr);
    expected_line[64*addr[5:3]+:64] = expected_word;
    if (delay < 0) begin
      u_host.snoop_with_grant[line_addr] = op;
    end else begin
      u_host.snoop_on_grant[line_addr] = op;
      u_host.snoop_on_grant_delay = delay;
    end
    u_host.snoop_data.delete(line_addr);
    u_host.hold_line.delete(line_addr);
    drain();
    wait_snoops();
    if (delay < 0) begin
      check(!u_host.snoop_with_grant.exists(line_addr), {what, ": snoop not presented with the grant"});
    end
    check(u_host.snoop_data.exists(line_addr), {what, ": snoop after the chain returned no data"});
    if (u_host.snoop_data.exists(line_addr)) begin
      void'(snoop_line_matches(u_host.snoop_data[line_addr], expected_line, what));
      check(!u_host.snoop_poison[line_addr], {what, ": snoop data marked poisoned"});
    end
    close_slot(slot);
  endtask

  task automatic test_chain_snoop();
    int delays[5];
    int unsigned line;
    delays = '{-1, 0, 2, 8, 30};
    start_test();
    line = 800;
    for (int c = 0; c < 2; c++) begin
      for (int op = 0; op < 2; op++) begin
        foreach (delays[d]) begin
          u_host.modified_pct = (line % 2) ? 100 : 0;
          chain_then_snoop(c ? CLASS_HOST_BIAS : CLASS_HOST, line, snoop_op_e'(op), delays[d],
                           100 + d);
          line++;
        end
      end
    end
    $display("worst snoop response %0d cycles (bound %0d)", u_host.worst_snoop_cycles,
             u_host.snoop_bound);
    read_back();
    minimum_checks = 80;
  endtask

  // page flips with a chain pending, both directions
  // host to device with a chain waiting on a held grant; variants add an XOR to the chain
  // and a read of another line of the page
  task automatic flip_to_device_chain(int unsigned page, bit with_xor, bit other_line,
                                      int unsigned lead);
    logic [AddrWidth-1:0] addr;
    line_addr_t line_addr;
    logic [31:0] status;
    addr = class_addr(CLASS_HOST_BIAS, 64 * page) + 8;
    line_addr = addr >> LineOffsetWidth;
    open_slot(110, addr);
    u_host.hold_line[line_addr] = 1'b1;
    for (int p = 0; p < Ports; p++) begin
      for (int k = 0; k < 3; k++) begin
        send(p, make_atomic(with_xor && k == 1 ? OP_XOR : OP_ADD, 1'b1, addr, 64'(16 * p + k + 1)),
             MODE_ORDER, 110);
      end
    end
    if (other_line) send(0, make_read(addr + 64));
    wait_cycles(lead);
    flip(addr, 1'b1, 1'b0);
    wait_cycles(20);
    u_host.hold_line.delete(line_addr);
    flip_wait();
    apb_read(12'h05C, status);
    if (status[0]) begin
      $display("flip of page %h with xor %0d and other line %0d still busy; host waiting on %0d requests",
               addr, with_xor, other_line, u_host.waiting.size());
      foreach (u_host.waiting[i]) begin
        $display("  %s line %h due %0d", u_host.waiting[i].op.name(), u_host.waiting[i].line_addr,
                 u_host.waiting[i].due);
      end
    end
    drain();
    close_slot(110);
  endtask

  // device to host with a chain waiting on a device memory read
  task automatic flip_to_host_chain(int unsigned page, int unsigned delay);
    logic [AddrWidth-1:0] addr;
    longint unsigned requests_before;
    addr = class_addr(CLASS_DEV_BIAS, 64 * page) + 16;
    open_slot(111, addr);
    for (int p = 0; p < Ports; p++) begin
      for (int k = 0; k < 3; k++) begin
        send(p, make_atomic(k == 1 ? OP_OR : OP_ADD, 1'b1, addr, 64'(16 * p + k + 1)), MODE_ORDER, 111);
      end
    end
    wait_cycles(delay);
    flip(addr, 1'b0, 1'b1);
    drain();
    close_slot(111);
    requests_before = u_host.requests_seen;
    send(1 % Ports, make_atomic(OP_ADD, 1'b1, addr + 64, 64'd1));
    drain();
    check(u_host.requests_seen == requests_before + 1,
          "an atomic after a device-to-host flip did not ask the host for the line");
  endtask

  task automatic test_chain_flip();
    start_test();
    u_host.modified_pct = 100;
    u_host.extra_delay_max = 100;
    flip_to_host_chain(40, 2);
    flip_to_host_chain(41, 12);
    flip_to_device_chain(42, 1'b0, 1'b0, 40);
    flip_to_device_chain(43, 1'b1, 1'b0, 40);
    flip_to_device_chain(44, 1'b0, 1'b1, 40);
    read_back();
    minimum_checks = 40;
  endtask

  // both variants at once, as the first operation after reset
  task automatic test_chain_flip_mixed();
    start_test();
    u_host.modified_pct = 100;
    u_host.extra_delay_max = 100;
    flip_to_device_chain(40, 1'b1, 1'b1, 30);
    read_back();
    minimum_checks = 20;
  endtask

  // lets every port with a queued request present it in the same cycle, then holds again
  task automatic open_issue_one_cycle();
    hold_issue = 1'b0;
    @(posedge clk);
    hold_issue = 1'b1;
    @(posedge clk);
  endtask

  // more than 32 requests to one cold word, and a group just ahead of the fill
  task automatic test_chain_long();
    longint offset_low;
    longint offset_high;
    longint grant_low;
    longint grant_high;
    start_test();
    u_host.extra_delay_max = 150;
    for (int c = 0; c < 3; c++) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(class_e'(c), 820) + 24;
      open_slot(120, addr);
      for (int p = 0; p < Ports; p++) begin
        for (int i = 0; i < 40; i++) begin
          send(p, make_atomic(i % 5 == 4 ? OP_LOAD : OP_ADD, 1'b1, addr, 64'(1000 * p + i + 1)),
               MODE_ORDER, 120);
        end
      end
      drain();
      close_slot(120);
    end
    u_host.extra_delay_max = 0;

    // device-bias: the page's bias entry is cached first, so only the line misses
    offset_low = 1000;
    offset_high = -1000;
    for (int d = 0; d < 80; d++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      page = class_addr(CLASS_DEV_BIAS, 64 * (50 + d / 40));
      if (d % 40 == 0) begin
        send(0, make_read(page));
        drain();
      end
      addr = page + 48'(64 * (1 + d % 40)) + 8;
      line_addr = addr >> LineOffsetWidth;
      open_slot(121, addr);
      hold_issue = 1'b1;
      send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1), MODE_ORDER, 121);
      open_issue_one_cycle();
      hold_issue = 1'b1;
      wait_cycles(d);
      for (int p = 0; p < Ports; p++) begin
        send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 2)), MODE_ORDER, 121);
      end
      open_issue_one_cycle();
      hold_issue = 1'b0;
      drain();
      if (read_issued.exists(line_addr)) begin
        longint offset;
        offset = longint'(accept_cycle[0]) - longint'(read_issued[line_addr]);
        if (offset < offset_low) offset_low = offset;
        if (offset > offset_high) offset_high = offset;
      end
      close_slot(121);
    end
    $display("device-bias groups entered %0d to %0d cycles after the line's AR", offset_low,
             offset_high);

    // host lines: the group sweeps the cycles around the grant of a held line
    grant_low = 1000;
    grant_high = -1000;
    for (int e = 0; e < 32; e++) begin
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      addr = class_addr(e % 2 ? CLASS_HOST_BIAS : CLASS_HOST, 840 + e) + 8;
      line_addr = addr >> LineOffsetWidth;
      open_slot(122, addr);
      u_host.hold_line[line_addr] = 1'b1;
      send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1), MODE_ORDER, 122);
      wait_cycles(200);
      hold_issue = 1'b1;
      for (int p = 0; p < Ports; p++) begin
        send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 2)), MODE_ORDER, 122);
      end
      u_host.hold_line.delete(line_addr);
      wait_cycles(e / 2);
      open_issue_one_cycle();
      hold_issue = 1'b0;
      drain();
      if (grant_taken.exists(line_addr)) begin
        longint offset;
        offset = longint'(accept_cycle[Ports - 1]) - longint'(grant_taken[line_addr]);
        if (offset < grant_low) grant_low = offset;
        if (offset > grant_high) grant_high = offset;
      end
      close_slot(122);
    end
    $display("host groups entered %0d to %0d cycles after the grant transfer", grant_low, grant_high);
    read_back();
    minimum_checks = 100;
  endtask

  // a cold line whose word starts at a chosen value
  function automatic void preset_word(logic [AddrWidth-1:0] addr, word_t value);
    line_t line;
    logic [ByteEnWidth-1:0] strobe;
    line = '0;
    line[64*addr[5:3]+:64] = value;
    strobe = '0;
    strobe[8*addr[5:3]+:8] = '1;
    if (model.is_device(addr >> LineOffsetWidth)) device_store.write(addr >> LineOffsetWidth, line, strobe);
    else host_store.write(addr >> LineOffsetWidth, line, strobe);
  endfunction

  // wraparound, mixed sizes and crossed clamps inside chains on cold lines
  task automatic test_chain_values();
    start_test();
    u_host.extra_delay_max = 100;
    for (int c = 0; c < 2; c++) begin
      logic [AddrWidth-1:0] base;
      logic [AddrWidth-1:0] addr;
      int unsigned lone;
      base = class_addr(c ? CLASS_DEV_BIAS : CLASS_HOST, 860 + 4 * c);
      lone = 1 % Ports;

      // add64 wraparound across ports
      addr = base;
      preset_word(addr, 64'hFFFF_FFFF_FFFF_FF00);
      open_slot(130, addr);
      for (int p = 0; p < Ports; p++) begin
        for (int k = 0; k < 4; k++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'h48 + 64'(p)), MODE_ORDER, 130);
      end

      // add64 then add32 on one word, near the carry out of the low half
      addr = base + 64 + 8;
      preset_word(addr, 64'h0000_0000_FFFF_FFF0);
      open_slot(131, addr);
      for (int p = 0; p < Ports; p++) begin
        send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 1)), MODE_ORDER, 131);
        send(p, make_atomic(OP_ADD, 1'b0, addr + 48'(4 * (p % 2)), 64'd8), MODE_ORDER, 131);
        send(p, make_atomic(OP_ADD, 1'b1, addr, 64'd3), MODE_ORDER, 131);
      end

      // add64, swap32, add64 from several ports, and from one port alone
      addr = base + 128 + 16;
      preset_word(addr, 64'h0000_0001_FFFF_FFFF);
      open_slot(132, addr);
      for (int p = 0; p < Ports; p++) begin
        send(p, make_atomic(OP_ADD, 1'b1, addr, 64'd1), MODE_ORDER, 132);
        if (p % 2) send(p, make_atomic(OP_SWAP, 1'b0, addr, 64'd5), MODE_ORDER, 132);
        send(p, make_atomic(OP_ADD, 1'b1, addr, 64'd1), MODE_ORDER, 132);
      end
      addr = base + 192 + 24;
      preset_word(addr, 64'h0000_0001_FFFF_FFFF);
      send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1));
      send(0, make_atomic(OP_SWAP, 1'b0, addr, 64'hFFFF_FFFF));
      send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1));
      send(0, make_atomic(OP_ADD, 1'b0, addr + 4, 64'd2));
      send(0, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));

      // min after max with crossed bounds, from one port and across ports
      addr = base + 192 + 32;
      preset_word(addr, 64'd100);
      send(lone, make_atomic(OP_SMAX, 1'b1, addr, 64'd20));
      send(lone, make_atomic(OP_SMIN, 1'b1, addr, 64'd5));
      send(lone, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));
      send(lone, make_atomic(OP_UMAX, 1'b0, addr + 4, 64'd9));
      send(lone, make_atomic(OP_UMIN, 1'b0, addr + 4, 64'd3));
      send(lone, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));
      addr = base + 128 + 40;
      preset_word(addr, 64'hFFFF_FFFF_FFFF_FFF0);
      open_slot(133, addr);
      for (int p = 0; p < Ports; p++) begin
        send(p, make_atomic(OP_SMAX, 1'b1, addr, 64'(20 + p)), MODE_ORDER, 133);
        send(p, make_atomic(OP_SMIN, 1'b1, addr, 64'(5 + p)), MODE_ORDER, 133);
      end
      drain();
      for (int slot = 130; slot < 134; slot++) close_slot(slot);
    end
    read_back();
    minimum_checks = 60;
  endtask

  // the fp32 chain of the test vectors, from 1.0
  task automatic load_fadd_chain(output logic [31:0] chain[$]);
    int file;
    int unsigned count;
    int unsigned loaded;
    logic [31:0] x;
    logic [31:0] v;
    logic [31:0] sum;
    logic [31:0] running;
    chain.delete();
    running = 32'h3F80_0000;
    count = 0;
    loaded = 0;
    file = $fopen("dv/tests/cases/fp32_add_vectors.txt", "r");
    check(file != 0, "cannot open dv/tests/cases/fp32_add_vectors.txt");
    if (file == 0) return;
    while (!$feof(file)) begin
      string text;
      text = "";
      void'($fgets(text, file));
      if (text.len() < 2 || text[0] == "/") continue;
      if (count == 0) begin
        check($sscanf(text, "%h", count) == 1 && count != 0, {"unparsed fp32 vector count: ", text});
        continue;
      end
      check($sscanf(text, "%h %h %h", x, v, sum) == 3, {"unparsed fp32 vector line: ", text});
      loaded++;
      fadd_table[{x, v}] = sum;
      if (x == running) begin
        chain.push_back(v);
        running = sum;
      end
    end
    $fclose(file);
    check(loaded == count, $sformatf("fp32 vectors: %0d read, %0d declared", loaded, count));
  endtask

  // serial atomics arriving mid-chain, and a port's own write and read behind its atomics
  task automatic test_chain_serial();
    logic [31:0] chain[$];
    start_test();
    load_fadd_chain(chain);
    check(chain.size() >= 4, $sformatf("fp32 chain of %0d vectors, at least 4 needed", chain.size()));
    u_host.extra_delay_max = 100;
    for (int c = 0; c < 2; c++) begin
      logic [AddrWidth-1:0] base;
      logic [AddrWidth-1:0] addr;
      logic [31:0] running;
      logic [31:0] middle;
      base = class_addr(c ? CLASS_DEV_BIAS : CLASS_HOST, 880 + 2 * c);

      // fp32 in the low half against add32 chains on the high half
      addr = base + 8;
      preset_word(addr, 64'h0000_0000_3F80_0000);
      open_slot(140, addr);
      for (int p = 1; p < Ports; p++) begin
        for (int k = 0; k < 4; k++) send(p, make_atomic(OP_ADD, 1'b0, addr + 4, 64'(p + k + 1)), MODE_ORDER, 140);
      end
      running = 32'h3F80_0000;
      for (int i = 0; i < 2 && i < chain.size(); i++) begin
        send(0, make_atomic(OP_FADD, 1'b0, addr, 64'(chain[i])), MODE_ORDER, 140);
        running = fadd_table[{running, chain[i]}];
      end
      middle = running;
      send(0, make_atomic(OP_CAS, 1'b0, addr, 64'h3F80_0000, 64'(middle)), MODE_ORDER, 140);
      send(0, make_atomic(OP_FADD, 1'b0, addr, 64'(chain[0])), MODE_ORDER, 140);
      send(0, make_atomic(OP_CAS, 1'b0, addr, 64'd123, 64'd0), MODE_ORDER, 140);
      send(0, make_atomic(OP_LOAD, 1'b0, addr, 64'd0), MODE_ORDER, 140);

      // cas64 inside an add64 chain
      addr = base + 16;
      open_slot(141, addr);
      for (int p = 1; p < Ports; p++) begin
        for (int k = 0; k < 3; k++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(10 * p + k)), MODE_ORDER, 141);
      end
      send(0, make_atomic(OP_CAS, 1'b1, addr, 64'd77, slot_initial[141]), MODE_ORDER, 141);
      send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1), MODE_ORDER, 141);

      // one port's atomics, then its partial write and a read, while others chain on word 0
      addr = base + 64;
      open_slot(142, addr);
      for (int p = 1; p < Ports; p++) begin
        for (int k = 0; k < 3; k++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + k)), MODE_ORDER, 142);
      end
      for (int k = 0; k < 3; k++) send(0, make_atomic(OP_ADD, 1'b1, addr + 16, 64'(k + 1)));
      send(0, make_write(addr, random_line(), 64'h0000_0000_000F_FF00));
      send(0, make_read(addr), MODE_PREDICT, 0, 8'hFE);
      send(0, make_atomic(OP_ADD, 1'b1, addr + 16, 64'd5));
      send(0, make_atomic(OP_XOR, 1'b1, addr + 8, 64'hFF));
      send(0, make_read(addr), MODE_PREDICT, 0, 8'hFE);
      drain();
      for (int slot = 140; slot < 143; slot++) close_slot(slot);
    end
    read_back();
    minimum_checks = 60;
  endtask

  // poison and an AXI4 read error on fills that carry chains
  task automatic test_chain_poison();
    logic [AddrWidth-1:0] addrs[4];
    start_test();
    u_host.extra_delay_max = 100;
    addrs[0] = class_addr(CLASS_DEV_BIAS, 900) + 8;
    addrs[1] = class_addr(CLASS_HOST, 901) + 16;
    addrs[2] = class_addr(CLASS_HOST_BIAS, 902) + 24;
    addrs[3] = class_addr(CLASS_DEV_BIAS, 903) + 32;
    device_store.set_poison(addrs[0] >> LineOffsetWidth, 1'b1);
    host_store.set_poison(addrs[1] >> LineOffsetWidth, 1'b1);
    device_store.set_poison(addrs[2] >> LineOffsetWidth, 1'b1);
    inject_read_error(addrs[3] >> LineOffsetWidth);
    model.set_line(addrs[3] >> LineOffsetWidth, model.read(addrs[3] >> LineOffsetWidth), '1);
    foreach (addrs[i]) begin
      for (int p = 0; p < Ports; p++) begin
        for (int k = 0; k < 3; k++) begin
          send(p, make_atomic(k == 1 ? OP_XOR : OP_ADD, 1'b1, addrs[i], 64'(100 * p + k + 1)));
        end
      end
    end
    drain();
    foreach (addrs[i]) begin
      send(0, make_read(addrs[i]));
      send(0, make_atomic(OP_STORE, 1'b1, addrs[i], 64'(1000 + i)));
      send(0, make_atomic(OP_LOAD, 1'b1, addrs[i], 64'd0));
    end
    drain();
    read_back();
    minimum_checks = 100;
  endtask

  // a chain from most ports, another port's parked requests, and a snoop on the grant
  task automatic test_chain_strand();
    start_test();
    u_host.modified_pct = 100;
    for (int variant = 0; variant < 4; variant++) begin
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      snoop_op_e op;
      int unsigned second;
      word_t expected_word;
      line_t expected_line;
      string what;
      op = variant % 2 ? SNP_INV : SNP_SHARED;
      second = 2 % Ports;
      addr = class_addr(CLASS_HOST, 920 + variant);
      line_addr = addr >> LineOffsetWidth;
      what = $sformatf("%s on the grant of line %h with a parked %s", op.name(), addr,
                       variant / 2 ? "CAS" : "WRITE");
      open_slot(150, addr);
      expected_word = slot_initial[150];
      u_host.hold_line[line_addr] = 1'b1;
      for (int p = 0; p < Ports; p++) begin
        if (p == second) continue;
        for (int k = 0; k < 2; k++) begin
          send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 4 * k + 1)), MODE_ORDER, 150);
          expected_word += 64'(p + 4 * k + 1);
        end
      end
      wait_cycles(40);
      if (variant / 2) begin
        send(second, make_atomic(OP_CAS, 1'b1, addr + 8, 64'd99, word_of(model.read(line_addr), addr + 8)));
      end else begin
        send(second, make_write(addr, random_line(), 64'hFFFF_FFFF_FFFF_FF00));
      end
      send(second, make_read(addr), MODE_PREDICT, 0, 8'hFE);
      wait_cycles(40);
      expected_line = model.read(line_addr);
      expected_line[63:0] = expected_word;
      u_host.snoop_on_grant_delay = 0;
      u_host.snoop_on_grant[line_addr] = op;
      u_host.snoop_data.delete(line_addr);
      u_host.hold_line.delete(line_addr);
      drain();
      wait_snoops();
      check(u_host.snoop_data.exists(line_addr), {what, ": snoop returned no data"});
      if (u_host.snoop_data.exists(line_addr)) begin
        void'(snoop_line_matches(u_host.snoop_data[line_addr], expected_line, what));
      end
      close_slot(150);
    end
    read_back();
    minimum_checks = 30;
  endtask

  // self-test of the segment rule and the snoop data check, with the block held in reset
  task automatic test_chain_selftest();
    word_op_t ops[$];
    bit cleared;
    int unsigned segments;
    word_t value;
    expect_t expected;
    line_addr_t line_addr;
    line_t line;
    order_checker word_check;
    string why;

    selftest = 1'b1;
    model = new;
    model.devmem_base = DevBase;
    model.devmem_size = DevSize;
    do_reset(4);

    // constant maps
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_SMAX, 1'b1, DevBiasBase, 64'd20)));
    ops.push_back(word_op_of(make_atomic(OP_SMIN, 1'b1, DevBiasBase, 64'd5)));
    check(segment_constant(ops, KEY_SCLAMP64), "self-test: SMAX 20 then SMIN 5 is constant");
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_SMAX, 1'b1, DevBiasBase, 64'd5)));
    ops.push_back(word_op_of(make_atomic(OP_SMIN, 1'b1, DevBiasBase, 64'd20)));
    check(!segment_constant(ops, KEY_SCLAMP64), "self-test: SMAX 5 then SMIN 20 is not constant");
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_SWAP, 1'b0, DevBiasBase, 64'd1)));
    check(!segment_constant(ops, KEY_NONE), "self-test: one SWAP32 is not constant");
    ops.push_back(word_op_of(make_atomic(OP_STORE, 1'b0, DevBiasBase + 4, 64'd2)));
    check(segment_constant(ops, KEY_NONE), "self-test: 32-bit stores on both halves are constant");
    check(single_is_constant(make_atomic(OP_AND, 1'b1, DevBiasBase, 64'd0)), "self-test: AND 0 is constant");
    check(!single_is_constant(make_atomic(OP_AND, 1'b0, DevBiasBase, 64'd0)),
          "self-test: AND32 0 leaves the other half");
    check(!single_is_constant(make_atomic(OP_ADD, 1'b1, DevBiasBase, 64'd0)), "self-test: ADD is not constant");
    check(single_is_constant(make_atomic(OP_UMAX, 1'b1, DevBiasBase, '1)), "self-test: UMAX of all ones");

    // segments of a group on a poisoned word
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_SMAX, 1'b1, DevBiasBase, 64'd5)));
    ops.push_back(word_op_of(make_atomic(OP_SMIN, 1'b1, DevBiasBase, 64'd3)));
    ops.push_back(word_op_of(make_atomic(OP_ADD, 1'b1, DevBiasBase, 64'd1)));
    value = poisoned_group_value(ops, 64'hDEAD, cleared, segments);
    check(cleared && value == 64'd4 && segments == 2,
          $sformatf("self-test: clamp then add gives %h, cleared %0d, %0d segments", value, cleared, segments));
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_SMAX, 1'b1, DevBiasBase, 64'd5)));
    ops.push_back(word_op_of(make_atomic(OP_ADD, 1'b1, DevBiasBase, 64'd1)));
    ops.push_back(word_op_of(make_atomic(OP_SMIN, 1'b1, DevBiasBase, 64'd3)));
    value = poisoned_group_value(ops, 64'hDEAD, cleared, segments);
    check(!cleared && value == 64'hDEAD && segments == 3, "self-test: clamp split by an add stays poisoned");
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_ADD, 1'b1, DevBiasBase, 64'd1)));
    ops.push_back(word_op_of(make_atomic(OP_SWAP, 1'b0, DevBiasBase, 64'd5)));
    ops.push_back(word_op_of(make_atomic(OP_ADD, 1'b1, DevBiasBase, 64'd1)));
    value = poisoned_group_value(ops, 64'hDEAD, cleared, segments);
    check(!cleared && segments == 3, $sformatf("self-test: ADD64, SWAP32, ADD64 is %0d segments", segments));
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_ADD, 1'b1, DevBiasBase, 64'd1)));
    ops.push_back(word_op_of(make_atomic(OP_SWAP, 1'b0, DevBiasBase, 64'd7)));
    ops.push_back(word_op_of(make_atomic(OP_SWAP, 1'b0, DevBiasBase + 4, 64'd9)));
    value = poisoned_group_value(ops, 64'hDEAD, cleared, segments);
    check(cleared && value == 64'h0000_0009_0000_0007 && segments == 2,
          $sformatf("self-test: two SWAP32 after an ADD64 give %h", value));
    ops.delete();
    ops.push_back(word_op_of(make_atomic(OP_SMAX, 1'b0, DevBiasBase, 64'd5)));
    ops.push_back(word_op_of(make_atomic(OP_SMIN, 1'b0, DevBiasBase, 64'd3)));
    ops.push_back(word_op_of(make_atomic(OP_SMAX, 1'b0, DevBiasBase + 4, 64'd5)));
    ops.push_back(word_op_of(make_atomic(OP_SMIN, 1'b0, DevBiasBase + 4, 64'd3)));
    value = poisoned_group_value(ops, 64'hDEAD, cleared, segments);
    check(cleared && value == 64'h0000_0003_0000_0003 && segments == 1,
          $sformatf("self-test: 32-bit clamps on both halves give %h", value));

    // the reference model on single atomics to a poisoned word
    line_addr = DevBiasBase >> LineOffsetWidth;
    model.set_line(line_addr, '1, '1);
    expected = model.apply(make_atomic(OP_AND, 1'b1, {line_addr, 6'b0}, 64'd0));
    check(expected.status == ST_POISON && model.poison_of(line_addr) == 8'hFE && model.read(line_addr)[63:0] == 0,
          "self-test: AND 0 on a poisoned word writes 0 and clears the poison");
    expected = model.apply(make_atomic(OP_SMIN, 1'b1, {line_addr, 6'b0} + 8, 64'd3));
    check(expected.status == ST_POISON && model.poison_of(line_addr) == 8'hFE, "self-test: SMIN 3 keeps the poison");

    // snoop data: a matching line passes and a line one bit off is flagged
    line = random_line();
    check(snoop_line_matches(line, line, "self-test"), "self-test: equal lines");
    expect_errors_begin();
    void'(snoop_line_matches(line ^ (line_t'(1) << 200), line, "self-test"));
    expect_errors_end("snoop data one bit off");

    // order checker over two halves with a cas on one of them
    word_check = new(3);
    begin
      word_t current;
      current = 64'h0000_0005_0000_0010;
      for (int step = 0; step < 24; step++) begin
        req_t request;
        line_t reply;
        word_t next;
        word_t old_value;
        int unsigned port;
        port = step % 3;
        if (port == 0) request = make_atomic(OP_CAS, 1'b0, DevBiasBase, 64'(step), step % 2 ? 64'(current[31:0]) : 64'd1);
        else request = make_atomic(OP_ADD, 1'b0, DevBiasBase + 4, 64'(port));
        void'(atomic_word(request.op, 1'b0, request.addr[2:0], current, operand_of(request),
                          compare_of(request), next, old_value));
        reply = '0;
        reply[8*request.addr[5:0]+:32] = old_value[31:0];
        word_check.record(port, request, ST_OK, reply, longint'(step));
        current = next;
      end
      check(word_check.search(64'h0000_0005_0000_0010, current, why),
            {"self-test: two-lane order with cas not found ", why});
      check(!word_check.search(64'h0000_0005_0000_0010, current ^ 64'h1_0000_0000, why),
            "self-test: two-lane order accepts a wrong high half");
    end
    minimum_checks = 20;
  endtask


  initial begin
    wait (test_go);
    if (test_name == "hot_add") begin
      test_matched = 1'b1;
      test_hot_family(0, 1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_boolean") begin
      test_matched = 1'b1;
      test_hot_family(1, 1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_sclamp") begin
      test_matched = 1'b1;
      test_hot_family(2, 1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_uclamp") begin
      test_matched = 1'b1;
      test_hot_family(3, 1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_add_m") begin
      test_matched = 1'b1;
      test_hot_family(0, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_boolean_m") begin
      test_matched = 1'b1;
      test_hot_family(1, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_sclamp_m") begin
      test_matched = 1'b1;
      test_hot_family(2, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_uclamp_m") begin
      test_matched = 1'b1;
      test_hot_family(3, 1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hot_mixed_lanes") begin
      test_matched = 1'b1;
      test_hot_mixed_lanes();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "segment_groups") begin
      test_matched = 1'b1;
      test_segment_groups();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "poison_constant") begin
      test_matched = 1'b1;
      test_poison_constant();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_classes") begin
      test_matched = 1'b1;
      test_chain_classes();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_after_read") begin
      test_matched = 1'b1;
      test_chain_after_read();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_snoop") begin
      test_matched = 1'b1;
      test_chain_snoop();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_flip") begin
      test_matched = 1'b1;
      test_chain_flip();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_long") begin
      test_matched = 1'b1;
      test_chain_long();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_values") begin
      test_matched = 1'b1;
      test_chain_values();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_serial") begin
      test_matched = 1'b1;
      test_chain_serial();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_poison") begin
      test_matched = 1'b1;
      test_chain_poison();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_strand") begin
      test_matched = 1'b1;
      test_chain_strand();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_selftest") begin
      test_matched = 1'b1;
      test_chain_selftest();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_flip_mixed") begin
      test_matched = 1'b1;
      test_chain_flip_mixed();
      test_done = 1'b1;
    end
  end
