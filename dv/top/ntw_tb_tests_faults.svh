  // link events with their cycles, for the directed fault cases
  bit fault_watch_on;
  longint unsigned fault_request_cycle[line_addr_t][$];
  host_req_op_e fault_request_op[line_addr_t][$];
  line_addr_t fault_writebacks[$];
  longint unsigned fault_snoop_taken[line_addr_t];
  longint unsigned fault_snoop_answer[line_addr_t];
  longint unsigned fault_early_request[line_addr_t];
  // a page whose table bit is watched, and a line that must not reach the host before it clears
  logic [AddrWidth-1:0] fault_watch_page;
  line_addr_t fault_watch_line;
  bit fault_page_watched;
  longint unsigned fault_table_written;

  always @(negedge clk) begin
    if (rst_n && fault_watch_on) begin
      if (host_req_valid && host_req_ready) begin
        fault_request_cycle[host_req.line_addr].push_back(cycle);
        fault_request_op[host_req.line_addr].push_back(host_req.op);

        // a request while the snoop answer with the line's data still waits on its channel
        if (host_snp_rsp_valid && !host_snp_rsp_ready && host_snp_rsp.has_data
            && u_host.snoop_out.exists(host_snp_rsp.id)
            && u_host.snoop_out[host_snp_rsp.id].line_addr == host_req.line_addr
            && !fault_early_request.exists(host_req.line_addr)) begin
          fault_early_request[host_req.line_addr] = cycle;
        end

        if (fault_page_watched && host_req.line_addr == fault_watch_line && fault_table_written == '1) begin
          fail($sformatf("case: %s of line %h at cycle %0d, while its page %h is still device bias in the table; expected no host request for the line before the table write",
                         host_req.op.name(), {host_req.line_addr, 6'b0}, cycle, fault_watch_page));
        end
      end
      if (host_wb_valid && host_wb_ready) fault_writebacks.push_back(host_wb.line_addr);
      if (host_snp_valid && host_snp_ready) fault_snoop_taken[host_snp.line_addr] = cycle;
      if (host_snp_rsp_valid && host_snp_rsp_ready && u_host.snoop_out.exists(host_snp_rsp.id)) begin
        fault_snoop_answer[u_host.snoop_out[host_snp_rsp.id].line_addr] = cycle;
      end
      if (fault_page_watched && fault_table_written == '1 && !table_bit(fault_watch_page)) begin
        fault_table_written = cycle;
      end
    end
  end

  function automatic void fault_watch_start();
    fault_request_cycle.delete();
    fault_request_op.delete();
    fault_writebacks.delete();
    fault_snoop_taken.delete();
    fault_snoop_answer.delete();
    fault_early_request.delete();
    fault_page_watched = 1'b0;
    fault_table_written = '1;
    fault_watch_on = 1'b1;
  endfunction

  // a snoop sent now, and the cycle of its transfer
  task automatic send_snoop(line_addr_t line_addr, output longint unsigned taken);
    int unsigned waited;
    fault_snoop_taken.delete(line_addr);
    u_host.snoop(line_addr, SNP_INV, 0);
    waited = 0;
    while (!fault_snoop_taken.exists(line_addr) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(fault_snoop_taken.exists(line_addr), $sformatf("SNP_INV of line %h never taken", {line_addr, 6'b0}));
    taken = fault_snoop_taken.exists(line_addr) ? fault_snoop_taken[line_addr] : cycle;
  endtask

  function automatic int unsigned writebacks_of(line_addr_t line_addr);
    int unsigned count;
    count = 0;
    foreach (fault_writebacks[i]) if (fault_writebacks[i] == line_addr) count++;
    return count;
  endfunction

  function automatic void set_ar_ready(int unsigned m, int unsigned pct);
    case (m)
      0: g_mem[0].u_mem.ar_ready_pct = pct;
`ifndef NTW_SMALL
      1: g_mem[1].u_mem.ar_ready_pct = pct;
      2: g_mem[2].u_mem.ar_ready_pct = pct;
      3: g_mem[3].u_mem.ar_ready_pct = pct;
`endif
      default: ;
    endcase
  endfunction

  // fp32 of a whole number below 2^24, which every sum of such numbers stays exact in
  function automatic logic [31:0] float_of(int unsigned value);
    /*verilator no_inline_task*/
    int unsigned exponent;
    if (value == 0) return 32'h0;
    exponent = $clog2(value + 1) - 1;
    return {1'b0, 8'(127 + exponent), 23'((value << (23 - exponent)) & 32'h007F_FFFF)};
  endfunction

  // after a failed order search, the next reply of every port at the longest prefix it placed
  function automatic void deepest_case(int slot, string what);
    word_t value;
    value = checkers[slot].deepest_value;
    $display("  %s: %0d of %0d replies placed in one serial order, the word then holds %h", what,
             checkers[slot].deepest, checkers[slot].total(), value);
    for (int p = 0; p < Ports; p++) begin
      observed_op_t entry;
      if (checkers[slot].deepest_position[p] >= checkers[slot].ops[p].size()) continue;
      entry = checkers[slot].ops[p][checkers[slot].deepest_position[p]];
      $display("  port %0d %s%0d at offset %0d operand %h accepted at cycle %0d: returned %h, that order gives %h",
               p, entry.op.name(), entry.size64 ? 64 : 32, entry.offset, entry.operand, entry.accepted,
               entry.observed, entry.size64 ? value : (value >> (8 * entry.offset)) & 64'hFFFF_FFFF);
    end
  endfunction

  task automatic close_fault_slot(int slot, string what);
    int unsigned errors_before;
    errors_before = errors_seen;
    close_slot(slot);
    if (errors_seen != errors_before) begin
      $display("case: %s, %0d replies: expected one serial order that explains every reply and the final value, seen none",
               what, checkers[slot].total());
      deepest_case(slot, what);
    end
  endtask

  // fault 1: FADD to word 0, ADD to word 1 and two-segment groups on word 2 and on another line
  localparam int unsigned SegmentSteps = 1200;
  localparam int FaddSlot = 200;
  localparam int AddSlot = 201;
  localparam int GroupSlot = 202;
  localparam int OtherSlot = 203;

  function automatic word_t small_or_wide(bit size64);
    /*verilator no_inline_task*/
    if ($urandom % 3 == 0) return 64'($urandom % 4);
    return size64 ? {$urandom, $urandom} : 64'($urandom);
  endfunction

  task automatic test_fadd_segment_forward();
    logic [AddrWidth-1:0] base;
    logic [AddrWidth-1:0] other;
    int unsigned fadd_sum[2];
    int unsigned fadd_count;
    int unsigned add_count;
    int unsigned group_count;
    line_t final_line;
    logic [31:0] expected_half;
    start_test();
    base = set_addr(CLASS_DEV_BIAS, 0, 17, 0);
    other = set_addr(CLASS_DEV_BIAS, 0, 18, 0);
    preset_word(base, 64'd0);
    send(0, make_read(base));
    send(1 % Ports, make_read(other));
    drain();
    open_slot(FaddSlot, base);
    open_slot(AddSlot, base + 8);
    open_slot(GroupSlot, base + 16);
    open_slot(OtherSlot, other);

    // one request per port per step, so that a step's requests meet in one cycle
    fadd_sum = '{0, 0};
    fadd_count = 0;
    add_count = 0;
    group_count = 0;
    for (int unsigned k = 0; k < SegmentSteps; k++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (k % 3 == 2) begin
          logic [AddrWidth-1:0] word_addr;
          int slot;
          word_addr = (k / 3) % 2 ? other : base + 16;
          slot = (k / 3) % 2 ? OtherSlot : GroupSlot;
          if (p < Ports / 2) begin
            if ((k / 6) % 2 == 0) begin
              send(p, make_atomic(OP_ADD, 1'b0, word_addr + 48'(4 * (p % 2)), small_or_wide(1'b0)),
                   MODE_ORDER, slot);
            end else begin
              send(p, make_atomic(OP_ADD, 1'b1, word_addr, small_or_wide(1'b1)), MODE_ORDER, slot);
            end
          end else begin
            send(p, make_atomic(opcode_e'(OP_AND + (p + k) % 3), 1'b1, word_addr, {$urandom, $urandom}),
                 MODE_ORDER, slot);
          end
          group_count++;
        end else if ($urandom % 2) begin
          int unsigned half;
          int unsigned amount;
          half = $urandom % 2;
          amount = 1 + $urandom % 3;
          fadd_sum[half] += amount;
          send(p, make_atomic(OP_FADD, 1'b0, base + 48'(4 * half), 64'(float_of(amount))), MODE_ORDER,
               FaddSlot);
          fadd_count++;
        end else begin
          int unsigned lane;
          lane = $urandom % 3;
          unique case (lane)
            0: send(p, make_atomic(OP_ADD, 1'b1, base + 8, small_or_wide(1'b1)), MODE_ORDER, AddSlot);
            1: send(p, make_atomic(OP_ADD, 1'b0, base + 8, small_or_wide(1'b0)), MODE_ORDER, AddSlot);
            default: send(p, make_atomic(OP_ADD, 1'b0, base + 12, small_or_wide(1'b0)), MODE_ORDER, AddSlot);
          endcase
          add_count++;
        end
      end
    end

    // the sums of every fp32 order the search may try
    for (int unsigned value = 0; value <= fadd_sum[0] + fadd_sum[1]; value++) begin
      for (int unsigned amount = 1; amount <= 3; amount++) begin
        fadd_table[{float_of(value), float_of(amount)}] = float_of(value + amount);
      end
    end
    drain();

    // each half of word 0 ends at the sum of its operands in any order
    send(0, make_read(base), MODE_CAPTURE, FaddSlot + 100);
    drain();
    final_line = capture_data[FaddSlot + 100];
    for (int half = 0; half < 2; half++) begin
      expected_half = float_of(fadd_sum[half]);
      check(final_line[32*half+:32] == expected_half,
            $sformatf("case: FADD 32-bit to %s half of word 0 of line %h from every port: expected %h, seen %h",
                      half ? "the high" : "the low", base, expected_half, final_line[32*half+:32]));
    end

    $display("line %h: %0d FADD to word 0, %0d ADD to word 1, %0d group members on word 2 and on line %h, %0d ports",
             base, fadd_count, add_count, group_count, other, Ports);
    close_fault_slot(FaddSlot, $sformatf("FADD 32-bit to both halves of word 0 of line %h", base));
    close_fault_slot(AddSlot, $sformatf("ADD 64-bit and 32-bit to word 1 of line %h", base));
    close_fault_slot(GroupSlot, $sformatf("ADD and boolean groups on word 2 of line %h", base));
    close_fault_slot(OtherSlot, $sformatf("ADD and boolean groups on word 0 of line %h", other));
    read_back();
    minimum_checks = Ports * SegmentSteps;
  endtask

  // fault 2: snoops that take lines in the eviction buffer while host_wb_ready is low
  localparam int unsigned TakenBank = 1;
  localparam int unsigned TakenSet = 12;
  localparam int unsigned TakenExtra = 4;

  task automatic evict_fill(output bit presented);
    int unsigned waited;
    u_host.modified_pct = 100;
    u_host.hold_writebacks = 1'b1;
    for (int i = 0; i < Ways; i++) begin
      send(0, make_write(set_addr(CLASS_HOST, TakenBank, TakenSet, i), random_line(), '1));
    end
    drain();
    for (int i = Ways; i < Ways + TakenExtra; i++) begin
      send(0, make_write(set_addr(CLASS_HOST, TakenBank, TakenSet, i), random_line(), '1));
    end
    drain();
    waited = 0;
    while (!host_wb_valid && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    presented = host_wb_valid;
  endtask

  task automatic test_evict_snoop_taken();
    line_addr_t order[$];
    line_addr_t taken[TakenExtra];
    string names[TakenExtra];
    line_t first_data[TakenExtra];
    bit presented;

    // the victims and their queue order, from a first run that lets every WRITEBACK go
    start_test();
    fault_watch_start();
    evict_fill(presented);
    check(presented, "case not reached: no WRITEBACK presented after the set was overfilled");
    u_host.hold_writebacks = 1'b0;
    wait_quiet();
    order = fault_writebacks;
    $display("victims in WRITEBACK order:");
    foreach (order[i]) $display("  %h", {order[i], 6'b0});
    if (order.size() != TakenExtra) begin
      fail($sformatf("case not reached: %0d WRITEBACKs after %0d misses over a full set of dirty lines, expected %0d",
                     order.size(), TakenExtra, TakenExtra));
      return;
    end

    // the same run again, with snoops while the WRITEBACKs wait
    start_test();
    fault_watch_start();
    evict_fill(presented);
    if (!presented || host_wb.line_addr != order[0]) begin
      fail($sformatf("case not reached: second run presents %s, the first run's first victim was %h",
                     presented ? $sformatf("%h", {host_wb.line_addr, 6'b0}) : "no WRITEBACK",
                     {order[0], 6'b0}));
      return;
    end
    taken = '{order[0], order[1], order[2], order[3]};
    names = '{"A (WRITEBACK presented)", "B (second in the buffer)", "C (third in the buffer)",
              "D (fourth in the buffer)"};
    for (int i = 0; i < TakenExtra; i++) begin
      first_data[i] = model.read(taken[i]);
      snoop_and_wait({taken[i], 6'b0}, SNP_INV);
      check(u_host.snoop_data_seen[taken[i]],
            $sformatf("case: SNP_INV to line %s %h in the eviction buffer: expected RSP_I with data, seen RSP_I without data",
                      names[i], {taken[i], 6'b0}));
      if (u_host.snoop_data_seen[taken[i]]) begin
        check(u_host.snoop_data[taken[i]] === first_data[i],
              $sformatf("case: SNP_INV to line %s %h: expected the written line, seen other data",
                        names[i], {taken[i], 6'b0}));
      end
    end

    // host CPU writes, then the lines are snooped again
    for (int i = 0; i < TakenExtra; i++) begin
      line_t fresh;
      fresh = random_line();
      host_store.write(taken[i], fresh, '1);
      model.set_line(taken[i], fresh, '0);
    end
    for (int i = 0; i < TakenExtra; i++) begin
      snoop_and_wait({taken[i], 6'b0}, SNP_INV);
      check(!u_host.snoop_data_seen[taken[i]],
            $sformatf("case: second SNP_INV to line %s %h after the host wrote it, at cycle %0d: expected RSP_I without data, seen RSP_I with data (word 0 %h, the first answer's word 0 %h)",
                      names[i], {taken[i], 6'b0}, fault_snoop_answer[taken[i]],
                      u_host.snoop_data[taken[i]][63:0], first_data[i][63:0]));
    end

    // the presented WRITEBACK completes and the queued ones are dropped
    u_host.hold_writebacks = 1'b0;
    wait_quiet();
    for (int i = 0; i < TakenExtra; i++) begin
      int unsigned expected;
      expected = i == 0 ? 1 : 0;
      check(writebacks_of(order[i]) == expected,
            $sformatf("case: host_wb_ready raised after snoops took lines A to D: expected %0d WRITEBACK for line %s %h, seen %0d",
                      expected, names[i], {order[i], 6'b0}, writebacks_of(order[i])));
    end
    read_back();
    minimum_checks = 30;
  endtask

  // fault 3: a request for a line while its snoop answer with data waits for host_snp_rsp_ready
  localparam int unsigned SnoopHeldAfterAdd = 400;

  task automatic test_snoop_data_before_request();
    int unsigned delays[5];
    start_test();
    fault_watch_start();
    delays = '{60, 75, 90, 105, 120};
    u_host.modified_pct = 100;
    foreach (delays[round]) begin
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      line_t written;
      word_t operand;
      longint unsigned snooped;
      longint unsigned added;
      int unsigned requests_earlier;
      addr = class_addr(CLASS_HOST, 960 + round);
      line_addr = addr >> LineOffsetWidth;
      send(0, make_write(addr, random_line(), '1));
      drain();
      written = model.read(line_addr);
      requests_earlier = fault_request_cycle.exists(line_addr) ? fault_request_cycle[line_addr].size() : 0;

      // the answer is held on its channel while the ADD arrives
      u_host.snp_rsp_ready_pct = 0;
      send_snoop(line_addr, snooped);
      wait_cycles(delays[round]);
      check(host_snp_rsp_valid && host_snp_rsp.has_data,
            $sformatf("case not reached, delay %0d: no snoop answer with data presented for line %h", delays[round], addr));
      operand = {$urandom, $urandom};
      send(0, make_atomic(OP_ADD, 1'b1, addr + 8, operand));
      added = cycle;
      wait_cycles(SnoopHeldAfterAdd);
      u_host.snp_rsp_ready_pct = 100;
      drain();
      wait_snoops();

      check(!fault_early_request.exists(line_addr),
            $sformatf("case: WRITE of line %h, SNP_INV at cycle %0d with host_snp_rsp_ready low, ADD 64-bit %0d cycles later: expected no request for the line while the answer with its data waits, seen %s at cycle %0d",
                      addr, snooped, delays[round],
                      fault_request_op.exists(line_addr) && fault_request_op[line_addr].size() > requests_earlier
                        ? fault_request_op[line_addr][requests_earlier].name() : "a request",
                      fault_early_request.exists(line_addr) ? fault_early_request[line_addr] : 0));
      check(u_host.snoop_data_seen[line_addr] && u_host.snoop_data[line_addr] === written,
            $sformatf("case, delay %0d: snoop answer of line %h: expected RSP_I with the WRITE's data, seen %s",
                      delays[round], addr, u_host.snoop_data_seen[line_addr] ? "other data" : "no data"));
      if (fault_request_cycle.exists(line_addr) && fault_request_cycle[line_addr].size() > requests_earlier) begin
        check(fault_request_op[line_addr][requests_earlier] == HREQ_RD_OWN
              && fault_request_cycle[line_addr][requests_earlier] >= fault_snoop_answer[line_addr],
              $sformatf("case, delay %0d: first request for line %h after the snoop: expected RD_OWN at or after the answer's transfer at cycle %0d, seen %s at cycle %0d",
                        delays[round], addr, fault_snoop_answer[line_addr],
                        fault_request_op[line_addr][requests_earlier].name(), fault_request_cycle[line_addr][requests_earlier]));
      end else begin
        fail($sformatf("case, delay %0d: no request for line %h after SNP_INV took it, expected RD_OWN for the ADD",
                       delays[round], addr));
      end
      $display("delay %0d: snoop at cycle %0d, ADD at %0d, answer taken at %0d, first request %s at %0d",
               delays[round], snooped, added, fault_snoop_answer[line_addr],
               fault_request_op.exists(line_addr) && fault_request_op[line_addr].size() > requests_earlier
                 ? fault_request_op[line_addr][requests_earlier].name() : "none",
               fault_request_cycle.exists(line_addr) && fault_request_cycle[line_addr].size() > requests_earlier
                 ? fault_request_cycle[line_addr][requests_earlier] : 0);
    end
    read_back();
    minimum_checks = 40;
  endtask

  // fault 4: parked requests after a device-bias snoop while the fill's read is held
  localparam int unsigned ReadHoldCycles = 400;
  localparam int unsigned ParkAfterSnoop = 200;

  task automatic test_rearm_device_flip();
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] addr;
    line_addr_t line_addr;
    line_t after_add;
    longint unsigned held_from;
    longint unsigned snooped;
    int unsigned waited;
    int unsigned manager;
    flip_commit_start(4 * FlipLimit);
    fault_watch_start();
    page = class_addr(CLASS_DEV_BIAS, 64 * 10);
    addr = page_line(page, 5);
    line_addr = addr >> LineOffsetWidth;
    manager = manager_of(line_addr);

    // the page's table word in the bias cache, so the misses' lookups need no read
    send(2 % Ports, make_read(page_line(page + 48'h1000, 0)));
    drain();

    fault_watch_page = page;
    fault_watch_line = line_addr;
    fault_page_watched = 1'b1;
    set_ar_ready(manager, 0);
    held_from = cycle;
    send(0, make_atomic(OP_ADD, 1'b1, addr, {$urandom, $urandom}));
    send(1 % Ports, make_read(addr), MODE_PREDICT, 0, 8'hFE);
    wait_cycles(40);
    after_add = model.read(line_addr);
    send_snoop(line_addr, snooped);
    wait_cycles(ParkAfterSnoop);
    send(3 % Ports, make_atomic(OP_UMAX, 1'b1, addr, {$urandom, $urandom}));
    send(3 % Ports, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));
    while (cycle < held_from + ReadHoldCycles) @(posedge clk);
    set_ar_ready(manager, 100);
    drain();
    wait_snoops();
    waited = 0;
    while (fault_table_written == '1 && waited < FlipLimit) begin
      @(posedge clk);
      waited++;
    end

    check(u_host.snoop_data_seen[line_addr],
          $sformatf("case not reached: SNP_INV of line %h answered without data at cycle %0d, so the misses' fill had not started",
                    addr, fault_snoop_answer[line_addr]));
    if (u_host.snoop_data_seen[line_addr]) begin
      check(u_host.snoop_data[line_addr] === after_add,
            $sformatf("case: SNP_INV of line %h waiting for the fill: expected the line after the ADD, seen other data", addr));
    end
    check(fault_table_written != '1, $sformatf("page %h never written as host bias in the table", page));
    $display("AR held from %0d to %0d, snoop at %0d answered at %0d, UMAX and LOAD at %0d, table word written at %0d, first host request %0d",
             held_from, held_from + ReadHoldCycles, snooped, fault_snoop_answer[line_addr],
             snooped + ParkAfterSnoop, fault_table_written,
             fault_request_cycle.exists(line_addr) ? fault_request_cycle[line_addr][0] : 0);
    fault_page_watched = 1'b0;
    read_back();
    flip_test_end();
    minimum_checks = 12;
  endtask

  // fault 5: a snoop after a flip's commit, then a host-bias snoop of the same table word
  localparam int unsigned CommitWait = 300;

  task automatic test_tracker_committed_snoop();
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] neighbour;
    logic [AddrWidth-1:0] target;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned snooped;
    int unsigned waited;
    flip_commit_start(4 * FlipLimit);
    fault_watch_start();
    page = class_addr(CLASS_HOST_BIAS, 64 * 10);
    neighbour = page + 48'h1000;
    target = page_line(page, 3);
    u_host.modified_pct = 0;
    flip_counters(flips, aborts);

    // the table write is held back so that the snoop falls between commit and write
    g_mem[0].u_mem.aw_ready_pct = 0;
    g_mem[0].u_mem.w_ready_pct = 0;
    flip_arm(page);
    flip_fire(page, 1'b1);
    waited = 0;
    while (!flip_expect.acquired_all && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    check(flip_expect.acquired_all, $sformatf("case not reached: page %h not acquired within 4000 cycles", page));
    wait_cycles(CommitWait);
    apb_read(RegFlipStatus, status);
    check(status[0] && table_bit(page) == 1'b0,
          $sformatf("case not reached: FLIP_STATUS %b and table bit %0d before the snoop, expected BUSY and no table write",
                    status[3:0], table_bit(page)));
    u_host.snoop(target >> LineOffsetWidth, SNP_INV, 0);
    wait_answer(target, 2 * FlipSnoopBound);
    check(!u_host.snoop_data_seen[target >> LineOffsetWidth],
          $sformatf("case: SNP_INV of line %h held E after the commit: expected RSP_I without data, seen data", target));
    g_mem[0].u_mem.aw_ready_pct = 100;
    g_mem[0].u_mem.w_ready_pct = 100;
    flip_finish("flip to device bias", status);
    check(!status[3], $sformatf("case not reached: the flip of page %h aborted, so the snoop was checked before the commit",
                                page));
    expect_counters(flips + 2, aborts, "command flip and the snoop's flip back");
    check(!table_bit(page), $sformatf("page %h device bias in the table after the snoop's flip back", page));

    // a host-bias snoop of the same table word
    send_snoop(page_line(neighbour, 7) >> LineOffsetWidth, snooped);
    wait_snoops();
    wait_cycles(100);
    check(!u_host.snoop_data_seen[page_line(neighbour, 7) >> LineOffsetWidth],
          $sformatf("case: SNP_INV at cycle %0d of line %h of host-bias page %h, not held: expected RSP_I without data, seen data",
                    snooped, page_line(neighbour, 7), neighbour));
    for (int p = 0; p < 64; p++) begin
      logic [AddrWidth-1:0] other;
      other = {page[AddrWidth-1:18], 18'b0} + 48'(4096 * p);
      check(!table_bit(other), $sformatf("table bit of page %h set after both flips, expected host bias", other));
    end
    expect_counters(flips + 2, aborts, "after the snoop of the host-bias neighbour");
    $display("snoop of the neighbouring page at cycle %0d answered at %0d", snooped,
             fault_snoop_answer[page_line(neighbour, 7) >> LineOffsetWidth]);
    read_back();
    flip_test_end();
    minimum_checks = 80;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "fadd_segment_forward") begin
      test_matched = 1'b1;
      test_fadd_segment_forward();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "evict_snoop_taken") begin
      test_matched = 1'b1;
      test_evict_snoop_taken();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_data_before_request") begin
      test_matched = 1'b1;
      test_snoop_data_before_request();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "rearm_device_flip") begin
      test_matched = 1'b1;
      test_rearm_device_flip();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "tracker_committed_snoop") begin
      test_matched = 1'b1;
      test_tracker_committed_snoop();
      test_done = 1'b1;
    end
  end
