  localparam int unsigned RecordPages = 64;
  localparam int unsigned ReadyFreeSlack = 8;
  localparam int unsigned MissReadsPassed = 64;
  localparam int unsigned TableReadRow = 544;
  // port input register, grouping, crossbar, queue and S0 to S1 with a full bank queue ahead
  localparam int unsigned AcceptToLookup = 24;
`ifdef NTW_SMALL
  localparam int unsigned WalkTime = 1743;
  localparam int unsigned CommandHold = 1576;
`else
  localparam int unsigned WalkTime = 1739;
  localparam int unsigned CommandHold = 1572;
`endif
  // a recorded flip waits for the 63 walks ahead of it, its own, and one command flip's
  // conversion walk and table write after its commit
  localparam int unsigned RecordBound = 64 * WalkTime + CommandHold;

  function automatic bit is_table_line(logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    return addr >= BiasBase && addr - BiasBase < (DevSize >> PageOffsetWidth) / 8;
  endfunction

  // table traffic on manager 0, writebacks and the record of snoop-started pages
  bit table_watch_on;
  longint unsigned table_reads[logic [AddrWidth-1:0]];
  longint unsigned table_read_list[$];
  logic [AddrWidth-1:0] table_read_addr[$];
  logic [AddrWidth-1:0] table_write_id[logic [7:0]];
  longint unsigned table_writes_done;
  longint unsigned last_table_done;
  longint unsigned writeback_at[line_addr_t];
  longint unsigned snoop_transfer_at[line_addr_t];
  bit record_watch_on;
  int unsigned record_places;
  int unsigned record_most;
  longint unsigned record_full_cycles;
  longint unsigned ready_low_full;
  longint unsigned snoops_taken_watched;
  logic [AddrWidth-1:0] end_watch_page;
  longint unsigned end_watch_cycle;

  always @(negedge clk) begin
    if (rst_n && table_watch_on) begin
      if (axi_ar_valid[0] && axi_ar_ready[0]) begin
        logic [AddrWidth-1:0] addr;
        addr = {axi_ar[0].addr[AddrWidth-1:LineOffsetWidth], 6'b0};
        if (is_table_line(addr)) begin
          table_reads[addr] = cycle;
          table_read_list.push_back(cycle);
          table_read_addr.push_back(addr);
        end
      end
      if (host_snp_valid && host_snp_ready) snoop_transfer_at[host_snp.line_addr] = cycle;
      if (axi_aw_valid[0] && axi_aw_ready[0] && is_table_line({axi_aw[0].addr[AddrWidth-1:6], 6'b0})) begin
        table_write_id[8'(axi_aw[0].id)] = {axi_aw[0].addr[AddrWidth-1:6], 6'b0};
      end
      if (axi_b_valid[0] && axi_b_ready[0] && table_write_id.exists(8'(axi_b[0].id))) begin
        table_write_id.delete(8'(axi_b[0].id));
        table_writes_done++;
        last_table_done = cycle;
        if (record_places != 0) record_places--;
        if (end_watch_cycle == '1 && !table_bit(end_watch_page)) end_watch_cycle = cycle;
      end
      if (host_wb_valid && host_wb_ready) writeback_at[host_wb.line_addr] = cycle;
    end
  end

  // every snoop of the record test goes to a new device-bias page, so each one taken holds a
  // place until a table write ends its flip
  always @(negedge clk) begin
    if (rst_n && record_watch_on) begin
      if (record_places >= RecordPages) record_full_cycles++;
      if (!host_snp_ready) begin
        if (record_places >= RecordPages) ready_low_full++;
        check(record_places >= RecordPages || cycle - last_table_done <= ReadyFreeSlack,
              $sformatf("host_snp_ready low at cycle %0d with %0d pages recorded", cycle, record_places));
      end
      if (host_snp_valid && host_snp_ready) begin
        check(record_places < RecordPages,
              $sformatf("snoop of line %h taken at cycle %0d while %0d pages are recorded",
                        {host_snp.line_addr, 6'b0}, cycle, record_places));
        record_places++;
        snoops_taken_watched++;
        if (record_places > record_most) record_most = record_places;
      end
    end
  end

  task automatic flip_limits_start(int unsigned limit);
    flip_commit_start(limit);
    table_reads.delete();
    table_read_list.delete();
    table_read_addr.delete();
    table_write_id.delete();
    table_writes_done = 0;
    last_table_done = 0;
    writeback_at.delete();
    snoop_transfer_at.delete();
    record_watch_on = 1'b0;
    end_watch_cycle = 0;
    table_watch_on = 1'b1;
  endtask

  // one manager's read channel
  function automatic int unsigned manager_of(line_addr_t line_addr);
    /*verilator no_inline_task*/
    return bank_of(line_addr, BankBits) / 4;
  endfunction

  function automatic int unsigned reads_in_flight_of(int unsigned m);
    case (m)
      0: return g_mem[0].u_mem.reads_in_flight;
`ifndef NTW_SMALL
      1: return g_mem[1].u_mem.reads_in_flight;
      2: return g_mem[2].u_mem.reads_in_flight;
      3: return g_mem[3].u_mem.reads_in_flight;
`endif
      default: return 0;
    endcase
  endfunction

  function automatic void hold_reads(int unsigned m, bit hold);
    case (m)
      0: g_mem[0].u_mem.read_hold = hold;
`ifndef NTW_SMALL
      1: g_mem[1].u_mem.read_hold = hold;
      2: g_mem[2].u_mem.read_hold = hold;
      3: g_mem[3].u_mem.read_hold = hold;
