  localparam int unsigned MarkAnswer = 300;
  localparam int unsigned MarkWritebackAnswer = 500;
  // from GO to the acquisition's pass over the marked line, with margin
  localparam int unsigned MarkWait = 200;
  localparam int unsigned MarkHeldReads = 3;
  localparam int unsigned MarkQuiet = 1000;
  localparam int unsigned MarkAbortHold = 400;
  localparam int unsigned MarkDrainLimit = 4000;
  localparam int unsigned MarkLine = 21;
  localparam int unsigned MarkSnoopLine = 40;
  localparam int unsigned MarkPageBase = 3950;
  localparam int MarkSlotBase = 600;
  localparam int unsigned RoomExtraReads = 4;
  localparam int unsigned RoomOtherMisses = 4;
  localparam int unsigned RoomAnswer = 1000;
  localparam int unsigned RoomFillWait = 6000;
  // the specification states no time for another port's miss while one port holds its
  // responses, so this test limit is the MSHR lifetime bound of the architecture plus two
  // host answers
`ifdef NTW_SMALL
  localparam int unsigned RoomMissLimit = 3386 + 2 * RoomAnswer;
`else
  localparam int unsigned RoomMissLimit = 4098 + 2 * RoomAnswer;
`endif

  // host requests and grants per line, with ids and cycles
  typedef struct {
    host_req_op_e op;
    host_id_t id;
    longint unsigned at;
  } traced_request_t;

  typedef struct {
    host_rsp_op_e op;
    longint unsigned at;
  } traced_grant_t;

  traced_request_t request_trace[line_addr_t][$];
  traced_grant_t grant_trace[line_addr_t][$];
  longint unsigned writeback_sent_at[line_addr_t];

  always @(posedge clk) begin
    if (rst_n && host_log_on) begin
      if (host_req_valid && host_req_ready) begin
        traced_request_t entry;
        entry.op = host_req.op;
        entry.id = host_req.id;
        entry.at = cycle;
        request_trace[host_req.line_addr].push_back(entry);
      end
      if (host_wb_valid && host_wb_ready) writeback_sent_at[host_wb.line_addr] = cycle;
    end
  end

  always @(negedge clk) begin
    if (rst_n && host_log_on && host_rsp_valid && host_rsp_ready && u_host.send_line.size() != 0) begin
      traced_grant_t entry;
      entry.op = host_rsp.op;
      entry.at = cycle;
      grant_trace[u_host.send_line[0]].push_back(entry);
    end
  end

  function automatic int unsigned requests_since(logic [AddrWidth-1:0] addr, host_req_op_e op,
                                                 longint unsigned from);
    line_addr_t line_addr;
    int unsigned count;
    line_addr = line_of_addr(addr);
    count = 0;
    if (request_trace.exists(line_addr)) begin
      foreach (request_trace[line_addr][i]) begin
        if (request_trace[line_addr][i].op == op && request_trace[line_addr][i].at >= from) count++;
      end
    end
    return count;
  endfunction

  // first request of a kind at or after a cycle, or an entry at '1
  function automatic traced_request_t request_since(logic [AddrWidth-1:0] addr, host_req_op_e op,
                                                    longint unsigned from);
    line_addr_t line_addr;
    traced_request_t none;
    line_addr = line_of_addr(addr);
    none.op = op;
    none.id = '0;
    none.at = '1;
    if (request_trace.exists(line_addr)) begin
      foreach (request_trace[line_addr][i]) begin
        if (request_trace[line_addr][i].op == op && request_trace[line_addr][i].at >= from) begin
          return request_trace[line_addr][i];
        end
      end
    end
    return none;
  endfunction

  function automatic longint unsigned grant_since(logic [AddrWidth-1:0] addr, longint unsigned from,
                                                  output host_rsp_op_e op);
    line_addr_t line_addr;
    line_addr = line_of_addr(addr);
    op = HRSP_GRANT_S;
    if (grant_trace.exists(line_addr)) begin
      foreach (grant_trace[line_addr][i]) begin
        if (grant_trace[line_addr][i].at >= from) begin
          op = grant_trace[line_addr][i].op;
          return grant_trace[line_addr][i].at;
        end
      end
    end
    return '1;
  endfunction

  function automatic int unsigned host_requests_since(logic [AddrWidth-1:0] addr, longint unsigned from);
    line_addr_t line_addr;
    int unsigned count;
    line_addr = line_of_addr(addr);
    count = 0;
    if (request_trace.exists(line_addr)) begin
      foreach (request_trace[line_addr][i]) if (request_trace[line_addr][i].at >= from) count++;
    end
    return count;
  endfunction

  // a string literal in a ternary is padded to the longer one, so the choice is made on strings
  function automatic string pick(bit first, string yes, string no);
    /*verilator no_inline_task*/
    return first ? yes : no;
  endfunction

  function automatic string trace_text(logic [AddrWidth-1:0] addr);
    line_addr_t line_addr;
    string text;
    line_addr = line_of_addr(addr);
    text = "";
    if (request_trace.exists(line_addr)) begin
      foreach (request_trace[line_addr][i]) begin
        text = {text, $sformatf(" %s at %0d (bank %0d index %0d)", request_trace[line_addr][i].op.name(),
                                request_trace[line_addr][i].at, request_trace[line_addr][i].id.bank,
                                request_trace[line_addr][i].id.index)};
      end
    end
    if (grant_trace.exists(line_addr)) begin
      foreach (grant_trace[line_addr][i]) begin
        text = {text, $sformatf(", %s at %0d", grant_trace[line_addr][i].op.name(), grant_trace[line_addr][i].at)};
      end
    end
    return text == "" ? " none" : text;
  endfunction

  // replies of requests sent with a watched slot number
  int unsigned slot_replies[int];
  longint unsigned slot_reply_at[int];
  longint unsigned slot_accepted_at[int];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (port_rsp_valid[p] && port_rsp_ready[p] && in_flight[p].exists(port_rsp[p].tag)) begin
          int slot;
          slot = in_flight[p][port_rsp[p].tag].item.slot;
          if (slot >= MarkSlotBase && slot < MarkSlotBase + 1000) begin
            slot_replies[slot] = slot_replies.exists(slot) ? slot_replies[slot] + 1 : 1;
            slot_reply_at[slot] = cycle;
            slot_accepted_at[slot] = in_flight[p][port_rsp[p].tag].accepted;
          end
        end
      end
    end
  end

  function automatic longint unsigned slot_accept(int unsigned p, int slot);
    foreach (in_flight[p][tag]) if (in_flight[p][tag].item.slot == slot) return in_flight[p][tag].accepted;
    return slot_accepted_at.exists(slot) ? slot_accepted_at[slot] : '1;
  endfunction

  // a held port's hold is deliberate, so the response watchdog restarts while it lasts
  task automatic held_cycles(int unsigned count);
    repeat (count) begin
      @(posedge clk);
      last_progress = cycle;
    end
  endtask

  // waits for every open request and names the ones never answered, which are then dropped
  // so that the rest of the test still runs
  task automatic drain_within(int unsigned limit, string what);
    longint unsigned give_up;
    int unsigned lost;
    give_up = cycle + limit;
    while ((queued() != 0 || flight_total != 0) && cycle < give_up) @(posedge clk);
    if (queued() == 0 && flight_total == 0) begin
      wait_cycles(2);
      return;
    end
    lost = 0;
    for (int p = 0; p < Ports; p++) begin
      foreach (in_flight[p][tag]) begin
        fail($sformatf("%s: port %0d tag %0d %s %h accepted at cycle %0d has no reply %0d cycles later", what,
                       p, tag, in_flight[p][tag].item.request.op.name(), in_flight[p][tag].item.request.addr,
                       in_flight[p][tag].accepted, cycle - in_flight[p][tag].accepted));
        lost++;
      end
      in_flight[p].delete();
    end
    flight_total = 0;
    if (queued() != 0) begin
      fail($sformatf("%s: %0d requests never accepted", what, queued()));
      finish(1'b1);
    end
    $display("%s: %0d requests dropped without a reply", what, lost);
  endtask

  task automatic poll_flip_end(longint unsigned give_up, output logic [31:0] status,
                               output longint unsigned ended);
    do apb_read(RegFlipStatus, status); while (status[0] && cycle < give_up);
    ended = status[0] ? '1 : cycle;
  endtask

  // outcome of a flip to device bias against the model and the stated flip time
  task automatic check_flip_outcome(string what, logic [31:0] status, longint unsigned ended,
                                    bit aborted_expected);
    longint unsigned limit;
    longint unsigned took;
    string why;
    if (status[0]) begin
      flip_poll(FlipLimit, status);
      if (!status[0]) $display("%s: flip ended only at cycle %0d, %0d cycles after GO", what, cycle,
                               cycle - flip_started);
    end
    limit = flip_time_limit();
    took = ended == '1 ? cycle - flip_started : ended - flip_started;
    why = flip_expect.finish(status);
    check(why == "", {what, ":", why});
    check(status[3:0] == (aborted_expected ? 4'b1010 : 4'b0010),
          $sformatf("%s: FLIP_STATUS %b, expected %s", what, status[3:0],
                    pick(aborted_expected, "DONE and ABORTED", "DONE")));
    check(ended != '1 && took <= limit + FlipPollSlack,
          $sformatf("%s: flip to device bias %s %0d cycles after GO, stated time %0d (longest host answer %0d)",
                    what, pick(ended == '1, "still busy", "ended"), took, limit, (limit - FlipAnswerTime) / 3));
    $display("RESULT %s %s: flip status %b %0d cycles after GO, stated %0d", test_name, what, status[3:0],
             took, limit);
  endtask

  // a line of the page in M, then evicted by misses from the ports above port 0, so that its
  // WRITEBACK waits for WB_ACK when port 0 reads it
  task automatic writeback_in_flight(logic [AddrWidth-1:0] addr, int unsigned first, output longint unsigned sent);
    line_addr_t line_addr;
    int unsigned bank;
    int unsigned set;
    longint unsigned give_up;
    line_addr = line_of_addr(addr);
    bank = bank_of(line_addr, BankBits);
    set = set_of(line_addr, BankBits, SetBits);
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 0;
    send(0, make_write(addr, random_line(), '1));
    drain();
    writeback_sent_at.delete(line_addr);
    u_host.writeback_latency = MarkWritebackAnswer;
    for (int i = 0; i < 2 * int'(Ways); i++) send(1 + i % (Ports - 1), make_read(set_addr(CLASS_HOST, bank, set, first + i)));
    give_up = cycle + 8000;
    while (!writeback_sent_at.exists(line_addr) && cycle < give_up) @(posedge clk);
    sent = writeback_sent_at.exists(line_addr) ? writeback_sent_at[line_addr] : '1;
    check(sent != '1, $sformatf("line %h was never written back by the misses to its set", addr));
  endtask

  // port 0 reads a line of a page while it holds its responses; the flip marks the read's
  // MSHR, two more reads are recorded before GRANT_S, a fourth meets the MSHR while its
  // UPGRADE is outstanding, and the UPGRADE's grant comes before or after port 0 opens
  task automatic test_mark_read_after_fill();
    flip_commit_start(8 * FlipLimit);
    for (int round = 0; round < 6; round++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] target;
      logic [AddrWidth-1:0] lane_lines[$];
      line_addr_t line_addr;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned shared_grant;
      longint unsigned upgrade_grant;
      longint unsigned fourth_accepted;
      longint unsigned opened;
      longint unsigned ended;
      traced_request_t shared_request;
      traced_request_t upgrade;
      host_rsp_op_e grant_op;
      bit upgrade_late;
      bit reads_at_grant;
      bit fill_lane;
      int unsigned late_port;
      int unsigned late_reads;
      int slot;
      string what;
      string replies;
      page = class_addr(CLASS_HOST_BIAS, 64 * (MarkPageBase + round));
      target = page_line(page, MarkLine);
      line_addr = line_of_addr(target);
      upgrade_late = round == 1;
      reads_at_grant = round == 3;
      fill_lane = round == 5;
      late_port = round >= 4 ? 1 : 0;
      late_reads = round == 2 ? 3 : round >= 3 ? 2 : 1;
      slot = MarkSlotBase + 8 * round;
      what = $sformatf("%0d %s of port %0d %s, UPGRADE granted %s%s", late_reads, pick(late_reads == 1, "READ", "READs"),
                       late_port, pick(reads_at_grant, "at GRANT_S", "after the UPGRADE"),
                       pick(upgrade_late, "after port 0 opens", "while port 0 holds"),
                       pick(fill_lane, ", port 0's lane full at GRANT_S", ""));

      flip_stage = {what, ": page held"};
      hold_page_clean(page, MarkLine);
      if (fill_lane) begin
        for (int i = 0; i < int'(LaneSlots); i++) begin
          lane_lines.push_back(class_line_in_bank(CLASS_DEV_BIAS, 3800, bank_of(line_addr, BankBits), i));
        end
        foreach (lane_lines[i]) send(i % Ports, make_read(lane_lines[i]));
        drain();
      end
      flip_counters(flips, aborts);
      flip_arm(page);
      u_host.latency = MarkAnswer;
      u_host.writeback_latency = MarkAnswer;
      u_host.exclusive_pct = 0;
      u_host.modified_pct = 50;

      flip_stage = {what, ": read miss"};
      rsp_ready_pct[0] = 0;
      u_host.hold_line[line_addr] = 1'b1;
      send(0, make_read(target), MODE_PREDICT, slot);
      wait_request(target, HREQ_RD_SHARED, 1, 2000);
      shared_request = request_since(target, HREQ_RD_SHARED, 0);
      check(shared_request.at != '1, $sformatf("%s: the READ that misses sent no RD_SHARED:%s", what,
                                               trace_text(target)));

      flip_stage = {what, ": flip"};
      flip_fire(page, 1'b1);
      status = 32'h1;
      ended = '1;
      fork
        poll_flip_end(flip_started + 4 * FlipAnswerTime + 8 * RoomFillWait, status, ended);
        begin
          held_cycles(MarkWait);
          for (int r = 1; r <= int'(MarkHeldReads) - 1; r++) send(0, make_read(target), MODE_PREDICT, slot + r);
          while (queued() != 0) held_cycles(1);
          held_cycles(32);

          // hits that take every entry of port 0's lane, so the fill pass stores all three replies
          if (fill_lane) begin
            foreach (lane_lines[i]) begin
              if (i < LaneLines) send(0, make_read(lane_lines[i]));
              else send(0, make_write(lane_lines[i], random_line(), '1));
            end
            while (queued() != 0) held_cycles(1);
            held_cycles(32);
          end

          // GRANT_S, and the UPGRADE's grant held from the cycle GRANT_S is taken
          u_host.hold_line.delete(line_addr);
          while (grant_since(target, shared_request.at, grant_op) == '1 && cycle < flip_started + 4000) held_cycles(1);
          u_host.hold_line[line_addr] = 1'b1;
          shared_grant = grant_since(target, shared_request.at, grant_op);
          check(shared_grant != '1 && grant_op == HRSP_GRANT_S,
                $sformatf("%s: RD_SHARED answered %s", what, pick(shared_grant == '1, "never", grant_op.name())));

          // the later reads at the shared fill or while the marked MSHR waits for its UPGRADE
          if (reads_at_grant) begin
            for (int r = 0; r < int'(late_reads); r++) send(late_port, make_read(target), MODE_PREDICT, slot + MarkHeldReads + r);
          end
          while (requests_since(target, HREQ_UPGRADE, 0) == 0 && cycle < shared_grant + 2000) held_cycles(1);
          upgrade = request_since(target, HREQ_UPGRADE, 0);
          if (!reads_at_grant) begin
            for (int r = 0; r < int'(late_reads); r++) send(late_port, make_read(target), MODE_PREDICT, slot + MarkHeldReads + r);
          end
          while (queued() != 0) held_cycles(1);
          held_cycles(64);
          fourth_accepted = slot_accept(late_port, slot + MarkHeldReads);
          if (upgrade_late) begin
            rsp_ready_pct[0] = 100;
            opened = cycle;
            held_cycles(200);
            u_host.hold_line.delete(line_addr);
          end else begin
            u_host.hold_line.delete(line_addr);
            while (grant_since(target, shared_grant + 1, grant_op) == '1 && cycle < shared_grant + 4000) held_cycles(1);
            held_cycles(200);
            rsp_ready_pct[0] = 100;
            opened = cycle;
          end
        end
      join
      upgrade_grant = grant_since(target, shared_grant + 1, grant_op);

      // the mark was reached when the read's own MSHR asked for the UPGRADE after GRANT_S
      $display("%s: requests and grants of line %h:%s", what, target, trace_text(target));
      check(flip_started < shared_grant, $sformatf("case not reached, %s: GO at cycle %0d, after the GRANT_S at %0d", what,
                                                   flip_started, shared_grant));
      check(upgrade.at != '1 && upgrade.at > shared_grant,
            $sformatf("%s: no UPGRADE of line %h after its GRANT_S at cycle %0d, so the flip did not reach the read's MSHR:%s",
                      what, target, shared_grant, trace_text(target)));
      check(upgrade.at == '1 || upgrade.id == shared_request.id,
            $sformatf("%s: the UPGRADE came from MSHR %0d of bank %0d and the RD_SHARED from MSHR %0d, so the read's MSHR was not marked",
                      what, upgrade.id.index, upgrade.id.bank, shared_request.id.index));
      check(fourth_accepted != '1 && fourth_accepted > shared_grant
            && (upgrade_grant == '1 || fourth_accepted < upgrade_grant),
            $sformatf("%s: the fourth READ was accepted at cycle %0d, not between GRANT_S at %0d and the UPGRADE's grant at %0d",
                      what, fourth_accepted, shared_grant, upgrade_grant));

      flip_stage = {what, ": port 0 open"};
      drain_within(MarkDrainLimit, what);
      for (int r = 0; r < int'(MarkHeldReads + late_reads); r++) begin
        check(slot_replies.exists(slot + r) && slot_replies[slot + r] == 1,
              $sformatf("%s: READ %0d of the line got %0d replies", what, r + 1,
                        slot_replies.exists(slot + r) ? slot_replies[slot + r] : 0));
      end
      check_flip_outcome(what, status, ended, 1'b0);
      replies = "";
      for (int r = 0; r < int'(MarkHeldReads + late_reads); r++) begin
        replies = {replies, $sformatf(" %0d", slot_reply_at.exists(slot + r) ? slot_reply_at[slot + r] : 0)};
      end
      $display("RESULT mark_read_after_fill %s %s: GRANT_S at %0d, UPGRADE at %0d, fourth READ accepted at %0d, UPGRADE granted at %0d, port 0 opened at %0d, replies at%s",
               BuildName, what, shared_grant, upgrade.at, fourth_accepted, upgrade_grant, opened, replies);
      check(table_bit(page), $sformatf("%s: page not device bias after the flip", what));
      expect_counters(flips + 1, aborts, what);
      u_host.latency = 160;
      u_host.writeback_latency = 160;
      flush_and_compare(page, page + 4096, what);
    end
    read_back();
    flip_test_end();
    minimum_checks = 40;
  endtask

  // a flip aborted by a snoop to another line of its page while a read's MSHR is marked for it,
  // first with the RD_SHARED sent and its grant held, then with nothing sent because the line's
  // WRITEBACK waits for WB_ACK; the page then flips again
  task automatic test_mark_abort();
    flip_commit_start(8 * FlipLimit);
    for (int round = 0; round < 2; round++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] target;
      logic [AddrWidth-1:0] snooped;
      line_addr_t line_addr;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned go_cycle;
      longint unsigned snoop_at;
      longint unsigned ended;
      longint unsigned released;
      longint unsigned written_back;
      longint unsigned first_grant;
      longint unsigned from;
      host_rsp_op_e grant_op;
      bit sent_first;
      string what;
      page = class_addr(CLASS_HOST_BIAS, 64 * (MarkPageBase + 4 + round));
      target = page_line(page, MarkLine);
      snooped = page_line(page, MarkSnoopLine);
      line_addr = line_of_addr(target);
      sent_first = round == 0;
      what = pick(sent_first, "abort with the RD_SHARED's grant held", "abort before the MSHR sent its request");

      flip_stage = {what, ": page held"};
      hold_page_clean(page, sent_first ? MarkLine : LinesPerPage);
      flip_counters(flips, aborts);
      flip_arm(page);
      u_host.latency = MarkAnswer;
      u_host.writeback_latency = MarkAnswer;

      flip_stage = {what, ": read miss"};
      written_back = '1;
      if (sent_first) begin
        u_host.exclusive_pct = 0;
        u_host.modified_pct = 50;
        u_host.hold_line[line_addr] = 1'b1;
        send(0, make_read(target), MODE_PREDICT, MarkSlotBase + 100 + round);
        wait_request(target, HREQ_RD_SHARED, 1, 2000);
        check(requests_since(target, HREQ_RD_SHARED, 0) == 1,
              $sformatf("%s: the READ that misses sent no RD_SHARED:%s", what, trace_text(target)));
      end else begin
        writeback_in_flight(target, 700, written_back);
        u_host.exclusive_pct = 0;
        u_host.modified_pct = 50;
        send(0, make_read(target), MODE_PREDICT, MarkSlotBase + 100 + round);
        while (queued() != 0) @(posedge clk);
        wait_cycles(16);
      end

      from = sent_first ? 0 : written_back;
      flip_stage = {what, ": flip"};
      flip_fire(page, 1'b1);
      go_cycle = flip_started;
      wait_cycles(MarkWait);
      apb_read(RegFlipStatus, status);
      check(status[0], $sformatf("%s: flip no longer busy %0d cycles after GO, before the snoop", what,
                                 cycle - go_cycle));
      if (!sent_first) begin
        check(cycle < written_back + MarkWritebackAnswer,
              $sformatf("%s: the WB_ACK was due at cycle %0d, before the snoop at %0d", what,
                        written_back + MarkWritebackAnswer, cycle));
        check(host_requests_since(target, written_back) == 0,
              $sformatf("%s: the read's MSHR sent a request before the snoop:%s", what, trace_text(target)));
      end

      // the snoop aborts the flip
      quiet_line[line_of_addr(snooped)] = 1'b1;
      snoop_at = cycle;
      u_host.snoop(line_of_addr(snooped), SNP_INV, 0);
      wait_answer(snooped, FlipSnoopBound);
      check(!u_host.snoop_pending(line_of_addr(snooped)), $sformatf("%s: snoop of line %h unanswered", what, snooped));
      poll_flip_end(cycle + MarkAbortHold, status, ended);
      released = cycle;
      u_host.hold_line.delete(line_addr);
      while (host_requests_since(target, from) == 0 && cycle < released + 4000) @(posedge clk);
      first_grant = grant_since(target, from, grant_op);
      while (first_grant == '1 && cycle < released + 4000) begin
        @(posedge clk);
        first_grant = grant_since(target, from, grant_op);
      end
      if (status[0]) poll_flip_end(flip_started + FlipLimit, status, ended);
      check_flip_outcome({what, ", first flip"}, status, ended, 1'b1);
      $display("%s: snoop at cycle %0d, flip ended at %0d, %s %0d, line granted at %0d", what, snoop_at,
               ended, pick(sent_first, "grant released at", "WB_ACK due at"), sent_first ? released :
               written_back + MarkWritebackAnswer, first_grant);
      drain();
      wait_snoops();

      // the aborted flip acquires nothing more, so the read's MSHR asks only for its read
      wait_cycles(MarkQuiet);
      $display("%s: requests and grants of line %h:%s", what, target, trace_text(target));
      check(requests_since(target, HREQ_UPGRADE, go_cycle) == 0 && requests_since(target, HREQ_RD_OWN, go_cycle) == 0,
            $sformatf("%s: line %h saw %0d UPGRADE and %0d RD_OWN after the GO of the aborted flip:%s", what,
                      target, requests_since(target, HREQ_UPGRADE, go_cycle),
                      requests_since(target, HREQ_RD_OWN, go_cycle), trace_text(target)));
      check(requests_since(target, HREQ_RD_SHARED, from) == 1,
            $sformatf("%s: line %h saw %0d RD_SHARED from cycle %0d, expected the read's one:%s", what, target,
                      requests_since(target, HREQ_RD_SHARED, from), from, trace_text(target)));
      check(slot_replies.exists(MarkSlotBase + 100 + round) && slot_replies[MarkSlotBase + 100 + round] == 1,
            $sformatf("%s: the READ got %0d replies", what,
                      slot_replies.exists(MarkSlotBase + 100 + round) ? slot_replies[MarkSlotBase + 100 + round] : 0));
      check(!table_bit(page), $sformatf("%s: page device bias after the aborted flip", what));
      expect_counters(flips + 1, aborts + 1, {what, ", first flip"});

      // the page again, with no snoop
      flip_stage = {what, ": second flip"};
      go_cycle = cycle;
      flip_fire(page, 1'b1);
      flip_finish({what, ", second flip"}, status);
      check(status[3:0] == 4'b0010, $sformatf("%s: second flip status %b, expected DONE", what, status[3:0]));
      check(table_bit(page), $sformatf("%s: page not device bias after the second flip", what));
      check(lines_held_by_device(page) == LinesPerPage,
            $sformatf("%s: host records %0d of 64 lines as held after the second flip", what,
                      lines_held_by_device(page)));
      expect_counters(flips + 2, aborts + 1, {what, ", second flip"});
      $display("RESULT mark_abort %s %s: line %h after the second GO:%s", BuildName, what, target,
               trace_text(target));
      quiet_line.delete(line_of_addr(snooped));
      u_host.latency = 160;
      u_host.writeback_latency = 160;
      flush_and_compare(page, page + 4096, what);
    end
    read_back();
    flip_test_end();
    minimum_checks = 40;
  endtask

  // port 1 holds its responses: read misses to one bank take all but one of its MSHRs, and
  // writes that hit fill port 1's lane before the grants, so every fill pass stores its reply;
  // port 0 then misses in that bank, a page whose missing lines all map to it flips, and port 1
  // sends more reads, which wait behind port 0's
  task automatic test_acquire_mshr_room();
    logic [AddrWidth-1:0] page;
    logic [AddrWidth-1:0] miss_lines[$];
    logic [AddrWidth-1:0] write_lines[$];
    logic [AddrWidth-1:0] extra_lines[$];
    logic [AddrWidth-1:0] other_lines[$];
    int unsigned bank;
    int unsigned in_bank[$];
    int unsigned count;
    int unsigned filled;
    logic [31:0] status;
    longint unsigned flips;
    longint unsigned aborts;
    longint unsigned held;
    longint unsigned writes_in;
    longint unsigned first_grant;
    longint unsigned ended;
    longint unsigned opened;
    longint unsigned slowest;
    bit keep[LinesPerPage];
    flip_commit_start(8 * FlipLimit);
    page = class_addr(CLASS_HOST_BIAS, 64 * (MarkPageBase + 8));
    bank = 1 % Cfg.num_banks;
    count = bank_lines(page, bank, in_bank);
    for (int i = 0; i < int'(Cfg.num_mshrs) - 1; i++) miss_lines.push_back(class_line_in_bank(CLASS_HOST, 4000, bank, i));
    for (int i = 0; i < int'(LaneSlots); i++) write_lines.push_back(class_line_in_bank(CLASS_HOST, 4000, bank, 30 + i));
    for (int i = 0; i < int'(RoomExtraReads) + 1; i++) extra_lines.push_back(class_line_in_bank(CLASS_HOST, 4000, bank, 42 + i));
    for (int i = 0; i < int'(RoomOtherMisses); i++) other_lines.push_back(class_line_in_bank(CLASS_HOST, 4000, bank, 50 + i));
    foreach (other_lines[i]) check(other_lines[i] != 0, "too few host memory lines found in the bank");

    // the page's lines of other banks held, so the flip needs only lines of this bank, and
    // the written lines held E
    flip_stage = "page held";
    foreach (keep[i]) keep[i] = 1'b1;
    foreach (in_bank[i]) keep[in_bank[i]] = 1'b0;
    u_host.exclusive_pct = 100;
    u_host.modified_pct = 0;
    for (int i = 0; i < LinesPerPage; i++) if (keep[i]) send(i % Ports, make_read(page_line(page, i)));
    foreach (write_lines[i]) send(i % Ports, make_read(write_lines[i]));
    drain();
    flip_counters(flips, aborts);
    flip_arm(page);
    u_host.latency = RoomAnswer;
    u_host.writeback_latency = RoomAnswer;
    u_host.exclusive_pct = 0;
    u_host.modified_pct = 50;

    // port 1's misses, then its writes, which are answered into its lane before any grant
    flip_stage = "port 1 held";
    rsp_ready_pct[1] = 0;
    held = cycle;
    foreach (miss_lines[i]) send(1, make_read(miss_lines[i]), MODE_PREDICT, MarkSlotBase + 200 + i);
    foreach (write_lines[i]) send(1, make_write(write_lines[i], random_line(), '1), MODE_PREDICT, MarkSlotBase + 240 + i);
    while (queued() != 0 && cycle < held + RoomFillWait) held_cycles(1);
    writes_in = slot_accept(1, MarkSlotBase + 240 + LaneSlots - 1);
    while (cycle < held + RoomFillWait) begin
      held_cycles(1);
      filled = 0;
      foreach (miss_lines[i]) filled += grant_taken.exists(line_of_addr(miss_lines[i])) ? 1 : 0;
      if (filled == miss_lines.size()) break;
    end
    held_cycles(64);
    first_grant = '1;
    foreach (miss_lines[i]) begin
      host_rsp_op_e grant_op;
      longint unsigned at;
      at = grant_since(miss_lines[i], held, grant_op);
      if (at < first_grant) first_grant = at;
    end
    $display("port 1 holds with %0d of its %0d misses in bank %0d granted, first grant at cycle %0d, last write accepted at %0d",
             filled, miss_lines.size(), bank, first_grant, writes_in);
    check(filled == miss_lines.size() && writes_in != '1 && writes_in + 16 < first_grant,
          $sformatf("case not reached: %0d of port 1's %0d misses granted, its last write accepted at cycle %0d and the first grant at %0d",
                    filled, miss_lines.size(), writes_in, first_grant));

    // port 0's misses, the flip and port 1's further reads while port 1 holds
    flip_stage = "port 0 misses and the flip while port 1 holds";
    foreach (other_lines[i]) send(0, make_read(other_lines[i]), MODE_PREDICT, MarkSlotBase + 300 + i);
    flip_fire(page, 1'b1);
    while (queued() != 0 && cycle < flip_started + 2000) held_cycles(1);
    foreach (extra_lines[i]) send(1, make_read(extra_lines[i]), MODE_PREDICT, MarkSlotBase + 260 + i);
    status = 32'h1;
    ended = '1;
    fork
      begin
        do begin
          apb_read(RegFlipStatus, status);
          last_progress = cycle;
        end while (status[0] && cycle < flip_started + flip_time_limit() + 64);
        ended = status[0] ? '1 : cycle;
      end
      begin
        while (cycle < flip_started + RoomMissLimit + 64) begin
          held_cycles(1);
          if (in_flight[0].size() == 0 && port_queue[0].size() == 0 && !port_req_valid[0]) break;
        end
      end
    join

    slowest = 0;
    foreach (other_lines[i]) begin
      int slot;
      slot = MarkSlotBase + 300 + i;
      if (!slot_reply_at.exists(slot)) slowest = '1;
      else if (slowest != '1 && slot_reply_at[slot] - slot_accepted_at[slot] > slowest) begin
        slowest = slot_reply_at[slot] - slot_accepted_at[slot];
      end
    end
    $display("RESULT acquire_mshr_room %s: port 0's %0d misses %s, flip %s %0d cycles after GO (stated %0d)",
             BuildName, other_lines.size(), slowest == '1 ?
             $sformatf("not all answered %0d cycles after GO", cycle - flip_started) :
             $sformatf("answered, slowest %0d cycles from acceptance", slowest),
             pick(ended == '1, "still busy", "ended"), (ended == '1 ? cycle : ended) - flip_started, flip_time_limit());
    check(slowest != '1 && slowest <= RoomMissLimit,
          $sformatf("port 0's misses in bank %0d while port 1 holds: %s, test limit %0d", bank, slowest == '1 ?
                    $sformatf("not all answered %0d cycles after GO", cycle - flip_started) :
                    $sformatf("slowest answered %0d cycles after acceptance", slowest), RoomMissLimit));

    // port 1 opens, then every reply and the flip's end
    flip_stage = "port 1 open";
    rsp_ready_pct[1] = 100;
    opened = cycle;
    drain_within(MarkDrainLimit + RoomMissLimit, "after port 1 opened");
    foreach (miss_lines[i]) begin
      check(slot_replies.exists(MarkSlotBase + 200 + i) && slot_replies[MarkSlotBase + 200 + i] == 1,
            $sformatf("READ %0d of port 1 got %0d replies", i,
                      slot_replies.exists(MarkSlotBase + 200 + i) ? slot_replies[MarkSlotBase + 200 + i] : 0));
    end
    check_flip_outcome("flip while port 1 holds", status, ended, 1'b0);
    check(table_bit(page), "page not device bias after the flip");
    expect_counters(flips + 1, aborts, "flip while port 1 holds");
    u_host.latency = 160;
    u_host.writeback_latency = 160;
    flush_and_compare(page, page + 4096, "page after the hold");
    read_back();
    flip_test_end();
    minimum_checks = 2 * Cfg.num_mshrs + LaneSlots;
  endtask

  // a flip reaches a read's MSHR that has sent nothing (RD_OWN in place of RD_SHARED) and one
  // whose RD_SHARED is out (UPGRADE at the shared fill), under host answers of a few hundred cycles
  task automatic test_flip_marked_mshr();
    flip_commit_start(8 * FlipLimit);
    for (int round = 0; round < 2; round++) begin
      logic [AddrWidth-1:0] page;
      logic [AddrWidth-1:0] target;
      logic [31:0] status;
      longint unsigned flips;
      longint unsigned aborts;
      longint unsigned written_back;
      longint unsigned shared_grant;
      traced_request_t first;
      traced_request_t upgrade;
      host_rsp_op_e grant_op;
      bit sent_first;
      string what;
      page = class_addr(CLASS_HOST_BIAS, 64 * (MarkPageBase + 12 + round));
      target = page_line(page, MarkLine);
      sent_first = round == 1;
      what = pick(sent_first, "MSHR with its RD_SHARED sent", "MSHR that has sent nothing");

      flip_stage = {what, ": page held"};
      hold_page_clean(page, sent_first ? MarkLine : LinesPerPage);
      flip_counters(flips, aborts);
      flip_arm(page);
      u_host.latency = MarkAnswer;
      u_host.writeback_latency = MarkAnswer;

      flip_stage = {what, ": read miss"};
      written_back = 0;
      if (sent_first) begin
        u_host.exclusive_pct = 0;
        u_host.modified_pct = 50;
        send(0, make_read(target), MODE_PREDICT, MarkSlotBase + 400 + round);
        wait_request(target, HREQ_RD_SHARED, 1, 2000);
        check(requests_since(target, HREQ_RD_SHARED, 0) == 1,
              $sformatf("%s: the READ that misses sent no RD_SHARED:%s", what, trace_text(target)));
      end else begin
        writeback_in_flight(target, 800, written_back);
        u_host.exclusive_pct = 0;
        u_host.modified_pct = 50;
        send(0, make_read(target), MODE_PREDICT, MarkSlotBase + 400 + round);
        while (queued() != 0) @(posedge clk);
        wait_cycles(16);
      end

      flip_stage = {what, ": flip"};
      flip_fire(page, 1'b1);
      flip_finish(what, status);
      check(status[3:0] == 4'b0010, $sformatf("%s: status %b, expected DONE", what, status[3:0]));
      check(cycle - flip_started <= flip_time_limit() + 64,
            $sformatf("%s: flip status read %0d cycles after GO, stated time %0d", what, cycle - flip_started,
                      flip_time_limit()));
      drain();

      // the request kinds show that the flip went through the read's MSHR
      $display("RESULT flip_marked_mshr %s %s: requests and grants of line %h:%s", BuildName, what, target,
               trace_text(target));
      if (sent_first) begin
        first = request_since(target, HREQ_RD_SHARED, 0);
        shared_grant = grant_since(target, first.at, grant_op);
        upgrade = request_since(target, HREQ_UPGRADE, 0);
        check(shared_grant != '1 && grant_op == HRSP_GRANT_S,
              $sformatf("%s: RD_SHARED answered %s", what, pick(shared_grant == '1, "never", grant_op.name())));
        check(flip_started < shared_grant,
              $sformatf("case not reached, %s: GO at cycle %0d, after the GRANT_S at %0d", what, flip_started, shared_grant));
        check(upgrade.at != '1 && upgrade.at > shared_grant && upgrade.id == first.id,
              $sformatf("case not reached, %s: expected an UPGRADE from the read's MSHR (bank %0d index %0d) after GRANT_S:%s",
                        what, first.id.bank, first.id.index, trace_text(target)));
        check(requests_since(target, HREQ_UPGRADE, 0) == 1 && requests_since(target, HREQ_RD_OWN, 0) == 0,
              $sformatf("%s: %0d UPGRADE and %0d RD_OWN, expected one UPGRADE:%s", what,
                        requests_since(target, HREQ_UPGRADE, 0), requests_since(target, HREQ_RD_OWN, 0),
                        trace_text(target)));
      end else begin
        check(requests_since(target, HREQ_RD_OWN, written_back) == 1
              && requests_since(target, HREQ_RD_SHARED, written_back) == 0
              && requests_since(target, HREQ_UPGRADE, written_back) == 0,
              $sformatf("case not reached, %s: expected one RD_OWN in place of the read's RD_SHARED after the WRITEBACK at cycle %0d:%s",
                        what, written_back, trace_text(target)));
        check(flip_started < written_back + MarkWritebackAnswer,
              $sformatf("case not reached, %s: GO at cycle %0d, after the WB_ACK due at %0d", what, flip_started,
                        written_back + MarkWritebackAnswer));
        check(request_since(target, HREQ_RD_OWN, written_back).at >= written_back + MarkWritebackAnswer,
              $sformatf("%s: RD_OWN before the WB_ACK due at cycle %0d:%s", what,
                        written_back + MarkWritebackAnswer, trace_text(target)));
      end
      check(slot_replies.exists(MarkSlotBase + 400 + round) && slot_replies[MarkSlotBase + 400 + round] == 1,
            $sformatf("%s: the READ got %0d replies", what,
                      slot_replies.exists(MarkSlotBase + 400 + round) ? slot_replies[MarkSlotBase + 400 + round] : 0));
      check(table_bit(page), $sformatf("%s: page not device bias after the flip", what));
      expect_counters(flips + 1, aborts, what);
      u_host.latency = 160;
      u_host.writeback_latency = 160;
      flush_and_compare(page, page + 4096, what);
    end
    read_back();
    flip_test_end();
    minimum_checks = 30;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "mark_read_after_fill") begin
      test_matched = 1'b1;
      test_mark_read_after_fill();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "mark_abort") begin
      test_matched = 1'b1;
      test_mark_abort();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "acquire_mshr_room") begin
      test_matched = 1'b1;
      test_acquire_mshr_room();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "flip_marked_mshr") begin
      test_matched = 1'b1;
      test_flip_marked_mshr();
      test_done = 1'b1;
    end
  end
