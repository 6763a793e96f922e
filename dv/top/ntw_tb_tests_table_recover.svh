  // table lines whose reads fail for a while and then read again; every page of these cases lies in
  // table line +0x80
  localparam int unsigned RecoverCommandPage = 1050;
  localparam int unsigned RecoverOtherCount = 3;
  localparam int unsigned RecoverOtherPages[RecoverOtherCount] = '{1025, 1095, 1324};
  localparam int unsigned RecoverCommandLine = 15;
  localparam int unsigned RecoverSnoopFlipPage = 1038;
  localparam int unsigned RecoverSnoopFlipLine = 32;
  localparam int unsigned RecoverCheckPage = 1077;
  localparam int unsigned RecoverCheckLine = 48;
  localparam int unsigned RecoverProbePage = 1051;
  localparam int unsigned RecoverDirtyCount = 3;
  localparam int unsigned RecoverDirtyLines[RecoverDirtyCount] = '{10, 23, 30};
  localparam int unsigned RecoverCleanLine = 3;
  localparam int unsigned RecoverFailures = 2;
  localparam int unsigned RecoverLimit = 40000;
  localparam int RecoverSlot = 1800;
  localparam int unsigned RecoverReadPort = 1;
  localparam int unsigned RecoverMissPage = 1062;
  localparam int unsigned RecoverMissLine = 17;
  // a flip to device bias with the host's answers of this testbench
  localparam int unsigned RecoverFlipLimit = FlipAnswerTime + FlipAnswers * (FailHostLatency + FailHostExtra);
  // lookup of a bank miss whose table read failed, from the failed read's answer (interface
  // specification, Responses)
`ifdef NTW_SMALL
  localparam int unsigned RecoverMissLookup = 122984;
`else
  localparam int unsigned RecoverMissLookup = 122716;
