  // device memory at the slowest latency the snoop bound allows (reads return within 64 cycles)
  localparam int unsigned SlowMemory = 48;
  localparam int unsigned HostBiasSnoopBound = FlipSnoopBound - 256;

  task automatic set_memory_latency(int unsigned latency);
    for (int m = 0; m < Managers; m++) begin
      case (m)
        0: g_mem[0].u_mem.latency = latency;
`ifndef NTW_SMALL
        1: g_mem[1].u_mem.latency = latency;
        2: g_mem[2].u_mem.latency = latency;
        3: g_mem[3].u_mem.latency = latency;
`endif
        default: ;
      endcase
    end
  endtask

  function automatic line_addr_t line_of_addr(logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    return addr >> LineOffsetWidth;
  endfunction

  // the first line of a page, from the top, that maps to a bank
  function automatic logic [AddrWidth-1:0] line_in_bank(logic [AddrWidth-1:0] page, int unsigned bank);
    /*verilator no_inline_task*/
    for (int i = LinesPerPage - 1; i >= 0; i--) begin
      if (bank_of(line_of_addr(page_line(page, i)), BankBits) == bank) return page_line(page, i);
    end
    return '0;
  endfunction

  // answer time of one snoop on the host model's timer, checked against a limit
  function automatic longint unsigned snoop_time(logic [AddrWidth-1:0] addr);
    line_addr_t line_addr;
    line_addr = line_of_addr(addr);
    return u_host.snoop_cycles.exists(line_addr) ? u_host.snoop_cycles[line_addr] : '1;
  endfunction

  function automatic void check_snoop_time(logic [AddrWidth-1:0] addr, int unsigned limit, string what);
    longint unsigned took;
    took = snoop_time(addr);
    $display("%s: snoop of line %h answered after %0d cycles, limit %0d", what, addr, took, limit);
    check(took <= limit, $sformatf("%s: snoop of line %h answered after %0d cycles, limit %0d", what, addr,
                                   took, limit));
  endfunction

  // a device-bias snoop leaves no copy, and data it returns is the model's line
  function automatic void check_device_answer(logic [AddrWidth-1:0] addr, string what);
    line_addr_t line_addr;
    line_addr = line_of_addr(addr);
    check(u_host.snoop_data_seen.exists(line_addr),
          $sformatf("%s: snoop of device-bias line %h not answered", what, addr));
    check(u_host.state_of(line_addr) == 0,
          $sformatf("%s: line %h recorded as held after its device-bias snoop", what, addr));
    if (u_host.snoop_data_seen.exists(line_addr) && u_host.snoop_data_seen[line_addr]) begin
      check(u_host.snoop_data[line_addr] === model.read(line_addr),
            $sformatf("%s: snoop data of device-bias line %h differs from the reference model", what, addr));
    end
  endfunction

  // a host-bias snoop of a dirty line returns the reference model's line
  function automatic void check_dirty_answer(logic [AddrWidth-1:0] addr, string what);
    line_addr_t line_addr;
    line_addr = line_of_addr(addr);
    check(u_host.snoop_data_seen.exists(line_addr) && u_host.snoop_data_seen[line_addr],
          $sformatf("%s: snoop of dirty host-bias line %h answered without data", what, addr));
    if (u_host.snoop_data.exists(line_addr)) begin
      check(u_host.snoop_data[line_addr] === model.read(line_addr),
            $sformatf("%s: snoop data of line %h differs from the reference model", what, addr));
    end
  endfunction

  // writes every line of the range back and compares both memories with the model
  task automatic flush_and_compare(logic [AddrWidth-1:0] first, logic [AddrWidth-1:0] last, string what);
    range_op(first, last, 1'b0);
    wait_quiet();
    check(store_mismatches(first, last, what) == 0,
          $sformatf("%s: memory differs from the reference model after a range flush", what));
  endtask

  // waits for a snoop to be answered or for a number of cycles
  task automatic wait_answer(logic [AddrWidth-1:0] addr, int unsigned limit);
    longint unsigned give_up;
    give_up = cycle + limit;
    while (u_host.snoop_pending(line_of_addr(addr)) && cycle < give_up) @(posedge clk);
  endtask

  task automatic wait_granted(logic [AddrWidth-1:0] addr, int unsigned limit);
    longint unsigned give_up;
    give_up = cycle + limit;
    while (u_host.line_busy.exists(line_of_addr(addr)) && cycle < give_up) @(posedge clk);
    check(!u_host.line_busy.exists(line_of_addr(addr)), $sformatf("line %h never granted", addr));
  endtask

  task automatic wait_request(logic [AddrWidth-1:0] addr, host_req_op_e op, int unsigned count,
                              int unsigned limit);
    longint unsigned give_up;
    give_up = cycle + limit;
    while (host_ops(addr, op) < count && cycle < give_up) @(posedge clk);
  endtask

  // port traffic on pages other than the flipping one, hits after the first pass
  task automatic queue_traffic(logic [AddrWidth-1:0] first_page, int unsigned pages, int unsigned count);
    for (int i = 0; i < count; i++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(first_page + 48'(4096 * (i % pages)), (7 * i + i / 64) % LinesPerPage);
      if (i % 3 == 0) send(i % Ports, make_write(addr, random_line(), '1));
      else send(i % Ports, make_read(addr));
    end
  endtask

  // a command flip to device bias waits in one bank for a held grant, and a snoop to a
  // device-bias page starts a flip whose first flush goes to that bank
  task automatic test_flip_snoop_behind_acquire();
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] held;
    logic [AddrWidth-1:0] snooped_page;
    logic [AddrWidth-1:0] snooped;
    logic [31:0] status;
    longint unsigned flips_before;
    int unsigned bank;
    flip_test_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * 24);
    held = page_line(page, 63);
    bank = bank_of(line_of_addr(held), BankBits);
    snooped_page = class_addr(CLASS_DEV_BIAS, 64 * 24);
    snooped = line_in_bank(snooped_page, bank);
    check(snooped != 0, "no line of the device-bias page in the bank of the held line");
    for (int i = 0; i < LinesPerPage; i += 2) send(i % Ports, make_write(page_line(snooped_page, i), random_line(), '1));
    send(1 % Ports, make_write(snooped, random_line(), '1));
    drain();
    hold_page_clean(page, 63);
    flip_counter(flips_before);

    flip_stage = "acquire";
    host_log.delete();
    host_log_on = 1'b1;
    u_host.hold_line[line_of_addr(held)] = 1'b1;
    flip_go(page, 1'b1);
    wait_request(held, HREQ_RD_OWN, 1, 4000);
    check(host_ops(held, HREQ_RD_OWN) == 1, "the command flip sent no RD_OWN for its last line");
    wait_cycles(20);

    // the grant stays held past the bound, so a snoop that waits for it is seen late
    flip_stage = "snoop behind the acquire";
    u_host.snoop(line_of_addr(snooped), SNP_INV, 0);
    wait_answer(snooped, 2 * FlipSnoopBound);
    u_host.hold_line.delete(line_of_addr(held));
    wait_snoops();
    check_snoop_time(snooped, FlipSnoopBound, "snoop-started flip behind an acquire");
    check_device_answer(snooped, "snoop-started flip behind an acquire");

    flip_stage = "completion";
    flip_poll(FlipLimit, status);
    check(!status[0] && status[1] && !status[2], $sformatf("command flip: status %b", status[2:0]));
    flips_reach(flips_before + 2, FlipLimit, "command flip and snoop-started flip");
    host_log_on = 1'b0;
    check(table_bit(page), "table bit of the command flip's page is not device bias");
    check(!table_bit(snooped_page), "table bit of the snooped page still device bias");
    check(lines_held_by_device(page) == LinesPerPage,
          $sformatf("host records %0d of 64 lines as held after the command flip", lines_held_by_device(page)));
    check(store_mismatches(snooped_page, snooped_page + 4096, "snooped page") == 0,
          "dirty lines of the snooped page missing from device memory");
    read_back();
    flush_and_compare(page, page + 4096, "command flip page");
    flip_test_end();
    minimum_checks = 80;
  endtask

  // host-bias snoops queued behind snoops that start device-bias flushes
  task automatic test_flip_snoop_one_at_a_time();
    localparam int unsigned Pages = 6;
    logic [AddrWidth-1:0] device_first;
    logic [AddrWidth-1:0] host_page;
    longint unsigned flips_before;
    longint unsigned host_slowest;
    flip_test_start(8 * FlipLimit);
    set_memory_latency(SlowMemory);
    device_first = class_addr(CLASS_DEV_BIAS, 64 * 32);
    host_page = class_addr(CLASS_HOST_BIAS, 64 * 32);
    for (int page = 0; page < Pages; page++) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        send((page + i) % Ports, make_write(page_line(device_first + 48'(4096 * page), i), random_line(), '1));
      end
    end
    u_host.modified_pct = 100;
    for (int i = 0; i < 2 * Pages; i++) send(i % Ports, make_write(page_line(host_page, i), random_line(), '1));
    drain();
    flip_counter(flips_before);

    // each device-bias snoop is followed by two host-bias snoops of dirty lines
    flip_stage = "snoops";
    for (int page = 0; page < Pages; page++) begin
      u_host.snoop(line_of_addr(page_line(device_first + 48'(4096 * page), 2 * page)), SNP_INV, 0);
      u_host.snoop(line_of_addr(page_line(host_page, 2 * page)), SNP_SHARED, 0);
      u_host.snoop(line_of_addr(page_line(host_page, 2 * page + 1)), SNP_INV, 0);
    end
    wait_snoops();
    host_slowest = 0;
    for (int page = 0; page < Pages; page++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(device_first + 48'(4096 * page), 2 * page);
      check_snoop_time(addr, FlipSnoopBound, $sformatf("device-bias page %0d", page));
      check_device_answer(addr, $sformatf("device-bias page %0d", page));
      for (int i = 0; i < 2; i++) begin
        addr = page_line(host_page, 2 * page + i);
        if (snoop_time(addr) > host_slowest) host_slowest = snoop_time(addr);
        check_snoop_time(addr, HostBiasSnoopBound, $sformatf("host-bias snoop behind page %0d", page));
        check_dirty_answer(addr, $sformatf("host-bias snoop behind page %0d", page));
      end
    end
    $display("slowest host-bias snoop %0d cycles, host-bias limit %0d, bound %0d", host_slowest,
             HostBiasSnoopBound, FlipSnoopBound);

    flip_stage = "flips";
    flips_reach(flips_before + Pages, FlipLimit, "snoop-started flips");
    for (int page = 0; page < Pages; page++) begin
      check(!table_bit(device_first + 48'(4096 * page)),
            $sformatf("table bit of page %0d still device bias after its snoop-started flip", page));
    end
    check(store_mismatches(device_first, device_first + 48'(4096 * Pages), "snooped pages") == 0,
          "dirty lines of the snooped pages missing from device memory");
    read_back();
    flush_and_compare(host_page, host_page + 4096, "host-bias page");
    flip_test_end();
    minimum_checks = 200;
  endtask

  // a snoop to a page flipping to host bias, under port traffic on other pages; the flip is
  // started by command in the first round and by a snoop to its first line in the second
  task automatic test_flip_snoop_during_to_host();
    logic [AddrWidth-1:0] traffic_page;
    flip_test_start(8 * FlipLimit);
    set_memory_latency(SlowMemory);
    traffic_page = class_addr(CLASS_DEV_BIAS, 64 * 60);
    for (int round = 0; round < 2; round++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] first;
      logic [AddrWidth-1:0] last;
      logic [31:0] status;
      longint unsigned flips_before;
      string what;
      what = round == 0 ? "command flip to host" : "snoop-started flip";
      page = class_addr(CLASS_DEV_BIAS, 64 * (50 + round));
      first = page_line(page, 0);
      last = page_line(page, 63);
      for (int i = 0; i < LinesPerPage; i++) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
      drain();
      flip_counter(flips_before);

      flip_stage = what;
      queue_traffic(traffic_page, 4, 600 * Ports);
      wait_cycles(50);
      if (round == 0) begin
        flip_go(page, 1'b0);
        wait_cycles(4);
      end else begin
        u_host.snoop(line_of_addr(first), SNP_INV, 0);
        wait_answer(first, 2 * FlipSnoopBound);
      end
      u_host.snoop(line_of_addr(last), SNP_INV, 0);
      wait_snoops();
      if (round == 0) begin
        flip_poll(FlipLimit, status);
        check(!status[0] && status[1] && !status[2], $sformatf("%s: status %b", what, status[2:0]));
      end else begin
        check_snoop_time(first, FlipSnoopBound, {what, ", first line"});
        check_device_answer(first, what);
      end
      check_snoop_time(last, FlipSnoopBound, {what, ", last line"});
      check_device_answer(last, {what, ", last line"});
      drain();
      flips_reach(flips_before + 1, FlipLimit, what);
      check(!table_bit(page), $sformatf("%s: table bit still device bias", what));
      check(store_mismatches(page, page + 4096, what) == 0,
            $sformatf("%s: dirty lines missing from device memory", what));
    end
    read_back();
    flush_and_compare(traffic_page, traffic_page + 4 * 4096, "traffic pages");
    flip_test_end();
    minimum_checks = 300;
  endtask

  // snoops held by the completion step of a flip to device bias: in the first case the step
  // acquires an evicted line again, in the second it shares the walkers with snoop-started
  // flips of other pages
  task automatic test_flip_completion_bound();
    localparam int unsigned Pages = 4;
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] lost;
    logic [AddrWidth-1:0] late;
    logic [AddrWidth-1:0] held;
    logic [AddrWidth-1:0] device_first;
    logic [31:0] status;
    longint unsigned flips_before;
    bit held_device_way;
    flip_test_start(8 * FlipLimit);

    // an evicted line acquired again while the step holds a snoop
    page = class_addr(CLASS_HOST_BIAS, 64 * 40);
    lost = page_line(page, 1);
    late = page_line(page, 63);
    held = page_line(page, 5);
    hold_page_clean(page, 63);
    flip_counter(flips_before);
    flip_stage = "reacquire";
    host_log.delete();
    host_log_on = 1'b1;
    u_host.hold_line[line_of_addr(late)] = 1'b1;
    flip_go(page, 1'b1);
    wait_request(late, HREQ_RD_OWN, 1, 4000);
    check(host_ops(late, HREQ_RD_OWN) == 1, "the flip sent no RD_OWN for the one line not held");
    // lines of a flipping page are never victims, so nothing is lost or acquired again
    evict_line(lost);
    wait_cycles(20);
    check(u_host.state_of(line_of_addr(lost)) == 2, "a line of the flipping page was evicted");
    u_host.hold_line.delete(line_of_addr(late));
    wait_granted(late, 4000);
    wait_cycles(4);
    u_host.snoop(line_of_addr(held), SNP_SHARED, 0);
    wait_answer(held, 2 * FlipSnoopBound);
    u_host.hold_line.delete(line_of_addr(lost));
    wait_snoops();
    check_snoop_time(held, FlipSnoopBound, "snoop held by a completion step that acquires again");
    flip_poll(FlipLimit, status);
    check(!status[0] && status[1] && !status[2], $sformatf("flip with an evicted line: status %b", status[2:0]));
    check(host_ops(lost, HREQ_RD_OWN) == 0, "a line of the flipping page was acquired twice");
    host_log_on = 1'b0;
    held_device_way = u_host.state_of(line_of_addr(held)) == 0;
    $display("snoop after the last grant answered the %s way, flip status %b",
             held_device_way ? "device-bias" : "host-bias", status[3:0]);
    // a snoop checked before the commit aborts the flip, and one checked after starts a flip back
    check(status[3] == !held_device_way, $sformatf("flip status %b after a snoop answered the %s way", status[3:0],
                                                 held_device_way ? "device-bias" : "host-bias"));
    flips_reach(flips_before + (held_device_way ? 2 : 1), FlipLimit, "flip with an evicted line");
    check(!table_bit(page), "table bit device bias after the snoop");

    // snoop-started flips of dirty device-bias pages sharing the walkers with the step
    flip_stage = "shared walkers";
    set_memory_latency(SlowMemory);
    page = class_addr(CLASS_HOST_BIAS, 64 * 41);
    late = page_line(page, 63);
    held = page_line(page, 9);
    device_first = class_addr(CLASS_DEV_BIAS, 64 * 40);
    for (int p = 0; p < Pages; p++) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        send((p + i) % Ports, make_write(page_line(device_first + 48'(4096 * p), i), random_line(), '1));
      end
    end
    drain();
    hold_page_clean(page, 63);
    flip_counter(flips_before);
    host_log.delete();
    host_log_on = 1'b1;
    u_host.hold_line[line_of_addr(late)] = 1'b1;
    flip_go(page, 1'b1);
    wait_request(late, HREQ_RD_OWN, 1, 4000);
    check(host_ops(late, HREQ_RD_OWN) == 1, "the second flip sent no RD_OWN for its last line");

    // the step starts a few cycles after the last grant, and the snoops arrive inside it
    u_host.hold_line.delete(line_of_addr(late));
    wait_granted(late, 4000);
    wait_cycles(16);
    for (int p = 0; p < Pages; p++) begin
      u_host.snoop(line_of_addr(page_line(device_first + 48'(4096 * p), 0)), SNP_INV, 0);
    end
    u_host.snoop(line_of_addr(held), SNP_SHARED, 0);
    wait_snoops();
    for (int p = 0; p < Pages; p++) begin
      check_snoop_time(page_line(device_first + 48'(4096 * p), 0), FlipSnoopBound,
                       $sformatf("snoop-started flip of page %0d", p));
      check_device_answer(page_line(device_first + 48'(4096 * p), 0), $sformatf("device-bias page %0d", p));
    end
    check_snoop_time(held, FlipSnoopBound, "snoop during a completion step beside snoop-started flips");
    flip_poll(FlipLimit, status);
    check(!status[0] && status[1] && !status[2], $sformatf("flip beside snoop-started flips: status %b",
                                                           status[2:0]));
    host_log_on = 1'b0;
    held_device_way = u_host.state_of(line_of_addr(held)) == 0;
    $display("snoop after the last grant answered the %s way", held_device_way ? "device-bias" : "host-bias");
    flips_reach(flips_before + Pages + (held_device_way ? 2 : 1), FlipLimit, "flips beside the step");
    check(store_mismatches(device_first, device_first + 48'(4096 * Pages), "snooped pages") == 0,
          "dirty lines of the snooped pages missing from device memory");
    read_back();
    flush_and_compare(class_addr(CLASS_HOST_BIAS, 64 * 40), class_addr(CLASS_HOST_BIAS, 64 * 42),
                      "flipped pages");
    flip_test_end();
    minimum_checks = 100;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_behind_acquire") begin
      test_matched = 1'b1;
      test_flip_snoop_behind_acquire();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_one_at_a_time") begin
      test_matched = 1'b1;
      test_flip_snoop_one_at_a_time();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_during_to_host") begin
      test_matched = 1'b1;
      test_flip_snoop_during_to_host();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_completion_bound") begin
      test_matched = 1'b1;
      test_flip_completion_bound();
      test_done = 1'b1;
    end
  end
