  // a flip's table line that answers every read with SLVERR, while snoops and a miss wait for the
  // table unit
  localparam int unsigned FailFlipPage = 1029;
  localparam int unsigned FailSnoopPage = 2055;
  localparam int unsigned FailReadPage = 2595;
  localparam int unsigned FailLaterPage = 3100;
  localparam int unsigned FailCleanLine = 3;
  localparam int unsigned FailFlipSnoopLine = 20;
  localparam int unsigned FailSnoopLine = 7;
  localparam int unsigned FailReadLine = 5;
  localparam int unsigned FailLaterLine = 11;
  localparam int unsigned FailCheckCount = 2;
  localparam int unsigned FailCheckLines[FailCheckCount] = '{9, 10};
  localparam int unsigned FailMemoryLatency = 32;
  localparam int unsigned FailHostLatency = 30;
  localparam int unsigned FailHostExtra = 10;
  localparam int FailSlotBase = 1700;
  localparam int unsigned FailTakeLimit = 100;
  // a command flip to host bias (interface specification, Bias flips and the host): its probe
  // and its update's read each as the command's table read, and the walk's other rows
  localparam int unsigned FailCommandRead = 1219;
  localparam int unsigned FailWalkTableRead = 816;
  localparam int unsigned FailToHostTime = 2 * FailCommandRead + WalkTime - FailWalkTableRead;
`ifdef NTW_SMALL
  localparam int unsigned FailMshrLifetime = 3386;
`else
  localparam int unsigned FailMshrLifetime = 4098;
`endif

  // table traffic, snoops, slotted port requests and the flip's end
  bit failing_watch_on;
  longint unsigned failing_reads_at[line_addr_t][$];
  longint unsigned failing_writes_at[line_addr_t][$];
  line_addr_t failing_write_line[logic [7:0]];
  longint unsigned failing_write_done[line_addr_t];
  longint unsigned failing_snoop_taken[line_addr_t];
  longint unsigned failing_snoop_answer[line_addr_t];
  longint unsigned failing_slot_accepted[int];
  longint unsigned failing_slot_replied[int];
  longint unsigned failing_go_at;
  longint unsigned failing_irq_at;

  always @(negedge clk) begin
    if (rst_n && failing_watch_on) begin
      if (axi_ar_valid[0] && axi_ar_ready[0]
          && is_table_line({axi_ar[0].addr[AddrWidth-1:LineOffsetWidth], 6'b0})) begin
        failing_reads_at[axi_ar[0].addr[AddrWidth-1:LineOffsetWidth]].push_back(cycle);
      end
      if (axi_aw_valid[0] && axi_aw_ready[0]
          && is_table_line({axi_aw[0].addr[AddrWidth-1:LineOffsetWidth], 6'b0})) begin
        failing_writes_at[axi_aw[0].addr[AddrWidth-1:LineOffsetWidth]].push_back(cycle);
        failing_write_line[8'(axi_aw[0].id)] = axi_aw[0].addr[AddrWidth-1:LineOffsetWidth];
      end
      if (axi_b_valid[0] && axi_b_ready[0] && failing_write_line.exists(8'(axi_b[0].id))) begin
        failing_write_done[failing_write_line[8'(axi_b[0].id)]] = cycle;
        failing_write_line.delete(8'(axi_b[0].id));
      end
      if (host_snp_valid && host_snp_ready) failing_snoop_taken[host_snp.line_addr] = cycle;
      if (host_snp_rsp_valid && host_snp_rsp_ready && u_host.snoop_out.exists(host_snp_rsp.id)) begin
        failing_snoop_answer[u_host.snoop_out[host_snp_rsp.id].line_addr] = cycle;
      end
      for (int p = 0; p < Ports; p++) begin
        if (port_req_valid[p] && port_req_ready[p] && presented[p].slot >= FailSlotBase) begin
          failing_slot_accepted[presented[p].slot] = cycle;
        end
        if (port_rsp_valid[p] && port_rsp_ready[p] && in_flight[p].exists(port_rsp[p].tag)
            && in_flight[p][port_rsp[p].tag].item.slot >= FailSlotBase) begin
          failing_slot_replied[in_flight[p][port_rsp[p].tag].item.slot] = cycle;
        end
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == RegFlipCmd && apb_pwdata[0]) begin
        failing_go_at = cycle;
      end
      if (irq && failing_irq_at == '1) failing_irq_at = cycle;
    end
  end

  function automatic void failing_memory_timing();
    g_mem[0].u_mem.latency = FailMemoryLatency;
    g_mem[0].u_mem.reorder = 1'b0;
`ifndef NTW_SMALL
    g_mem[1].u_mem.latency = FailMemoryLatency;
    g_mem[1].u_mem.reorder = 1'b0;
    g_mem[2].u_mem.latency = FailMemoryLatency;
    g_mem[2].u_mem.reorder = 1'b0;
    g_mem[3].u_mem.latency = FailMemoryLatency;
    g_mem[3].u_mem.reorder = 1'b0;
