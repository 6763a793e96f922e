  localparam int unsigned ChainRunLength = 16;
  localparam int unsigned ChainFamilies = 3;
  // the specification states no time for a stored reply to reach a port that is answered in
  // every cycle, so this figure is a test limit with margin over the drain priority of the
  // architecture (16 cycles waiting, then S0 to S7 and the lane output)
  localparam int unsigned DrainLimit = 64;
  localparam int unsigned DrainHotPerPort = 400;
  localparam int unsigned DrainStreamPerPort = 1200;
  localparam int unsigned DrainStreamLead = 100;
  localparam int DrainReadSlot = 400;
  localparam int DrainHotSlot = 402;

  // line and bank helpers
  function automatic logic [AddrWidth-1:0] page_line_in_bank(logic [AddrWidth-1:0] page, int unsigned bank,
                                                             int unsigned skip);
    /*verilator no_inline_task*/
    int unsigned found;
    found = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (bank_of(line_of_addr(page_line(page, i)), BankBits) == bank) begin
        if (found == skip) return page_line(page, i);
        found++;
      end
    end
    return '0;
  endfunction

  function automatic logic [AddrWidth-1:0] class_line_in_bank(class_e line_class, int unsigned first,
                                                              int unsigned bank, int unsigned skip);
    /*verilator no_inline_task*/
    int unsigned found;
    found = 0;
    for (int unsigned i = first; i < first + 64 * Cfg.num_banks; i++) begin
      if (bank_of(line_of_addr(class_addr(line_class, i)), BankBits) == bank) begin
        if (found == skip) return class_addr(line_class, i);
        found++;
      end
    end
    return '0;
  endfunction

  function automatic bit others_idle();
    for (int p = 1; p < Ports; p++) if (in_flight[p].size() != 0 || port_queue[p].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // port 0 chains a run of atomics on each of three cold lines of one host-bias page, one
  // family per line, and then holds its responses while the other ports use those lines and
  // second lines of the same banks, the host snoops the first line and the page flips
  task automatic test_chain_reply_hold();
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] targets[ChainFamilies];
    logic [AddrWidth-1:0] words[ChainFamilies];
    logic [AddrWidth-1:0] seconds[ChainFamilies];
    bit keep[LinesPerPage];
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned released;
    longint unsigned granted;
    longint unsigned snooped;
    longint unsigned others_done;
    longint unsigned flip_took;
    longint unsigned flip_limit;
    longint unsigned opened;
    longint unsigned drained;
    longint unsigned flip_end;
    bit snoop_open_at_go;
    string why;
    flip_commit_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * 3600);
    foreach (targets[f]) begin
      targets[f] = page_line_in_bank(page, f % Cfg.num_banks, 0);
      seconds[f] = page_line_in_bank(page, f % Cfg.num_banks, 1);
      words[f] = targets[f] + 48'(8 * (2 * f + 1));
    end

    // every other line of the page held by the device, so the flip acquires only these
    flip_stage = "page held";
    foreach (keep[i]) keep[i] = 1'b0;
    foreach (targets[f]) begin
      keep[(targets[f] - page) >> LineOffsetWidth] = 1'b1;
      keep[(seconds[f] - page) >> LineOffsetWidth] = 1'b1;
    end
    for (int i = 0; i < LinesPerPage; i++) if (!keep[i]) send(i % Ports, make_read(page_line(page, i)));
    drain();
    flip_counters(flips, aborts);
    flip_arm(page);

    // the runs reach their banks while the grants are held, so they chain
    flip_stage = "chains on held grants";
    foreach (targets[f]) begin
      open_slot(410 + f, words[f]);
      u_host.hold_line[line_of_addr(targets[f])] = 1'b1;
      for (int i = 0; i < int'(ChainRunLength); i++) send(0, family_request(f, words[f]), MODE_ORDER, 410 + f);
    end
    foreach (targets[f]) wait_request(targets[f], HREQ_RD_OWN, 1, 2000);
    while (queued() != 0) @(posedge clk);
    wait_cycles(32);
    foreach (targets[f]) begin
      check(host_ops(targets[f], HREQ_RD_OWN) == 1,
            $sformatf("%s run: the atomic that misses sent %0d RD_OWN", family_name(f),
                      host_ops(targets[f], HREQ_RD_OWN)));
    end

    flip_stage = "port 0 held";
    rsp_ready_pct[0] = 0;
    wait_cycles(4);
    foreach (targets[f]) u_host.hold_line.delete(line_of_addr(targets[f]));
    released = cycle;
    others_done = '1;
    flip_took = '1;
    flip_limit = 0;
    snoop_open_at_go = 1'b0;
    granted = 0;
    fork
      begin
        // the hold is deliberate, so the response watchdog restarts in each of its cycles
        while (cycle < released + PortHoldCycles) begin
          @(posedge clk);
          last_progress = cycle;
          if (others_done == '1 && granted != 0 && others_idle()) others_done = cycle;
        end
      end
      begin
        foreach (targets[f]) begin
          while (!grant_taken.exists(line_of_addr(targets[f])) && cycle < released + 4000) @(posedge clk);
        end
        wait_cycles(64);

        // the other ports' requests and the snoop
        for (int p = 1; p < Ports; p++) begin
          foreach (targets[f]) begin
            logic [WordsPerLine-1:0] word_zero;
            word_zero = '0;
            word_zero[0] = 1'b1;
            send_checked_read(p, 410 + f);
            send(p, family_request(f, words[f]), MODE_ORDER, 410 + f);
            send(p, make_read(seconds[f]), MODE_PREDICT, 0, word_zero);
            send(p, make_atomic(OP_ADD, 1'b1, seconds[f] + 48'(8 * p), 64'(p + 1)));
          end
        end
        granted = cycle;
        u_host.snoop(line_of_addr(targets[0]), SNP_INV, 0);
        snooped = cycle;
        while (u_host.snoop_pending(line_of_addr(targets[0])) && cycle < snooped + FlipSnoopBound + 64) begin
          @(posedge clk);
        end

        // the flip starts once the snoop is answered or its bound has passed
        flip_stage = "flip while port 0 holds";
        snoop_open_at_go = u_host.snoop_pending(line_of_addr(targets[0]));
        flip_fire(page, 1'b1);
        do apb_read(RegFlipStatus, status); while (status[0] && cycle < flip_started + flip_time_limit() + 64);
        flip_limit = flip_time_limit();
        if (!status[0]) flip_took = cycle - flip_started;
      end
    join

    flip_stage = "port 0 open";
    rsp_ready_pct[0] = 100;
    opened = cycle;
    drain();
    drained = cycle;
    wait_snoops();
    if (status[0]) flip_poll(FlipLimit, status);
    flip_end = flip_took != '1 ? flip_took : cycle - flip_started;
    why = flip_expect.finish(status);
    check(why == "", {"flip of the page:", why});

    $display("RESULT chain_reply_hold %s: snoop answered after %0d cycles (bound %0d), other ports %s, flip %s (stated %0d, snoop %s at GO), every request done %0d cycles after port 0 opened, flip ended with status %b %0d cycles after GO",
             BuildName, snoop_time(targets[0]), FlipSnoopBound,
             others_done == '1 ? $sformatf("still open after %0d cycles of hold", opened - released) :
             $sformatf("done %0d cycles after the release", others_done - released),
             flip_took == '1 ? $sformatf("still busy %0d cycles after GO", flip_limit + 64) :
             $sformatf("ended %0d cycles after GO", flip_took), flip_limit, snoop_open_at_go ? "open" : "answered",
             drained - opened, status[3:0], flip_end);
    check_snoop_time(targets[0], FlipSnoopBound, "snoop of a line whose chain replies a held port keeps");
    check(others_done != '1, $sformatf("requests of ports 1 to %0d still open after port 0 held its responses for %0d cycles",
                                       Ports - 1, PortHoldCycles));
    check(flip_took != '1 && flip_took <= flip_limit + FlipPollSlack,
          $sformatf("flip to device bias %s, stated time %0d", flip_took == '1 ?
                    $sformatf("still busy %0d cycles after GO", flip_limit + 64) :
                    $sformatf("ended %0d cycles after GO", flip_took), flip_limit));
    foreach (targets[f]) close_slot(410 + f);
    expect_counters(flips + 1, aborts + (status[3] ? 1 : 0), "flip of the page");
    read_back();
    flush_and_compare(page, page + 48'(4096), "page after the hold");
    flip_test_end();
    minimum_checks = ChainFamilies * (ChainRunLength + 4 * (Ports - 1));
  endtask

  // three READs of one port ahead of a chain, one line per family and class
  task automatic test_three_reads_chain();
    localparam int unsigned PerPort = 2;
    localparam int unsigned Reads = 3;
    class_e classes[3];
    string names[3];
    classes = '{CLASS_HOST, CLASS_HOST_BIAS, CLASS_DEV_BIAS};
    names = '{"host memory line", "host-bias line", "device-bias line"};
    start_test();
    counters_clear();
    set_axi_latency(300);
    u_host.exclusive_pct = 0;
    u_host.extra_delay_max = 100;
    foreach (classes[c]) begin
      for (int unsigned f = 0; f < ChainFamilies; f++) begin
        logic [AddrWidth-1:0] addr;
        longint unsigned chains_before[ChainBuckets];
        longint unsigned chains_after[ChainBuckets];
        string what;
        int slot;
        int bucket;
        addr = class_addr(classes[c], 3900 + 8 * c + f) + 48'(8 * ((3 * c + f + 1) % WordsPerLine));
        slot = 420 + 4 * c + f;
        what = $sformatf("%s after three READs of a %s", family_name(f), names[c]);
        for (int b = 0; b < ChainBuckets; b++) read_counter(RegCntChain + 12'(8 * b), chains_before[b]);
        open_slot(slot, addr);

        // the reads reach the bank well ahead of the atomics, which all arrive before the fill
        for (int r = 0; r < int'(Reads); r++) send_checked_read(0, slot);
        while (queued() != 0) @(posedge clk);
        wait_cycles(24);
        hold_issue = 1'b1;
        for (int p = 0; p < Ports; p++) begin
          for (int k = 0; k < int'(PerPort); k++) send(p, family_request(f, addr), MODE_ORDER, slot);
        end
        @(posedge clk);
        hold_issue = 1'b0;
        drain();
        close_slot(slot);

        for (int b = 0; b < ChainBuckets; b++) read_counter(RegCntChain + 12'(8 * b), chains_after[b]);
        bucket = chain_bucket(Ports * PerPort);
        for (int b = 0; b < ChainBuckets; b++) begin
          check(chains_after[b] - chains_before[b] == (b == bucket ? 1 : 0),
                $sformatf("%s: CNT_CHAIN_%0d rose by %0d, expected %0d (one chain of %0d atomics)", what, b,
                          chains_after[b] - chains_before[b], b == bucket ? 1 : 0, Ports * PerPort));
        end
      end
    end
    set_axi_latency(32);
    read_back();
    minimum_checks = 9 * (Ports * PerPort + Reads + 6);
  endtask

  // every port streams reads and adds at two lines of one bank while their page flips
  bit pair_stream_on;
  int pair_stream_slots[2];
  int unsigned pair_atomic_every;
  int unsigned pair_sent[Ports];

  initial begin
    forever begin
      @(posedge clk);
      if (pair_stream_on) begin
        for (int p = 0; p < Ports; p++) begin
          if (port_queue[p].size() < HotQueueDepth) begin
            int slot;
            slot = pair_stream_slots[(pair_sent[p] + p) % 2];
            if ((pair_sent[p] / 2) % pair_atomic_every == pair_atomic_every - 1) begin
              send(p, make_atomic(OP_ADD, 1'b1, slot_addr[slot], 64'(pair_sent[p] + 1)), MODE_ORDER, slot);
            end else begin
              send_checked_read(p, slot);
            end
            pair_sent[p]++;
          end
        end
      end
    end
  end

  task automatic test_flip_two_lines_stream();
    int unsigned ratios[2];
    ratios = '{4, 256};
    flip_commit_start(16 * FlipLimit);
    foreach (ratios[r]) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] lines[2];
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned took;
      longint unsigned limit;
      int unsigned bank;
      page = class_addr(CLASS_HOST_BIAS, 64 * (3700 + r));
      bank = (r + 1) % Cfg.num_banks;
      lines[0] = page_line_in_bank(page, bank, 0);
      lines[1] = page_line_in_bank(page, bank, 1);
      for (int i = 0; i < LinesPerPage; i++) begin
        if (page_line(page, i) != lines[0] && page_line(page, i) != lines[1]) send(i % Ports, make_read(page_line(page, i)));
      end
      u_host.exclusive_pct = 100;
      u_host.modified_pct = 0;
      drain();
      flip_counters(flips, aborts);
      flip_arm(page);

      flip_stage = $sformatf("two lines of bank %0d with an ADD in every %0d requests", bank, ratios[r]);
      u_host.exclusive_pct = 0;
      u_host.modified_pct = 50;
      foreach (lines[l]) begin
        open_slot(430 + 2 * r + l, lines[l] + 48'(8 * (2 + l)));
        pair_stream_slots[l] = 430 + 2 * r + l;
      end
      pair_atomic_every = ratios[r];
      foreach (pair_sent[p]) pair_sent[p] = 0;
      pair_stream_on = 1'b1;
      wait_cycles(HotStreamLead);

      fork
        begin
          wait_cycles(HotStreamAfterGo);
          pair_stream_on = 1'b0;
        end
        begin
          flip_fire(page, 1'b1);
          flip_finish(flip_stage, status);
          limit = flip_time_limit();
          took = cycle - flip_started;
          if (status[0]) flip_poll(FlipLimit, status);
        end
      join
      drain();
      $display("RESULT flip_two_lines_stream %s: %s, flip ended %s after %0d cycles from GO, stated %0d, %0d requests streamed",
               BuildName, flip_stage, status[3] ? "ABORTED" : "DONE", took, limit, pair_sent.sum());
      check(!status[0], $sformatf("%s: flip still busy %0d cycles after GO", flip_stage, took));
      check(table_bit(page), $sformatf("%s: page not device bias after the flip", flip_stage));
      expect_counters(flips + 1, aborts, flip_stage);
      foreach (lines[l]) close_slot(430 + 2 * r + l);
    end
    read_back();
    flip_test_end();
    minimum_checks = 40;
  endtask

  // a read answered from the reply store while its port is answered in every cycle
  longint unsigned drain_read_at;
  bit drain_watch_on;
  longint unsigned drain_port_replies;

  always @(negedge clk) begin
    if (rst_n && drain_watch_on && port_rsp_valid[0] && port_rsp_ready[0]
        && in_flight[0].exists(port_rsp[0].tag)) begin
      drain_port_replies++;
      if (in_flight[0][port_rsp[0].tag].item.slot == DrainReadSlot) drain_read_at = cycle;
    end
  end

  task automatic test_reply_drain_hot_port();
    localparam int unsigned HotWord = 3;
    int unsigned bank;
    logic [AddrWidth-1:0] cold;
    logic [AddrWidth-1:0] hot;
    logic [AddrWidth-1:0] hits[$];
    longint unsigned opened;
    longint unsigned give_up;
    longint unsigned filled;
    longint unsigned waited;
    longint unsigned replies_in_wait;
    start_test();
    host_log.delete();
    host_log_on = 1'b1;
    bank = 1 % Cfg.num_banks;
    cold = class_line_in_bank(CLASS_HOST, 3800, bank, 0);
    hot = class_line_in_bank(CLASS_DEV_BIAS, 3800, bank, 0) + 48'(8 * HotWord);
    for (int i = 1; i <= int'(LaneSlots); i++) hits.push_back(class_line_in_bank(CLASS_DEV_BIAS, 3800, bank, i));
    send(0, make_write(hot, random_line(), '1));
    foreach (hits[i]) send(0, make_read(hits[i]));
    drain();

    // the read misses on a held grant, then the port's lane in the bank fills
    rsp_ready_pct[0] = 0;
    u_host.hold_line[line_of_addr(cold)] = 1'b1;
    send(0, make_read(cold), MODE_PREDICT, DrainReadSlot);
    wait_request(cold, HREQ_RD_SHARED, 1, 2000);
    check(host_ops(cold, HREQ_RD_SHARED) == 1, "the READ that misses sent no RD_SHARED");
    foreach (hits[i]) begin
      if (i < LaneLines) send(0, make_read(hits[i]));
      else send(0, make_write(hits[i], random_line(), '1));
    end
    while (queued() != 0) @(posedge clk);
    wait_cycles(64);

    // the fill answers the read while the lane is full
    u_host.hold_line.delete(line_of_addr(cold));
    give_up = cycle + 4000;
    while (!grant_taken.exists(line_of_addr(cold)) && cycle < give_up) @(posedge clk);
    check(grant_taken.exists(line_of_addr(cold)), "the READ's grant was never taken");
    wait_cycles(64);
    check(in_flight[0].size() == LaneSlots + 1,
          $sformatf("port 0 has %0d requests open before it opens, expected %0d", in_flight[0].size(),
                    LaneSlots + 1));

    // port 0 opens with the hot stream on its bank behind it
    open_slot(DrainHotSlot, hot);
    for (int i = 0; i < int'(DrainHotPerPort); i++) begin
      for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_ADD, 1'b1, hot, 64'(i + 1)), MODE_ORDER, DrainHotSlot);
    end
    drain_read_at = '1;
    drain_port_replies = 0;
    drain_watch_on = 1'b1;
    rsp_ready_pct[0] = 100;
    opened = cycle;
    while (drain_read_at == '1 && cycle < opened + 4 * DrainLimit) @(posedge clk);
    replies_in_wait = drain_port_replies;
    wait_cycles(2 * DrainLimit);
    waited = drain_read_at == '1 ? '1 : drain_read_at - opened;
    drain_watch_on = 1'b0;
    $display("RESULT reply_drain_hot_port %s: stored READ reply %s, port 0 took %0d replies by then and %0d in the %0d cycles after it opened",
             BuildName, waited == '1 ? $sformatf("not taken %0d cycles after port 0 opened", 4 * DrainLimit) :
             $sformatf("taken %0d cycles after port 0 opened", waited), replies_in_wait, drain_port_replies,
             cycle - opened);
    check(waited != '1 && waited <= DrainLimit,
          $sformatf("stored READ reply of port 0 %s, limit %0d", waited == '1 ?
                    $sformatf("not taken %0d cycles after the port opened", 4 * DrainLimit) :
                    $sformatf("taken %0d cycles after the port opened", waited), DrainLimit));
    for (int p = 0; p < Ports; p++) port_queue[p].delete();
    drain();
    close_slot(DrainHotSlot);

    // a second read filled while the stream already answers the port in every cycle
    cold = class_line_in_bank(CLASS_HOST, 3800, bank, 1);
    u_host.hold_line[line_of_addr(cold)] = 1'b1;
    send(0, make_read(cold), MODE_PREDICT, DrainReadSlot);
    wait_request(cold, HREQ_RD_SHARED, 1, 2000);
    check(host_ops(cold, HREQ_RD_SHARED) == 1, "the second READ that misses sent no RD_SHARED");
    open_slot(DrainHotSlot + 1, hot);
    for (int i = 0; i < int'(DrainStreamPerPort); i++) begin
      for (int p = 0; p < Ports; p++) send(p, make_atomic(OP_ADD, 1'b1, hot, 64'(i + 1)), MODE_ORDER, DrainHotSlot + 1);
    end
    wait_cycles(DrainStreamLead);
    drain_read_at = '1;
    drain_port_replies = 0;
    drain_watch_on = 1'b1;
    u_host.hold_line.delete(line_of_addr(cold));
    give_up = cycle + 4000;
    while (!grant_taken.exists(line_of_addr(cold)) && cycle < give_up) @(posedge clk);
    check(grant_taken.exists(line_of_addr(cold)), "the second READ's grant was never taken");
    filled = grant_taken.exists(line_of_addr(cold)) ? grant_taken[line_of_addr(cold)] : cycle;
    drain_port_replies = 0;
    while (drain_read_at == '1 && cycle < filled + 4 * DrainLimit) @(posedge clk);
    waited = drain_read_at == '1 ? '1 : drain_read_at - filled;
    replies_in_wait = drain_port_replies;
    drain_watch_on = 1'b0;
    $display("RESULT reply_drain_hot_port %s: READ filled under the stream %s, port 0 took %0d replies in the %0d cycles from the grant, %0d requests still queued on port 0",
             BuildName, waited == '1 ? $sformatf("not taken %0d cycles after its grant", 4 * DrainLimit) :
             $sformatf("taken %0d cycles after its grant", waited), replies_in_wait, cycle - filled,
             port_queue[0].size());
    check(port_queue[0].size() != 0, "the stream on port 0 ended before the second READ was answered");
    check(waited != '1 && waited <= DrainLimit,
          $sformatf("READ of port 0 filled under the stream %s, limit %0d", waited == '1 ?
                    $sformatf("not taken %0d cycles after its grant", 4 * DrainLimit) :
                    $sformatf("taken %0d cycles after its grant", waited), DrainLimit));
    for (int p = 0; p < Ports; p++) port_queue[p].delete();
    drain();
    close_slot(DrainHotSlot + 1);
    read_back();
    minimum_checks = LaneSlots + 4 * Ports;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "chain_reply_hold") begin
      test_matched = 1'b1;
      test_chain_reply_hold();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "three_reads_chain") begin
      test_matched = 1'b1;
      test_three_reads_chain();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_two_lines_stream") begin
      test_matched = 1'b1;
      test_flip_two_lines_stream();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reply_drain_hot_port") begin
      test_matched = 1'b1;
      test_reply_drain_hot_port();
      test_done = 1'b1;
    end
  end
