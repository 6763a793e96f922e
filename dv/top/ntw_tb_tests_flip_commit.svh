  // the flip to device bias of the interface specification, plus FlipAnswers host answers
`ifdef NTW_SMALL
  localparam int unsigned FlipAnswerTime = 7372;
`else
  localparam int unsigned FlipAnswerTime = 8356;
`endif
  localparam int unsigned FlipAnswers = 4;
  localparam int unsigned FlipPollSlack = 8;

  // expected flip outcomes and the port events they depend on
  flip_model flip_expect = new;
  bit flip_watch_on;
  longint unsigned flip_started;
  longint unsigned flip_last_grant;
  bit quiet_line[line_addr_t];
  longint unsigned write_accepted[line_addr_t];
  longint unsigned write_done[line_addr_t];
  line_addr_t write_line[int][logic [7:0]];
  longint unsigned snoop_answered_at[line_addr_t];
  longint unsigned request_cycle[logic [10:0]];
  longint unsigned longest_answer;

  // the host's answer times, which the stated flip time depends on
  always @(negedge clk) begin
    if (!rst_n) begin
      request_cycle.delete();
    end else begin
      if (host_req_valid && host_req_ready) request_cycle[11'(host_req.id)] = cycle;
      if (host_rsp_valid && host_rsp_ready && request_cycle.exists(11'(host_rsp.id))) begin
        if (cycle - request_cycle[11'(host_rsp.id)] > longest_answer) begin
          longest_answer = cycle - request_cycle[11'(host_rsp.id)];
        end
        request_cycle.delete(11'(host_rsp.id));
      end
    end
  end

  function automatic void reset_answer_time();
    longest_answer = 64'(u_host.latency);
  endfunction

  always @(negedge clk) begin
    if (rst_n && flip_watch_on) begin
      if (host_rsp_valid && host_rsp_ready && u_host.send_line.size() != 0) begin
        bit owned_before;
        owned_before = flip_expect.acquired_all;
        flip_expect.note_grant(u_host.send_line[0], host_rsp.op inside {HRSP_GRANT_E, HRSP_GRANT_M});
        if (!owned_before && flip_expect.acquired_all) flip_last_grant = cycle;
      end
      if (host_snp_valid && host_snp_ready && flip_expect.acquired_all) begin
        flip_expect.note_late_snoop(host_snp.line_addr);
      end
      if (host_snp_rsp_valid && host_snp_rsp_ready && u_host.snoop_out.exists(host_snp_rsp.id)) begin
        line_addr_t line_addr;
        line_addr = u_host.snoop_out[host_snp_rsp.id].line_addr;
        snoop_answered_at[line_addr] = cycle;
        flip_expect.note_loss(line_addr, $sformatf("the snoop of line %h answered at cycle %0d",
                                                   {line_addr, 6'b0}, cycle));
        if (quiet_line.exists(line_addr)) begin
          string why;
          why = snoop_answer_error(model, line_addr, host_snp_rsp.has_data, host_snp_rsp.data,
                                   host_snp_rsp.poison);
          check(why == "", why);
        end
      end
      for (int m = 0; m < Managers; m++) begin
        if (axi_aw_valid[m] && axi_aw_ready[m]) begin
          write_accepted[axi_aw[m].addr >> LineOffsetWidth] = cycle;
          write_line[m][8'(axi_aw[m].id)] = axi_aw[m].addr >> LineOffsetWidth;
        end
        if (axi_b_valid[m] && axi_b_ready[m] && write_line[m].exists(8'(axi_b[m].id))) begin
          write_done[write_line[m][8'(axi_b[m].id)]] = cycle;
          write_line[m].delete(8'(axi_b[m].id));
        end
      end
    end
  end

  // the stated time of a flip to device bias, from the longest host answer seen since it started
  function automatic longint unsigned flip_time_limit();
    longint unsigned answer;
    answer = longest_answer;
    if (64'(u_host.writeback_latency) > answer) answer = 64'(u_host.writeback_latency);
    return 64'(FlipAnswerTime) + FlipAnswers * answer;
  endfunction

  function automatic logic [AddrWidth-1:0] page_of(logic [AddrWidth-1:0] addr);
    /*verilator no_inline_task*/
    return {addr[AddrWidth-1:PageOffsetWidth], 12'b0};
  endfunction

  task automatic flip_commit_start(int unsigned limit);
    flip_test_start(limit);
    flip_expect = new;
    flip_watch_on = 1'b1;
    quiet_line.delete();
    write_accepted.delete();
    write_done.delete();
    write_line.delete();
    snoop_answered_at.delete();
    host_log.delete();
    host_log_on = 1'b1;
  endtask

  task automatic flip_arm(logic [AddrWidth-1:0] page);
    apb_write(RegFlipPageLo, page[31:0] & 32'hFFFF_F000);
    apb_write(RegFlipPageHi, 32'(page[47:32]));
  endtask

  task automatic flip_fire(logic [AddrWidth-1:0] page, bit to_device);
    bit held[LinesPerPage];
    int unsigned open;
    flip_expect.set_bias(page >> PageOffsetWidth, table_bit(page));
    apb_write(RegFlipCmd, {30'b0, to_device, 1'b1});
    flip_started = cycle;
    reset_answer_time();
    for (int i = 0; i < LinesPerPage; i++) held[i] = int'(u_host.state_of(page_line(page, i) >> LineOffsetWidth)) == 2;
    open = 0;
    foreach (u_host.snoop_out[id]) if (u_host.snoop_out[id].line_addr >> 6 == page >> PageOffsetWidth) open++;
    flip_expect.start(page >> PageOffsetWidth, to_device, held, open);
    flip_last_grant = flip_expect.acquired_all ? cycle : '1;
  endtask

  // polls the flip to its end and checks the outcome against the model and the stated time
  task automatic flip_finish(string what, output logic [31:0] status);
    longint unsigned limit;
    longint unsigned took;
    bit timed;
    string why;
    timed = flip_expect.acquiring();
    limit = timed ? flip_time_limit() : 64'(FlipLimit);
    flip_poll(limit + 64, status);
    took = cycle - flip_started;
    why = flip_expect.finish(status);
    check(why == "", {what, ":", why});
    if (timed) begin
      check(took <= limit + FlipPollSlack,
            $sformatf("%s: flip to device bias ended after %0d cycles, stated time %0d", what, took, limit));
    end
    $display("%s: status %b after %0d cycles", what, status[3:0], took);
  endtask

  task automatic flip_counters(output longint unsigned flips, output longint unsigned aborts);
    read_counter(RegCntFlip, flips);
    read_counter(RegCntFlipAbort, aborts);
  endtask

  // waits until CNT_FLIP reaches a value, then checks both counters
  task automatic expect_counters(longint unsigned flips, longint unsigned aborts, string what);
    longint unsigned seen_flips;
    longint unsigned seen_aborts;
    longint unsigned give_up;
    give_up = cycle + FlipLimit;
    do flip_counters(seen_flips, seen_aborts); while (seen_flips < flips && cycle < give_up);
    wait_cycles(200);
    flip_counters(seen_flips, seen_aborts);
    check(seen_flips == flips && seen_aborts == aborts,
          $sformatf("%s: CNT_FLIP %0d and CNT_FLIP_ABORT %0d, expected %0d and %0d", what, seen_flips,
                    seen_aborts, flips, aborts));
  endtask

  // misses to host memory lines in the sets of a page's lines
  task automatic miss_page_sets(logic [AddrWidth-1:0] page, int unsigned lines, int unsigned first);
    for (int i = 0; i < lines; i++) begin
      line_addr_t line_addr;
      line_addr = page_line(page, (5 * i) % LinesPerPage) >> LineOffsetWidth;
      for (int j = 0; j < Ways + 2; j++) begin
        send((i + j) % Ports, make_read(set_addr(CLASS_HOST, bank_of(line_addr, BankBits),
                                                 set_of(line_addr, BankBits, SetBits), first + j)));
      end
    end
  endtask

  // a page whose lines are held by the device, written ones in M and the others in E
  task automatic hold_page(logic [AddrWidth-1:0] page, int unsigned skip_from, int unsigned dirty_every);
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 0;
    for (int i = 0; i < skip_from; i++) begin
      if (dirty_every != 0 && i % dirty_every == 0) begin
        send(i % Ports, make_write(page_line(page, i), random_line(), '1));
      end else begin
        send(i % Ports, make_read(page_line(page, i)));
      end
    end
    drain();
  endtask

  // a flip to device bias under a host that keeps a snoop to the page in flight aborts, and
  // the same flip under misses to the page's sets alone completes
  task automatic test_flip_abort_traffic();
    logic [AddrWidth-1:0] page;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned requests_before;
    flip_commit_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * 22);
    hold_page(page, 48, 3);
    flip_counters(flips, aborts);

    flip_stage = "flip under snoops";
    flip_arm(page);
    snoop_stream_page = page;
    snoop_stream_on = 1'b1;
    wait_cycles(100);
    flip_fire(page, 1'b1);
    flip_finish("flip under snoops", status);
    snoop_stream_on = 1'b0;
    check(status[3:0] == 4'b1010, $sformatf("flip under snoops: status %b, expected DONE and ABORTED",
                                            status[3:0]));
    wait_snoops();
    check(!table_bit(page), "table bit of the page changed by an aborted flip");
    expect_counters(flips + 1, aborts + 1, "aborted flip");

    flip_stage = "flip under misses";
    miss_page_sets(page, 16, 400);
    flip_fire(page, 1'b1);
    miss_page_sets(page, 16, 420);
    flip_finish("flip under misses", status);
    check(status[3:0] == 4'b0010, $sformatf("flip under misses: status %b, expected DONE", status[3:0]));
    drain();
    check(table_bit(page), "table bit of the page not device bias after the flip");
    check(lines_held_by_device(page) == LinesPerPage,
          $sformatf("host records %0d lines of the page as held by the device", lines_held_by_device(page)));
    expect_counters(flips + 2, aborts + 1, "completed flip");
    requests_before = u_host.requests_seen;
    for (int i = 0; i < 16; i++) send(i % Ports, make_atomic(OP_ADD, 1'b1, page_line(page, 4 * i), 64'(i + 1)));
    drain();
    check(u_host.requests_seen == requests_before, "an atomic to the device-bias page asked the host");
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // miss and snoop to one line of a device-bias page whose table word is not cached
  task automatic test_flip_miss_snoop_race();
    int unsigned rounds;
    int unsigned with_data;
    longint unsigned flips;
    longint unsigned aborts;
    flip_commit_start(8 * FlipLimit);
    flip_counters(flips, aborts);
    rounds = 0;
    with_data = 0;
    for (int offset = -3; offset <= 6; offset++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      line_t old_line;
      bit data_seen;
      int unsigned owns;
      // a new table line for every round keeps the bias cache cold
      set_table_word(1024 + 8 * rounds, 1'b1);
      page = word_page(1024 + 8 * rounds, 3 + rounds);
      addr = page_line(page, 9);
      line_addr = addr >> LineOffsetWidth;
      old_line = model.read(line_addr);
      flip_stage = $sformatf("race at offset %0d", offset);
      if (offset >= 0) begin
        send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1));
        u_host.snoop(line_addr, SNP_INV, offset);
      end else begin
        u_host.snoop(line_addr, SNP_INV, 0);
        wait_cycles(-offset);
        send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd1));
      end
      drain();
      wait_snoops();
      rounds++;
      expect_counters(flips + rounds, aborts, flip_stage);
      data_seen = u_host.snoop_data_seen.exists(line_addr) && u_host.snoop_data_seen[line_addr];
      owns = host_ops(addr, HREQ_RD_OWN);
      $display("offset %0d: snoop answered %s data after %0d cycles, %0d RD_OWN", offset,
               data_seen ? "with" : "without", snoop_time(addr), owns);
      if (data_seen) begin
        with_data++;
        check(u_host.snoop_data[line_addr] === model.read(line_addr),
              $sformatf("offset %0d: snoop data differs from the line after the ADD", offset));
        check(owns == 0, $sformatf("offset %0d: the ADD reached the line before the snoop and still asked the host",
                                   offset));
      end else begin
        check(device_store.read(line_addr) === old_line,
              $sformatf("offset %0d: device memory changed under a snoop answered without data", offset));
        check(owns == 1, $sformatf("offset %0d: snoop answered without data but the ADD sent %0d RD_OWN",
                                   offset, owns));
      end
      check(!table_bit(page), $sformatf("offset %0d: page still device bias after its snoop", offset));
    end
    $display("%0d of %0d snoops answered with the ADD's data", with_data, rounds);
    read_back();
    flip_test_end();
    minimum_checks = 80;
  endtask

  // a snoop that waits in an MSHR for a slow fill when the flip to device bias starts
  task automatic test_flip_snoop_in_mshr();
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] addr;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    flip_commit_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * 24);
    addr = page_line(page, 7);
    hold_page(page, LinesPerPage, 0);
    u_host.snoop(addr >> LineOffsetWidth, SNP_INV, 0);
    wait_snoops();
    flip_counters(flips, aborts);
    set_memory_latency(SlowMemory);
    u_host.device_data_pct = 0;
    u_host.modified_pct = 0;
    u_host.snoop_with_grant[addr >> LineOffsetWidth] = SNP_INV;
    flip_arm(page);
    quiet_line[addr >> LineOffsetWidth] = 1'b1;

    flip_stage = "snoop in the MSHR";
    send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd3));
    while (u_host.snoop_with_grant.exists(addr >> LineOffsetWidth)) @(posedge clk);
    wait_cycles(2);
    check(u_host.snoop_pending(addr >> LineOffsetWidth), "the snoop was answered before the flip started");
    flip_fire(page, 1'b1);
    flip_finish("flip with a snoop waiting in an MSHR", status);
    check(status[3:0] == 4'b1010, $sformatf("flip with a snoop in an MSHR: status %b, expected ABORTED",
                                            status[3:0]));
    drain();
    wait_snoops();
    check(!table_bit(page), "table bit changed by an aborted flip");
    expect_counters(flips + 1, aborts + 1, "flip with a snoop in an MSHR");
    set_memory_latency(32);
    read_back();
    flip_test_end();
    minimum_checks = 30;
  endtask

  // a range invalidate of a held line of the page, placed around the flip's last grant
  task automatic test_flip_range_commit();
    int unsigned done_count;
    int unsigned aborted_count;
    int unsigned round;
    flip_commit_start(16 * FlipLimit);
    done_count = 0;
    aborted_count = 0;
    round = 0;
    for (int offset = -800; offset <= 80; offset += 40) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] late;
      logic [AddrWidth-1:0] lost;
      logic [31:0] status;
      longint unsigned released;
      longint unsigned range_done;
      page = class_addr(CLASS_HOST_BIAS, 64 * (100 + round));
      late = page_line(page, 63);
      lost = page_line(page, 1);
      hold_page(page, 63, 4);
      flip_arm(page);
      flip_stage = $sformatf("range at offset %0d", offset);
      u_host.hold_line[late >> LineOffsetWidth] = 1'b1;
      flip_fire(page, 1'b1);
      wait_request(late, HREQ_RD_OWN, 1, 2000);
      range_done = '1;
      if (offset < 0) begin
        range_start(lost, lost + 64, 1'b1);
        released = cycle + 64'(-offset);
        while (cycle < released) begin
          apb_read(RegRangeStatus, status);
          if (!status[0] && range_done == '1) range_done = cycle;
        end
        u_host.hold_line.delete(late >> LineOffsetWidth);
        // the line was dropped before the last grant, so the flip must abort
        if (range_done != '1) flip_expect.note_loss(lost >> LineOffsetWidth, "a range invalidate that ended before the last grant");
        else flip_expect.may_abort = 1'b1;
      end else begin
        u_host.hold_line.delete(late >> LineOffsetWidth);
        wait_cycles(offset);
        range_start(lost, lost + 64, 1'b1);
        // the walk may drop the line before the commit, and the flip may then abort
        flip_expect.may_abort = 1'b1;
      end
      flip_finish(flip_stage, status);
      do apb_read(RegRangeStatus, status); while (status[0]);
      apb_write(RegIrqStatus, 32'h6);
      apb_read(RegFlipStatus, status);
      if (status[3]) aborted_count++;
      else done_count++;
      check(table_bit(page) == !status[3], $sformatf("%s: table bit %0d after status %b", flip_stage,
                                                     table_bit(page), status[3:0]));
      round++;
    end
    $display("%0d flips completed and %0d aborted", done_count, aborted_count);
    check(done_count != 0 && aborted_count != 0, "the sweep did not reach both outcomes");
    drain();
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // misses to the page's sets from the last grant on, so victims are chosen around the commit
  task automatic test_flip_commit_misses();
    int unsigned round;
    flip_commit_start(16 * FlipLimit);
    round = 0;
    for (int offset = 0; offset <= 40; offset += 4) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] late;
      logic [31:0] status;
      page = class_addr(CLASS_HOST_BIAS, 64 * (140 + round));
      late = page_line(page, 63);
      u_host.modified_pct = 100;
      hold_page(page, 63, 1);
      flip_arm(page);
      flip_stage = $sformatf("misses at offset %0d", offset);
      u_host.hold_line[late >> LineOffsetWidth] = 1'b1;
      flip_fire(page, 1'b1);
      wait_request(late, HREQ_RD_OWN, 1, 2000);
      u_host.hold_line.delete(late >> LineOffsetWidth);
      wait_cycles(offset);
      miss_page_sets(page, 32, 500 + 20 * round);
      flip_finish(flip_stage, status);
      check(status[3:0] == 4'b0010, $sformatf("%s: status %b, expected DONE", flip_stage, status[3:0]));
      drain();
      check(lines_held_by_device(page) == LinesPerPage,
            $sformatf("%s: %0d lines of the page released to the host", flip_stage,
                      LinesPerPage - lines_held_by_device(page)));
      check(table_bit(page), $sformatf("%s: table bit not device bias", flip_stage));
      flush_and_compare(page, page + 4096, flip_stage);
      round++;
    end
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // a snoop to a dirty device-bias line whose device write is queued behind AW or in flight
  task automatic test_flip_snoop_victim_write();
    flip_commit_start(8 * FlipLimit);
    for (int held = 1; held >= 0; held--) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] victim;
      line_addr_t line_addr;
      int unsigned manager;
      longint unsigned flips;
      longint unsigned aborts;
      page = class_addr(CLASS_DEV_BIAS, 64 * (60 + held));
      victim = page_line(page, 12);
      line_addr = victim >> LineOffsetWidth;
      manager = bank_of(line_addr, BankBits) / 4;
      send(0, make_write(victim, random_line(), '1));
      drain();
      flip_counters(flips, aborts);
      flip_stage = held ? "snoop to a victim behind AW" : "snoop to a victim in flight";
      quiet_line[line_addr] = 1'b1;
      write_done.delete(line_addr);
      if (held) begin
        case (manager)
          0: g_mem[0].u_mem.aw_ready_pct = 0;
`ifndef NTW_SMALL
          1: g_mem[1].u_mem.aw_ready_pct = 0;
          2: g_mem[2].u_mem.aw_ready_pct = 0;
          3: g_mem[3].u_mem.aw_ready_pct = 0;