`endif

  // writebacks, grants and device memory writes of the watched lines
  bit recover_watch_on;
  longint unsigned recover_wb_at[line_addr_t];
  bit recover_wb_data[line_addr_t];
  bit recover_wb_keep[line_addr_t];
  longint unsigned recover_grant_at[line_addr_t];
  host_rsp_op_e recover_grant_op[line_addr_t];
  longint unsigned recover_write_done[line_addr_t];
  line_addr_t recover_write_line[int];

  always @(negedge clk) begin
    if (rst_n && recover_watch_on) begin
      if (host_wb_valid && host_wb_ready) begin
        recover_wb_at[host_wb.line_addr] = cycle;
        recover_wb_data[host_wb.line_addr] = host_wb.has_data;
        recover_wb_keep[host_wb.line_addr] = host_wb.keep;
      end
      if (host_rsp_valid && host_rsp_ready && u_host.send_line.size() != 0) begin
        recover_grant_at[u_host.send_line[0]] = cycle;
        recover_grant_op[u_host.send_line[0]] = host_rsp.op;
      end
      for (int m = 0; m < Managers; m++) begin
        if (axi_aw_valid[m] && axi_aw_ready[m]) begin
          recover_write_line[256 * m + int'(8'(axi_aw[m].id))] = axi_aw[m].addr[AddrWidth-1:LineOffsetWidth];
        end
        if (axi_b_valid[m] && axi_b_ready[m] && recover_write_line.exists(256 * m + int'(8'(axi_b[m].id)))) begin
          recover_write_done[recover_write_line[256 * m + int'(8'(axi_b[m].id))]] = cycle;
          recover_write_line.delete(256 * m + int'(8'(axi_b[m].id)));
        end
      end
    end
  end

  task automatic recover_start();
    flip_test_start(RecoverLimit);
    failing_memory_timing();
    u_host.latency = FailHostLatency;
    u_host.extra_delay_max = FailHostExtra;
    u_host.writeback_latency = FailHostLatency + FailHostExtra;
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
    recover_wb_at.delete();
    recover_wb_data.delete();
    recover_wb_keep.delete();
    recover_grant_at.delete();
    recover_grant_op.delete();
    recover_write_done.delete();
    recover_write_line.delete();
    recover_watch_on = 1'b1;
    g_mem[0].u_mem.failed_reads.delete();
    host_log.delete();
    host_log_on = 1'b1;
  endtask

  task automatic recover_end(int unsigned checks);
    failing_watch_on = 1'b0;
    recover_watch_on = 1'b0;
    host_log_on = 1'b0;
    read_back();
    flip_test_end();
    minimum_checks = checks;
  endtask

  function automatic void recover_table_place(line_addr_t table_line);
    check({table_line, 6'b0} == BiasBase + 48'h80,
          $sformatf("table line of the case at %h, expected BIAS_TABLE_BASE + 0x80", {table_line, 6'b0}));
  endfunction

  // a clean line of a device-bias page, whose check brings the table word into the bias cache
  task automatic recover_clean_read(int unsigned page);
    logic [AddrWidth-1:0] addr;
    addr = page_line(window_page(page), RecoverCleanLine);
    send(0, make_read(addr));
    wait_quiet();
    check(host_requests(addr) == 0,
          $sformatf("READ of line %0d of device-bias page %0d asked the host", RecoverCleanLine, page));
  endtask

  // a host CPU writes the line in its cache, so device memory keeps an older copy
  function automatic void recover_cpu_write(line_addr_t line_addr);
    line_t data;
    data = random_line();
    u_host.cpu_write(line_addr, data);
    model.set_line(line_addr, data, '0);
    check(data !== device_store.read(line_addr), "host CPU copy equals device memory's copy");
  endfunction

  function automatic string line_text(line_t data, line_t expected, line_t older);
    /*verilator no_inline_task*/
    string source;
    if (data === expected) source = "the host's copy";
    else if (data === older) source = "device memory's older copy";
    else source = "other data";
    return $sformatf("%s (word 0 %h)", source, data[63:0]);
  endfunction

  function automatic string data_text(bit with_data);
    /*verilator no_inline_task*/
    if (with_data) return "with";
    return "without";
  endfunction

  function automatic string host_ops_text(logic [AddrWidth-1:0] addr);
    string text;
    line_addr_t line_addr;
    line_addr = addr >> LineOffsetWidth;
    text = "";
    if (host_log.exists(line_addr)) begin
      foreach (host_log[line_addr][i]) begin
        if (i != 0) text = {text, ", "};
        text = {text, host_log[line_addr][i].name()};
      end
    end
    return text == "" ? "none" : text;
  endfunction

  // a READ of a line that a host CPU holds newer than device memory, from a page given to the host
  task automatic recover_read_check(string what, logic [AddrWidth-1:0] addr, line_addr_t table_line, int slot);
    line_addr_t line_addr;
    line_t expected;
    line_t older;
    line_t seen;
    longint unsigned sent;
    bit answered;
    line_addr = addr >> LineOffsetWidth;
    expected = model.read(line_addr);
    older = device_store.read(line_addr);
    sent = cycle;
    send(RecoverReadPort, make_read(addr), MODE_CAPTURE, slot);
    drain();
    answered = capture_status.exists(slot);
    seen = answered ? capture_data[slot] : '0;
    $display("READ of line %h accepted at %s and answered at %s, host requests %s, table line read at %s after cycle %0d",
             addr, failing_slot_accepted.exists(slot) ? $sformatf("%0d", failing_slot_accepted[slot]) : "never",
             failing_slot_replied.exists(slot) ? $sformatf("%0d", failing_slot_replied[slot]) : "never",
             host_ops_text(addr), reads_text(table_line), sent);
    check(answered && capture_status[slot] == ST_OK && seen === expected && host_requests(addr) == 1
          && host_ops(addr, HREQ_RD_SHARED) == 1,
          $sformatf("case: %s; then a host CPU wrote line %h in its cache and port %0d READ it (accepted at %s): expected one RD_SHARED and the host's copy (word 0 %h), seen host requests %s and %s at %s",
                    what, addr, RecoverReadPort,
                    failing_slot_accepted.exists(slot) ? $sformatf("%0d", failing_slot_accepted[slot]) : "never",
                    expected[63:0], host_ops_text(addr),
                    !answered ? "no reply" : capture_status[slot] != ST_OK ? capture_status[slot].name()
                                           : line_text(seen, expected, older),
                    failing_slot_replied.exists(slot) ? $sformatf("%0d", failing_slot_replied[slot]) : "never"));
  endtask

  // a command flip to host bias whose update read fails twice, then the line reads again
  task automatic test_table_recover_command_flip();
    logic [AddrWidth-1:0] page;
    line_addr_t table_line;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned go_cycle;
    longint unsigned end_cycle;
    string what;
    recover_start();
    page = window_page(RecoverCommandPage);
    table_line = table_line_of(RecoverCommandPage);
    recover_table_place(table_line);
    set_page_bias(RecoverCommandPage, 1'b1);
    foreach (RecoverOtherPages[i]) begin
      set_page_bias(RecoverOtherPages[i], 1'b1);
      check(table_line_of(RecoverOtherPages[i]) == table_line, "device-bias neighbours outside table line +0x80");
    end
    flip_stage = "clean line of the flipping page";
    recover_clean_read(RecoverCommandPage);

    // GO: the probe reads the line, the update's two reads fail, and later reads answer OKAY
    flip_stage = "command flip whose update read fails twice";
    flip_counters(flips, aborts);
    g_mem[0].u_mem.fail_line_reads_for(table_line, 1, RecoverFailures, random_line());
    flip_go(page, 1'b0);
    go_cycle = failing_go_at;
    flip_poll(4 * FailToHostTime, status);
    end_cycle = cycle;
    wait_quiet();
    what = $sformatf("page %0d device bias with line %0d cached clean, FLIP_CMD GO to host bias at cycle %s, table line +0x80 read at %s with failed reads (taken/answered) %s and written at %s, FLIP_STATUS %b read at %0d",
                     RecoverCommandPage, RecoverCleanLine, cycle_text(go_cycle), reads_text(table_line),
                     failed_text(table_line),
                     failing_writes_at.exists(table_line) ? cycle_list(failing_writes_at[table_line]) : "no cycle",
                     status[3:0], end_cycle);
    $display("%s", what);
    if (go_cycle == '1 || status[0] || g_mem[0].u_mem.failed_answers(table_line) != RecoverFailures
        || g_mem[0].u_mem.line_failing(table_line)) begin
      fail($sformatf("case not reached: %s; expected the flip ended and exactly %0d failed reads", what,
                     RecoverFailures));
      finish(1'b1);
    end
    check(status[3:0] == 4'b0010,
          $sformatf("case: %s; expected FLIP_STATUS DONE without ABORTED", what));
    expect_counters(flips + 1, aborts, "command flip to host bias");

    // the host takes a line of the page it now holds in host bias
    flip_stage = "host CPU write and READ";
    recover_cpu_write(page_line(page, RecoverCommandLine) >> LineOffsetWidth);
    recover_read_check(what, page_line(page, RecoverCommandLine), table_line, RecoverSlot);
    recover_end(12);
  endtask

  // a flip started by a snoop, whose update read fails twice, then the line reads again
  task automatic test_table_recover_snoop_flip();
    logic [AddrWidth-1:0] page;
    line_addr_t table_line;
    line_addr_t snooped;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned seen_flips;
    longint unsigned give_up;
    string what;
    recover_start();
    page = window_page(RecoverSnoopFlipPage);
    table_line = table_line_of(RecoverSnoopFlipPage);
    snooped = window_line(RecoverSnoopFlipPage, RecoverSnoopFlipLine);
    recover_table_place(table_line);
    set_page_bias(RecoverSnoopFlipPage, 1'b1);
    flip_stage = "clean line of the snooped page";
    recover_clean_read(RecoverSnoopFlipPage);

    // SNP_INV checked from the bias cache starts the flip, whose update reads fail twice
    flip_stage = "snoop-started flip whose update read fails twice";
    flip_counters(flips, aborts);
    g_mem[0].u_mem.fail_line_reads_for(table_line, 0, RecoverFailures, random_line());
    u_host.snoop(snooped, SNP_INV, 0);
    wait_taken(snooped);
    wait_answered(snooped);
    give_up = cycle + WalkTime + 2 * FailCommandRead;
    do flip_counter(seen_flips);
    while ((seen_flips < flips + 1 || g_mem[0].u_mem.line_failing(table_line)) && cycle < give_up);
    wait_quiet();
    what = $sformatf("page %0d device bias with its table word cached, SNP_INV of line %0d %s %s data, table line +0x80 read at %s with failed reads (taken/answered) %s and written at %s, CNT_FLIP %0d to %0d by cycle %0d",
                     RecoverSnoopFlipPage, RecoverSnoopFlipLine, snoop_text(snooped),
                     data_text(u_host.snoop_data_seen.exists(snooped) && u_host.snoop_data_seen[snooped]),
                     reads_text(table_line), failed_text(table_line),
                     failing_writes_at.exists(table_line) ? cycle_list(failing_writes_at[table_line]) : "no cycle",
                     flips, seen_flips, cycle);
    $display("%s", what);
    if (!failing_snoop_answer.exists(snooped) || g_mem[0].u_mem.failed_answers(table_line) != RecoverFailures
        || g_mem[0].u_mem.line_failing(table_line)) begin
      fail($sformatf("case not reached: %s; expected the snoop answered and exactly %0d failed reads", what,
                     RecoverFailures));
      finish(1'b1);
    end
    check(!u_host.snoop_data_seen[snooped],
          $sformatf("case: %s; a line of a device-bias page never held was answered with data", what));
    expect_counters(flips + 1, aborts, "snoop-started flip");

    flip_stage = "host CPU write and READ";
    recover_cpu_write(snooped);
    recover_read_check(what, {snooped, 6'b0}, table_line, RecoverSlot);
    recover_end(12);
  endtask

  // a snoop whose bias check read fails, then the line reads again
  task automatic test_table_recover_snoop_check();
    logic [AddrWidth-1:0] page;
    line_addr_t table_line;
    line_addr_t snooped;
    string what;
    recover_start();
    page = window_page(RecoverCheckPage);
    table_line = table_line_of(RecoverCheckPage);
    snooped = window_line(RecoverCheckPage, RecoverCheckLine);
    recover_table_place(table_line);
    set_page_bias(RecoverCheckPage, 1'b1);

    // one failed read: the snoop's own bias check
    flip_stage = "snoop whose bias check read fails";
    g_mem[0].u_mem.fail_line_reads_for(table_line, 0, 1, random_line());
    u_host.snoop(snooped, SNP_INV, 0);
    wait_taken(snooped);
    wait_answered(snooped);
    wait_quiet();
    what = $sformatf("page %0d device bias and not read, SNP_INV of line %0d %s %s data, table line +0x80 read at %s with failed reads (taken/answered) %s",
                     RecoverCheckPage, RecoverCheckLine, snoop_text(snooped),
                     data_text(u_host.snoop_data_seen.exists(snooped) && u_host.snoop_data_seen[snooped]),
                     reads_text(table_line), failed_text(table_line));
    $display("%s", what);
    if (!failing_snoop_answer.exists(snooped) || g_mem[0].u_mem.failed_answers(table_line) != 1
        || g_mem[0].u_mem.line_failing(table_line) || g_mem[0].u_mem.failed_reads.size() != 1
        || g_mem[0].u_mem.failed_reads[0].answered > failing_snoop_answer[snooped]) begin
      fail($sformatf("case not reached: %s; expected the snoop answered after the failed read of its check", what));
      finish(1'b1);
    end
    check(!u_host.snoop_data_seen[snooped],
          $sformatf("case: %s; a line never held was answered with data", what));

    flip_stage = "host CPU write and READ";
    recover_cpu_write(snooped);
    recover_read_check(what, {snooped, 6'b0}, table_line, RecoverSlot);
    recover_end(10);
  endtask

  // a command flip to host bias of a host-bias page with lines in M, whose probe fails twice
  task automatic test_table_probe_host_lines();
    logic [AddrWidth-1:0] page;
    line_addr_t table_line;
    line_addr_t lines[RecoverDirtyCount];
    int unsigned requests_before[RecoverDirtyCount];
    int unsigned read_requests[RecoverDirtyCount];
    longint unsigned read_at[RecoverDirtyCount];
    line_t table_before;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned go_cycle;
    longint unsigned end_cycle;
    string what;
    recover_start();
    page = window_page(RecoverProbePage);
    table_line = table_line_of(RecoverProbePage);
    recover_table_place(table_line);
    check(!table_bit(page), $sformatf("page %0d not host bias in the table", RecoverProbePage));

    // whole-line writes, each a RD_OWN granted M
    flip_stage = "lines in M";
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 100;
    foreach (RecoverDirtyLines[i]) begin
      lines[i] = window_line(RecoverProbePage, RecoverDirtyLines[i]);
      send(0, make_write({lines[i], 6'b0}, random_line(), '1));
    end
    wait_quiet();
    foreach (lines[i]) begin
      if (host_requests({lines[i], 6'b0}) != 1 || host_ops({lines[i], 6'b0}, HREQ_RD_OWN) != 1
          || !recover_grant_op.exists(lines[i]) || recover_grant_op[lines[i]] != HRSP_GRANT_M) begin
        fail($sformatf("case not reached: write of line %0d of host-bias page %0d sent %s and was granted %s, expected RD_OWN and GRANT_M",
                       RecoverDirtyLines[i], RecoverProbePage, host_ops_text({lines[i], 6'b0}),
                       recover_grant_op.exists(lines[i]) ? recover_grant_op[lines[i]].name() : "nothing"));
        finish(1'b1);
      end
    end

    // GO to the bias the page has, and both probe reads fail
    flip_stage = "command flip whose probe fails twice";
    flip_counters(flips, aborts);
    table_before = device_store.read(table_line);
    g_mem[0].u_mem.fail_line_reads_for(table_line, 0, RecoverFailures, random_line());
    flip_go(page, 1'b0);
    go_cycle = failing_go_at;
    flip_poll(4 * FailToHostTime, status);
    end_cycle = cycle;
    wait_quiet();
    what = $sformatf("page %0d host bias with lines %0d, %0d and %0d in M (GRANT_M at %0d, %0d and %0d), FLIP_CMD GO to host bias at cycle %s, table line +0x80 read at %s with failed reads (taken/answered) %s and written at %s, FLIP_STATUS %b read at %0d",
                     RecoverProbePage, RecoverDirtyLines[0], RecoverDirtyLines[1], RecoverDirtyLines[2],
                     recover_grant_at[lines[0]], recover_grant_at[lines[1]], recover_grant_at[lines[2]],
                     cycle_text(go_cycle), reads_text(table_line), failed_text(table_line),
                     failing_writes_at.exists(table_line) ? cycle_list(failing_writes_at[table_line]) : "no cycle",
                     status[3:0], end_cycle);
    $display("%s", what);
    if (go_cycle == '1 || status[0] || g_mem[0].u_mem.failed_answers(table_line) != RecoverFailures
        || g_mem[0].u_mem.line_failing(table_line)) begin
      fail($sformatf("case not reached: %s; expected the flip ended and exactly %0d failed reads", what,
                     RecoverFailures));
      finish(1'b1);
    end
    check(status[3:0] == 4'b0010, $sformatf("case: %s; expected FLIP_STATUS DONE without ABORTED", what));
    check(device_store.read(table_line) === table_before && !table_bit(page),
          $sformatf("case: %s; a flip to the bias the page has changed table line +0x80 in %s", what,
                    changed_pages(1024, table_before, device_store.read(table_line))));
    expect_counters(flips + 1, aborts, "command flip to the bias the page has");

    // a line not released with WRITEBACK is still held, so a READ hits it, and its snoop takes its
    // data or finds device memory current
    flip_stage = "READs and snoops of the lines granted M";
    foreach (lines[i]) begin
      requests_before[i] = host_requests({lines[i], 6'b0});
      read_at[i] = cycle;
      send(0, make_read({lines[i], 6'b0}));
      drain();
      read_requests[i] = host_requests({lines[i], 6'b0}) - requests_before[i];
    end
    foreach (lines[i]) u_host.snoop(lines[i], SNP_INV, 0);
    foreach (lines[i]) begin
      wait_taken(lines[i]);
      wait_answered(lines[i]);
    end
    wait_quiet();
    foreach (lines[i]) begin
      bit released;
      bit data_seen;
      string snoop_error;
      string seen;
      released = recover_wb_at.exists(lines[i]);
      data_seen = u_host.snoop_data_seen.exists(lines[i]) && u_host.snoop_data_seen[lines[i]];
      snoop_error = snoop_answer_error(model, lines[i], data_seen, data_seen ? u_host.snoop_data[lines[i]] : '0,
                                       data_seen ? u_host.snoop_poison[lines[i]] : 1'b0);
      seen = $sformatf("device memory write of the line done at %s, WRITEBACK %s, READ at %0d with %0d host requests, SNP_INV %s %s",
                       recover_write_done.exists(lines[i]) ? $sformatf("%0d", recover_write_done[lines[i]]) : "never",
                       released ? $sformatf("at %0d (has_data %0d, keep %0d)", recover_wb_at[lines[i]],
                                            recover_wb_data[lines[i]], recover_wb_keep[lines[i]]) : "never",
                       read_at[i], read_requests[i], snoop_text(lines[i]),
                       !data_seen ? "without data" : u_host.snoop_data[lines[i]] === model.read(lines[i])
                                  ? $sformatf("with the line's data (word 0 %h)", u_host.snoop_data[lines[i]][63:0])
                                  : $sformatf("with other data (word 0 %h)", u_host.snoop_data[lines[i]][63:0]));
      if (released) begin
        check(!recover_wb_data[lines[i]] && !recover_wb_keep[lines[i]] && recover_write_done.exists(lines[i])
              && recover_write_done[lines[i]] < recover_wb_at[lines[i]] && snoop_error == "",
              $sformatf("case: %s; line %0d released with WRITEBACK: expected has_data 0 and keep 0 after the B response of its device memory write, and the snoop answered with the line or with device memory current, seen %s",
                        what, RecoverDirtyLines[i], seen));
      end else begin
        check(read_requests[i] == 0 && snoop_error == "",
              $sformatf("case: %s; line %0d held under GRANT_M and not released with WRITEBACK: expected it still held, so a READ sends no host request and SNP_INV takes its data or finds device memory current, seen %s",
                        what, RecoverDirtyLines[i], seen));
      end
    end
    recover_end(20);
  endtask

  // a READ of a host-bias page whose table read fails once, with a command flip of the page to
  // device bias started while that read is outstanding
  task automatic test_table_recover_miss_flip();
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] addr;
    line_addr_t table_line;
    line_addr_t line_addr;
    line_t table_before;
    line_t expected;
    line_t older;
    line_t seen;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned seen_flips;
    longint unsigned seen_aborts;
    longint unsigned sent;
    longint unsigned read_at;
    longint unsigned failed_taken;
    longint unsigned failed_answer;
    longint unsigned go_cycle;
    longint unsigned end_cycle;
    longint unsigned done_cycle;
    longint unsigned give_up;
    bit answered;
    string events;
    string what;
    recover_start();
    page = window_page(RecoverMissPage);
    addr = page_line(page, RecoverMissLine);
    line_addr = addr >> LineOffsetWidth;
    table_line = table_line_of(RecoverMissPage);
    recover_table_place(table_line);
    check(!table_bit(page), $sformatf("page %0d not host bias in the table", RecoverMissPage));
    table_before = device_store.read(table_line);

    // a host CPU holds the line newer than device memory
    flip_stage = "host CPU write";
    recover_cpu_write(line_addr);
    expected = model.read(line_addr);
    older = device_store.read(line_addr);

    // the page registers first, so that GO is a single APB write
    flip_stage = "READ whose table read fails, and GO while that read is outstanding";
    flip_counters(flips, aborts);
    apb_write(RegIrqStatus, 32'h4);
    apb_write(RegIrqEnable, 32'h4);
    apb_write(RegFlipPageLo, page[31:0] & 32'hFFFF_F000);
    apb_write(RegFlipPageHi, 32'(page[47:32]));
    failing_irq_at = '1;
    g_mem[0].u_mem.failed_reads.delete();
    g_mem[0].u_mem.fail_line_reads_for(table_line, 0, 1, random_line());
    sent = cycle;
    send(RecoverReadPort, make_read(addr), MODE_CAPTURE, RecoverSlot);
    give_up = sent + AcceptToLookup + TableReadRow;
    while (!failing_reads_at.exists(table_line) && cycle < give_up) @(posedge clk);
    if (!failing_reads_at.exists(table_line)) begin
      fail($sformatf("case not reached: READ of line %0d of page %0d sent at cycle %0d made no read of table line +0x80 by cycle %0d",
                     RecoverMissLine, RecoverMissPage, sent, cycle));
      finish(1'b1);
    end
    read_at = failing_reads_at[table_line][0];
    apb_write(RegFlipCmd, {30'b0, 1'b1, 1'b1});
    go_cycle = failing_go_at;

    // the flip ends within its stated time, or the case has hung
    flip_poll(RecoverFlipLimit, status);
    end_cycle = cycle;
    done_cycle = failing_irq_at;
    failed_taken = g_mem[0].u_mem.failed_reads.size() != 0 ? g_mem[0].u_mem.failed_reads[0].taken : '1;
    failed_answer = g_mem[0].u_mem.failed_reads.size() != 0 ? g_mem[0].u_mem.failed_reads[0].answered : '1;
    events = $sformatf("READ of line %0d of host-bias page %0d accepted at %s, table line +0x80 read at %s with failed reads (taken/answered) %s, FLIP_CMD GO to device bias at %s, FLIP_DONE interrupt at %s, FLIP_STATUS %b read at %0d",
                       RecoverMissLine, RecoverMissPage,
                       failing_slot_accepted.exists(RecoverSlot) ? $sformatf("%0d", failing_slot_accepted[RecoverSlot])
                                                                 : "never",
                       reads_text(table_line), failed_text(table_line), cycle_text(go_cycle), cycle_text(done_cycle),
                       status[3:0], end_cycle);
    $display("%s", events);
    if (status[0]) begin
      fail($sformatf("case: %s; expected the flip to end and the READ to be answered, seen the flip busy %0d cycles after GO against its stated %0d, and the READ %s",
                     events, end_cycle - go_cycle, RecoverFlipLimit,
                     failing_slot_replied.exists(RecoverSlot) ? $sformatf("answered at %0d", failing_slot_replied[RecoverSlot])
                                                              : "unanswered"));
      finish(1'b1);
    end

    // the table read was the READ's lookup, GO came while it was outstanding, and the flip's
    // probe read the line only after the failed answer, so that answer came before any commit
    if (go_cycle == '1 || g_mem[0].u_mem.failed_reads.size() != 1 || failed_taken != read_at
        || failed_answer == '1 || !(read_at < go_cycle && go_cycle < failed_answer)
        || reads_between(table_line, go_cycle, failed_answer) != 0
        || reads_between(table_line, failed_answer + 1, done_cycle) == 0
        || g_mem[0].u_mem.line_failing(table_line)) begin
      fail($sformatf("case not reached: %s; expected one failed read, the READ's own, GO while it was outstanding and the flip's probe read after its answer",
                     events));
      finish(1'b1);
    end

    // DONE with ABORTED, since the failed lookup of the flip's page came before its commit
    check(status[3:0] == 4'b1010,
          $sformatf("case: %s; expected FLIP_STATUS DONE and ABORTED, seen %b", events, status[3:0]));
    check(done_cycle != '1 && done_cycle - go_cycle <= RecoverFlipLimit,
          $sformatf("case: %s; flip ended %s after GO, stated %0d", events,
                    done_cycle == '1 ? "no FLIP_DONE interrupt" : $sformatf("%0d cycles", done_cycle - go_cycle),
                    RecoverFlipLimit));

    // the READ takes the host's copy of the line once the recorded walk has ended
    flip_stage = "READ behind the recorded walk";
    give_up = failed_answer + RecoverMissLookup + FailMshrLifetime;
    while (!capture_status.exists(RecoverSlot) && cycle < give_up) @(posedge clk);
    drain();
    answered = capture_status.exists(RecoverSlot);
    seen = answered ? capture_data[RecoverSlot] : '0;
    what = $sformatf("READ answered at %s with host requests %s",
                     failing_slot_replied.exists(RecoverSlot) ? $sformatf("%0d", failing_slot_replied[RecoverSlot])
                                                              : "never",
                     host_ops_text(addr));
    $display("%s", what);
    what = {events, ", ", what};
    check(answered && capture_status[RecoverSlot] == ST_OK && seen === expected && host_requests(addr) == 1
          && host_ops(addr, HREQ_RD_SHARED) == 1,
          $sformatf("case: %s; expected one RD_SHARED and the host's copy (word 0 %h), seen %s", what,
                    expected[63:0],
                    !answered ? "no reply" : capture_status[RecoverSlot] != ST_OK ? capture_status[RecoverSlot].name()
                                           : line_text(seen, expected, older)));
    wait_quiet();

    // an aborted flip writes nothing, and the walk leaves the page host bias
    flip_counters(seen_flips, seen_aborts);
    $display("CNT_FLIP %0d to %0d, CNT_FLIP_ABORT %0d to %0d, table line +0x80 written at %s",
             flips, seen_flips, aborts, seen_aborts,
             failing_writes_at.exists(table_line) ? cycle_list(failing_writes_at[table_line]) : "no cycle");
    check(seen_aborts == aborts + 1,
          $sformatf("case: %s; CNT_FLIP_ABORT %0d, expected %0d", what, seen_aborts, aborts + 1));
    check(device_store.read(table_line) === table_before && !table_bit(page),
          $sformatf("case: %s; table line +0x80 changed in %s", what,
                    changed_pages(1024, table_before, device_store.read(table_line))));
    apb_write(RegIrqEnable, 32'h0);
    apb_write(RegIrqStatus, 32'h4);
    recover_end(10);
  endtask

  // the memory's error that ends and the host CPU's copy, with the block held in reset
  task automatic selftest_recover_models();
    line_addr_t table_line;
    line_addr_t cpu_line;
    line_t cpu_data;
    axi_resp_e answers[4];
    int unsigned waited;
    table_line = (BiasBase >> LineOffsetWidth) + 42'd7;
    g_mem[0].u_mem.fail_line_reads_for(table_line, 1, 2, '0);
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      drive_ar.id <= '{from_bias: 1'b1, bank: 2'd0, index: 5'(i)};
      drive_ar.addr <= {table_line, 6'b0};
      drive_ar.len <= '0;
      drive_ar.size <= 3'd6;
      drive_ar.burst <= 2'd1;
      drive_ar_valid <= 1'b1;
      do @(posedge clk); while (!axi_ar_ready[0]);
      drive_ar_valid <= 1'b0;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!axi_r_valid[0] && waited < 200);
      answers[i] = axi_r[0].resp;
      check(axi_r_valid[0] && (axi_r[0].resp != AXI_OKAY || axi_r[0].data == device_store.read(table_line)),
            $sformatf("self-test: read %0d of a line whose error ends", i));
    end
    check(answers[0] == AXI_OKAY && answers[1] == AXI_SLVERR && answers[2] == AXI_SLVERR && answers[3] == AXI_OKAY
          && !g_mem[0].u_mem.line_failing(table_line),
          $sformatf("self-test: an error of two reads after one good read answered %s, %s, %s, %s",
                    answers[0].name(), answers[1].name(), answers[2].name(), answers[3].name()));
    g_mem[0].u_mem.failed_reads.delete();

    // a RD_SHARED of a line that a host CPU wrote is granted S with the CPU's copy
    cpu_line = (DevBiasBase >> LineOffsetWidth) + 42'd40;
    cpu_data = random_line();
    u_host.cpu_write(cpu_line, cpu_data);
    @(posedge clk);
    drive_host_req <= '0;
    drive_host_req.op <= HREQ_RD_SHARED;
    drive_host_req.id <= '{kind: HID_MSHR, bank: 4'd1, index: 5'd4};
    drive_host_req.line_addr <= cpu_line;
    drive_host_req_valid <= 1'b1;
    do @(posedge clk); while (!host_req_ready);
    drive_host_req_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!host_rsp_valid && waited < 400);
    check(host_rsp_valid && host_rsp.op == HRSP_GRANT_S && host_rsp.has_data && host_rsp.data == cpu_data
          && u_host.cpu_copy.exists(cpu_line),
          "self-test: grant of a device memory line that a host CPU wrote");
    u_host.cpu_copy.delete(cpu_line);
  endtask

  initial begin
    wait (test_go);
    if (test_name == "table_recover_command_flip") begin
      test_matched = 1'b1;
      test_table_recover_command_flip();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "table_recover_snoop_flip") begin
      test_matched = 1'b1;
      test_table_recover_snoop_flip();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "table_recover_snoop_check") begin
      test_matched = 1'b1;
      test_table_recover_snoop_check();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "table_probe_host_lines") begin
      test_matched = 1'b1;
      test_table_probe_host_lines();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "table_recover_miss_flip") begin
      test_matched = 1'b1;
      test_table_recover_miss_flip();
      test_done = 1'b1;
    end
  end
