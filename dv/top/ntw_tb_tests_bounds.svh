  localparam int unsigned PortHoldCycles = 20000;
  // response lane entries per port in a bank, of which at most six hold lines
  localparam int unsigned LaneSlots = 10;
  localparam int unsigned LaneLines = 6;
  localparam int unsigned BiasLookupRow = 4;
`ifdef NTW_SMALL
  localparam int unsigned FillPassRow = 16;
`else
  localparam int unsigned FillPassRow = 12;
`endif
  localparam int ReadCaptureBase = 100000;

  // reads whose word of an order-checked slot goes into the serial-order search as a LOAD
  int read_order_slot[int];

  function automatic void send_checked_read(int unsigned p, int slot);
    read_order_slot[ReadCaptureBase + slot] = slot;
    send(p, make_read(slot_addr[slot]), MODE_CAPTURE, ReadCaptureBase + slot);
  endfunction

  function automatic void record_read(int unsigned p, flight_t entry, rsp_t message);
    int slot;
    logic [AddrWidth-1:0] addr;
    line_t expected;
    bit same;
    slot = read_order_slot[entry.item.slot];
    addr = slot_addr[slot];
    checkers[slot].record(p, make_atomic(OP_LOAD, 1'b1, addr, '0), message.status, message.data,
                          entry.accepted);
    expected = model.read(addr >> LineOffsetWidth);
    same = 1'b1;
    for (int w = 0; w < WordsPerLine; w++) begin
      if (w != int'(addr[5:3]) && message.data[64*w+:64] !== expected[64*w+:64]) same = 1'b0;
    end
    check(same, $sformatf("port %0d READ %h tag %0d: words outside the checked word differ from the reference model",
                          p, addr, message.tag));
  endfunction

  always @(negedge clk) begin
    if (rst_n && read_order_slot.size() != 0) begin
      for (int p = 0; p < Ports; p++) begin
        if (port_rsp_valid[p] && port_rsp_ready[p] && in_flight[p].exists(port_rsp[p].tag)) begin
          flight_t entry;
          entry = in_flight[p][port_rsp[p].tag];
          if (entry.item.mode == MODE_CAPTURE && read_order_slot.exists(entry.item.slot)) begin
            record_read(p, entry, port_rsp[p]);
          end
        end
      end
    end
  end

  // port 0 parks a write and an atomic behind a held grant, then holds its responses while the
  // host snoops the line
  task automatic test_port_hold_snoop();
    localparam int Slot = 300;
    localparam int unsigned TargetWord = 2;
    localparam int unsigned WrittenWord = 5;
    logic [AddrWidth-1:0] target;
    logic [AddrWidth-1:0] word_addr;
    logic [AddrWidth-1:0] hits[$];
    logic [ByteEnWidth-1:0] enables;
    logic [WordsPerLine-1:0] read_mask;
    line_addr_t line_addr;
    int unsigned bank;
    int unsigned index;
    longint unsigned released;
    longint unsigned others_done;
    longint unsigned opened;
    bit others_open;
    flip_commit_start(8 * FlipLimit);
    target = class_addr(CLASS_HOST, 64 * 3100 + 9);
    word_addr = target + 48'(8 * TargetWord);
    line_addr = target >> LineOffsetWidth;
    bank = bank_of(line_addr, BankBits);
    enables = '0;
    enables[8*WrittenWord+:8] = '1;
    read_mask = '1;
    read_mask[TargetWord] = 1'b0;
    read_mask[WrittenWord] = 1'b0;

    // hits in the target's bank, enough to fill port 0's lane there
    index = 0;
    while (hits.size() < LaneSlots) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(CLASS_DEV_BIAS, 64 * 3120 + index);
      if (bank_of(addr >> LineOffsetWidth, BankBits) == bank) hits.push_back(addr);
      index++;
    end
    foreach (hits[i]) send(0, make_read(hits[i]));
    drain();

    flip_stage = "miss with a held grant";
    open_slot(Slot, word_addr);
    u_host.hold_line[line_addr] = 1'b1;
    send(1 % Ports, make_atomic(OP_ADD, 1'b1, word_addr, 64'd3), MODE_ORDER, Slot);
    wait_request(target, HREQ_RD_OWN, 1, 2000);
    check(host_ops(target, HREQ_RD_OWN) == 1, "the ADD that misses sent no RD_OWN");

    flip_stage = "write and atomic parked";
    send(0, make_write(target, random_line(), enables), MODE_PREDICT, 0, '1);
    send(0, make_atomic(OP_ADD, 1'b1, word_addr, 64'd40), MODE_ORDER, Slot);
    while (queued() != 0) @(posedge clk);
    wait_cycles(32);

    flip_stage = "port 0 held";
    rsp_ready_pct[0] = 0;
    // six reads take the port's line share, so writes fill the rest of its lane
    foreach (hits[i]) begin
      if (i < LaneLines) send(0, make_read(hits[i]));
      else send(0, make_write(hits[i], random_line(), '1), MODE_PREDICT, 0, '1);
    end
    while (queued() != 0) @(posedge clk);
    wait_cycles(32);
    for (int p = 1; p < Ports; p++) begin
      send(p, make_read(target), MODE_PREDICT, 0, read_mask);
      send(p, make_atomic(OP_LOAD, 1'b1, word_addr, '0), MODE_ORDER, Slot);
      send(p, make_atomic(OP_ADD, 1'b1, word_addr, 64'(500 + p)), MODE_ORDER, Slot);
    end
    while (queued() != 0) @(posedge clk);
    wait_cycles(16);

    u_host.snoop_on_grant[line_addr] = SNP_INV;
    u_host.snoop_on_grant_delay = 4;
    u_host.hold_line.delete(line_addr);
    released = cycle;
    others_done = '1;

    // the hold is deliberate, so the response watchdog restarts in each of its cycles
    while (cycle < released + PortHoldCycles) begin
      @(posedge clk);
      last_progress = cycle;
      others_open = 1'b0;
      for (int p = 1; p < Ports; p++) if (in_flight[p].size() != 0) others_open = 1'b1;
      if (!others_open && others_done == '1) others_done = cycle;
    end

    flip_stage = "port 0 open";
    rsp_ready_pct[0] = 100;
    opened = cycle;
    drain();
    wait_snoops();
    u_host.snoop_on_grant_delay = 0;
    $display("port 0 held %0d cycles from the grant's release, other ports' requests %s, snoop answered %0d cycles after its transfer, port 0 done %0d cycles after it opened",
             opened - released, others_done == '1 ? "still open when port 0 opened" :
             $sformatf("done %0d cycles after the release", others_done - released), snoop_time(target),
             cycle - opened);
    check(u_host.snoop_cycles.exists(line_addr), "the snoop of the line was never presented");
    check_snoop_time(target, FlipSnoopBound, "snoop of a line with requests of a held port parked on it");
    check(others_done != '1, $sformatf("requests of ports 1 to %0d to the line still open after port 0 held its responses for %0d cycles",
                                       Ports - 1, PortHoldCycles));
    close_slot(Slot);
    read_back();
    flip_test_end();
    minimum_checks = 3 * Ports + 2 * LaneSlots;
  endtask

  // every port streams reads and adds to one line of a page while the page flips to device bias
  localparam int unsigned HotStreamLead = 400;
  localparam int unsigned HotStreamAfterGo = 12000;
  localparam int unsigned HotQueueDepth = 2;
  bit hot_stream_on;
  int hot_stream_slot;
  int unsigned hot_atomic_every;
  int unsigned hot_sent[Ports];

  initial begin
    forever begin
      @(posedge clk);
      if (hot_stream_on) begin
        for (int p = 0; p < Ports; p++) begin
          if (port_queue[p].size() < HotQueueDepth) begin
            if (hot_sent[p] % hot_atomic_every == hot_atomic_every - 1) begin
              send(p, make_atomic(OP_ADD, 1'b1, slot_addr[hot_stream_slot], 64'(hot_sent[p] + 1)), MODE_ORDER,
                   hot_stream_slot);
            end else begin
              send_checked_read(p, hot_stream_slot);
            end
            hot_sent[p]++;
          end
        end
      end
    end
  end

  task automatic test_flip_hot_line();
    int unsigned ratios[3];
    // an add takes the line to M and ends the shared phase of its MSHR, so sparser adds keep
    // the MSHR live for longer
    ratios = '{4, 256, 2048};
    flip_commit_start(16 * FlipLimit);
    foreach (ratios[r]) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] hot;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned go_cycle;
      longint unsigned took;
      longint unsigned limit;
      string outcome;
      page = class_addr(CLASS_HOST_BIAS, 64 * (3300 + r));
      hot = page_line(page, 63) + 48'(8 * (3 + r));
      hold_page(page, 63, 0);
      flip_counters(flips, aborts);
      flip_arm(page);

      flip_stage = $sformatf("stream with an ADD in every %0d requests", ratios[r]);
      u_host.exclusive_pct = 0;
      u_host.modified_pct = 50;
      open_slot(310 + r, hot);
      hot_stream_slot = 310 + r;
      hot_atomic_every = ratios[r];
      foreach (hot_sent[p]) hot_sent[p] = 0;
      hot_stream_on = 1'b1;
      wait_cycles(HotStreamLead);

      fork
        begin
          wait_cycles(HotStreamAfterGo);
          hot_stream_on = 1'b0;
        end
        begin
          flip_fire(page, 1'b1);
          go_cycle = flip_started;
          flip_finish(flip_stage, status);
          limit = flip_time_limit();
          if (status[0]) flip_poll(FlipLimit, status);
          took = cycle - go_cycle;
        end
      join
      drain();
      outcome = status[3] ? "ABORTED" : "DONE";
      $display("%s: flip ended %s after %0d cycles from GO, stated %0d, %0d requests streamed",
               flip_stage, outcome, took, limit, hot_sent.sum());
      check(!status[0], $sformatf("%s: flip still busy %0d cycles after GO", flip_stage, took));
      check(table_bit(page), $sformatf("%s: page not device bias after the flip", flip_stage));
      expect_counters(flips + 1, aborts, flip_stage);
      close_slot(310 + r);
    end
    read_back();
    flip_test_end();
    minimum_checks = 40;
  endtask

  // snoops that miss the bias cache stay in flight while a snoop-started walk of a device-bias
  // page reaches its table write with misses to the page waiting
  task automatic test_flip_snoop_table_writes();
    localparam int unsigned DirtyLines = 8;
    localparam int unsigned MissLines = 16;
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] snooped;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned taken;
    longint unsigned missed;
    longint unsigned misses_done;
    longint unsigned miss_bound;
    longint unsigned answer;
    longint unsigned give_up;
    flip_limits_start(16 * FlipLimit);
    set_memory_latency(SlowMemory);
    page = class_addr(CLASS_DEV_BIAS, 64 * 3400);
    snooped = page_line(page, 40);

    // the page's table word cached and some of its lines DD
    for (int i = 0; i < DirtyLines; i++) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
    drain();
    flip_counters(flips, aborts);

    flip_stage = "snoop table reads in flight";
    u_host.snoop_window = 64;
    u_host.device_data_pct = 0;
    table_stream_next = 0;
    table_stream_on = 1'b1;
    while (u_host.snoop_out.size() < 60 && cycle < flip_deadline) @(posedge clk);
    wait_cycles(300);

    flip_stage = "snoop-started walk with misses waiting";
    end_watch_page = page;
    end_watch_cycle = '1;
    quiet_line[snooped >> LineOffsetWidth] = 1'b1;
    u_host.snoop(snooped >> LineOffsetWidth, SNP_INV, 0);
    while (!snoop_transfer_at.exists(snooped >> LineOffsetWidth) && cycle < flip_deadline) @(posedge clk);
    taken = snoop_transfer_at[snooped >> LineOffsetWidth];
    for (int i = 0; i < MissLines; i++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(page, 16 + i);
      unique case (i % 4)
        0: send(i % Ports, make_write(addr, random_line(), '1));
        1: send(i % Ports, make_atomic(OP_ADD, 1'b1, addr + 8, 64'(i)));
        default: send(i % Ports, make_read(addr));
      endcase
    end
    while (queued() != 0) @(posedge clk);
    missed = cycle;
    give_up = taken + 8 * WalkTime;
    while (flight_total != 0 && cycle < give_up) @(posedge clk);
    misses_done = flight_total == 0 ? cycle : '1;
    table_stream_on = 1'b0;

    flip_stage = "stream stopped";
    drain();
    wait_snoops();
    while (end_watch_cycle == '1 && cycle < flip_deadline) @(posedge clk);
    u_host.snoop_window = 60;
    answer = longest_answer > 64'(u_host.latency) ? longest_answer : 64'(u_host.latency);
    miss_bound = WalkTime + answer + BiasLookupRow + FillPassRow;
    $display("walk ended %0d cycles after its snoop's transfer (stated %0d), misses accepted by %0d cycles after it, done %s%0d cycles after it (limit %0d), %0d snoop table reads",
             end_watch_cycle - taken, WalkTime, missed - taken, misses_done == '1 ? "more than " : "",
             misses_done == '1 ? give_up - taken : misses_done - taken, miss_bound, table_read_list.size());
    check(end_watch_cycle != '1 && end_watch_cycle - taken <= WalkTime,
          $sformatf("snoop-started walk ended %0d cycles after its snoop's transfer, stated %0d",
                    end_watch_cycle - taken, WalkTime));
    check(misses_done != '1 && misses_done - taken <= miss_bound,
          $sformatf("misses to the flipping page done %s%0d cycles after the snoop's transfer, limit %0d",
                    misses_done == '1 ? "more than " : "", misses_done == '1 ? give_up - taken : misses_done - taken,
                    miss_bound));
    check(!table_bit(page), "page still device bias after its snoop-started flip");
    expect_counters(flips + 1, aborts, "snoop-started flip");
    set_memory_latency(32);
    read_back();
    flip_test_end();
    minimum_checks = 2 * MissLines;
  endtask

  // two READs of one port, then every port's atomics of one family to one word of the same cold
  // line; each family has a line of its own so that each fill carries one chain
  task automatic test_two_reads_chain();
    localparam int unsigned PerPort = 2;
    class_e classes[3];
    string names[3];
    int unsigned families[4];
    classes = '{CLASS_HOST, CLASS_HOST_BIAS, CLASS_DEV_BIAS};
    names = '{"host memory line", "host-bias line", "device-bias line"};
    families = '{0, 1, 2, 3};
    start_test();
    counters_clear();
    set_axi_latency(300);
    u_host.exclusive_pct = 0;
    u_host.extra_delay_max = 100;
    foreach (classes[c]) begin
      foreach (families[f]) begin
        logic [AddrWidth-1:0] addr;
        longint unsigned chains_before[ChainBuckets];
        longint unsigned chains_after[ChainBuckets];
        longint unsigned groups_before;
        longint unsigned groups_after;
        string what;
        int slot;
        int bucket;
        addr = class_addr(classes[c], 3500 + 8 * c + f) + 48'(8 * ((3 * c + f) % WordsPerLine));
        slot = 320 + 4 * c + f;
        what = $sformatf("%s after two READs of a %s", family_name(families[f]), names[c]);
        for (int b = 0; b < ChainBuckets; b++) read_counter(RegCntChain + 12'(8 * b), chains_before[b]);
        read_counter(RegCntGroup + 12'(8 * (Ports - 1)), groups_before);
        open_slot(slot, addr);

        // both reads reach the bank well ahead of the atomics, which all arrive before the fill
        send_checked_read(0, slot);
        send_checked_read(0, slot);
        while (queued() != 0) @(posedge clk);
        wait_cycles(24);
        hold_issue = 1'b1;
        for (int p = 0; p < Ports; p++) begin
          for (int k = 0; k < int'(PerPort); k++) send(p, family_request(families[f], addr), MODE_ORDER, slot);
        end
        @(posedge clk);
        hold_issue = 1'b0;
        drain();
        close_slot(slot);

        for (int b = 0; b < ChainBuckets; b++) read_counter(RegCntChain + 12'(8 * b), chains_after[b]);
        read_counter(RegCntGroup + 12'(8 * (Ports - 1)), groups_after);
        bucket = chain_bucket(Ports * PerPort);
        for (int b = 0; b < ChainBuckets; b++) begin
          check(chains_after[b] - chains_before[b] == (b == bucket ? 1 : 0),
                $sformatf("%s: CNT_CHAIN_%0d rose by %0d, expected %0d (one chain of %0d atomics)", what, b,
                          chains_after[b] - chains_before[b], b == bucket ? 1 : 0, Ports * PerPort));
        end
        check(groups_after - groups_before == PerPort,
              $sformatf("%s: CNT_GROUP_%0d rose by %0d, expected %0d", what, Ports, groups_after - groups_before,
                        PerPort));
      end
    end
    set_axi_latency(32);
    check_counters("two reads then a chain");
    read_back();
    minimum_checks = 12 * (Ports * PerPort + 8);
  endtask

  initial begin
    wait (test_go);
    if (test_name == "port_hold_snoop") begin
      test_matched = 1'b1;
      test_port_hold_snoop();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_hot_line") begin
      test_matched = 1'b1;
      test_flip_hot_line();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_table_writes") begin
      test_matched = 1'b1;
      test_flip_snoop_table_writes();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "two_reads_chain") begin
      test_matched = 1'b1;
      test_two_reads_chain();
      test_done = 1'b1;
    end
  end
