`ifdef NTW_SMALL
  localparam int unsigned FlipSnoopBound = 3126;
`else
  localparam int unsigned FlipSnoopBound = 3118;
`endif
  localparam logic [11:0] RegFlipPageLo = 12'h050;
  localparam logic [11:0] RegFlipPageHi = 12'h054;
  localparam logic [11:0] RegFlipCmd = 12'h058;
  localparam logic [11:0] RegFlipStatus = 12'h05C;
  localparam int unsigned FlipLimit = 60000;
  localparam logic [11:0] RegCntFlipAbort = 12'h150;
  localparam int unsigned TableWordBytes = 8;

  // snoop timer at the link ports
  bit snoop_timer_on;
  longint unsigned snoop_taken[logic [SnoopIdWidth-1:0]];
  line_addr_t snoop_line[logic [SnoopIdWidth-1:0]];
  bit snoop_flagged[logic [SnoopIdWidth-1:0]];
  longint unsigned snoop_slowest;
  longint unsigned snoops_timed;
  longint unsigned snoop_busy_cycles;
  longint unsigned snoop_idle_cycles;
  bit snoop_gap_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_taken.delete();
      snoop_line.delete();
      snoop_flagged.delete();
    end else if (snoop_timer_on) begin
      if (host_snp_rsp_valid && host_snp_rsp_ready) begin
        logic [SnoopIdWidth-1:0] id;
        id = host_snp_rsp.id;
        if (snoop_taken.exists(id)) begin
          longint unsigned took;
          took = cycle - snoop_taken[id];
          snoops_timed++;
          if (took > snoop_slowest) snoop_slowest = took;
          check(took <= FlipSnoopBound,
                $sformatf("snoop %0d of line %h answered after %0d cycles, bound %0d", id,
                          {snoop_line[id], 6'b0}, took, FlipSnoopBound));
          snoop_taken.delete(id);
          snoop_line.delete(id);
          snoop_flagged.delete(id);
        end
      end
      if (host_snp_valid && host_snp_ready) begin
        snoop_taken[host_snp.id] = cycle;
        snoop_line[host_snp.id] = host_snp.line_addr;
        snoop_flagged[host_snp.id] = 1'b0;
      end
      foreach (snoop_taken[id]) begin
        if (!snoop_flagged[id] && cycle - snoop_taken[id] > FlipSnoopBound) begin
          snoop_flagged[id] = 1'b1;
          fail($sformatf("snoop %0d of line %h still unanswered %0d cycles after its transfer", id,
                         {snoop_line[id], 6'b0}, cycle - snoop_taken[id]));
        end
      end
      if (snoop_gap_count) begin
        if (snoop_taken.size() != 0) snoop_busy_cycles++;
        else snoop_idle_cycles++;
      end
    end
  end

  // host requests per line while logging is on
  bit host_log_on;
  host_req_op_e host_log[line_addr_t][$];

  always @(posedge clk) begin
    if (rst_n && host_log_on && host_req_valid && host_req_ready) begin
      host_log[host_req.line_addr].push_back(host_req.op);
    end
  end

  // cycle watchdog of the whole test
  longint unsigned flip_deadline;
  string flip_stage;

  always @(posedge clk) begin
    if (flip_deadline != 0 && cycle > flip_deadline) begin
      fail($sformatf("test watchdog: stage '%s' still running at cycle %0d", flip_stage, cycle));
      $display("  host waiting on %0d requests, %0d snoops outstanding, %0d port requests",
               u_host.waiting.size(), u_host.snoop_out.size(), flight_total);
      foreach (u_host.waiting[i]) begin
        if (i < 8) $display("  %s line %h", u_host.waiting[i].op.name(),
                            {u_host.waiting[i].line_addr, 6'b0});
      end
      flip_deadline = 0;
      finish(1'b1);
    end
  end

  task automatic flip_test_start(int unsigned limit);
    start_test();
    u_host.snoop_bound = FlipSnoopBound;
    snoop_slowest = 0;
    snoops_timed = 0;
    snoop_timer_on = 1'b1;
    flip_deadline = cycle + limit;
    flip_stage = "setup";
  endtask

  task automatic flip_test_end();
    flip_stage = "end";
    wait_snoops();
    check(snoop_taken.size() == 0, $sformatf("%0d snoops unanswered at the end", snoop_taken.size()));
    $display("snoops timed %0d, slowest %0d cycles, bound %0d", snoops_timed, snoop_slowest,
             FlipSnoopBound);
    flip_deadline = 0;
  endtask

  // page and table helpers
  function automatic logic [AddrWidth-1:0] page_line(logic [AddrWidth-1:0] page, int unsigned line);
    /*verilator no_inline_task*/
    return {page[AddrWidth-1:PageOffsetWidth], 12'b0} + 48'(64 * line);
  endfunction

  function automatic logic [AddrWidth-1:0] word_page(int unsigned word, int unsigned page);
    /*verilator no_inline_task*/
    return DevBase + 48'(64 * word + page) * 4096;
  endfunction

  function automatic bit table_bit(logic [AddrWidth-1:0] addr);
    int unsigned page;
    logic [AddrWidth-1:0] word_addr;
    line_t line;
    page = (addr - DevBase) >> PageOffsetWidth;
    word_addr = BiasBase + 48'(TableWordBytes * (page / 64));
    line = device_store.read(word_addr >> LineOffsetWidth);
    return line[8*word_addr[5:0] + page % 64];
  endfunction

  function automatic void set_table_word(int unsigned word, bit device_bias);
    logic [AddrWidth-1:0] word_addr;
    line_t line;
    word_addr = BiasBase + 48'(TableWordBytes * word);
    line = device_store.read(word_addr >> LineOffsetWidth);
    line[8*word_addr[5:0]+:64] = device_bias ? '1 : '0;
    device_store.write(word_addr >> LineOffsetWidth, line, '1);
  endfunction

  function automatic int unsigned lines_held_by_device(logic [AddrWidth-1:0] page);
    int unsigned count;
    count = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (int'(u_host.state_of(page_line(page, i) >> LineOffsetWidth)) == 2) count++;
    end
    return count;
  endfunction

  task automatic flip_go(logic [AddrWidth-1:0] page, bit to_device);
    apb_write(RegFlipPageLo, page[31:0] & 32'hFFFF_F000);
    apb_write(RegFlipPageHi, 32'(page[47:32]));
    apb_write(RegFlipCmd, {30'b0, to_device, 1'b1});
  endtask

  // polls give_up BUSY falls or the cycle limit passes
  task automatic flip_poll(int unsigned limit, output logic [31:0] status);
    longint unsigned give_up;
    give_up = cycle + limit;
    do apb_read(RegFlipStatus, status); while (status[0] && cycle < give_up);
  endtask

  task automatic flip_counter(output longint unsigned value);
    read_counter(RegCntFlip, value);
  endtask

  // waits for CNT_FLIP to reach a value
  task automatic flips_reach(longint unsigned target, int unsigned limit, string what);
    longint unsigned value;
    longint unsigned give_up;
    give_up = cycle + limit;
    do flip_counter(value); while (value < target && cycle < give_up);
    check(value == target, $sformatf("%s: CNT_FLIP reads %0d, expected %0d", what, value, target));
  endtask

  function automatic int unsigned host_ops(logic [AddrWidth-1:0] addr, host_req_op_e op);
    int unsigned count;
    line_addr_t line_addr;
    count = 0;
    line_addr = addr >> LineOffsetWidth;
    if (host_log.exists(line_addr)) begin
      foreach (host_log[line_addr][i]) begin
        if (host_log[line_addr][i] == op) count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned host_requests(logic [AddrWidth-1:0] addr);
    line_addr_t line_addr;
    line_addr = addr >> LineOffsetWidth;
    return host_log.exists(line_addr) ? host_log[line_addr].size() : 0;
  endfunction

  // lines of a page brought in E, clean, through the ports
  task automatic hold_page_clean(logic [AddrWidth-1:0] page, int unsigned skip);
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 0;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (i != skip) send(i % Ports, make_read(page_line(page, i)));
    end
    drain();
  endtask

  // evicts a line with misses to host memory lines of its bank and set
  task automatic evict_line(logic [AddrWidth-1:0] addr);
    line_addr_t line_addr;
    int unsigned bank;
    int unsigned set;
    line_addr = addr >> LineOffsetWidth;
    bank = bank_of(line_addr, BankBits);
    set = set_of(line_addr, BankBits, SetBits);
    for (int i = 0; i < 2 * Ways; i++) send(i % Ports, make_read(set_addr(CLASS_HOST, bank, set, 300 + i)));
    drain();
  endtask

  // a host-to-device flip whose one missing line is granted late, while line 1 is either chosen
  // for eviction (lines of a flipping page are skipped) or range-invalidated (the flip aborts)
  task automatic reacquire_case(bit by_range);
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] lost;
    logic [AddrWidth-1:0] late;
    logic [31:0] status;
    longint unsigned requests_before;
    flip_test_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * 12);
    lost = page_line(page, 1);
    late = page_line(page, 63);
    hold_page_clean(page, 63);

    flip_stage = "acquire";
    host_log.delete();
    host_log_on = 1'b1;
    u_host.hold_line[late >> LineOffsetWidth] = 1'b1;
    flip_go(page, 1'b1);
    wait_cycles(400);
    check(host_ops(late, HREQ_RD_OWN) == 1, "the flip sent no RD_OWN for the one line not held");
    apb_read(RegFlipStatus, status);
    check(status[0], "flip not busy while one of its grants is held");

    flip_stage = by_range ? "range invalidate" : "eviction";
    if (by_range) begin
      range_op(lost, lost + 64, 1'b1);
    end else begin
      evict_line(lost);
      check(int'(u_host.state_of(lost >> LineOffsetWidth)) == 2, "a line of the flipping page was evicted");
    end
    wait_cycles(20);

    flip_stage = "end";
    u_host.hold_line.delete(late >> LineOffsetWidth);
    flip_poll(FlipLimit, status);
    check(status[3:0] == (by_range ? 4'b1010 : 4'b0010),
          $sformatf("flip with line 1 %s: status %b, expected %s", by_range ? "invalidated" : "chosen for eviction",
                    status[3:0], by_range ? "ABORTED" : "DONE"));
    check(host_ops(lost, HREQ_RD_OWN) == 0, "line 1 was acquired again");
    host_log_on = 1'b0;
    wait_snoops();
    drain();
    check(table_bit(page) == !by_range, $sformatf("table bit %0d after the flip", table_bit(page)));
    // line 1 is held E, and a range invalidate drops a clean line without a message
    check(lines_held_by_device(page) == LinesPerPage,
          $sformatf("host records %0d of the page's lines as held by the device after the flip",
                    lines_held_by_device(page)));

    // a device-bias page needs nothing from the host, a host-bias one asks for line 1 again
    requests_before = u_host.requests_seen;
    for (int i = 0; i < 8; i++) send(i % Ports, make_atomic(OP_ADD, 1'b1, page_line(page, i), 64'(i + 1)));
    drain();
    check(u_host.requests_seen == requests_before + (by_range ? 1 : 0),
          $sformatf("%0d host requests for atomics to the page after the flip", u_host.requests_seen - requests_before));
    read_back();
    flip_test_end();
    minimum_checks = 30;
  endtask

  task automatic test_flip_reacquire_evict();
    reacquire_case(1'b0);
  endtask

  task automatic test_flip_reacquire_range();
    reacquire_case(1'b1);
  endtask

  // snoops to several device-bias pages in a row, each starting a flip back to host bias
  task automatic test_flip_snoop_pages();
    localparam int unsigned Pages = 16;
    localparam int unsigned DirtyLines = 32;
    longint unsigned flips_before;
    longint unsigned requests_before;
    logic [AddrWidth-1:0] first_page;
    flip_test_start(8 * FlipLimit);
    first_page = class_addr(CLASS_DEV_BIAS, 64 * 16);
    for (int page = 0; page < Pages; page++) begin
      for (int i = 0; i < DirtyLines; i++) begin
        send((page + i) % Ports, make_write(page_line(first_page + 48'(4096 * page), 2 * i),
                                            random_line(), '1));
      end
    end
    drain();
    flip_counter(flips_before);

    flip_stage = "snoops";
    for (int page = 0; page < Pages; page++) begin
      u_host.snoop(page_line(first_page + 48'(4096 * page), 2 * (page % DirtyLines)) >> LineOffsetWidth,
                   SNP_INV, 0);
    end
    wait_snoops();
    for (int page = 0; page < Pages; page++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(first_page + 48'(4096 * page), 2 * (page % DirtyLines));
      check(u_host.snoop_data_seen[addr >> LineOffsetWidth],
            $sformatf("snoop of dirty device-bias line %h answered without data", addr));
      check(u_host.snoop_data[addr >> LineOffsetWidth] === model.read(addr >> LineOffsetWidth),
            $sformatf("snoop data of device-bias line %h differs from the reference model", addr));
    end

    flip_stage = "flips";
    flips_reach(flips_before + Pages, FlipLimit, "snoop-started flips of 16 pages");
    for (int page = 0; page < Pages; page++) begin
      check(!table_bit(first_page + 48'(4096 * page)),
            $sformatf("table bit of page %0d still device bias after its snoop-started flip", page));
    end
    check(store_mismatches(first_page, first_page + 48'(4096 * Pages), "snooped pages") == 0,
          "dirty lines of the snooped pages missing from device memory");

    // every page is host bias now
    requests_before = u_host.requests_seen;
    for (int page = 0; page < Pages; page++) begin
      send(page % Ports, make_atomic(OP_ADD, 1'b1, page_line(first_page + 48'(4096 * page), 1), 64'd5));
    end
    drain();
    check(u_host.requests_seen == requests_before + Pages,
          $sformatf("%0d host requests for atomics to %0d host-bias lines",
                    u_host.requests_seen - requests_before, Pages));
    read_back();
    flip_test_end();
    minimum_checks = 100;
  endtask

  // a snoop to the last line of a page under a command flip to host bias
  task automatic test_flip_snoop_walk();
    flip_test_start(8 * FlipLimit);
    for (int round = 0; round < 2; round++) begin
      logic [AddrWidth-1:0] page;
      logic [31:0] status;
      page = class_addr(CLASS_DEV_BIAS, 64 * (40 + round));
      for (int i = 0; i < LinesPerPage; i++) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
      drain();
      flip_stage = "walk";
      flip_go(page, 1'b0);
      wait_cycles(4 + 30 * round);
      u_host.snoop(page_line(page, 63) >> LineOffsetWidth, SNP_INV, 0);
      flip_poll(FlipLimit, status);
      check(!status[0] && status[1] && !status[2], $sformatf("flip to host bias: status %b", status[2:0]));
      wait_snoops();
      if (u_host.snoop_data_seen[page_line(page, 63) >> LineOffsetWidth]) begin
        check(u_host.snoop_data[page_line(page, 63) >> LineOffsetWidth] === model.read(page_line(page, 63) >> LineOffsetWidth),
              "snoop data of a line in a page flipping to host bias differs from the reference model");
      end
      check(!table_bit(page), "table bit still device bias after the flip to host bias");
      check(store_mismatches(page, page + 4096, "walked page") == 0,
            "dirty lines of the page missing from device memory after the flip");
    end
    read_back();
    flip_test_end();
    minimum_checks = 40;
  endtask

  // snoops to pages of 64 table lines that the bias cache does not hold, behind one miss's table read
  localparam int unsigned SnoopTableWord = 2048;
  localparam int unsigned SnoopPages = 64;
  localparam int unsigned ReadsAheadStated = 64;
  localparam int unsigned WordsPerTableLine = 8;

  // table reads on manager 0 in the order presented
  bit table_order_on;
  logic [AddrWidth-1:0] table_order[$];

  always @(posedge clk) begin
    if (rst_n && table_order_on && axi_ar_valid[0] && axi_ar_ready[0]) begin
      logic [AddrWidth-1:0] addr;
      addr = {axi_ar[0].addr[AddrWidth-1:LineOffsetWidth], 6'b0};
      if (addr >= BiasBase && addr - BiasBase < (DevSize >> PageOffsetWidth) / 8) table_order.push_back(addr);
    end
  end

  function automatic logic [AddrWidth-1:0] snoop_table_line(int unsigned index);
    /*verilator no_inline_task*/
    return BiasBase + 48'(TableWordBytes * (SnoopTableWord + WordsPerTableLine * index));
  endfunction

  function automatic logic [AddrWidth-1:0] snoop_table_target(int unsigned index);
    /*verilator no_inline_task*/
    return page_line(word_page(SnoopTableWord + WordsPerTableLine * index, index), (3 * index) % LinesPerPage);
  endfunction

  task automatic test_flip_snoop_table_reads();
    int unsigned most_ahead;
    longint unsigned flips_before;
    flip_test_start(8 * FlipLimit);
    for (int i = 0; i <= SnoopPages; i++) set_table_word(SnoopTableWord + WordsPerTableLine * i, 1'b1);
    flip_counter(flips_before);

    // the miss's table read is presented first, then every snoop needs a read of its own
    flip_stage = "miss";
    table_order.delete();
    table_order_on = 1'b1;
    send(0, make_read(snoop_table_target(SnoopPages)));
    while (table_order.size() == 0 && cycle < flip_deadline) @(posedge clk);
    flip_stage = "snoops";
    for (int i = 0; i < SnoopPages; i++) u_host.snoop(snoop_table_target(i) >> LineOffsetWidth, SNP_INV, 0);
    wait_snoops();
    drain();
    table_order_on = 1'b0;

    most_ahead = 0;
    for (int i = 0; i < SnoopPages; i++) begin
      int ahead;
      ahead = -1;
      foreach (table_order[k]) if (ahead < 0 && table_order[k] == snoop_table_line(i)) ahead = k;
      check(ahead >= 0, $sformatf("snoop %0d: its table line %h was never read", i, snoop_table_line(i)));
      if (ahead > int'(most_ahead)) most_ahead = ahead;
      check(!u_host.snoop_data_seen[snoop_table_target(i) >> LineOffsetWidth],
            "snoop of a device-bias line not held answered with data");
    end
    $display("%0d table reads in all, most ahead of a snoop's own read %0d, stated limit %0d, slowest snoop %0d cycles",
             table_order.size(), most_ahead, ReadsAheadStated, snoop_slowest);
    check(most_ahead <= ReadsAheadStated,
          $sformatf("%0d table reads ahead of a snoop's read, the bound allows %0d", most_ahead, ReadsAheadStated));
    check(most_ahead >= ReadsAheadStated,
          $sformatf("at most %0d table reads ahead of a snoop's read, so the bound's %0d is not reached",
                    most_ahead, ReadsAheadStated));
    flips_reach(flips_before + SnoopPages, FlipLimit, "snoop-started flips of 64 pages");
    for (int i = 0; i < SnoopPages; i++) begin
      check(!table_bit(snoop_table_target(i)), $sformatf("page of snoop %0d still device bias", i));
    end
    read_back();
    flip_test_end();
    minimum_checks = 3 * SnoopPages;
  endtask

  // link events of one page, printed when a snoop answer does not fit the host directory
  bit link_watch_on;
  logic [AddrWidth-1:0] link_watch_page;
  string link_events[line_addr_t][$];
  int unsigned link_surprises;
  int unsigned link_before_grant;
  int unsigned link_taken;
  int unsigned link_acquires;

  function automatic bit link_watched(line_addr_t line_addr);
    return link_watch_on && (line_addr >> 6) == (link_watch_page >> PageOffsetWidth);
  endfunction

  function automatic void link_note(line_addr_t line_addr, string what);
    link_events[line_addr].push_back($sformatf("%0d %s, directory %0d", cycle, what,
                                               int'(u_host.state_of(line_addr))));
  endfunction

  always @(negedge clk) begin
    if (rst_n && link_watch_on) begin
      if (host_req_valid && host_req_ready && link_watched(host_req.line_addr)) begin
        link_note(host_req.line_addr, $sformatf("%s id %h", host_req.op.name(), host_req.id));
        if (host_req.op inside {HREQ_RD_OWN, HREQ_UPGRADE}) link_acquires++;
      end
      if (host_rsp_valid && host_rsp_ready && u_host.send_line.size() != 0
          && link_watched(u_host.send_line[0])) begin
        link_note(u_host.send_line[0], $sformatf("%s id %h data %0d", host_rsp.op.name(), host_rsp.id,
                                                 host_rsp.has_data));
      end
      if (host_snp_valid && host_snp_ready && link_watched(host_snp.line_addr)) begin
        link_note(host_snp.line_addr, $sformatf("%s id %0d taken", host_snp.op.name(), host_snp.id));
      end
      for (int m = 0; m < Managers; m++) begin
        if (axi_aw_valid[m] && axi_aw_ready[m] && link_watched(axi_aw[m].addr >> LineOffsetWidth)) begin
          link_note(axi_aw[m].addr >> LineOffsetWidth, "AXI write");
        end
      end
      if (host_snp_rsp_valid && host_snp_rsp_ready && u_host.snoop_out.exists(host_snp_rsp.id)) begin
        line_addr_t line_addr;
        int unsigned state;
        bit busy;
        line_addr = u_host.snoop_out[host_snp_rsp.id].line_addr;
        state = int'(u_host.snoop_out[host_snp_rsp.id].state);
        busy = u_host.line_busy.exists(line_addr);
        if (link_watched(line_addr)) begin
          if (u_host.snoop_out[host_snp_rsp.id].modified_after && !host_snp_rsp.has_data) link_before_grant++;
          if (state == 2) link_taken++;
          link_note(line_addr, $sformatf("%s id %0d data %0d, state at snoop %0d", host_snp_rsp.op.name(),
                                         host_snp_rsp.id, host_snp_rsp.has_data, state));
          if ((host_snp_rsp.has_data && state != 2) || (host_snp_rsp.op == SRSP_S && state == 0 && !busy)) begin
            link_surprises++;
            if (link_surprises <= 6) begin
              $display("link events of line %h:", {line_addr, 6'b0});
              foreach (link_events[line_addr][i]) begin
                if (i + 14 >= link_events[line_addr].size()) $display("  %s", link_events[line_addr][i]);
              end
            end
          end
        end
      end
    end
  end

  // a host that keeps a snoop to the page in flight while the page flips to device bias
  bit snoop_stream_on;
  logic [AddrWidth-1:0] snoop_stream_page;

  initial begin
    int unsigned next_line;
    next_line = 0;
    forever begin
      @(posedge clk);
      if (snoop_stream_on) begin
        int unsigned in_flight;
        in_flight = u_host.snoop_list.size();
        foreach (u_host.snoop_out[id]) begin
          if (u_host.snoop_out[id].line_addr >> 6 == snoop_stream_page >> PageOffsetWidth) in_flight++;
        end
        if (in_flight < 2) begin
          line_addr_t line_addr;
          line_addr = page_line(snoop_stream_page, next_line) >> LineOffsetWidth;
          if (!u_host.snooping_line.exists(line_addr)) u_host.snoop(line_addr, SNP_SHARED, 0);
          next_line = (next_line + 5) % LinesPerPage;
        end
      end
    end
  end

  task automatic test_flip_snoop_starve();
    logic [AddrWidth-1:0] page;
    logic [31:0] status;
    longint unsigned started;
    longint unsigned took;
    longint unsigned aborts_before;
    longint unsigned aborts;
    flip_test_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * 14);
    u_host.modified_pct = 100;
    for (int i = 0; i < 16; i++) send(i % Ports, make_write(page_line(page, 4 * i), random_line(), '1));
    drain();

    flip_stage = "flip under snoops";
    link_watch_page = page;
    link_watch_on = 1'b1;
    snoop_stream_page = page;
    snoop_stream_on = 1'b1;
    wait_cycles(100);
    snoop_busy_cycles = 0;
    snoop_idle_cycles = 0;
    snoop_gap_count = 1'b1;
    link_taken = 0;
    link_acquires = 0;
    read_counter(RegCntFlipAbort, aborts_before);
    flip_go(page, 1'b1);
    started = cycle;
    reset_answer_time();
    flip_poll(FlipLimit, status);
    took = cycle - started;
    snoop_gap_count = 1'b0;
    snoop_stream_on = 1'b0;
    $display("snoop to the page outstanding in %0d of %0d cycles of the flip", snoop_busy_cycles,
             snoop_busy_cycles + snoop_idle_cycles);
    $display("snoops took %0d lines the host recorded as held by the device, and %0d RD_OWN or UPGRADE were sent for the page",
             link_taken, link_acquires);
    check(snoop_idle_cycles * 10 < snoop_busy_cycles,
          "the host model left the page without a snoop in flight too often");
    check(status[3:0] == 4'b1010,
          $sformatf("flip to device bias under a stream of snoops: status %b after %0d cycles, expected ABORTED",
                    status[3:0], took));
    check(took <= flip_time_limit() + 8,
          $sformatf("flip under snoops ended after %0d cycles, stated time %0d", took, flip_time_limit()));
    wait_snoops();
    read_counter(RegCntFlipAbort, aborts);
    check(aborts == aborts_before + 1, $sformatf("CNT_FLIP_ABORT rose by %0d", aborts - aborts_before));
    check(!table_bit(page), "table bit of the page changed by an aborted flip");
    if (status[0]) begin
      flip_poll(FlipLimit, status);
      $display("flip status %b once the snoops stopped", status[2:0]);
    end
    link_watch_on = 1'b0;
    $display("%0d snoop answers that do not fit the host directory, %0d answered without data before a GRANT_M",
             link_surprises, link_before_grant);
    read_back();
    flip_test_end();
    minimum_checks = 30;
  endtask

  // register and port outcomes of command flips that the specification fixes
  task automatic test_flip_outcomes();
    logic [AddrWidth-1:0] page;
    logic [31:0] status;
    logic [31:0] rdata;
    bit slverr;
    longint unsigned flips_before;
    longint unsigned requests_before;
    longint unsigned writes_before;
    flip_test_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * 20);

    // lines not held, in S, in E and in M before a flip to device bias
    u_host.exclusive_pct = 0;
    for (int i = 16; i < 32; i++) send(i % Ports, make_read(page_line(page, i)));
    drain();
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 0;
    for (int i = 32; i < 48; i++) send(i % Ports, make_read(page_line(page, i)));
    drain();
    for (int i = 48; i < 64; i++) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
    drain();
    apb_write(RegIrqStatus, 32'h4);
    flip_counter(flips_before);

    flip_stage = "to device";
    host_log.delete();
    host_log_on = 1'b1;
    u_host.hold_line[page_line(page, 0) >> LineOffsetWidth] = 1'b1;
    flip_go(page, 1'b1);
    apb_read(RegFlipStatus, status);
    check(status[0] && !status[1] && !status[2], $sformatf("status %b just after GO", status[2:0]));

    // a second GO while busy is refused and ignored
    apb_access(1'b1, RegFlipCmd, 32'h3, rdata, slverr);
    check(slverr, "GO while a flip is busy did not get PSLVERR");
    wait_cycles(200);
    u_host.hold_line.delete(page_line(page, 0) >> LineOffsetWidth);
    flip_poll(FlipLimit, status);
    check(!status[0] && status[1] && !status[2], $sformatf("flip to device: status %b", status[2:0]));
    apb_read(RegIrqStatus, rdata);
    check(rdata[2], "IRQ_STATUS.FLIP_DONE clear after a flip");
    apb_write(RegIrqStatus, 32'h4);
    host_log_on = 1'b0;
    for (int i = 0; i < LinesPerPage; i++) begin
      logic [AddrWidth-1:0] addr;
      addr = page_line(page, i);
      if (i < 16) begin
        check(host_ops(addr, HREQ_RD_OWN) == 1 && host_requests(addr) == 1,
              $sformatf("line %0d (not held) sent %0d requests, %0d of them RD_OWN, expected one RD_OWN",
                        i, host_requests(addr), host_ops(addr, HREQ_RD_OWN)));
      end else if (i < 32) begin
        check(host_ops(addr, HREQ_UPGRADE) == 1 && host_requests(addr) == 1,
              $sformatf("line %0d (S) sent %0d requests, %0d of them UPGRADE, expected one UPGRADE",
                        i, host_requests(addr), host_ops(addr, HREQ_UPGRADE)));
      end else begin
        check(host_requests(addr) == 0,
              $sformatf("line %0d held in %s sent %0d requests during the flip", i, i < 48 ? "E" : "M",
                        host_requests(addr)));
      end
    end
    check(lines_held_by_device(page) == LinesPerPage,
          $sformatf("host records %0d of 64 lines as held after the flip to device bias",
                    lines_held_by_device(page)));
    check(table_bit(page), "table bit not device bias after the flip to device bias");
    flips_reach(flips_before + 1, 2000, "flip to device bias");

    // the page needs nothing from the host now
    requests_before = u_host.requests_seen;
    for (int i = 0; i < 16; i++) send(i % Ports, make_atomic(OP_ADD, 1'b1, page_line(page, 4 * i), 64'(i)));
    drain();
    check(u_host.requests_seen == requests_before, "an atomic to the device-bias page asked the host");

    // a flip to the bias the page has changes nothing
    flip_stage = "no change";
    requests_before = u_host.requests_seen;
    writes_before = axi_write_beats();
    flip_go(page, 1'b1);
    flip_poll(FlipLimit, status);
    check(!status[0] && status[1] && !status[2], $sformatf("flip to the same bias: status %b", status[2:0]));
    check(u_host.requests_seen == requests_before, "a flip to the same bias sent host messages");
    check(table_bit(page), "a flip to the same bias changed the table bit");

    // a page outside the window is refused
    flip_stage = "refused";
    requests_before = u_host.requests_seen;
    writes_before = axi_write_beats();
    flip_go(HostBase, 1'b1);
    flip_poll(FlipLimit, status);
    check(!status[0] && status[1] && status[2], $sformatf("flip outside the window: status %b", status[2:0]));
    check(u_host.requests_seen == requests_before, "a refused flip sent host messages");
    check(axi_write_beats() == writes_before, "a refused flip wrote device memory");

    // back to host bias: dirty lines reach device memory and no host message is sent
    flip_stage = "to host";
    for (int i = 0; i < 16; i++) send(i % Ports, make_write(page_line(page, 4 * i + 1), random_line(), '1));
    drain();
    flip_counter(flips_before);
    requests_before = u_host.requests_seen;
    flip_go(page, 1'b0);
    apb_read(RegFlipStatus, status);
    if (status[0]) check(!status[1], "DONE of the last flip not cleared by the next GO");
    flip_poll(FlipLimit, status);
    check(!status[0] && status[1] && !status[2], $sformatf("flip to host: status %b", status[2:0]));
    check(u_host.requests_seen == requests_before, "a flip to host bias sent host messages");
    check(!table_bit(page), "table bit still device bias after the flip to host bias");
    check(store_mismatches(page, page + 4096, "page after the flip to host") == 0,
          "dirty lines missing from device memory after the flip to host bias");
    flips_reach(flips_before + 1, 2000, "flip to host bias");
    host_log.delete();
    host_log_on = 1'b1;
    for (int i = 0; i < 8; i++) send(i % Ports, make_atomic(OP_ADD, 1'b1, page_line(page, 8 * i + 2), 64'd3));
    drain();
    host_log_on = 1'b0;
    for (int i = 0; i < 8; i++) begin
      check(host_ops(page_line(page, 8 * i + 2), HREQ_RD_OWN) == 1,
            $sformatf("atomic to line %0d after the flip to host bias sent no RD_OWN", 8 * i + 2));
    end
    read_back();
    flip_test_end();
    minimum_checks = 150;
  endtask

  // a snoop timed across the completion of a flip to device bias; either answer is allowed,
  // but the final bias must follow the order in which the flips started
  task automatic test_flip_table_order();
    flip_test_start(16 * FlipLimit);
    u_host.modified_pct = 100;
    for (int round = 0; round < 12; round++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] snooped;
      logic [31:0] status;
      longint unsigned flips_before;
      longint unsigned requests_before;
      bit host_way;
      page = class_addr(CLASS_HOST_BIAS, 64 * (60 + round));
      snooped = page_line(page, 5);
      for (int i = 0; i < LinesPerPage; i++) send(i % Ports, make_write(page_line(page, i), random_line(), '1));
      drain();
      flip_counter(flips_before);

      flip_stage = $sformatf("round %0d", round);
      host_log.delete();
      host_log_on = 1'b1;
      flip_go(page, 1'b1);
      wait_cycles(3 * round);
      u_host.snoop(snooped >> LineOffsetWidth, SNP_INV, 0);
      wait_snoops();
      flip_poll(FlipLimit, status);
      check(!status[0] && status[1] && !status[2], $sformatf("round %0d: status %b", round, status[2:0]));
      // a snoop checked before the commit aborts the flip, and one checked after starts a flip back
      host_way = status[3];
      check(u_host.snoop_data_seen[snooped >> LineOffsetWidth]
            && u_host.snoop_data[snooped >> LineOffsetWidth] === model.read(snooped >> LineOffsetWidth),
            $sformatf("round %0d: snoop of a dirty line without the model's data", round));
      flips_reach(flips_before + (host_way ? 1 : 2), FlipLimit,
                  $sformatf("round %0d, snoop answered %s", round, host_way ? "host bias" : "device bias"));
      host_log_on = 1'b0;
      $display("round %0d: snoop %0d cycles after GO answered the %s way", round, 3 * round,
               host_way ? "host-bias" : "device-bias");
      if (host_way) begin
        check(host_ops(snooped, HREQ_RD_OWN) == 0, $sformatf("round %0d: snooped line acquired again", round));
        check(!table_bit(page), $sformatf("round %0d: table bit device bias after an aborted flip", round));
        check(lines_held_by_device(page) == LinesPerPage - 1,
              $sformatf("round %0d: host records %0d of 64 lines as held", round, lines_held_by_device(page)));
      end else begin
        check(!table_bit(page), $sformatf("round %0d: table bit device bias after the snoop-started flip",
                                          round));
        check(store_mismatches(page, page + 4096, "page after the snoop-started flip") == 0,
              $sformatf("round %0d: dirty lines missing from device memory", round));
      end
      requests_before = u_host.requests_seen;
      send(round % Ports, make_atomic(OP_ADD, 1'b1, page_line(page, 9), 64'd1));
      drain();
      check(u_host.requests_seen == requests_before + (host_way ? 0 : 1),
            $sformatf("round %0d: atomic after the flips sent %0d host requests, bias should be %s", round,
                      u_host.requests_seen - requests_before, host_way ? "device" : "host"));
    end
    read_back();
    flip_test_end();
    minimum_checks = 150;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "flip_reacquire_evict") begin
      test_matched = 1'b1;
      test_flip_reacquire_evict();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_reacquire_range") begin
      test_matched = 1'b1;
      test_flip_reacquire_range();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_pages") begin
      test_matched = 1'b1;
      test_flip_snoop_pages();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_walk") begin
      test_matched = 1'b1;
      test_flip_snoop_walk();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_table_reads") begin
      test_matched = 1'b1;
      test_flip_snoop_table_reads();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_snoop_starve") begin
      test_matched = 1'b1;
      test_flip_snoop_starve();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_outcomes") begin
      test_matched = 1'b1;
      test_flip_outcomes();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_table_order") begin
      test_matched = 1'b1;
      test_flip_table_order();
      test_done = 1'b1;
    end
  end