`endif
          default: ;
        endcase
        // the stated bound assumes device memory answers, which a held AW does not
        u_host.bound_applies = 1'b0;
        snoop_timer_on = 1'b0;
      end else begin
        set_memory_latency(SlowMemory);
      end
      for (int j = 0; j < 2 * Ways; j++) begin
        send(j % Ports, make_read(set_addr(CLASS_DEV_BIAS, bank_of(line_addr, BankBits),
                                           set_of(line_addr, BankBits, SetBits), 900 + 40 * held + j)));
      end
      while (queued() != 0) @(posedge clk);
      wait_cycles(10);
      u_host.snoop(line_addr, SNP_INV, 0);
      wait_cycles(200);
      if (held) begin
        check(u_host.snoop_pending(line_addr), "snoop answered while the victim's write waits for AW");
        set_axi_ready(100);
      end
      wait_answer(victim, 4 * FlipSnoopBound);
      drain();
      check(write_done.exists(line_addr) && snoop_answered_at.exists(line_addr)
            && snoop_answered_at[line_addr] > write_done[line_addr],
            $sformatf("%s: snoop answered at %0d, before the B response of its line's write", flip_stage,
                      snoop_answered_at.exists(line_addr) ? snoop_answered_at[line_addr] : 0));
      expect_counters(flips + 1, aborts, flip_stage);
      u_host.bound_applies = 1'b1;
      snoop_timer_on = 1'b1;
      set_memory_latency(32);
    end
    read_back();
    flip_test_end();
    minimum_checks = 30;
  endtask

  // a snoop to the page from before the last grant to well after the commit
  task automatic test_flip_commit_snoop();
    int unsigned round;
    int unsigned done_count;
    int unsigned aborted_count;
    flip_commit_start(16 * FlipLimit);
    round = 0;
    done_count = 0;
    aborted_count = 0;
    u_host.device_data_pct = 100;
    for (int offset = -2; offset <= 40; offset += 2) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] late;
      logic [AddrWidth-1:0] target;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      page = class_addr(CLASS_HOST_BIAS, 64 * (180 + round));
      late = page_line(page, 63);
      target = offset < 0 ? page_line(page, 8) : late;
      u_host.modified_pct = 100;
      hold_page(page, 63, 2);
      flip_counters(flips, aborts);
      flip_arm(page);
      flip_stage = $sformatf("snoop at offset %0d", offset);
      quiet_line[target >> LineOffsetWidth] = 1'b1;
      u_host.hold_line[late >> LineOffsetWidth] = 1'b1;
      flip_fire(page, 1'b1);
      wait_request(late, HREQ_RD_OWN, 1, 2000);
      if (offset < 0) begin
        // answered while the last line is still held by the host
        u_host.snoop(target >> LineOffsetWidth, SNP_INV, 0);
        wait_answer(target, 2 * FlipSnoopBound);
      end else begin
        u_host.snoop_on_grant[late >> LineOffsetWidth] = SNP_INV;
        u_host.snoop_on_grant_delay = offset;
      end
      u_host.hold_line.delete(late >> LineOffsetWidth);
      flip_finish(flip_stage, status);
      wait_snoops();
      if (status[3]) begin
        aborted_count++;
        expect_counters(flips + 1, aborts + 1, flip_stage);
      end else begin
        // a snoop checked after the commit starts a flip back to host bias
        done_count++;
        expect_counters(flips + 2, aborts, flip_stage);
      end
      check(!table_bit(page), $sformatf("%s: page device bias after the snoop", flip_stage));
      quiet_line.delete(target >> LineOffsetWidth);
      u_host.snoop_on_grant_delay = 0;
      round++;
    end
    $display("%0d flips completed and %0d aborted", done_count, aborted_count);
    check(done_count != 0 && aborted_count != 0, "the sweep did not reach both outcomes");
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // dirty device-bias lines of many pages, all in one bank, snooped together
  task automatic test_flip_snoop_one_bank();
    localparam int unsigned Pages = 48;
    logic [AddrWidth-1:0] first_page;
    longint unsigned flips;
    longint unsigned aborts;
    flip_commit_start(8 * FlipLimit);
    first_page = class_addr(CLASS_DEV_BIAS, 64 * 80);
    for (int p = 0; p < Pages; p++) begin
      send(p % Ports, make_write(line_in_bank(first_page + 48'(4096 * p), 0), random_line(), '1));
    end
    drain();
    flip_counters(flips, aborts);
    flip_stage = "snoops to one bank";
    for (int p = 0; p < Pages; p++) begin
      line_addr_t line_addr;
      line_addr = line_in_bank(first_page + 48'(4096 * p), 0) >> LineOffsetWidth;
      quiet_line[line_addr] = 1'b1;
      u_host.snoop(line_addr, SNP_INV, 0);
    end
    wait_snoops();
    for (int p = 0; p < Pages; p++) begin
      logic [AddrWidth-1:0] addr;
      addr = line_in_bank(first_page + 48'(4096 * p), 0);
      check(u_host.snoop_data_seen.exists(addr >> LineOffsetWidth) && u_host.snoop_data_seen[addr >> LineOffsetWidth],
            $sformatf("snoop of dirty device-bias line %h answered without data", addr));
    end
    expect_counters(flips + Pages, aborts, "snoop-started flips of one bank's lines");
    for (int p = 0; p < Pages; p++) begin
      check(!table_bit(first_page + 48'(4096 * p)), $sformatf("page %0d still device bias", p));
    end
    read_back();
    flip_test_end();
    minimum_checks = 3 * Pages;
  endtask

  // a snoop to a line whose fill and chain are pending, in a device-bias and a host-bias page
  task automatic test_flip_snoop_chain_fill();
    flip_commit_start(8 * FlipLimit);
    set_memory_latency(SlowMemory);
    for (int kind = 0; kind < 2; kind++) begin
      logic [AddrWidth-1:0] addr;
      line_addr_t line_addr;
      addr = page_line(class_addr(kind == 0 ? CLASS_DEV_BIAS : CLASS_HOST_BIAS, 64 * 90), 20);
      line_addr = addr >> LineOffsetWidth;
      flip_stage = kind == 0 ? "device-bias chain" : "host-bias chain";
      // a cached table word lets the miss present its read at once, so the snoop must wait for it
      send(0, make_read(page_line(class_addr(kind == 0 ? CLASS_DEV_BIAS : CLASS_HOST_BIAS, 64 * 90), 21)));
      drain();
      quiet_line[line_addr] = 1'b1;
      u_host.device_data_pct = 0;
      u_host.modified_pct = 100;
      if (kind == 1) u_host.snoop_with_grant[line_addr] = SNP_SHARED;
      for (int round = 0; round < 4; round++) begin
        for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(p + 1)));
      end
      if (kind == 0) begin
        while (queued() != 0) @(posedge clk);
        wait_cycles(12);
        u_host.snoop(line_addr, SNP_SHARED, 0);
      end
      drain();
      wait_snoops();
      check(u_host.snoop_data_seen.exists(line_addr) && u_host.snoop_data_seen[line_addr],
            $sformatf("%s: snoop of the chained line answered without data", flip_stage));
      $display("%s: snoop answered after %0d cycles", flip_stage, snoop_time(addr));
    end
    set_memory_latency(32);
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // flips in both directions while a chain waits on a line of the page
  task automatic test_flip_chain_pending();
    flip_commit_start(8 * FlipLimit);
    for (int to_device = 1; to_device >= 0; to_device--) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] addr;
      logic [31:0] status;
      page = class_addr(to_device ? CLASS_HOST_BIAS : CLASS_DEV_BIAS, 64 * 96);
      addr = page_line(page, 30);
      flip_stage = to_device ? "chain under a flip to device bias" : "chain under a flip to host bias";
      if (to_device) hold_page(page, 30, 2);
      else for (int i = 0; i < LinesPerPage; i += 3) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
      drain();
      flip_arm(page);
      if (to_device) u_host.hold_line[addr >> LineOffsetWidth] = 1'b1;
      else set_memory_latency(SlowMemory);
      for (int round = 0; round < 3; round++) begin
        for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_XOR, 1'b1, addr, 64'(1) << (8 * round + p)));
      end
      while (queued() != 0) @(posedge clk);
      flip_fire(page, to_device);
      if (to_device) begin
        wait_cycles(300);
        u_host.hold_line.delete(addr >> LineOffsetWidth);
      end
      flip_finish(flip_stage, status);
      check(status[3:0] == 4'b0010, $sformatf("%s: status %b, expected DONE", flip_stage, status[3:0]));
      drain();
      check(table_bit(page) == to_device, $sformatf("%s: table bit %0d", flip_stage, table_bit(page)));
      set_memory_latency(32);
      flush_and_compare(page, page + 4096, flip_stage);
    end
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  localparam int unsigned ResetPointCount = 5;
  localparam int unsigned ResetPoints[ResetPointCount] = '{3, 40, 120, 190, 400};

  // the window registers again after a reset, leaving the table in device memory as it is
  task automatic program_window();
    apb_write(12'h010, DevBase[31:0]);
    apb_write(12'h014, 32'(DevBase[47:32]));
    apb_write(12'h018, DevSize[31:0]);
    apb_write(12'h01C, 32'(DevSize[47:32]));
    apb_write(12'h020, BiasBase[31:0]);
    apb_write(12'h024, 32'(BiasBase[47:32]));
  endtask

  // reset at points through flips of both directions, with requests in the first open cycle
  task automatic test_flip_reset_phases();
    int unsigned round;
    flip_commit_start(32 * FlipLimit);
    round = 0;
    for (int to_device = 1; to_device >= 0; to_device--) begin
      for (int k = 0; k < ResetPointCount; k++) begin
        logic [AddrWidth-1:0] page;
        logic [31:0] status;
        page = class_addr(to_device ? CLASS_HOST_BIAS : CLASS_DEV_BIAS, 64 * (200 + round));
        flip_stage = $sformatf("reset %0d cycles into a flip to %s bias", ResetPoints[k],
                               to_device ? "device" : "host");
        if (to_device) begin
          u_host.modified_pct = 50;
          hold_page(page, 40, 2);
        end else begin
          for (int i = 0; i < LinesPerPage; i += 2) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
          drain();
          set_memory_latency(SlowMemory);
        end
        flip_arm(page);
        flip_fire(page, to_device);
        wait_cycles(ResetPoints[k]);
        flip_watch_on = 1'b0;
        snoop_timer_on = 1'b0;
        do_reset(4);
        set_memory_latency(32);
        send(0, make_read(page_line(page, 2)));
        send(1 % Ports, make_atomic(OP_ADD, 1'b1, page_line(page, 3), 64'd9));
        send(2 % Ports, make_write(page_line(page, 41), random_line(), '1));
        wait_cycles(2);
        program_window();
        wait_open();
        snoop_timer_on = 1'b1;
        apb_read(RegFlipStatus, status);
        check(status == 0, $sformatf("%s: FLIP_STATUS reads %h after the reset", flip_stage, status));
        drain();
        $display("%s: table bit %0d after the reset", flip_stage, table_bit(page));
        flip_expect = new;
        flip_watch_on = 1'b1;
        flip_arm(page);
        flip_fire(page, !table_bit(page));
        flip_finish({flip_stage, ", next flip"}, status);
        check(status[3:0] == 4'b0010, $sformatf("%s: next flip status %b, expected DONE", flip_stage,
                                                status[3:0]));
        drain();
        round++;
      end
    end
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  // flips in both directions under mixed traffic and hot words on other pages and the same pages
  task automatic test_flip_mixed_traffic();
    localparam int unsigned Pages = 4;
    localparam int unsigned Flips = 12;
    logic [AddrWidth-1:0] pages[Pages];
    logic [AddrWidth-1:0] hot;
    longint unsigned flips;
    longint unsigned aborts;
    flip_commit_start(32 * FlipLimit);
    for (int p = 0; p < Pages; p++) pages[p] = class_addr(p % 2 == 0 ? CLASS_HOST_BIAS : CLASS_DEV_BIAS, 64 * (240 + p));
    hot = page_line(pages[1], 63);
    open_slot(1, hot);
    u_host.exclusive_pct = 50;
    u_host.modified_pct = 50;
    flip_counters(flips, aborts);
    for (int f = 0; f < Flips; f++) begin
      logic [AddrWidth-1:0] page;
      logic [31:0] status;
      page = pages[f % Pages];
      flip_stage = $sformatf("flip %0d under traffic", f);
      // every port keeps lines of its own, so replies are predicted per port
      for (int i = 0; i < 96; i++) begin
        int unsigned p;
        logic [AddrWidth-1:0] addr;
        p = i % Ports;
        addr = page_line(pages[(i / Ports + f) % Pages], Ports * ((i / Ports) % (LinesPerPage / Ports - 1)) + p);
        case (i % 4)
          0: send(p, make_write(addr, random_line(), '1));
          1: send(p, make_atomic(OP_ADD, 1'b1, addr, 64'(i)));
          default: send(p, make_read(addr));
        endcase
        if (i % 3 == 0) send(p, make_atomic(OP_ADD, 1'b1, hot, 64'(i + 1)), MODE_ORDER, 1);
      end
      flip_arm(page);
      flip_fire(page, !table_bit(page));
      flip_finish(flip_stage, status);
      check(status[3:0] == 4'b0010, $sformatf("%s: status %b, expected DONE", flip_stage, status[3:0]));
    end
    drain();
    close_slot(1);
    expect_counters(flips + Flips, aborts, "flips under traffic");
    foreach (pages[p]) flush_and_compare(pages[p], pages[p] + 4096, $sformatf("page %0d", p));
    read_back();
    flip_test_end();
    minimum_checks = 400;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "flip_abort_traffic") begin
      test_matched = 1'b1;
      test_flip_abort_traffic();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_miss_snoop_race") begin
      test_matched = 1'b1;
      test_flip_miss_snoop_race();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_in_mshr") begin
      test_matched = 1'b1;
      test_flip_snoop_in_mshr();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_range_commit") begin
      test_matched = 1'b1;
      test_flip_range_commit();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_commit_misses") begin
      test_matched = 1'b1;
      test_flip_commit_misses();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_victim_write") begin
      test_matched = 1'b1;
      test_flip_snoop_victim_write();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_commit_snoop") begin
      test_matched = 1'b1;
      test_flip_commit_snoop();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_one_bank") begin
      test_matched = 1'b1;
      test_flip_snoop_one_bank();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_chain_fill") begin
      test_matched = 1'b1;
      test_flip_snoop_chain_fill();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_chain_pending") begin
      test_matched = 1'b1;
      test_flip_chain_pending();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_reset_phases") begin
      test_matched = 1'b1;
      test_flip_reset_phases();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_mixed_traffic") begin
      test_matched = 1'b1;
      test_flip_mixed_traffic();
      test_done = 1'b1;
    end
  end
