  // a snoop checked after the commit of a flip to device bias, then a miss to the snooped line
  localparam int unsigned CommitMissRounds = 10;
  localparam int unsigned CommitMissHeld = 12;
  localparam int unsigned CommitMissLine = 60;
  localparam int unsigned CommitMissWord = 4;
  localparam int unsigned CommitMissFirstPage = 320;
  localparam int unsigned CommitMissAcquireLimit = 4000;
  // cycles from the last grant to the snoop, and from the snoop's answer to the ADD
  localparam int unsigned CommitMissGap[CommitMissRounds] = '{46, 50, 54, 58, 62, 66, 70, 76, 84, 92};
  localparam int unsigned CommitMissAddDelay[CommitMissRounds] = '{0, 2, 4, 6, 0, 2, 4, 6, 0, 2};

  // page, line and port events of one round
  bit commit_watch_on;
  logic [AddrWidth-1:0] commit_page;
  line_addr_t commit_line;
  longint unsigned commit_device_at;
  longint unsigned commit_host_at;
  longint unsigned commit_host_done;
  longint unsigned commit_add_accepted;
  longint unsigned commit_add_answered;
  longint unsigned commit_snoop_done;
  longint unsigned commit_request_at;
  host_req_op_e commit_request_op;
  logic [7:0] commit_table_ids[logic [7:0]];

  always @(negedge clk) begin
    if (rst_n && commit_watch_on) begin
      line_addr_t table_line;
      table_line = (BiasBase + 48'(TableWordBytes * (((commit_page - DevBase) >> PageOffsetWidth) / 64)))
                   >> LineOffsetWidth;
      if (commit_device_at == '1 && table_bit(commit_page)) commit_device_at = cycle;
      if (commit_device_at != '1 && commit_host_at == '1 && !table_bit(commit_page)) commit_host_at = cycle;
      if (axi_aw_valid[0] && axi_aw_ready[0] && axi_aw[0].addr[AddrWidth-1:LineOffsetWidth] == table_line) begin
        commit_table_ids[8'(axi_aw[0].id)] = 1'b1;
      end
      if (axi_b_valid[0] && axi_b_ready[0] && commit_table_ids.exists(8'(axi_b[0].id))) begin
        commit_table_ids.delete(8'(axi_b[0].id));
        if (commit_host_at != '1 && commit_host_done == '1) commit_host_done = cycle;
      end
      if (port_req_valid[0] && port_req_ready[0] && commit_add_accepted == '1) commit_add_accepted = cycle;
      if (port_rsp_valid[0] && port_rsp_ready[0] && commit_add_accepted != '1) commit_add_answered = cycle;
      if (host_req_valid && host_req_ready && host_req.line_addr == commit_line && commit_snoop_done != '1
          && commit_request_at == '1) begin
        commit_request_at = cycle;
        commit_request_op = host_req.op;
      end
    end
  end

  function automatic void commit_watch(logic [AddrWidth-1:0] page, line_addr_t line_addr);
    commit_page = page;
    commit_line = line_addr;
    commit_device_at = '1;
    commit_host_at = '1;
    commit_host_done = '1;
    commit_add_accepted = '1;
    commit_add_answered = '1;
    commit_snoop_done = '1;
    commit_request_at = '1;
    commit_table_ids.delete();
    commit_watch_on = 1'b1;
  endfunction

  function automatic string cycle_text(longint unsigned value);
    /*verilator no_inline_task*/
    return value == '1 ? "never" : $sformatf("%0d", value);
  endfunction

  task automatic test_commit_snoop_miss();
    int unsigned reached;
    int unsigned aborted;
    flip_commit_start(CommitMissRounds * 20000);
    fault_watch_start();
    u_host.latency = 10;
    u_host.extra_delay_max = 30;
    u_host.writeback_latency = 40;
    reached = 0;
    aborted = 0;
    for (int round = 0; round < CommitMissRounds; round++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] target;
      line_addr_t line_addr;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned go_cycle;
      longint unsigned snooped;
      longint unsigned give_up;
      longint unsigned recorded_limit;
      string what;
      page = class_addr(CLASS_HOST_BIAS, 64 * (CommitMissFirstPage + round));
      target = page_line(page, CommitMissLine);
      line_addr = target >> LineOffsetWidth;
      what = $sformatf("round %0d, snoop %0d cycles after the last grant, ADD %0d after its answer", round,
                       CommitMissGap[round], CommitMissAddDelay[round]);
      flip_stage = what;

      // twelve lines of the page in S, E and M from one port
      u_host.exclusive_pct = 0;
      for (int i = 0; i < CommitMissHeld / 3; i++) send(0, make_read(page_line(page, 5 * i)));
      drain();
      u_host.exclusive_pct = 100;
      u_host.modified_pct = 0;
      for (int i = CommitMissHeld / 3; i < 2 * CommitMissHeld / 3; i++) send(0, make_read(page_line(page, 5 * i)));
      for (int i = 2 * CommitMissHeld / 3; i < CommitMissHeld; i++) begin
        send(0, make_write(page_line(page, 5 * i), random_line(), '1));
      end
      wait_quiet();
      flip_counters(flips, aborts);

      // flip to device bias, every acquisition granted, then the snoop
      commit_watch(page, line_addr);
      quiet_line[line_addr] = 1'b1;
      flip_arm(page);
      flip_fire(page, 1'b1);
      go_cycle = flip_started;
      give_up = cycle + CommitMissAcquireLimit;
      while (!flip_expect.acquired_all && cycle < give_up) @(posedge clk);
      check(flip_expect.acquired_all,
            $sformatf("%s: case not reached, page %h not acquired within %0d cycles of GO", what, page,
                      CommitMissAcquireLimit));
      while (cycle < flip_last_grant + CommitMissGap[round]) @(posedge clk);
      send_snoop(line_addr, snooped);
      wait_answer(target, FlipSnoopBound);
      check(fault_snoop_answer.exists(line_addr),
            $sformatf("%s: SNP_INV of line %h transferred at cycle %0d unanswered", what, target, snooped));
      commit_snoop_done = cycle;
      wait_cycles(CommitMissAddDelay[round]);
      send(0, make_atomic(OP_ADD, 1'b1, target + 48'(8 * CommitMissWord), {$urandom, $urandom}));

      // the command flip ends within its stated time
      flip_finish(what, status);
      if (status[0]) begin
        fail($sformatf("case: %s: page %h host bias with %0d lines held, FLIP_CMD GO to device bias at cycle %0d, last grant at %0d, SNP_INV of line %h transferred at %0d and answered %s data at %s, ADD 64-bit to word %0d accepted at %s; expected FLIP_STATUS DONE by cycle %0d (stated %0d cycles plus four host answers, longest %0d), seen BUSY at cycle %0d, ADD %s, %s host request for the line after the snoop",
                       what, page, CommitMissHeld, go_cycle, flip_last_grant, target, snooped,
                       u_host.snoop_data_seen.exists(line_addr) && u_host.snoop_data_seen[line_addr] ? "with" : "without",
                       fault_snoop_answer.exists(line_addr) ? $sformatf("%0d", fault_snoop_answer[line_addr]) : "never",
                       CommitMissWord, cycle_text(commit_add_accepted), go_cycle + flip_time_limit(), FlipAnswerTime,
                       longest_answer, cycle,
                       commit_add_answered == '1 ? "unanswered" : $sformatf("answered at %0d", commit_add_answered),
                       commit_request_at == '1 ? "no" : commit_request_op.name()));
        finish(1'b1);
      end
      if (status[3]) begin
        // the snoop was checked before the commit, so the case was not reached in this round
        aborted++;
        drain();
        wait_snoops();
        expect_counters(flips + 1, aborts + 1, what);
      end else begin
        reached++;
        recorded_limit = RecordBound;
        give_up = snooped + recorded_limit + 64;
        while ((commit_host_done == '1 || commit_add_answered == '1) && cycle < give_up) @(posedge clk);
        if (commit_host_done == '1 || commit_add_answered == '1) begin
          fail($sformatf("case: %s: command flip of page %h DONE at cycle %0d, SNP_INV of line %h transferred at %0d; expected the recorded flip to host bias to end within %0d cycles of the snoop and the ADD then answered, seen table write of host bias %s, ADD accepted at %s %s",
                         what, page, cycle, target, snooped, recorded_limit, commit_host_done == '1 ? "never" : "done",
                         cycle_text(commit_add_accepted),
                         commit_add_answered == '1 ? "unanswered" : "answered"));
          finish(1'b1);
        end
        drain();
        wait_snoops();
        check(commit_device_at != '1 && commit_host_at != '1 && commit_host_at > commit_device_at,
              $sformatf("%s: table bit of page %h became device bias at %s and host bias at %s", what, page,
                        cycle_text(commit_device_at), cycle_text(commit_host_at)));
        check(commit_host_done - snooped <= recorded_limit,
              $sformatf("%s: recorded flip of page %h ended %0d cycles after its snoop's transfer, stated %0d",
                        what, page, commit_host_done - snooped, recorded_limit));
        check(commit_request_at != '1 && commit_request_op == HREQ_RD_OWN,
              $sformatf("%s: ADD to line %h after the snoop sent %s, expected RD_OWN once the page is host bias",
                        what, target, commit_request_at == '1 ? "no host request" : commit_request_op.name()));
        check(commit_request_at == '1 || commit_request_at >= commit_host_at,
              $sformatf("%s: RD_OWN of line %h at cycle %0d, before page %h was written host bias at %s", what,
                        target, commit_request_at, page, cycle_text(commit_host_at)));
        check(commit_add_answered > commit_request_at,
              $sformatf("%s: ADD answered at %0d, not after its RD_OWN at %s", what, commit_add_answered,
                        cycle_text(commit_request_at)));
        expect_counters(flips + 2, aborts, what);
        check(!table_bit(page), $sformatf("%s: page %h device bias after the snoop's flip", what, page));
      end
      $display("%s: GO %0d, last grant %0d, snoop %0d answered %s, flip status %b at %0d, table device %s host %s (B %s), RD_OWN %s, ADD accepted %s answered %s",
               what, go_cycle, flip_last_grant, snooped,
               fault_snoop_answer.exists(line_addr) ? $sformatf("%0d", fault_snoop_answer[line_addr]) : "never",
               status[3:0], cycle, cycle_text(commit_device_at), cycle_text(commit_host_at),
               cycle_text(commit_host_done), cycle_text(commit_request_at), cycle_text(commit_add_accepted),
               cycle_text(commit_add_answered));
      commit_watch_on = 1'b0;
      quiet_line.delete(line_addr);
    end
    $display("%0d rounds with the snoop after the commit, %0d with the snoop before it", reached, aborted);
    check(reached != 0, "case not reached: every snoop was checked before its flip's commit");
    read_back();
    flip_test_end();
    minimum_checks = 100;
  endtask

  // a flip's table update whose read of the table line returns an error or poison
  localparam int unsigned UpdateRounds = 2;
  localparam int unsigned UpdateFirstPage = 1024;
  localparam int unsigned UpdateLinePages = 512;
  localparam int unsigned UpdateDeviceCount = 4;
  localparam int unsigned UpdateDeviceOffsets[UpdateDeviceCount] = '{1, 71, 300, 26};
  localparam int unsigned UpdateFlipOffset = 26;
  localparam int unsigned UpdateHostChecks = 6;
  localparam int unsigned UpdateDirtyLines = 8;
  localparam int unsigned UpdateLookupLine = 3;

  // table line writes and reads while a round runs
  bit update_watch_on;
  line_addr_t update_line;
  line_t update_before;
  line_t update_expected;
  longint unsigned update_changed_at;
  line_t update_changed_to;
  longint unsigned update_reads[$];
  longint unsigned update_writes[$];

  always @(negedge clk) begin
    if (rst_n && update_watch_on) begin
      if (axi_ar_valid[0] && axi_ar_ready[0] && axi_ar[0].addr[AddrWidth-1:LineOffsetWidth] == update_line) begin
        update_reads.push_back(cycle);
      end
      if (axi_aw_valid[0] && axi_aw_ready[0] && axi_aw[0].addr[AddrWidth-1:LineOffsetWidth] == update_line) begin
        update_writes.push_back(cycle);
      end
      if (update_changed_at == '1 && device_store.read(update_line) !== update_before
          && device_store.read(update_line) !== update_expected) begin
        update_changed_at = cycle;
        update_changed_to = device_store.read(update_line);
      end
    end
  end

  function automatic logic [AddrWidth-1:0] window_page(int unsigned page);
    /*verilator no_inline_task*/
    return DevBase + 48'(page) * 4096;
  endfunction

  function automatic void set_page_bias(int unsigned page, bit device_bias);
    logic [AddrWidth-1:0] word_addr;
    line_t line;
    word_addr = BiasBase + 48'(TableWordBytes * (page / 64));
    line = device_store.read(word_addr >> LineOffsetWidth);
    line[8*word_addr[5:0] + page % 64] = device_bias;
    device_store.write(word_addr >> LineOffsetWidth, line, '1);
  endfunction

  function automatic string cycle_list(longint unsigned values[$]);
    /*verilator no_inline_task*/
    string text;
    text = "";
    foreach (values[i]) text = {text, i == 0 ? "" : ", ", $sformatf("%0d", values[i])};
    return values.size() == 0 ? "none" : text;
  endfunction

  // pages of the table line whose bit differs between two copies of the line
  function automatic string changed_pages(int unsigned first_page, line_t old_line, line_t new_line);
    /*verilator no_inline_task*/
    string text;
    int unsigned count;
    text = "";
    count = 0;
    for (int bit_index = 0; bit_index < 512; bit_index++) begin
      if (old_line[bit_index] !== new_line[bit_index]) begin
        if (count < 8) text = {text, $sformatf(" %0d (%0d to %0d)", first_page + bit_index, old_line[bit_index],
                                               new_line[bit_index])};
        count++;
      end
    end
    return $sformatf("%0d pages:%s%s", count, text, count > 8 ? " ..." : "");
  endfunction

  task automatic test_table_update_error();
    flip_test_start(UpdateRounds * FlipLimit);

    // the table before the first request to the window
    for (int round = 0; round < UpdateRounds; round++) begin
      foreach (UpdateDeviceOffsets[i]) begin
        set_page_bias(UpdateFirstPage + UpdateLinePages * round + UpdateDeviceOffsets[i], 1'b1);
      end
    end

    for (int round = 0; round < UpdateRounds; round++) begin
      int unsigned first_page;
      int unsigned flip_page;
      logic [AddrWidth-1:0] flip_addr;
      line_t garbage;
      axi_resp_e resp;
      bit user;
      logic [31:0] status;
      logic [31:0] last0;
      logic [31:0] last1;
      longint unsigned go_cycle;
      longint unsigned took;
      longint unsigned flips;
      longint unsigned aborts;
      line_t expected_line;
      int unsigned later_reads;
      int unsigned lookup_pages[$];
      bit lookup_device[$];
      err_expect_t record;
      string what;
      first_page = UpdateFirstPage + UpdateLinePages * round;
      flip_page = first_page + UpdateFlipOffset;
      flip_addr = window_page(flip_page);
      resp = round == 0 ? AXI_SLVERR : AXI_OKAY;
      user = round == 0 ? 1'b0 : 1'b1;
      // an error is read again, and a poisoned line stays poisoned in device memory
      expected_line = device_store.read((BiasBase + 48'(TableWordBytes * (first_page / 64))) >> LineOffsetWidth);
      if (!user) expected_line[(flip_page - first_page) % UpdateLinePages] = 1'b0;
      what = $sformatf("table line of pages %0d to %0d, update read answered %s with user %0d", first_page,
                       first_page + UpdateLinePages - 1, resp.name(), user);
      flip_stage = what;

      // traffic whose lookups read the line
      update_line = (BiasBase + 48'(TableWordBytes * (first_page / 64))) >> LineOffsetWidth;
      host_log.delete();
      host_log_on = 1'b1;
      for (int i = 0; i < UpdateDirtyLines; i++) begin
        send(i % Ports, make_write(page_line(flip_addr, 8 * i), random_line(), '1));
      end
      wait_quiet();
      for (int i = 0; i < UpdateDirtyLines; i++) begin
        check(host_requests(page_line(flip_addr, 8 * i)) == 0,
              $sformatf("%s: write to line %0d of device-bias page %0d before the flip asked the host", what,
                        8 * i, flip_page));
      end

      // the update's read, the second read of the line after GO, answered with garbage
      update_before = device_store.read(update_line);
      update_expected = expected_line;
      garbage = random_line();
      update_changed_at = '1;
      update_reads.delete();
      update_writes.delete();
      update_watch_on = 1'b1;
      flip_counters(flips, aborts);
      g_mem[0].u_mem.arm_fault_read(update_line, 1, resp, user, garbage, user);
      flip_go(flip_addr, 1'b0);
      go_cycle = cycle;
      flip_poll(FlipLimit, status);
      took = cycle - go_cycle;
      wait_quiet();
      update_watch_on = 1'b0;
      $display("%s: GO at %0d, table line reads at %s, the faulty one taken at %0d and answered at %0d, writes at %s, FLIP_STATUS %b after %0d cycles",
               what, go_cycle, cycle_list(update_reads),
               g_mem[0].u_mem.fault_read_taken ? g_mem[0].u_mem.fault_read_cycle : 0,
               g_mem[0].u_mem.fault_read_taken ? g_mem[0].u_mem.fault_read_answered : 0,
               cycle_list(update_writes), status[3:0], took);
      if (!g_mem[0].u_mem.fault_read_taken) begin
        g_mem[0].u_mem.fault_read_armed = 1'b0;
        fail($sformatf("%s: case not reached, %0d reads of table line %h after GO, the update's read is the second",
                       what, g_mem[0].u_mem.fault_reads_seen, {update_line, 6'b0}));
        continue;
      end

      // an error is read again and only the flipped page's bit is written; a poisoned line is
      // not written and every page of it answers host bias
      check(status[3:0] == 4'b0010,
            $sformatf("case: %s: FLIP_CMD GO of page %0d to host bias at cycle %0d: expected FLIP_STATUS DONE without ABORTED, seen %b after %0d cycles",
                      what, flip_page, go_cycle, status[3:0], took));
      check(update_changed_at == '1,
            $sformatf("case: %s: FLIP_CMD GO of page %0d to host bias at cycle %0d, update read at %0d answered %s user %0d with garbage at %0d: expected %s, seen the line changed at cycle %0d in %s",
                      what, flip_page, go_cycle, g_mem[0].u_mem.fault_read_cycle, resp.name(), user,
                      g_mem[0].u_mem.fault_read_answered,
                      user ? "no write to the line" : "only the flipped page's bit written",
                      update_changed_at, changed_pages(first_page, update_expected, update_changed_to)));
      check(device_store.read(update_line) === update_expected,
            $sformatf("case: %s: table line after the flip differs from the expected line in %s", what,
                      changed_pages(first_page, update_expected, device_store.read(update_line))));
      expect_counters(flips + 1, aborts, what);

      // lookups of the line's pages
      foreach (UpdateDeviceOffsets[i]) begin
        lookup_pages.push_back(first_page + UpdateDeviceOffsets[i]);
        lookup_device.push_back(!user && UpdateDeviceOffsets[i] != UpdateFlipOffset);
      end
      lookup_pages.push_back(first_page);
      lookup_device.push_back(1'b0);
      for (int bit_index = 1; bit_index < UpdateLinePages && lookup_pages.size() < UpdateDeviceCount + 1 + UpdateHostChecks;
           bit_index++) begin
        if (garbage[bit_index] && !update_before[bit_index]) begin
          lookup_pages.push_back(first_page + bit_index);
          lookup_device.push_back(1'b0);
        end
      end
      update_watch_on = 1'b1;
      host_log.delete();
      foreach (lookup_pages[i]) send(i % Ports, make_read(page_line(window_page(lookup_pages[i]), UpdateLookupLine)));
      drain();
      update_watch_on = 1'b0;
      later_reads = 0;
      foreach (update_reads[i]) if (update_reads[i] > g_mem[0].u_mem.fault_read_cycle) later_reads++;
      foreach (lookup_pages[i]) begin
        logic [AddrWidth-1:0] addr;
        addr = page_line(window_page(lookup_pages[i]), UpdateLookupLine);
        check(host_requests(addr) == (lookup_device[i] ? 0 : 1),
              $sformatf("case: %s: after the flip, READ of line %h of page %0d: expected %s, seen %0d host requests",
                        what, addr, lookup_pages[i],
                        lookup_device[i] ? "device bias, a fill without a host request" : "host bias, one host request",
                        host_requests(addr)));
      end

      // the faulty read's record, as for any table read, then one POISON_IN for each later read of
      // the poisoned line
      record.kind = user ? ERR_POISON_IN : ERR_AXI_READ;
      record.bank = 0;
      record.set = int'(g_mem[0].u_mem.fault_read_id.index);
      record.way = 1;
      record.word = 0;
      record.syndrome = int'(resp);
      record.bank_known = 1'b1;
      record.set_known = 1'b1;
      record.way_known = 1'b1;
      record.word_known = 1'b1;
      record.syndrome_known = 1'b1;
      error_log.push(record);
      if (user) begin
        record.set_known = 1'b0;
        for (int i = 0; i < later_reads; i++) error_log.push(record);
      end
      check_log(what, last0, last1);
      host_log_on = 1'b0;
      wait_quiet();
    end
    read_back();
    flip_test_end();
    minimum_checks = 60;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "commit_snoop_miss") begin
      test_matched = 1'b1;
      test_commit_snoop_miss();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "table_update_error") begin
      test_matched = 1'b1;
      test_table_update_error();
      test_done = 1'b1;
    end
  end
