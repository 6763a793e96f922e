  localparam int unsigned SlowAnswerCount = 2;
  localparam int unsigned SlowAnswers[SlowAnswerCount] = '{400, 600};
  localparam int unsigned BusyFamilies = 4;
  localparam int unsigned BusyStreamLead = 60;
  localparam int unsigned BusyStreamCap = 20000;
  localparam int unsigned BusyAtomicEvery = 64;
  localparam int unsigned BusyQueueDepth = 2;
  localparam int BusySlotBase = 400;

  // lines of a page that map to one bank, in line order
  function automatic int unsigned bank_lines(logic [AddrWidth-1:0] page, int unsigned bank,
                                             output int unsigned lines[$]);
    /*verilator no_inline_task*/
    lines.delete();
    for (int i = 0; i < LinesPerPage; i++) begin
      if (bank_of(page_line(page, i) >> LineOffsetWidth, BankBits) == bank) lines.push_back(i);
    end
    return lines.size();
  endfunction

  // polls on past the stated time so that the report gives the real end of the flip
  task automatic flip_end_seen(string what, longint unsigned go_cycle, output logic [31:0] status,
                               output longint unsigned took, output longint unsigned limit);
    flip_finish(what, status);
    limit = flip_time_limit();
    if (status[0]) flip_poll(FlipLimit, status);
    took = cycle - go_cycle;
    check(!status[0] && status[1] && !status[2] && !status[3],
          $sformatf("%s: FLIP_STATUS %b after %0d cycles, DONE without ABORTED expected", what,
                    status[3:0], took));
    $display("%s: flip ended with status %b after %0d cycles from GO, stated %0d, longest host answer %0d",
             what, status[3:0], took, limit, longest_answer);
  endtask

  // every line of a page held S or not held, acquired by a flip under a slow host
  task automatic test_flip_slow_host_lines();
    flip_commit_start(16 * FlipLimit);
    foreach (SlowAnswers[r]) begin
      logic [AddrWidth-1:0] page;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned took;
      longint unsigned limit;
      string what;
      page = class_addr(CLASS_HOST_BIAS, 64 * (3500 + r));
      what = $sformatf("host answering after %0d cycles", SlowAnswers[r]);

      // even lines held S, odd lines not held
      u_host.latency = 160;
      u_host.writeback_latency = 160;
      u_host.exclusive_pct = 0;
      u_host.modified_pct = 50;
      for (int i = 0; i < LinesPerPage; i += 2) send(i % Ports, make_read(page_line(page, i)));
      drain();
      check(lines_held_by_device(page) == 0,
            $sformatf("%s: %0d lines of the page held E or M before the flip", what, lines_held_by_device(page)));
      flip_counters(flips, aborts);
      flip_arm(page);

      flip_stage = what;
      u_host.latency = SlowAnswers[r];
      u_host.writeback_latency = SlowAnswers[r];
      flip_fire(page, 1'b1);
      flip_end_seen(what, flip_started, status, took, limit);
      u_host.latency = 160;
      u_host.writeback_latency = 160;
      check(table_bit(page), $sformatf("%s: page not device bias after the flip", what));
      check(lines_held_by_device(page) == LinesPerPage,
            $sformatf("%s: host records %0d of 64 lines as held after the flip", what,
                      lines_held_by_device(page)));
      expect_counters(flips + 1, aborts, what);

      // writes to the device-bias page, then the page against the model
      for (int i = 0; i < LinesPerPage; i += 3) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
      drain();
      read_back();
      flush_and_compare(page, page + 4096, what);
    end
    flip_test_end();
    minimum_checks = 200;
  endtask

  // every port streams reads and atomics over the lines of one bank of the page
  bit busy_stream_on;
  int unsigned busy_family;
  int unsigned busy_atomic_every;
  int unsigned busy_answer;
  int unsigned busy_lines[$];
  int unsigned busy_sent[Ports];

  initial begin
    forever begin
      @(posedge clk);
      if (busy_stream_on) begin
        for (int p = 0; p < Ports; p++) begin
          if (port_queue[p].size() < BusyQueueDepth) begin
            int slot;
            slot = BusySlotBase + int'((busy_sent[p] + p) % busy_lines.size());
            if (busy_sent[p] % busy_atomic_every == busy_atomic_every - 1) begin
              send(p, family_request(busy_family, slot_addr[slot]), MODE_ORDER, slot);
            end else begin
              send_checked_read(p, slot);
            end
            busy_sent[p]++;
          end
        end
      end
    end
  end

  // the atomic ratio and the host's answer time can be changed for a sweep; a sparse atomic
  // leaves a read MSHR live for longer, while a dense one takes the line to E or M before GO
  task automatic test_flip_busy_lines();
    if (!$value$plusargs("busy_atomic_every=%d", busy_atomic_every)) busy_atomic_every = BusyAtomicEvery;
    if (!$value$plusargs("busy_answer=%d", busy_answer)) busy_answer = 160;
    flip_commit_start(16 * FlipLimit);
    for (int family = 0; family < BusyFamilies; family++) begin
      logic [AddrWidth-1:0] page;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned go_cycle;
      longint unsigned stream_start;
      longint unsigned took;
      longint unsigned limit;
      int unsigned bank;
      int unsigned count;
      bit in_bank[LinesPerPage];
      string what;
      page = class_addr(CLASS_HOST_BIAS, 64 * (3600 + family));
      bank = bank_of(page_line(page, 63) >> LineOffsetWidth, BankBits);
      count = bank_lines(page, bank, busy_lines);
      what = $sformatf("%s stream over %0d lines of bank %0d", family_name(family), count, bank);
      foreach (in_bank[i]) in_bank[i] = 1'b0;
      foreach (busy_lines[i]) in_bank[busy_lines[i]] = 1'b1;

      // the other banks' lines held E, so only the streamed lines need the host
      u_host.latency = 160;
      u_host.writeback_latency = 160;
      u_host.exclusive_pct = 100;
      u_host.modified_pct = 0;
      for (int i = 0; i < LinesPerPage; i++) if (!in_bank[i]) send(i % Ports, make_read(page_line(page, i)));
      drain();
      flip_counters(flips, aborts);
      flip_arm(page);

      // the lead is shorter than a host answer, so every streamed line has a miss open at GO
      flip_stage = what;
      u_host.latency = busy_answer;
      u_host.writeback_latency = busy_answer;
      u_host.exclusive_pct = 0;
      u_host.modified_pct = 50;
      foreach (busy_lines[i]) open_slot(BusySlotBase + i, page_line(page, busy_lines[i]) + 48'(8 * (i % WordsPerLine)));
      busy_family = family;
      foreach (busy_sent[p]) busy_sent[p] = 0;
      busy_stream_on = 1'b1;
      wait_cycles(BusyStreamLead);

      fork
        begin
          stream_start = cycle;
          while (busy_stream_on && cycle < stream_start + BusyStreamCap) @(posedge clk);
          busy_stream_on = 1'b0;
        end
        begin
          flip_fire(page, 1'b1);
          go_cycle = flip_started;
          flip_end_seen(what, go_cycle, status, took, limit);
          busy_stream_on = 1'b0;
        end
      join
      drain();
      u_host.latency = 160;
      u_host.writeback_latency = 160;
      $display("%s: %0d requests streamed, an atomic in every %0d", what, busy_sent.sum(), busy_atomic_every);
      check(table_bit(page), $sformatf("%s: page not device bias after the flip", what));
      expect_counters(flips + 1, aborts, what);
      foreach (busy_lines[i]) close_slot(BusySlotBase + i);
      read_order_slot.delete();
      read_back();
      flush_and_compare(page, page + 4096, what);
    end
    flip_test_end();
    minimum_checks = 400;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "flip_slow_host_lines") begin
      test_matched = 1'b1;
      test_flip_slow_host_lines();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_busy_lines") begin
      test_matched = 1'b1;
      test_flip_busy_lines();
      test_done = 1'b1;
    end
  end