`endif
  endfunction

  function automatic line_addr_t table_line_of(int unsigned page);
    /*verilator no_inline_task*/
    return (BiasBase + 48'(TableWordBytes * (page / 64))) >> LineOffsetWidth;
  endfunction

  function automatic line_addr_t window_line(int unsigned page, int unsigned line);
    /*verilator no_inline_task*/
    return page_line(window_page(page), line) >> LineOffsetWidth;
  endfunction

  // reads of a table line transferred from one cycle up to another, both included
  function automatic int unsigned reads_between(line_addr_t line_addr, longint unsigned first,
                                                longint unsigned last);
    int unsigned count;
    count = 0;
    if (failing_reads_at.exists(line_addr)) begin
      foreach (failing_reads_at[line_addr][i]) begin
        if (failing_reads_at[line_addr][i] >= first && failing_reads_at[line_addr][i] <= last) count++;
      end
    end
    return count;
  endfunction

  // a long list keeps its first and last entries
  function automatic string reads_text(line_addr_t line_addr);
    longint unsigned shown[$];
    int unsigned count;
    count = failing_reads_at.exists(line_addr) ? failing_reads_at[line_addr].size() : 0;
    if (count <= 12) return count == 0 ? cycle_list(shown) : cycle_list(failing_reads_at[line_addr]);
    for (int i = 0; i < 6; i++) shown.push_back(failing_reads_at[line_addr][i]);
    return $sformatf("%s ... %0d, %0d reads in all", cycle_list(shown), failing_reads_at[line_addr][count - 1], count);
  endfunction

  // failed reads of a line as "taken/answered" pairs
  function automatic string failed_text(line_addr_t line_addr);
    string text;
    int unsigned count;
    text = "";
    count = 0;
    foreach (g_mem[0].u_mem.failed_reads[i]) begin
      if (g_mem[0].u_mem.failed_reads[i].line_addr == line_addr) begin
        if (count < 6) begin
          text = {text, text == "" ? "" : ", ", $sformatf("%0d/%s", g_mem[0].u_mem.failed_reads[i].taken,
                                                           cycle_text(g_mem[0].u_mem.failed_reads[i].answered))};
        end
        count++;
      end
    end
    if (count > 6) text = {text, $sformatf(" ... %0d failed reads in all", count)};
    return text == "" ? "none" : text;
  endfunction

  function automatic int unsigned failed_before(line_addr_t line_addr, longint unsigned last);
    int unsigned count;
    count = 0;
    foreach (g_mem[0].u_mem.failed_reads[i]) begin
      if (g_mem[0].u_mem.failed_reads[i].line_addr == line_addr && g_mem[0].u_mem.failed_reads[i].answered <= last) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic longint unsigned snoop_answer_time(line_addr_t line_addr);
    if (!failing_snoop_taken.exists(line_addr) || !failing_snoop_answer.exists(line_addr)) return '1;
    return failing_snoop_answer[line_addr] - failing_snoop_taken[line_addr];
  endfunction

  function automatic string snoop_text(line_addr_t line_addr);
    if (!failing_snoop_taken.exists(line_addr)) return "never transferred";
    if (!failing_snoop_answer.exists(line_addr)) begin
      return $sformatf("transferred at %0d and unanswered at %0d", failing_snoop_taken[line_addr], cycle);
    end
    return $sformatf("transferred at %0d and answered at %0d (%0d cycles)", failing_snoop_taken[line_addr],
                     failing_snoop_answer[line_addr], snoop_answer_time(line_addr));
  endfunction

  task automatic wait_taken(line_addr_t line_addr);
    longint unsigned give_up;
    give_up = cycle + FailTakeLimit;
    while (!failing_snoop_taken.exists(line_addr) && cycle < give_up) @(posedge clk);
    check(failing_snoop_taken.exists(line_addr),
          $sformatf("SNP_INV of line %h not taken within %0d cycles", {line_addr, 6'b0}, FailTakeLimit));
  endtask

  task automatic wait_answered(line_addr_t line_addr);
    longint unsigned give_up;
    if (!failing_snoop_taken.exists(line_addr)) return;
    give_up = failing_snoop_taken[line_addr] + FlipSnoopBound + 8;
    while (!failing_snoop_answer.exists(line_addr) && cycle < give_up) @(posedge clk);
  endtask

  task automatic test_table_read_fails();
    logic [AddrWidth-1:0] flip_page;
    logic [AddrWidth-1:0] read_addr;
    line_addr_t flip_table;
    line_addr_t snoop_table;
    line_addr_t read_table;
    line_addr_t later_table;
    line_addr_t snoop_line;
    line_addr_t flip_snoop_line;
    line_addr_t later_line;
    line_t flip_table_before;
    line_t snoop_table_before;
    line_t later_before;
    line_t later_expected;
    logic [31:0] status;
    logic [31:0] last0;
    logic [31:0] last1;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned go_cycle;
    longint unsigned first_failure;
    longint unsigned probe_at;
    longint unsigned flip_end;
    longint unsigned read_limit;
    longint unsigned read_took;
    longint unsigned give_up;
    longint unsigned snoop_failure;
    longint unsigned later_snooped;
    longint unsigned record_took;
    int unsigned flip_reads;
    int unsigned flip_failed;
    bit reached;
    string what;
    flip_test_start(2 * RecordBound + 4 * FlipLimit);
    failing_memory_timing();
    u_host.latency = FailHostLatency;
    u_host.extra_delay_max = FailHostExtra;
    u_host.writeback_latency = FailHostLatency + FailHostExtra;
    read_limit = FailMshrLifetime + AcceptToLookup + FailHostLatency + FailHostExtra;

    flip_page = window_page(FailFlipPage);
    flip_table = table_line_of(FailFlipPage);
    snoop_table = table_line_of(FailSnoopPage);
    read_table = table_line_of(FailReadPage);
    later_table = table_line_of(FailLaterPage);
    snoop_line = window_line(FailSnoopPage, FailSnoopLine);
    flip_snoop_line = window_line(FailFlipPage, FailFlipSnoopLine);
    later_line = window_line(FailLaterPage, FailLaterLine);
    read_addr = page_line(window_page(FailReadPage), FailReadLine);
    check({flip_table, 6'b0} == BiasBase + 48'h80 && {snoop_table, 6'b0} == BiasBase + 48'h100
          && {read_table, 6'b0} == BiasBase + 48'h140 && later_table != flip_table && later_table != snoop_table
          && later_table != read_table, "table lines of the case are not at +0x80, +0x100 and +0x140");

    // the table before the first request to the window
    set_page_bias(FailFlipPage, 1'b1);
    set_page_bias(FailSnoopPage, 1'b1);
    set_page_bias(FailLaterPage, 1'b1);
    failing_reads_at.delete();
    failing_writes_at.delete();
    failing_write_line.delete();
    failing_write_done.delete();
    failing_snoop_taken.delete();
    failing_snoop_answer.delete();
    failing_slot_accepted.delete();
    failing_slot_replied.delete();
    failing_go_at = '1;
    failing_irq_at = '1;
    failing_watch_on = 1'b1;
    host_log.delete();
    host_log_on = 1'b1;

    // one clean line of the page, whose check brings the table word into the bias cache
    flip_stage = "clean line of the flipping page";
    send(0, make_read(page_line(flip_page, FailCleanLine)));
    wait_quiet();
    check(host_requests(page_line(flip_page, FailCleanLine)) == 0,
          $sformatf("READ of line %0d of device-bias page %0d asked the host", FailCleanLine, FailFlipPage));
    check(reads_between(flip_table, 0, cycle) != 0 && reads_between(snoop_table, 0, cycle) == 0
          && reads_between(read_table, 0, cycle) == 0 && reads_between(later_table, 0, cycle) == 0,
          $sformatf("table reads before the flip: +0x80 at %s, +0x100 at %s, +0x140 at %s; expected only +0x80",
                    reads_text(flip_table), reads_text(snoop_table), reads_text(read_table)));

    // GO, and every read of the table line after the probe answers SLVERR
    flip_counters(flips, aborts);
    apb_write(RegIrqStatus, 32'h4);
    apb_write(RegIrqEnable, 32'h4);
    g_mem[0].u_mem.failed_reads.delete();
    g_mem[0].u_mem.fail_line_reads(flip_table, 1, random_line());
    flip_table_before = device_store.read(flip_table);
    snoop_table_before = device_store.read(snoop_table);
    flip_stage = "flip whose update read fails";
    failing_irq_at = '1;
    flip_go(flip_page, 1'b0);
    go_cycle = failing_go_at;
    if (go_cycle == '1) begin
      fail("the GO write of FLIP_CMD was not seen on the APB port");
      finish(1'b1);
    end
    give_up = go_cycle + FailToHostTime + 64;
    while (g_mem[0].u_mem.failed_answers(flip_table) == 0 && failing_irq_at == '1 && cycle < give_up) begin
      @(posedge clk);
    end
    if (g_mem[0].u_mem.failed_answers(flip_table) == 0) begin
      fail($sformatf("case not reached: FLIP_CMD GO of page %0d to host bias at cycle %0d, reads of its table line at %s, none failed by cycle %0d (flip ended at %s)",
                     FailFlipPage, go_cycle, reads_text(flip_table), cycle, cycle_text(failing_irq_at)));
      finish(1'b1);
    end
    first_failure = cycle;

    // while the update read fails, snoops to the other device-bias page and to the flipping page,
    // and a READ of the host-bias page from port 1
    flip_stage = "snoops and a READ behind the failing update read";
    g_mem[0].u_mem.fail_line_reads(snoop_table, 1, random_line());
    u_host.snoop(snoop_line, SNP_INV, 0);
    u_host.snoop(flip_snoop_line, SNP_INV, 0);
    send(1, make_read(read_addr), MODE_PREDICT, FailSlotBase);
    wait_taken(snoop_line);
    wait_taken(flip_snoop_line);
    reached = failing_snoop_taken.exists(snoop_line) && (g_mem[0].u_mem.failed_reads.size() < 2
              || failing_snoop_taken[snoop_line] < g_mem[0].u_mem.failed_reads[1].answered);
    wait_answered(snoop_line);
    wait_answered(flip_snoop_line);
    give_up = go_cycle + FailToHostTime + 8;
    while (failing_irq_at == '1 && cycle < give_up) @(posedge clk);
    give_up = failing_slot_accepted.exists(FailSlotBase) ? failing_slot_accepted[FailSlotBase] + read_limit + 8
                                                         : cycle;
    while (!failing_slot_replied.exists(FailSlotBase) && cycle < give_up) @(posedge clk);
    flip_end = failing_irq_at;
    read_took = failing_slot_replied.exists(FailSlotBase)
              ? failing_slot_replied[FailSlotBase] - failing_slot_accepted[FailSlotBase] : '1;
    flip_reads = reads_between(flip_table, go_cycle, flip_end);
    flip_failed = failed_before(flip_table, flip_end);
    what = $sformatf("FLIP_CMD GO of page %0d to host bias at cycle %0d, every read of table line +0x80 after the probe answered SLVERR, the first at %0d; SNP_INV of line %0d of page %0d and of line %0d of page %0d, READ of line %0d of page %0d from port 1",
                     FailFlipPage, go_cycle, first_failure, FailSnoopLine, FailSnoopPage, FailFlipSnoopLine,
                     FailFlipPage, FailReadLine, FailReadPage);
    $display("%s", what);
    $display("  table line +0x80 read at %s, failed reads (taken/answered) %s; +0x100 read at %s; +0x140 read at %s",
             reads_text(flip_table), failed_text(flip_table), reads_text(snoop_table), reads_text(read_table));
    $display("  snoop of page %0d %s; snoop of page %0d %s", FailSnoopPage, snoop_text(snoop_line), FailFlipPage,
             snoop_text(flip_snoop_line));
    $display("  READ accepted at %s, answered at %s, %0d host requests; flip ended (irq) at %s, %s cycles after GO",
             failing_slot_accepted.exists(FailSlotBase) ? $sformatf("%0d", failing_slot_accepted[FailSlotBase]) : "never",
             failing_slot_replied.exists(FailSlotBase) ? $sformatf("%0d", failing_slot_replied[FailSlotBase]) : "never",
             host_requests(read_addr), cycle_text(flip_end), flip_end == '1 ? "no" : $sformatf("%0d", flip_end - go_cycle));
    check(reached, $sformatf("case not reached: the snoop of page %0d was transferred after the second failed update read",
                             FailSnoopPage));
    if (!failing_snoop_answer.exists(snoop_line) || !failing_snoop_answer.exists(flip_snoop_line) || flip_end == '1
        || read_took == '1) begin
      fail($sformatf("case: %s; expected both snoops answered within %0d cycles of their transfer, the flip DONE within %0d cycles of GO and the READ answered within %0d cycles of its acceptance; seen at cycle %0d: snoop of page %0d %s, snoop of page %0d %s, flip %s, READ %s with %0d host requests, table line +0x80 read %0d times after GO (%0d failed), +0x100 read %0d times, +0x140 read %0d times",
                     what, FlipSnoopBound, FailToHostTime, read_limit, cycle, FailSnoopPage, snoop_text(snoop_line),
                     FailFlipPage, snoop_text(flip_snoop_line),
                     flip_end == '1 ? "still busy" : $sformatf("ended at %0d", flip_end),
                     read_took == '1 ? "unanswered" : $sformatf("answered after %0d cycles", read_took),
                     host_requests(read_addr), reads_between(flip_table, go_cycle, cycle),
                     g_mem[0].u_mem.failed_answers(flip_table), reads_between(snoop_table, 0, cycle),
                     reads_between(read_table, 0, cycle)));
      finish(1'b1);
    end

    // 1: both snoops within the snoop bound, as for device-bias lines not held
    check(snoop_answer_time(snoop_line) <= FlipSnoopBound,
          $sformatf("case: %s; snoop of page %0d %s, bound %0d", what, FailSnoopPage, snoop_text(snoop_line),
                    FlipSnoopBound));
    check(snoop_answer_time(flip_snoop_line) <= FlipSnoopBound,
          $sformatf("case: %s; snoop of page %0d %s, bound %0d", what, FailFlipPage, snoop_text(flip_snoop_line),
                    FlipSnoopBound));
    check(!u_host.snoop_data_seen[snoop_line] && !u_host.snoop_data_seen[flip_snoop_line],
          "a snoop of a device-bias line not held was answered with data");

    // 2: the READ is a host-bias miss within the MSHR lifetime and its host answer
    check(read_took <= read_limit,
          $sformatf("case: %s; READ answered %0d cycles after its acceptance, limit %0d (MSHR lifetime %0d, port path %0d, one host answer %0d)",
                    what, read_took, read_limit, FailMshrLifetime, AcceptToLookup, FailHostLatency + FailHostExtra));
    check(host_requests(read_addr) == 1 && host_ops(read_addr, HREQ_RD_SHARED) == 1,
          $sformatf("case: %s; READ of host-bias page %0d sent %0d host requests, %0d RD_SHARED, expected one RD_SHARED",
                    what, FailReadPage, host_requests(read_addr), host_ops(read_addr, HREQ_RD_SHARED)));
    check(reads_between(read_table, 0, cycle) != 0,
          $sformatf("READ of page %0d answered without a read of its table line", FailReadPage));

    // 3: DONE without ABORTED within the command's table read and one walk, two failed update reads
    apb_read(RegFlipStatus, status);
    check(status[3:0] == 4'b0010,
          $sformatf("case: %s; expected FLIP_STATUS DONE without ABORTED, seen %b", what, status[3:0]));
    check(flip_end - go_cycle <= FailToHostTime,
          $sformatf("case: %s; flip ended %0d cycles after GO, stated %0d", what, flip_end - go_cycle, FailToHostTime));
    probe_at = '1;
    foreach (failing_reads_at[flip_table][i]) begin
      if (probe_at == '1 && failing_reads_at[flip_table][i] >= go_cycle) probe_at = failing_reads_at[flip_table][i];
    end
    check(flip_reads == 3 && flip_failed == 2 && g_mem[0].u_mem.failed_reads.size() >= 2
          && g_mem[0].u_mem.failed_reads[0].line_addr == flip_table && g_mem[0].u_mem.failed_reads[1].line_addr == flip_table
          && probe_at < g_mem[0].u_mem.failed_reads[0].taken,
          $sformatf("case: %s; expected the probe and two update reads of +0x80 that both fail, seen %0d reads from GO to the flip's end at %s, failed reads (taken/answered) %s",
                    what, flip_reads, reads_text(flip_table), failed_text(flip_table)));
    apb_write(RegIrqEnable, 32'h0);
    apb_write(RegIrqStatus, 32'h4);

    // 5: the snoop-started flip of page 2055 fails its update read twice, then a later snoop's
    // flip is walked behind it
    flip_stage = "snoop-started flip whose update read fails";
    give_up = failing_snoop_taken[snoop_line] + RecordBound;
    while (g_mem[0].u_mem.failed_answers(snoop_table) == 0 && cycle < give_up) @(posedge clk);
    check(g_mem[0].u_mem.failed_answers(snoop_table) != 0,
          $sformatf("case not reached: snoop-started flip of page %0d made no failed read of +0x100 within %0d cycles of its snoop, +0x100 read at %s",
                    FailSnoopPage, RecordBound, reads_text(snoop_table)));
    snoop_failure = cycle;
    later_before = device_store.read(later_table);
    later_expected = later_before;
    later_expected[FailLaterPage % 512] = 1'b0;
    u_host.snoop(later_line, SNP_INV, 0);
    wait_taken(later_line);
    later_snooped = failing_snoop_taken.exists(later_line) ? failing_snoop_taken[later_line] : cycle;
    wait_answered(later_line);
    give_up = later_snooped + RecordBound + 8;
    while (!failing_write_done.exists(later_table) && cycle < give_up) @(posedge clk);
    record_took = failing_write_done.exists(later_table) ? failing_write_done[later_table] - later_snooped : '1;
    $display("snoop-started flip of page %0d: +0x100 read at %s, failed reads %s, writes %0d; snoop of page %0d %s, its table write done %s cycles after the transfer",
             FailSnoopPage, reads_text(snoop_table), failed_text(snoop_table),
             failing_writes_at.exists(snoop_table) ? failing_writes_at[snoop_table].size() : 0, FailLaterPage,
             snoop_text(later_line), record_took == '1 ? "never" : $sformatf("%0d", record_took));
    check(snoop_answer_time(later_line) <= FlipSnoopBound,
          $sformatf("case: snoop of page %0d sent while the flip of page %0d failed its update read: %s, bound %0d",
                    FailLaterPage, FailSnoopPage, snoop_text(later_line), FlipSnoopBound));
    check(record_took <= RecordBound,
          $sformatf("case: snoop of page %0d transferred at %0d while the recorded flip of page %0d failed its update read at %0d; expected its flip's table write within %0d cycles, seen %s",
                    FailLaterPage, later_snooped, FailSnoopPage, snoop_failure, RecordBound,
                    record_took == '1 ? $sformatf("none by cycle %0d", cycle) : $sformatf("after %0d cycles", record_took)));
    check(reads_between(snoop_table, 0, cycle) == 3 && g_mem[0].u_mem.failing_reads_seen[snoop_table] == 3
          && g_mem[0].u_mem.failed_answers(snoop_table) == 2,
          $sformatf("case: snoop-started flip of page %0d: expected the snoop's check read of +0x100 answered and two failed update reads, seen reads at %s, failed %s",
                    FailSnoopPage, reads_text(snoop_table), failed_text(snoop_table)));
    check(table_bit(window_page(FailLaterPage)) == 1'b0 && device_store.read(later_table) === later_expected,
          $sformatf("table line of page %0d after its snoop-started flip differs from its old value with the page's bit cleared in %s",
                    FailLaterPage, changed_pages(FailLaterPage / 512 * 512, later_expected, device_store.read(later_table))));
    wait_snoops();
    expect_counters(flips + 3, aborts, "command flip and two snoop-started flips");
    $display("RESULT %s: snoops %0d and %0d cycles (page %0d, page %0d), READ %0d, flip %0d, later snoop %0d, its table write %0d; bounds %0d, %0d, %0d, %0d",
             test_name, snoop_answer_time(snoop_line), snoop_answer_time(flip_snoop_line), FailSnoopPage, FailFlipPage,
             read_took, flip_end - go_cycle, snoop_answer_time(later_line), record_took, FlipSnoopBound, read_limit,
             FailToHostTime, RecordBound);

    // 4: checks of the flipped page read the failing line and answer host bias
    flip_stage = "checks of the flipped page";
    for (int i = 0; i < FailCheckCount; i++) begin
      logic [AddrWidth-1:0] addr;
      longint unsigned sent;
      int unsigned failed_then;
      addr = page_line(flip_page, FailCheckLines[i]);
      sent = cycle;
      failed_then = g_mem[0].u_mem.failed_answers(flip_table);
      send(0, make_read(addr), MODE_PREDICT, FailSlotBase + 1 + i);
      drain();
      check(host_requests(addr) == 1 && host_ops(addr, HREQ_RD_SHARED) == 1,
            $sformatf("case: READ of line %0d of page %0d after its flip, whose table line fails: expected one RD_SHARED, seen %0d host requests",
                      FailCheckLines[i], FailFlipPage, host_requests(addr)));
      check(reads_between(flip_table, sent, cycle) == 1 && g_mem[0].u_mem.failed_answers(flip_table) == failed_then + 1,
            $sformatf("case: READ of line %0d of page %0d after its flip: expected one failed read of +0x80 (word not cached), seen %0d reads",
                      FailCheckLines[i], FailFlipPage, reads_between(flip_table, sent, cycle)));
    end

    // nothing written to the failing lines, and one AXI_READ for each failed read
    check(!failing_writes_at.exists(flip_table) && device_store.read(flip_table) === flip_table_before,
          $sformatf("case: %s; table line +0x80 written at %s", what,
                    failing_writes_at.exists(flip_table) ? cycle_list(failing_writes_at[flip_table]) : "no cycle"));
    check(!failing_writes_at.exists(snoop_table) && device_store.read(snoop_table) === snoop_table_before,
          $sformatf("case: snoop-started flip of page %0d wrote table line +0x100 at %s", FailSnoopPage,
                    failing_writes_at.exists(snoop_table) ? cycle_list(failing_writes_at[snoop_table]) : "no cycle"));
    foreach (failing_writes_at[line_addr]) begin
      check(line_addr == later_table && failing_writes_at[line_addr].size() == 1,
            $sformatf("table line %h written at %s, only the line of page %0d has a flip that writes", {line_addr, 6'b0},
                      cycle_list(failing_writes_at[line_addr]), FailLaterPage));
    end
    $display("failed reads (taken/answered): +0x80 %s; +0x100 %s", failed_text(flip_table), failed_text(snoop_table));
    foreach (g_mem[0].u_mem.failed_reads[i]) begin
      check(g_mem[0].u_mem.failed_reads[i].answered != '1,
            $sformatf("failed read of %h taken at %0d never answered", {g_mem[0].u_mem.failed_reads[i].line_addr, 6'b0},
                      g_mem[0].u_mem.failed_reads[i].taken));
    end
    begin
      longint unsigned after;
      after = 0;
      for (int n = 0; n < g_mem[0].u_mem.failed_reads.size(); n++) begin
        int pick;
        err_expect_t record;
        pick = -1;
        foreach (g_mem[0].u_mem.failed_reads[i]) begin
          if (g_mem[0].u_mem.failed_reads[i].answered >= after
              && (pick < 0 || g_mem[0].u_mem.failed_reads[i].answered < g_mem[0].u_mem.failed_reads[pick].answered)) begin
            pick = i;
          end
        end
        if (pick < 0) break;
        after = g_mem[0].u_mem.failed_reads[pick].answered + 1;
        record.kind = ERR_AXI_READ;
        record.bank = 0;
        record.set = int'(g_mem[0].u_mem.failed_reads[pick].id.index);
        record.way = 1;
        record.word = 0;
        record.syndrome = int'(AXI_SLVERR);
        record.bank_known = 1'b1;
        record.set_known = 1'b1;
        record.way_known = 1'b1;
        record.word_known = 1'b1;
        record.syndrome_known = 1'b1;
        error_log.push(record);
      end
    end
    check_log("failed table reads", last0, last1);

    failing_watch_on = 1'b0;
    host_log_on = 1'b0;
    read_back();
    flip_test_end();
    minimum_checks = 30;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "table_read_fails") begin
      test_matched = 1'b1;
      test_table_read_fails();
      test_done = 1'b1;
    end
  end