`endif
      default: ;
    endcase
  endfunction

  localparam int unsigned ManagerReads = 48;
  localparam int unsigned FillerReads = 64;
  // covers the ADD's lookup and the last snoop offset of the sweep
  localparam int unsigned HoldAfterAccept = 40;

  // device reads of one line and its manager's reads in flight
  // An AR seen at the falling edge transfers at the next rising edge, before the memory model
  // counts it, so the count read here leaves that read itself out.
  bit fill_watch_on;
  bit fill_hold_on;
  int unsigned fill_watch_manager;
  line_addr_t fill_watch_line;
  longint unsigned fill_read_at;
  int unsigned fill_read_others;
  int unsigned fill_hold_least;
  int unsigned fill_hold_most;

  always @(negedge clk) begin
    if (rst_n && fill_watch_on) begin
      int unsigned flight;
      flight = reads_in_flight_of(fill_watch_manager);
      if (fill_hold_on) begin
        if (flight < fill_hold_least) fill_hold_least = flight;
        if (flight > fill_hold_most) fill_hold_most = flight;
      end
      for (int m = 0; m < Managers; m++) begin
        if (m == fill_watch_manager && axi_ar_valid[m] && axi_ar_ready[m]
            && axi_ar[m].addr[AddrWidth-1:LineOffsetWidth] == fill_watch_line && fill_read_at == '1) begin
          fill_read_at = cycle + 1;
          fill_read_others = flight;
        end
      end
    end
  end

  // the read of a device-bias ADD waits behind 48 reads of its manager while a snoop to its
  // line is placed in each cycle around the ADD's bias lookup
  task automatic test_flip_queued_fill_snoop();
    int unsigned rounds;
    int unsigned with_data;
    int unsigned filler_page;
    int unsigned least_full;
    longint unsigned flips;
    longint unsigned aborts;
    flip_limits_start(16 * FlipLimit);
    set_memory_latency(SlowMemory);
    u_host.device_data_pct = 0;
    u_host.modified_pct = 100;
    flip_counters(flips, aborts);
    rounds = 0;
    with_data = 0;
    filler_page = 440;
    least_full = ManagerReads;
    for (int offset = 0; offset < 20; offset++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] addr;
      logic [AddrWidth-1:0] fillers[$];
      line_addr_t line_addr;
      line_t old_line;
      bit data_seen;
      int unsigned owns;
      int unsigned manager;
      int unsigned bank;
      longint unsigned released;
      longint unsigned give_up;
      page = class_addr(CLASS_DEV_BIAS, 64 * (400 + rounds));
      addr = page_line(page, 20);
      line_addr = addr >> LineOffsetWidth;
      bank = bank_of(line_addr, BankBits);
      manager = manager_of(line_addr);
      flip_stage = $sformatf("queued fill at offset %0d", offset);

      // fillers in the other banks of the ADD's manager, so the ADD's own bank stays idle and
      // its lookup answers within a few cycles of its acceptance
      while (fillers.size() < FillerReads) begin
        logic [AddrWidth-1:0] filler;
        filler = class_addr(CLASS_DEV_BIAS, 64 * filler_page);
        send(1 % Ports, make_read(page_line(filler, 0)));
        for (int i = 1; i < LinesPerPage && fillers.size() < FillerReads; i++) begin
          int unsigned other;
          other = bank_of(page_line(filler, i) >> LineOffsetWidth, BankBits);
          if (other / 4 == manager && other != bank) fillers.push_back(page_line(filler, i));
        end
        filler_page++;
      end

      // the page's table word is cached, so the ADD's lookup answers at once
      send(0, make_read(page_line(page, 21)));
      drain();
      old_line = model.read(line_addr);

      // the manager's read channel is held until the ADD's lookup has answered, so the ADD's
      // device read finds all 48 reads of its manager in flight
      fill_watch_manager = manager;
      fill_watch_line = line_addr;
      fill_read_at = '1;
      fill_hold_on = 1'b0;
      fill_watch_on = 1'b1;
      hold_reads(manager, 1'b1);
      foreach (fillers[i]) send(1 + i % (Ports - 1), make_read(fillers[i]));
      give_up = cycle + 2000;
      while (reads_in_flight_of(manager) < ManagerReads && cycle < give_up) @(posedge clk);
      wait_cycles(8);
      fill_hold_least = ManagerReads + 1;
      fill_hold_most = 0;
      fill_hold_on = 1'b1;
      accept_cycle[0] = 0;
      send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1));
      u_host.snoop(line_addr, SNP_INV, offset);
      while (accept_cycle[0] == 0 && cycle < give_up) @(posedge clk);
      wait_cycles(HoldAfterAccept);
      fill_hold_on = 1'b0;
      hold_reads(manager, 1'b0);
      released = cycle;
      drain();
      wait_snoops();
      fill_watch_on = 1'b0;
      rounds++;

      expect_counters(flips + rounds, aborts, flip_stage);
      data_seen = u_host.snoop_data_seen.exists(line_addr) && u_host.snoop_data_seen[line_addr];
      owns = host_ops(addr, HREQ_RD_OWN);
      if (fill_hold_least < least_full) least_full = fill_hold_least;
      $display("offset %0d: snoop answered %s data after %0d cycles, %0d RD_OWN, %0d to %0d reads of manager %0d in flight from 8 cycles before the ADD to %0d cycles after its acceptance, %0d others at the ADD's device read %0d cycles after the release",
               offset, data_seen ? "with" : "without", snoop_time(addr), owns, fill_hold_least, fill_hold_most,
               manager, HoldAfterAccept, fill_read_others, fill_read_at == '1 ? 0 : fill_read_at - released);
      check(fill_hold_least == ManagerReads,
            $sformatf("offset %0d: only %0d reads of manager %0d in flight while the ADD's read waited, the case needs %0d",
                      offset, fill_hold_least, manager, ManagerReads));
      check(fill_hold_most <= ManagerReads,
            $sformatf("offset %0d: %0d reads of manager %0d in flight", offset, fill_hold_most, manager));
      check(fill_read_at == '1 || fill_read_at > released,
            $sformatf("offset %0d: the ADD's device read was presented at cycle %0d while the channel was held",
                      offset, fill_read_at));
      if (data_seen) begin
        with_data++;
        check(u_host.snoop_data[line_addr] === model.read(line_addr),
              $sformatf("offset %0d: snoop data differs from the line after the ADD", offset));
        check(owns == 0, $sformatf("offset %0d: the ADD filled from device memory before the snoop and still asked the host",
                                   offset));
      end else begin
        check(device_store.read(line_addr) === old_line,
              $sformatf("offset %0d: device memory changed under a snoop answered without data", offset));
        check(owns == 1, $sformatf("offset %0d: snoop answered without data but the ADD sent %0d RD_OWN, so its queued device read went ahead",
                                   offset, owns));
      end
      check(!table_bit(page), $sformatf("offset %0d: page still device bias after its snoop", offset));
    end
    $display("%0d of %0d snoops answered with the ADD's data, at least %0d reads of the ADD's manager in flight while its read waited",
             with_data, rounds, least_full);
    check(with_data != 0 && with_data != rounds, "the sweep did not reach both sides of the bias answer");
    set_memory_latency(32);
    read_back();
    flip_test_end();
    minimum_checks = 100;
  endtask

  // range registers written ahead, so only the command write is timed
  task automatic range_arm(logic [AddrWidth-1:0] first, logic [AddrWidth-1:0] last);
    apb_write(RegRangeStartLo, first[31:0] & 32'hFFFF_FFC0);
    apb_write(RegRangeStartHi, 32'(first[47:32]));
    apb_write(RegRangeEndLo, last[31:0] & 32'hFFFF_FFC0);
    apb_write(RegRangeEndHi, 32'(last[47:32]));
  endtask

  // a range invalidate of an M line of the page in each cycle of a window after the last grant
  task automatic test_flip_range_grant_steps();
    // The range walk passes the sets in order, so line 4 of every page is kept in one set
    // (pages 64 apart) and only the command's cycle moves the walk against the flip's hold.
    // The window brackets the hold reaching the banks, and both outcomes must be seen in it.
    localparam int Earliest = 24;
    localparam int Latest = 71;
    localparam int Window = Latest - Earliest + 1;
    int round;
    int lead;
    bit calibrated;
    int outcome[int];
    int changes;
    flip_limits_start(32 * FlipLimit);
    round = 0;
    // the command's offset from the grant is its start delay less a constant, measured each round
    lead = 0;
    calibrated = 1'b0;
    while (outcome.size() < Window && round < Window + 15) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] late;
      logic [AddrWidth-1:0] lost;
      logic [31:0] status;
      longint unsigned go_cycle;
      longint unsigned base;
      int offset;
      int want;
      int delay;
      bit aborted;
      bit written_back;
      want = Earliest;
      while (outcome.exists(want)) want++;
      page = class_addr(CLASS_HOST_BIAS, 64 * 64 * round);
      late = page_line(page, 63);
      lost = page_line(page, 4);
      if (round == 0) begin
        $display("range step line %h in set %0d", lost,
                 set_of(lost >> LineOffsetWidth, BankBits, SetBits));
      end
      u_host.device_data_pct = 0;
      hold_page(page, 63, 4);
      flip_arm(page);
      range_arm(lost, lost + 64);
      flip_stage = $sformatf("range step round %0d", round);
      u_host.hold_line[late >> LineOffsetWidth] = 1'b1;
      flip_fire(page, 1'b1);
      wait_request(late, HREQ_RD_OWN, 1, 2000);
      wait_cycles(u_host.latency + 8);
      writeback_at.delete(lost >> LineOffsetWidth);
      flip_last_grant = '1;
      base = cycle;
      go_cycle = 0;
      delay = calibrated ? want + lead : 16 + Earliest;
      if (delay < 0) delay = 0;
      fork
        begin
          wait_cycles(16);
          u_host.hold_line.delete(late >> LineOffsetWidth);
        end
        begin
          wait_cycles(delay);
          apb_write(RegRangeCmd, 32'h3);
          go_cycle = cycle;
        end
      join
      while (flip_last_grant == '1 && cycle < base + 4000) @(posedge clk);
      check(flip_last_grant != '1, $sformatf("%s: last grant not seen", flip_stage));
      offset = int'(go_cycle) - int'(flip_last_grant);
      lead = delay - offset;
      calibrated = 1'b1;
      flip_expect.may_abort = 1'b1;
      flip_finish(flip_stage, status);
      do apb_read(RegRangeStatus, status); while (status[0]);
      apb_write(RegIrqStatus, 32'h6);
      apb_read(RegFlipStatus, status);
      aborted = status[3];
      written_back = writeback_at.exists(lost >> LineOffsetWidth);
      $display("range command %0d cycles after the last grant: %s, line %s written back", offset,
               aborted ? "ABORTED" : "DONE", written_back ? "" : "not");
      if (offset >= Earliest && offset <= Latest && !outcome.exists(offset)) outcome[offset] = aborted;

      // either outcome the specification allows
      check(table_bit(page) == !aborted, $sformatf("%s: table bit %0d after status %b", flip_stage,
                                                   table_bit(page), status[3:0]));
      if (aborted) begin
        check(written_back, $sformatf("offset %0d: flip aborted but the range invalidate left line %h",
                                      offset, lost));
        check(int'(u_host.state_of(lost >> LineOffsetWidth)) == 0,
              $sformatf("offset %0d: host records line %h as held after the abort", offset, lost));
      end else begin
        check(!written_back, $sformatf("offset %0d: flip completed after the range invalidate wrote back line %h",
                                       offset, lost));
        check(lines_held_by_device(page) == LinesPerPage,
              $sformatf("offset %0d: host records %0d of the page's lines as held after the flip", offset,
                        lines_held_by_device(page)));
      end
      drain();
      round++;
    end
    check(outcome.size() == Window,
          $sformatf("only %0d of the %0d cycles of the window placed in %0d rounds", outcome.size(), Window, round));

    // abort early in the window, completion late, one change between
    changes = 0;
    for (int o = Earliest + 1; o <= Latest; o++) begin
      if (outcome.exists(o) && outcome.exists(o - 1) && outcome[o] != outcome[o - 1]) begin
        changes++;
        $display("range outcome changes between %0d and %0d cycles after the last grant", o - 1, o);
      end
    end
    check(outcome.exists(Earliest) && outcome[Earliest] == 1,
          $sformatf("range command %0d cycles after the last grant did not abort the flip", Earliest));
    check(outcome.exists(Latest) && outcome[Latest] == 0,
          $sformatf("range command %0d cycles after the last grant did not let the flip complete", Latest));
    check(changes == 1, $sformatf("outcome changed %0d times over the window", changes));
    read_back();
    flip_test_end();
    minimum_checks = 4 * Window;
  endtask

  // snoops to absent lines of 128 device-bias pages with cached table words, 64 outstanding
  task automatic test_flip_snoop_record_full();
    localparam int unsigned Pages = 2 * RecordPages;
    logic [AddrWidth-1:0] first_page;
    longint unsigned flips;
    longint unsigned aborts;
    flip_limits_start(16 * FlipLimit);
    first_page = class_addr(CLASS_DEV_BIAS, 64 * 1024);
    // one line of the first page of each table word makes both words cached
    send(0, make_read(page_line(first_page, 0)));
    send(0, make_read(page_line(first_page + 48'(4096 * 64), 0)));
    drain();
    flip_counters(flips, aborts);
    u_host.snoop_window = 64;
    record_places = 0;
    record_most = 0;
    record_full_cycles = 0;
    ready_low_full = 0;
    snoops_taken_watched = 0;
    last_table_done = 0;
    flip_stage = "snoops to 128 pages";
    record_watch_on = 1'b1;
    for (int p = 0; p < Pages; p++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(first_page + 48'(4096 * p), 5 + p % 32);
      quiet_line[addr >> LineOffsetWidth] = 1'b1;
      u_host.snoop(addr >> LineOffsetWidth, SNP_INV, 0);
    end
    wait_snoops();
    flip_stage = "walks";
    while (table_writes_done < Pages && cycle < flip_deadline) @(posedge clk);
    record_watch_on = 1'b0;
    u_host.snoop_window = 60;
    $display("%0d snoops taken, at most %0d pages recorded, record full for %0d cycles, host_snp_ready low in %0d of them",
             snoops_taken_watched, record_most, record_full_cycles, ready_low_full);
    check(record_most == RecordPages, $sformatf("the record held at most %0d pages", record_most));
    check(ready_low_full != 0, "host_snp_ready never low while the record was full");
    for (int p = 0; p < Pages; p++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(first_page + 48'(4096 * p), 5 + p % 32);
      check(u_host.snoop_data_seen.exists(addr >> LineOffsetWidth) && !u_host.snoop_data_seen[addr >> LineOffsetWidth],
            $sformatf("snoop of absent device-bias line %h not answered RSP_I without data", addr));
    end
    expect_counters(flips + Pages, aborts, "snoop-started flips of 128 pages");
    for (int p = 0; p < Pages; p++) begin
      check(!table_bit(first_page + 48'(4096 * p)), $sformatf("page %0d still device bias", p));
    end
    read_back();
    flip_test_end();
    minimum_checks = 3 * Pages;
  endtask

  // 63 snoop-started flips, then a snoop and a command flip to device bias of the last page
  task automatic test_flip_command_behind_record();
    localparam int unsigned Pages = RecordPages;
    logic [AddrWidth-1:0] first_page;
    logic [AddrWidth-1:0] last_page;
    logic [AddrWidth-1:0] last_addr;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned snooped;
    longint unsigned go_cycle;
    longint unsigned done_cycle;
    flip_limits_start(16 * FlipLimit);
    first_page = class_addr(CLASS_DEV_BIAS, 64 * 1200);
    last_page = first_page + 48'(4096 * (Pages - 1));
    last_addr = page_line(last_page, 9);
    send(0, make_read(page_line(first_page, 0)));
    send(0, make_read(page_line(last_page, 0)));
    drain();
    flip_counters(flips, aborts);
    u_host.snoop_window = 64;
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 0;
    u_host.device_data_pct = 0;
    flip_stage = "snoops to 64 pages";
    end_watch_page = last_page;
    end_watch_cycle = '1;
    for (int p = 0; p < Pages; p++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(first_page + 48'(4096 * p), 9);
      quiet_line[addr >> LineOffsetWidth] = 1'b1;
      u_host.snoop(addr >> LineOffsetWidth, SNP_INV, 0);
    end
    while (!snoop_transfer_at.exists(last_addr >> LineOffsetWidth) && cycle < flip_deadline) @(posedge clk);
    snooped = snoop_transfer_at[last_addr >> LineOffsetWidth];

    flip_stage = "command flip of the last page";
    flip_arm(last_page);
    apb_write(RegFlipCmd, 32'h3);
    go_cycle = cycle;
    reset_answer_time();
    flip_poll(RecordBound + FlipLimit, status);
    done_cycle = cycle;
    u_host.snoop_window = 60;
    check(status[3:0] == 4'b0010, $sformatf("command flip behind 63 recorded flips: status %b", status[3:0]));
    check(end_watch_cycle != '1 && end_watch_cycle != 0, "no table write ended the recorded flip of the last page");
    $display("recorded flip of the last page ended %0d cycles after its snoop, command flip %0d cycles after that (%0d after GO), stated %0d and %0d",
             end_watch_cycle - snooped, done_cycle - end_watch_cycle, done_cycle - go_cycle, RecordBound,
             flip_time_limit());
    check(end_watch_cycle - snooped <= RecordBound,
          $sformatf("recorded flip ended %0d cycles after its snoop, stated %0d", end_watch_cycle - snooped,
                    RecordBound));
    check(done_cycle - end_watch_cycle <= flip_time_limit() + FlipPollSlack,
          $sformatf("command flip ended %0d cycles after the recorded flip of its page, stated %0d",
                    done_cycle - end_watch_cycle, flip_time_limit()));
    wait_snoops();
    expect_counters(flips + Pages + 1, aborts, "recorded flips and the command flip");
    check(table_bit(last_page), "last page not device bias after the command flip");
    check(lines_held_by_device(last_page) == LinesPerPage,
          $sformatf("host records %0d lines of the last page as held", lines_held_by_device(last_page)));
    for (int p = 0; p < Pages - 1; p++) check(!table_bit(first_page + 48'(4096 * p)), $sformatf("page %0d still device bias", p));
    read_back();
    flip_test_end();
    minimum_checks = 3 * Pages;
  endtask

  // a READ whose table word is not cached, under streaming misses on manager 0 and 64
  // snoops outstanding to host-bias lines whose table words are not cached
  localparam int unsigned StreamFirstWord = 1024;
  localparam int unsigned StreamWords = 3072;
  bit table_stream_on;
  int unsigned table_stream_next;

  initial begin
    forever begin
      @(posedge clk);
      if (table_stream_on && u_host.snoop_out.size() + u_host.snoop_list.size() < 64) begin
        int unsigned word;
        logic [AddrWidth-1:0] addr;
        // a new table line for every snoop, and a new word once every line was used
        word = StreamFirstWord + (8 * table_stream_next + table_stream_next / (StreamWords / 8)) % StreamWords;
        addr = page_line(word_page(word, table_stream_next % 64), table_stream_next % LinesPerPage);
        table_stream_next++;
        if (!u_host.snooping_line.exists(addr >> LineOffsetWidth)) u_host.snoop(addr >> LineOffsetWidth, SNP_SHARED, 0);
      end
    end
  end

  task automatic test_flip_miss_table_read();
    logic [AddrWidth-1:0] target;
    logic [AddrWidth-1:0] target_table;
    logic [AddrWidth-1:0] stream_page;
    longint unsigned accepted;
    longint unsigned presented;
    int unsigned passed;
    int unsigned reads_before;
    flip_limits_start(16 * FlipLimit);
    target = page_line(word_page(1000, 5), 3);
    target_table = (BiasBase + 48'(TableWordBytes * 1000)) & ~48'h3F;
    stream_page = class_addr(CLASS_DEV_BIAS, 64 * 1400);
    send(1 % Ports, make_read(page_line(stream_page, 0)));
    drain();
    u_host.snoop_window = 64;
    u_host.device_data_pct = 0;
    flip_stage = "stream";
    for (int i = 0; i < 3072; i++) send(1 + i % (Ports - 1), make_read(page_line(stream_page + 48'(4096 * (i / 64)), i % 64)));
    table_stream_next = 0;
    table_stream_on = 1'b1;
    while (u_host.snoop_out.size() < 64 && cycle < flip_deadline) @(posedge clk);
    wait_cycles(300);
    reads_before = table_read_list.size();
    send(0, make_read(target));
    while (first_accept_cycle[0] == 0 && cycle < flip_deadline) @(posedge clk);
    accepted = accept_cycle[0];
    while (!table_reads.exists(target_table) && cycle < accepted + 8 * TableReadRow) @(posedge clk);
    presented = table_reads.exists(target_table) ? table_reads[target_table] : '1;
    passed = 0;
    foreach (table_read_list[i]) begin
      if (table_read_list[i] > accepted + AcceptToLookup && table_read_list[i] < presented) passed++;
    end
    if (presented != '1) while (in_flight[0].size() != 0 && cycle < flip_deadline) @(posedge clk);
    table_stream_on = 1'b0;
    u_host.snoop_window = 60;
    $display("READ accepted at %0d, its table read presented %0d cycles later after %0d others (%0d after its lookup), %0d snoop table reads in all",
             accepted, presented - accepted, table_read_list.size() - reads_before, passed, table_read_list.size());
    check(presented != '1, "the READ's table read was never presented");
    check(passed <= MissReadsPassed, $sformatf("%0d snoop table reads passed the READ's own, stated %0d", passed,
                                               MissReadsPassed));
    check(presented - accepted <= TableReadRow + AcceptToLookup,
          $sformatf("the READ's table read presented %0d cycles after the READ, stated %0d", presented - accepted,
                    TableReadRow));
    check(passed >= 8, $sformatf("only %0d snoop table reads passed the READ's own, so the case was not reached",
                                 passed));
    drain();
    wait_snoops();
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // A READ whose table word is not cached waits while snoop table reads pass it, until 64 have
  // passed. The READ's bank has no other traffic, so its lookup follows its acceptance closely.
  localparam int unsigned LookupAfterAccept = 12;
  localparam int unsigned PassedStreamReads = 3072;
  localparam int unsigned SnoopPileUp = 200;
  logic [AddrWidth-1:0] target_table_line;
  logic [7:0] target_table_id;
  longint unsigned target_table_return;

  function automatic bit is_snoop_table_line(logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    return is_table_line(addr) && (addr - BiasBase) / TableWordBytes >= StreamFirstWord;
  endfunction

  always @(negedge clk) begin
    if (rst_n && table_watch_on) begin
      if (axi_ar_valid[0] && axi_ar_ready[0] && axi_ar[0].id[7]
          && {axi_ar[0].addr[AddrWidth-1:LineOffsetWidth], 6'b0} == target_table_line) begin
        target_table_id = axi_ar[0].id;
        target_table_return = '1;
      end
      if (axi_r_valid[0] && axi_r_ready[0] && axi_r[0].id == target_table_id && target_table_return == '1) begin
        target_table_return = cycle + 1;
      end
    end
  end

  task automatic test_flip_table_read_passed();
    logic [AddrWidth-1:0] target;
    logic [AddrWidth-1:0] stream[$];
    int unsigned target_bank;
    int unsigned stream_page;
    longint unsigned accepted;
    longint unsigned presented;
    longint unsigned completed;
    int unsigned passed;
    int unsigned passed_all;
    int unsigned snoops_open;
    int unsigned reads_at_hold;
    int unsigned reads_before;
    flip_limits_start(16 * FlipLimit);
    set_memory_latency(SlowMemory);
    target = page_line(word_page(1001, 7), 3);
    target_bank = bank_of(target >> LineOffsetWidth, BankBits);
    target_table_line = (BiasBase + 48'(TableWordBytes * 1001)) & ~48'h3F;
    target_table_id = '1;
    target_table_return = 0;

    // misses on manager 0 outside the READ's bank, with their table words cached first
    stream_page = 1400;
    while (stream.size() < PassedStreamReads) begin
      logic [AddrWidth-1:0] page;
      page = class_addr(CLASS_DEV_BIAS, 64 * stream_page);
      send(1 % Ports, make_read(page_line(page, 0)));
      for (int i = 1; i < LinesPerPage; i++) begin
        int unsigned bank;
        bank = bank_of(page_line(page, i) >> LineOffsetWidth, BankBits);
        if (bank / 4 == 0 && bank != target_bank) stream.push_back(page_line(page, i));
      end
      stream_page++;
    end
    drain();

    u_host.snoop_window = 64;
    u_host.device_data_pct = 0;
    flip_stage = "stream";
    foreach (stream[i]) send(1 + i % (Ports - 1), make_read(stream[i]));
    table_stream_next = 0;
    table_stream_on = 1'b1;
    while (u_host.snoop_out.size() < 64 && cycle < flip_deadline) @(posedge clk);
    wait_cycles(300);

    // manager 0 is held full while the snoops' checks queue their table reads, and the READ's
    // own lookup comes just before the release, so the hold adds at most a few cycles to its wait
    flip_stage = "snoop table reads piling up";
    reads_at_hold = table_read_list.size();
    hold_reads(0, 1'b1);
    while (reads_in_flight_of(0) < ManagerReads && cycle < flip_deadline) @(posedge clk);
    wait_cycles(SnoopPileUp);
    snoops_open = u_host.snoop_out.size();
    reads_before = table_read_list.size();

    flip_stage = "READ behind snoop table reads";
    accept_cycle[0] = 0;
    send(0, make_read(target));
    while (accept_cycle[0] == 0 && cycle < flip_deadline) @(posedge clk);
    accepted = accept_cycle[0];
    while (cycle < accepted + LookupAfterAccept) @(posedge clk);
    hold_reads(0, 1'b0);
    while (!table_reads.exists(target_table_line) && cycle < accepted + 8 * TableReadRow) @(posedge clk);
    presented = table_reads.exists(target_table_line) ? table_reads[target_table_line] : '1;
    passed = 0;
    passed_all = 0;
    foreach (table_read_list[i]) begin
      if (table_read_list[i] > accepted && table_read_list[i] < presented
          && is_snoop_table_line(table_read_addr[i])) begin
        passed_all++;
        if (table_read_list[i] > accepted + LookupAfterAccept) passed++;
      end
    end
    while (target_table_return == '1 && cycle < accepted + 8 * TableReadRow) @(posedge clk);
    while (in_flight[0].size() != 0 && cycle < flip_deadline) @(posedge clk);
    completed = cycle;
    table_stream_on = 1'b0;
    u_host.snoop_window = 60;

    $display("%0d snoops outstanding and %0d table reads presented while manager 0 was held",
             snoops_open, reads_before - reads_at_hold);
    $display("READ accepted at %0d, its table read presented %0d cycles later after %0d snoop table reads (%0d of them more than %0d cycles after the READ), returned after %0d cycles, READ completed after %0d cycles",
             accepted, presented - accepted, passed_all, passed, LookupAfterAccept,
             target_table_return - accepted, completed - accepted);
    check(presented != '1, "the READ's table read was never presented");
    check(passed_all >= MissReadsPassed,
          $sformatf("only %0d snoop table reads passed the READ's own, so the case of %0d was not reached", passed_all,
                    MissReadsPassed));
    check(passed <= MissReadsPassed, $sformatf("%0d snoop table reads passed the READ's own after its lookup, stated %0d",
                                               passed, MissReadsPassed));
    check(target_table_return != 0 && target_table_return != '1
          && target_table_return - accepted <= TableReadRow + LookupAfterAccept,
          $sformatf("the READ's table read returned %0d cycles after the READ was accepted, stated %0d from its lookup",
                    target_table_return - accepted, TableReadRow));
    drain();
    wait_snoops();
    set_memory_latency(32);
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // a port holds its response channel not ready while the fill of a host memory line answers
  // the reads the MSHR recorded for it, and a snoop of the line waits for that fill
  localparam int unsigned LaneHits = 32;

  task automatic test_flip_fill_lane_wait();
    logic [AddrWidth-1:0] target;
    logic [AddrWidth-1:0] hits[$];
    line_addr_t line_addr;
    int unsigned bank;
    int unsigned held_port;
    int unsigned other_port;
    int unsigned index;
    longint unsigned released;
    longint unsigned answered;
    flip_limits_start(8 * FlipLimit);
    held_port = 1 % Ports;
    other_port = 2 % Ports;
    target = class_addr(CLASS_HOST, 64 * 900 + 5);
    line_addr = target >> LineOffsetWidth;
    bank = bank_of(line_addr, BankBits);

    // hits in the target's bank
    index = 0;
    while (hits.size() < LaneHits) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(CLASS_DEV_BIAS, 64 * 1700 + index);
      if (bank_of(addr >> LineOffsetWidth, BankBits) == bank) hits.push_back(addr);
      index++;
    end
    foreach (hits[i]) send(0, make_read(hits[i]));
    drain();

    flip_stage = "reads recorded in the MSHR";
    u_host.exclusive_pct = 0;
    u_host.hold_line[line_addr] = 1'b1;
    send(held_port, make_read(target));
    send(other_port, make_read(target));
    wait_request(target, HREQ_RD_SHARED, 1, 2000);
    wait_cycles(16);

    flip_stage = "held response channel";
    rsp_ready_pct[held_port] = 0;
    foreach (hits[i]) send(held_port, make_read(hits[i]));
    wait_cycles(200);
    u_host.snoop_on_grant[line_addr] = SNP_INV;
    u_host.snoop_on_grant_delay = 4;
    u_host.hold_line.delete(line_addr);
    released = cycle;
    while (u_host.snoop_cycles.exists(line_addr) == 0 && cycle < released + FlipSnoopBound + 400) @(posedge clk);
    answered = cycle;
    rsp_ready_pct[held_port] = 100;
    wait_answer(target, 4 * FlipSnoopBound);
    u_host.snoop_on_grant_delay = 0;
    $display("response channel of port %0d held %0d cycles from the grant's release, snoop answered %0d cycles after its transfer",
             held_port, answered - released, snoop_time(target));
    check_snoop_time(target, FlipSnoopBound, "snoop held in an MSHR whose fill answers a held port");
    check(u_host.snoop_data_seen.exists(line_addr) && !u_host.snoop_data_seen[line_addr],
          "SNP_INV of a line granted shared not answered RSP_I without data");
    drain();
    read_back();
    flip_test_end();
    minimum_checks = 2 * LaneHits;
  endtask

  // the record of snoop-started pages fills while the host keeps sending snoops of three kinds,
  // and then a host holds a grant of a command flip until its next snoop is taken
  localparam int unsigned FullPages = RecordPages + 16;

  bit places_watch_on;
  int unsigned snoop_kind[line_addr_t];
  int unsigned new_page_taken;
  int unsigned new_page_answered;
  int unsigned host_bias_open;
  longint unsigned places_low_cycles;
  longint unsigned places_low_full;
  longint unsigned places_taken_full;

  always @(negedge clk) begin
    if (rst_n && places_watch_on) begin
      int held_most;
      int held_least;
      // every place that may be held, and those that surely are
      held_most = int'(new_page_taken) - int'(table_writes_done) + int'(host_bias_open);
      held_least = int'(new_page_answered) - int'(table_writes_done);
      if (!host_snp_ready) begin
        places_low_cycles++;
        if (held_least >= int'(RecordPages)) places_low_full++;
        check(held_most >= int'(RecordPages) || cycle - last_table_done <= ReadyFreeSlack,
              $sformatf("host_snp_ready low at cycle %0d with at most %0d places held", cycle, held_most));
      end
      if (host_snp_valid && host_snp_ready) begin
        int unsigned kind;
        kind = snoop_kind.exists(host_snp.line_addr) ? snoop_kind[host_snp.line_addr] : 0;
        if (held_least >= int'(RecordPages)) places_taken_full++;
        check(held_least < int'(RecordPages) || cycle - last_table_done <= ReadyFreeSlack,
              $sformatf("snoop of line %h taken at cycle %0d with at least %0d places held",
                        {host_snp.line_addr, 6'b0}, cycle, held_least));
        if (kind == 2) new_page_taken++;
        if (kind == 1) host_bias_open++;
      end
      if (host_snp_rsp_valid && host_snp_rsp_ready && u_host.snoop_out.exists(host_snp_rsp.id)) begin
        line_addr_t line_addr;
        line_addr = u_host.snoop_out[host_snp_rsp.id].line_addr;
        if (snoop_kind.exists(line_addr) && snoop_kind[line_addr] == 2) new_page_answered++;
        if (snoop_kind.exists(line_addr) && snoop_kind[line_addr] == 1) host_bias_open--;
      end
    end
  end

  task automatic test_flip_pending_pages_full();
    logic [AddrWidth-1:0] first_page;
    logic [AddrWidth-1:0] host_bias_page;
    logic [AddrWidth-1:0] flip_page;
    logic [AddrWidth-1:0] held;
    logic [AddrWidth-1:0] last;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned first_sent;
    longint unsigned give_up;
    bit taken;
    flip_limits_start(16 * FlipLimit);
    first_page = class_addr(CLASS_DEV_BIAS, 64 * 2048);
    host_bias_page = class_addr(CLASS_HOST_BIAS, 64 * 40);
    // one line of each table word, so every bias check hits the bias cache
    send(0, make_read(page_line(first_page, 0)));
    send(0, make_read(page_line(first_page + 48'(4096 * 64), 0)));
    send(0, make_read(page_line(first_page + 48'(4096 * 128), 0)));
    send(0, make_read(page_line(host_bias_page, 0)));
    drain();
    flip_counters(flips, aborts);

    flip_stage = "snoops of three kinds";
    u_host.snoop_window = 64;
    snoop_kind.delete();
    new_page_taken = 0;
    new_page_answered = 0;
    host_bias_open = 0;
    places_low_cycles = 0;
    places_low_full = 0;
    places_taken_full = 0;
    table_writes_done = 0;
    last_table_done = 0;
    places_watch_on = 1'b1;
    for (int p = 0; p < FullPages; p++) begin
      line_addr_t line_addr;
      line_addr = page_line(first_page + 48'(4096 * p), 9 + p % 32) >> LineOffsetWidth;
      snoop_kind[line_addr] = 2;
      quiet_line[line_addr] = 1'b1;
      u_host.snoop(line_addr, SNP_INV, 0);
      if (p % 2 == 0 && p / 2 + 1 < LinesPerPage) begin
        line_addr = page_line(host_bias_page, p / 2 + 1) >> LineOffsetWidth;
        snoop_kind[line_addr] = 1;
        u_host.snoop(line_addr, SNP_SHARED, 0);
      end
      if (p % 4 == 1) u_host.snoop(class_addr(CLASS_HOST, 64 * 3000 + p) >> LineOffsetWidth, SNP_INV, 0);
    end
    wait_snoops();
    while (table_writes_done < FullPages && cycle < flip_deadline) @(posedge clk);
    places_watch_on = 1'b0;
    $display("%0d new pages snooped, host_snp_ready low in %0d cycles, %0d of them with every place surely held, %0d snoops taken with every place held, %0d flips ended",
             new_page_taken, places_low_cycles, places_low_full, places_taken_full, table_writes_done);
    check(places_low_full != 0, "host_snp_ready never low with every place of the record held");
    expect_counters(flips + FullPages, aborts, "snoop-started flips of the new pages");

    // A command flip to device bias waits for a grant that the host sends only once its next
    // snoop is taken. The walks of a full record need nothing from the host, so that snoop must
    // be taken within the bound for a recorded flip.
    flip_stage = "grant held for a snoop behind a full record";
    flip_page = class_addr(CLASS_HOST_BIAS, 64 * 60);
    held = page_line(flip_page, 17);
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 0;
    u_host.hold_line[held >> LineOffsetWidth] = 1'b1;
    flip_counters(flips, aborts);
    flip_arm(flip_page);
    flip_fire(flip_page, 1'b1);
    wait_request(held, HREQ_RD_OWN, 1, 4000);
    wait_cycles(u_host.latency + 16);
    first_sent = cycle;
    for (int p = 0; p < RecordPages; p++) begin
      line_addr_t line_addr;
      line_addr = page_line(first_page + 48'(4096 * (FullPages + p)), 9 + p % 32) >> LineOffsetWidth;
      quiet_line[line_addr] = 1'b1;
      u_host.snoop(line_addr, SNP_INV, 0);
    end
    last = class_addr(CLASS_HOST, 64 * 3200);
    u_host.snoop(last >> LineOffsetWidth, SNP_INV, 0);
    give_up = first_sent + RecordBound;
    while (!snoop_transfer_at.exists(last >> LineOffsetWidth) && cycle < give_up) @(posedge clk);
    taken = snoop_transfer_at.exists(last >> LineOffsetWidth);
    $display("snoop behind %0d snoops to new pages %s %0d cycles after the first of them",
             RecordPages, taken ? "taken" : "still not taken", cycle - first_sent);
    check(taken, $sformatf("snoop not taken %0d cycles after 64 snoops to new pages while a command flip waits for a grant held for it",
                           cycle - first_sent));
    u_host.hold_line.delete(held >> LineOffsetWidth);
    flip_poll(RecordBound + FlipLimit, status);
    check(status[3:0] == 4'b0010, $sformatf("command flip after the held grant: status %b", status[3:0]));
    wait_snoops();
    expect_counters(flips + RecordPages + 1, aborts, "command flip and the 64 snoop-started flips");
    read_back();
    flip_test_end();
    minimum_checks = 3 * FullPages;
  endtask

  // SNP_SHARED to the last acquired line, in M or in E, in each cycle from its
  // grant on, so snoops are checked one cycle before the commit, in its cycle and one after
  task automatic test_flip_commit_shared();
    flip_limits_start(64 * FlipLimit);
    u_host.device_data_pct = 100;
    for (int dirty = 1; dirty >= 0; dirty--) begin
      int outcome[int];
      int changes;
      int last_offset;
      int done_run;
      done_run = 0;
      last_offset = 0;
      // the sweep stops once four offsets in a row have completed the flip
      for (int offset = 0; offset <= 40 && done_run < 4; offset++) begin
        logic [AddrWidth-1:0] page;
        logic [AddrWidth-1:0] late;
        line_addr_t line_addr;
        logic [31:0] status;
        longint unsigned flips;
        longint unsigned aborts;
        bit data_seen;
        page = class_addr(CLASS_HOST_BIAS, 64 * (500 + 48 * dirty + offset));
        late = page_line(page, 63);
        line_addr = late >> LineOffsetWidth;
        u_host.modified_pct = 100;
        hold_page(page, 63, 2);
        flip_counters(flips, aborts);
        flip_arm(page);
        flip_stage = $sformatf("SNP_SHARED to an %s line at offset %0d", dirty ? "M" : "E", offset);
        quiet_line[line_addr] = 1'b1;
        u_host.modified_pct = dirty ? 100 : 0;
        u_host.hold_line[line_addr] = 1'b1;
        flip_fire(page, 1'b1);
        wait_request(late, HREQ_RD_OWN, 1, 2000);
        u_host.snoop_on_grant[line_addr] = SNP_SHARED;
        u_host.snoop_on_grant_delay = offset;
        u_host.hold_line.delete(line_addr);
        flip_finish(flip_stage, status);
        wait_snoops();
        data_seen = u_host.snoop_data_seen.exists(line_addr) && u_host.snoop_data_seen[line_addr];
        outcome[offset] = status[3];
        last_offset = offset;
        done_run = status[3] ? 0 : done_run + 1;
        if (status[3]) begin
          // checked before the commit: a host-bias SNP_SHARED leaves the line shared
          check(int'(u_host.state_of(line_addr)) == 1,
                $sformatf("%s: flip aborted but the line was not left shared", flip_stage));
          check(data_seen == dirty, $sformatf("%s: RSP_S %s data", flip_stage, data_seen ? "with" : "without"));
          expect_counters(flips + 1, aborts + 1, flip_stage);
        end else begin
          check(int'(u_host.state_of(line_addr)) == 0,
                $sformatf("%s: flip completed but the line was answered RSP_S", flip_stage));
          check(data_seen == dirty, $sformatf("%s: RSP_I %s data from %s", flip_stage, data_seen ? "with" : "without",
                                              dirty ? "DD" : "DC"));
          expect_counters(flips + 2, aborts, flip_stage);
        end
        check(!table_bit(page), $sformatf("%s: page device bias after the snoop", flip_stage));
        quiet_line.delete(line_addr);
        u_host.snoop_on_grant_delay = 0;
        $display("%s: %s, answered %s data after %0d cycles", flip_stage, status[3] ? "ABORTED" : "DONE",
                 data_seen ? "with" : "without", snoop_time(late));
      end
      changes = 0;
      for (int offset = 1; offset <= last_offset; offset++) begin
        if (outcome[offset] != outcome[offset - 1]) begin
          changes++;
          check(outcome[offset - 1] == 1, $sformatf("%s line: snoop at %0d completed the flip and at %0d aborted it",
                                                    dirty ? "M" : "E", offset - 1, offset));
        end
      end
      check(changes == 1, $sformatf("%s line: outcome changed %0d times over offsets 0 to %0d", dirty ? "M" : "E",
                                    changes, last_offset));
    end
    read_back();
    flip_test_end();
    minimum_checks = 200;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "flip_queued_fill_snoop") begin
      test_matched = 1'b1;
      test_flip_queued_fill_snoop();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_range_grant_steps") begin
      test_matched = 1'b1;
      test_flip_range_grant_steps();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_record_full") begin
      test_matched = 1'b1;
      test_flip_snoop_record_full();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_command_behind_record") begin
      test_matched = 1'b1;
      test_flip_command_behind_record();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_miss_table_read") begin
      test_matched = 1'b1;
      test_flip_miss_table_read();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_commit_shared") begin
      test_matched = 1'b1;
      test_flip_commit_shared();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_table_read_passed") begin
      test_matched = 1'b1;
      test_flip_table_read_passed();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_fill_lane_wait") begin
      test_matched = 1'b1;
      test_flip_fill_lane_wait();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_pending_pages_full") begin
      test_matched = 1'b1;
      test_flip_pending_pages_full();
      test_done = 1'b1;
    end
  end
