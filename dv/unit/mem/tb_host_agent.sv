module tb_host_agent;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgLarge;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned SetBits = line_set_bits(Cfg);
  localparam logic [LineAddrWidth-1:0] DevBase = 42'h000_0400_0000;
  localparam logic [LineAddrWidth-1:0] DevLimit = DevBase + 42'h4000;
  localparam int unsigned DevPages = 256;
  localparam int unsigned MshrIds = 24;
  localparam int unsigned EvictIds = 12;

  logic clk;
  logic rst_n;
  logic ctrl_host_enable;
  logic host_req_valid;
  logic host_req_ready;
  host_req_t host_req;
  logic host_wb_valid;
  logic host_wb_ready;
  host_wb_t host_wb;
  logic host_rsp_valid;
  logic host_rsp_ready;
  host_rsp_t host_rsp;
  logic host_ack_valid;
  logic host_ack_ready;
  host_ack_t host_ack;
  logic host_snp_valid;
  logic host_snp_ready;
  host_snp_t host_snp;
  logic host_snp_rsp_valid;
  logic host_snp_rsp_ready;
  host_snp_rsp_t host_snp_rsp;
  logic [Banks-1:0] bank_host_req_valid;
  logic [Banks-1:0] host_bank_req_ready;
  host_req_t [Banks-1:0] bank_host_req;
  logic [Banks-1:0] bank_host_wb_valid;
  logic [Banks-1:0] host_bank_wb_ready;
  host_wb_t [Banks-1:0] bank_host_wb;
  logic [Banks-1:0] host_bank_rsp_valid;
  host_rsp_t [Banks-1:0] host_bank_rsp;
  logic [Banks-1:0] host_bank_ack_valid;
  logic [Banks-1:0][EvictIdWidth-1:0] host_bank_ack_entry;
  logic [Banks-1:0] host_bank_snp_valid;
  logic [Banks-1:0] bank_host_snp_ready;
  host_snp_t [Banks-1:0] host_bank_snp;
  logic [Banks-1:0] bank_host_snp_rsp_valid;
  logic [Banks-1:0] host_bank_snp_rsp_ready;
  host_snp_rsp_t [Banks-1:0] bank_host_snp_rsp;
  logic host_bias_req_valid;
  logic bias_host_req_ready;
  logic [PageAddrWidth-1:0] host_bias_req_page;
  logic [SnoopIdWidth-1:0] host_bias_req_id;
  logic bias_host_rsp_valid;
  logic bias_host_rsp_device;
  logic [SnoopIdWidth-1:0] bias_host_rsp_id;
  logic [PageAddrWidth-1:0] bias_host_hold_page;
  logic host_bias_page_busy;
  logic [SnoopIdWidth:0] bias_host_record_free;
  logic [SnoopIdWidth:0] host_bias_record_claim;
  logic host_ctrl_err_valid;
  err_rec_t host_ctrl_err;
  logic host_ctrl_event_message;
  logic host_ctrl_event_snoop;

  ntw_host_agent #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_host_enable(ctrl_host_enable),
      .ctrl_host_devmem_base(DevBase),
      .ctrl_host_devmem_limit(DevLimit),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req(host_req),
      .host_wb_valid(host_wb_valid),
      .host_wb_ready(host_wb_ready),
      .host_wb(host_wb),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp(host_rsp),
      .host_ack_valid(host_ack_valid),
      .host_ack_ready(host_ack_ready),
      .host_ack(host_ack),
      .host_snp_valid(host_snp_valid),
      .host_snp_ready(host_snp_ready),
      .host_snp(host_snp),
      .host_snp_rsp_valid(host_snp_rsp_valid),
      .host_snp_rsp_ready(host_snp_rsp_ready),
      .host_snp_rsp(host_snp_rsp),
      .bank_host_req_valid(bank_host_req_valid),
      .host_bank_req_ready(host_bank_req_ready),
      .bank_host_req(bank_host_req),
      .bank_host_wb_valid(bank_host_wb_valid),
      .host_bank_wb_ready(host_bank_wb_ready),
      .bank_host_wb(bank_host_wb),
      .host_bank_rsp_valid(host_bank_rsp_valid),
      .host_bank_rsp(host_bank_rsp),
      .host_bank_ack_valid(host_bank_ack_valid),
      .host_bank_ack_entry(host_bank_ack_entry),
      .host_bank_snp_valid(host_bank_snp_valid),
      .bank_host_snp_ready(bank_host_snp_ready),
      .host_bank_snp(host_bank_snp),
      .bank_host_snp_rsp_valid(bank_host_snp_rsp_valid),
      .host_bank_snp_rsp_ready(host_bank_snp_rsp_ready),
      .bank_host_snp_rsp(bank_host_snp_rsp),
      .host_bias_req_valid(host_bias_req_valid),
      .bias_host_req_ready(bias_host_req_ready),
      .host_bias_req_page(host_bias_req_page),
      .host_bias_req_id(host_bias_req_id),
      .bias_host_rsp_valid(bias_host_rsp_valid),
      .bias_host_rsp_device(bias_host_rsp_device),
      .bias_host_rsp_id(bias_host_rsp_id),
      .bias_host_hold_page(bias_host_hold_page),
      .host_bias_page_busy(host_bias_page_busy),
      .bias_host_record_free(bias_host_record_free),
      .host_bias_record_claim(host_bias_record_claim),
      .host_ctrl_err_valid(host_ctrl_err_valid),
      .host_ctrl_err(host_ctrl_err),
      .host_ctrl_event_message(host_ctrl_event_message),
      .host_ctrl_event_snoop(host_ctrl_event_snoop)
  );

  int unsigned errors;
  int unsigned checks;
  longint cycle_count;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle_count, message);
    end
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  function automatic logic [DataWidth-1:0] random_line();
    logic [DataWidth-1:0] value;
    for (int unsigned word = 0; word < DataWidth / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic bit is_devmem(input logic [LineAddrWidth-1:0] line_addr);
    return line_addr >= DevBase && line_addr < DevLimit;
  endfunction

  // request side: banks, the agent and the host
  bit ids[Banks][2][32];
  bit req_presented[Banks];
  host_req_t req_offer[Banks];
  host_req_t loaded[$];
  bit wb_presented[Banks];
  host_wb_t wb_offer[Banks];
  host_wb_t wb_loaded[$];
  typedef struct {
    host_ack_t ack;
    longint due;
    bit bad;
  } host_ack_reply_t;
  host_ack_reply_t ack_replies[$];
  host_ack_t ack_expect[$];
  int unsigned acks_delivered;
  int unsigned writebacks_seen;
  int unsigned bad_acks;
  int unsigned both_cycles;
  typedef struct {
    host_rsp_t rsp;
    longint due;
    bit bad;
  } host_reply_t;
  host_reply_t replies[$];
  host_rsp_t delivered_expect[$];
  err_rec_t error_expect[$];
  int unsigned req_pct;
  int unsigned host_ready_pct;
  int unsigned bad_pct;
  int unsigned messages_seen;
  int unsigned message_events;
  int unsigned responses_delivered;
  int unsigned bad_responses;

  // snoop side
  typedef struct {
    bit open;
    host_snp_t snp;
    bit devmem;
    bit device_bias;
    bit check_sent;
    bit checked;
    bit delivered;
  } snoop_state_t;

  snoop_state_t snoops[64];
  bit page_device[DevPages];
  bit snp_presented;
  host_snp_t snp_offer;
  bit snp_offer_duplicate;
  int unsigned snoop_pct;
  int unsigned snoops_sent;
  int unsigned snoop_events;
  int unsigned snoops_answered;
  int unsigned device_snoops;
  int unsigned duplicates;
  int unsigned busy_seen;

  typedef struct {
    host_snp_rsp_t rsp;
    longint due;
  } bank_answer_t;
  bank_answer_t bank_answers[Banks][$];
  bit bank_answer_presented[Banks];
  host_snp_rsp_t host_answer_expect[$];

  // lines a bank holds dirty, and the line of each request id
  bit dirty_line[logic [LineAddrWidth-1:0]];
  logic [LineAddrWidth-1:0] req_line[Banks][32];
  int unsigned answer_data_pct;
  int unsigned snp_rsp_ready_pct;
  int unsigned snooped_req_pct;
  int unsigned held_requests;
  int unsigned sent_count[logic [LineAddrWidth-1:0]];
  string test_name;

  // bias tracker model: checks answered by id, in any order
  longint check_due[64];
  bit busy_expect_q;

  function automatic int page_index(input logic [LineAddrWidth-1:0] line_addr);
    return int'((line_addr - DevBase) >> 6);
  endfunction

  function automatic logic [LineAddrWidth-1:0] random_host_line();
    return LineAddrWidth'({10'h2A, 32'($urandom)});
  endfunction

  function automatic logic [LineAddrWidth-1:0] random_dev_line();
    return DevBase + LineAddrWidth'($urandom_range(DevPages * 64 - 1));
  endfunction

  function automatic bit line_snooped(input logic [LineAddrWidth-1:0] line_addr);
    for (int unsigned slot = 0; slot < 64; slot++) begin
      if (snoops[slot].open && snoops[slot].snp.line_addr == line_addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a bank holds no dirty copy of a line it has a request for, from its offer to its grant
  function automatic bit line_requested(input logic [LineAddrWidth-1:0] line_addr);
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (req_presented[bank] && req_offer[bank].line_addr == line_addr) begin
        return 1'b1;
      end
      for (int unsigned index = 0; index < 32; index++) begin
        if (ids[bank][0][index] && req_line[bank][index] == line_addr) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // a snoop response with data for the line that the host has not yet taken
  function automatic bit data_answer_waiting(input logic [LineAddrWidth-1:0] line_addr);
    foreach (host_answer_expect[index]) begin
      if (host_answer_expect[index].has_data
          && snoops[host_answer_expect[index].id].snp.line_addr == line_addr) begin
        return 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      foreach (bank_answers[bank][index]) begin
        if (bank_answers[bank][index].rsp.has_data
            && snoops[bank_answers[bank][index].rsp.id].snp.line_addr == line_addr) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic int free_snoop_id();
    int unsigned start;
    start = $urandom_range(63);
    for (int unsigned step = 0; step < 64; step++) begin
      if (!snoops[(start+step)%64].open) begin
        return int'((start + step) % 64);
      end
    end
    return -1;
  endfunction

  function automatic err_rec_t response_record(input host_rsp_t rsp);
    err_rec_t record;
    record = '0;
    record.kind = ERR_HOST_UNEXP;
    record.bank = rsp.id.bank;
    record.set = SetIdxWidth'({rsp.id.kind, rsp.id.index});
    record.way = WayIdxWidth'(rsp.op);
    return record;
  endfunction

  function automatic err_rec_t ack_record(input host_ack_t ack);
    err_rec_t record;
    record = '0;
    record.kind = ERR_HOST_UNEXP;
    record.bank = ack.id.bank;
    record.set = SetIdxWidth'({ack.id.kind, ack.id.index});
    record.way = WayIdxWidth'(4'b0100);
    return record;
  endfunction

  function automatic err_rec_t snoop_record(input host_snp_t snp);
    err_rec_t record;
    record = '0;
    record.kind = ERR_HOST_UNEXP;
    record.bank = bank_of(snp.line_addr, BankBits);
    record.set = set_of(snp.line_addr, BankBits, SetBits);
    record.way = {1'b1, 2'b00, snp.op};
    return record;
  endfunction

  // a reply the grant table allows
  function automatic host_rsp_t good_reply(input host_req_t req);
    host_rsp_t rsp;
    rsp.id = req.id;
    rsp.poison = ($urandom_range(15) == 0);
    rsp.data = random_line();
    case (req.op)
      HREQ_RD_SHARED: rsp.op = host_rsp_op_e'($urandom_range(2));
      default: rsp.op = $urandom_range(1) ? HRSP_GRANT_E : HRSP_GRANT_M;
    endcase
    rsp.has_data = !is_devmem(req.line_addr) || $urandom_range(1) == 1;
    if (req.op == HREQ_UPGRADE && $urandom_range(1) == 0) begin
      rsp.has_data = 0;
    end
    return rsp;
  endfunction

  task automatic reset_models();
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      req_presented[bank] = 0;
      wb_presented[bank] = 0;
      bank_answers[bank].delete();
      bank_answer_presented[bank] = 0;
      for (int unsigned kind = 0; kind < 2; kind++) begin
        for (int unsigned index = 0; index < 32; index++) begin
          ids[bank][kind][index] = 0;
        end
      end
    end
    for (int unsigned slot = 0; slot < 64; slot++) begin
      snoops[slot].open = 0;
    end
    loaded.delete();
    wb_loaded.delete();
    ack_replies.delete();
    ack_expect.delete();
    replies.delete();
    delivered_expect.delete();
    error_expect.delete();
    host_answer_expect.delete();
    dirty_line.delete();
    sent_count.delete();
    snp_presented = 0;
    foreach (check_due[slot]) check_due[slot] = -1;
    busy_expect_q = 0;
    bias_host_hold_page = '0;
    bias_host_record_free = (SnoopIdWidth + 1)'(2 ** SnoopIdWidth);
  endtask

  task automatic cycle();
    @(negedge clk);
    cycle_count++;
    if (!rst_n) begin
      return;
    end

    // banks offer requests and writebacks with free ids, each on its own port
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (!req_presented[bank] && $urandom_range(99) < req_pct) begin
        int unsigned index;
        index = $urandom_range(MshrIds - 1);
        if (!ids[bank][0][index]) begin
          host_req_t req;
          req.id.kind = HID_MSHR;
          req.id.bank = BankIdWidth'(bank);
          req.id.index = MshrIdWidth'(index);
          req.line_addr = $urandom_range(1) ? random_dev_line() : random_host_line();
          // now and then the line of an open snoop
          if ($urandom_range(99) < snooped_req_pct) begin
            for (int unsigned slot = $urandom_range(63); slot < 64; slot++) begin
              if (snoops[slot].open) begin
                req.line_addr = snoops[slot].snp.line_addr;
                break;
              end
            end
          end
          req.op = host_req_op_e'($urandom_range(2));
          req_offer[bank] = req;
          req_presented[bank] = 1;
        end
      end
      if (!wb_presented[bank] && $urandom_range(99) < req_pct) begin
        int unsigned index;
        index = $urandom_range(EvictIds - 1);
        if (!ids[bank][1][index]) begin
          host_wb_t wb;
          wb.id.kind = HID_EVICT;
          wb.id.bank = BankIdWidth'(bank);
          wb.id.index = MshrIdWidth'(index);
          wb.line_addr = $urandom_range(1) ? random_dev_line() : random_host_line();
          wb.has_data = !is_devmem(wb.line_addr);
          wb.keep = 0;
          wb.poison = 0;
          wb.data = random_line();
          wb_offer[bank] = wb;
          wb_presented[bank] = 1;
        end
      end
      bank_host_req_valid[bank] = req_presented[bank];
      bank_host_req[bank] = req_offer[bank];
      bank_host_wb_valid[bank] = wb_presented[bank];
      bank_host_wb[bank] = wb_offer[bank];
    end
    host_req_ready = ($urandom_range(99) < host_ready_pct);
    host_wb_ready = ($urandom_range(99) < host_ready_pct);

    // acknowledgements, good ones and unexpected ones
    host_ack_valid = 0;
    foreach (ack_replies[index]) begin
      if (ctrl_host_enable && !host_ack_valid && ack_replies[index].due <= cycle_count) begin
        host_ack_valid = 1;
        host_ack = ack_replies[index].ack;
        if (ack_replies[index].bad) begin
          error_expect.push_back(ack_record(host_ack));
        end else begin
          ack_expect.push_back(host_ack);
        end
        ack_replies.delete(index);
      end
    end
    if (ctrl_host_enable && !host_ack_valid && $urandom_range(99) < bad_pct) begin
      host_ack_t ack;
      case ($urandom_range(3))
        0: begin
          ack.id.kind  = HID_MSHR;
          ack.id.bank  = BankIdWidth'($urandom_range(Banks - 1));
          ack.id.index = MshrIdWidth'($urandom_range(MshrIds - 1));
        end
        1: begin
          ack.id.kind  = host_id_kind_e'(2'd3);
          ack.id.bank  = BankIdWidth'($urandom_range(Banks - 1));
          ack.id.index = MshrIdWidth'($urandom_range(31));
        end
        2: begin
          ack.id.kind  = HID_EVICT;
          ack.id.bank  = BankIdWidth'($urandom_range(Banks - 1));
          ack.id.index = MshrIdWidth'($urandom_range(15, EvictIds));
        end
        default: begin
          ack.id.kind  = HID_EVICT;
          ack.id.bank  = BankIdWidth'($urandom_range(Banks - 1));
          ack.id.index = MshrIdWidth'($urandom_range(31, 16));
        end
      endcase
      host_ack_valid = 1;
      host_ack = ack;
      error_expect.push_back(ack_record(ack));
      bad_acks++;
    end

    // host replies, good ones and unexpected ones, in any order
    // the response channel is taken in every cycle once the agent is enabled
    host_rsp_valid = 0;
    foreach (replies[index]) begin
      if (ctrl_host_enable && !host_rsp_valid && replies[index].due <= cycle_count) begin
        host_rsp_valid = 1;
        host_rsp = replies[index].rsp;
        if (replies[index].bad) begin
          error_expect.push_back(response_record(host_rsp));
        end else begin
          delivered_expect.push_back(host_rsp);
        end
        replies.delete(index);
      end
    end
    if (ctrl_host_enable && !host_rsp_valid && $urandom_range(99) < bad_pct) begin
      host_rsp_t rsp;
      rsp.op = host_rsp_op_e'($urandom_range(3));
      rsp.has_data = 1;
      rsp.poison = 0;
      rsp.data = '0;
      case ($urandom_range(
          1
      ))
        0: begin
          rsp.id.kind  = host_id_kind_e'(2'd3);
          rsp.id.bank  = BankIdWidth'($urandom_range(Banks - 1));
          rsp.id.index = MshrIdWidth'($urandom_range(31));
        end
        default: begin
          rsp.id.kind  = HID_MSHR;
          rsp.id.bank  = BankIdWidth'($urandom_range(Banks - 1));
          rsp.id.index = MshrIdWidth'($urandom_range(31, MshrIds));
        end
      endcase
      host_rsp_valid = 1;
      host_rsp = rsp;
      error_expect.push_back(response_record(rsp));
      bad_responses++;
    end

    // host snoops: new lines, or now and then a line with a snoop open
    if (!snp_presented && $urandom_range(99) < snoop_pct) begin
      int slot;
      slot = free_snoop_id();
      if (slot >= 0) begin
        snp_offer.id = SnoopIdWidth'(slot);
        snp_offer.op = snoop_op_e'($urandom_range(1));
        snp_offer_duplicate = 0;
        if ($urandom_range(9) == 0) begin
          for (int unsigned other = 0; other < 64; other++) begin
            if (!snp_offer_duplicate && snoops[other].open) begin
              snp_offer.line_addr = snoops[other].snp.line_addr;
              snp_offer_duplicate = 1;
            end
          end
        end
        if (!snp_offer_duplicate) begin
          snp_offer.line_addr = $urandom_range(1) ? random_dev_line() : random_host_line();
          if (line_snooped(snp_offer.line_addr)) begin
            snp_offer_duplicate = 1;
          end
        end
        snp_presented = 1;
      end
    end
    host_snp_valid = snp_presented;
    host_snp = snp_offer;
    host_snp_rsp_ready = ($urandom_range(99) < snp_rsp_ready_pct);

    // bank snoop ports and their answers
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_host_snp_ready[bank] = ($urandom_range(99) < 80);
      if (!bank_answer_presented[bank] && bank_answers[bank].size() > 0
          && bank_answers[bank][0].due <= cycle_count) begin
        bank_answer_presented[bank] = 1;
      end
      bank_host_snp_rsp_valid[bank] = bank_answer_presented[bank];
      if (bank_answers[bank].size() > 0) begin
        bank_host_snp_rsp[bank] = bank_answers[bank][0].rsp;
      end
    end

    // the hold page moves to the page of a new device memory snoop now and then
    if (host_snp_valid && is_devmem(host_snp.line_addr) && $urandom_range(99) < 20) begin
      bias_host_hold_page = host_snp.line_addr[LineAddrWidth-1:6];
    end

    // bias tracker model: one answer per cycle, the lowest id that is due
    bias_host_req_ready = ($urandom_range(99) < 70);
    bias_host_rsp_valid = 0;
    bias_host_rsp_id = '0;
    bias_host_rsp_device = 0;
    for (int slot = 63; slot >= 0; slot--) begin
      if (check_due[slot] >= 0 && check_due[slot] <= cycle_count) begin
        bias_host_rsp_valid = 1;
        bias_host_rsp_id = SnoopIdWidth'(slot);
        bias_host_rsp_device = snoops[slot].device_bias;
      end
    end
    #1;

    // a host-bias snoop of the hold page, from its check until its answer, shows in the busy
    // output in the cycle after the model sees it
    check(host_bias_page_busy == busy_expect_q, "page busy differs from the open snoops");
    busy_seen += host_bias_page_busy ? 1 : 0;
    busy_expect_q = 0;
    for (int unsigned slot = 0; slot < 64; slot++) begin
      if (snoops[slot].open && snoops[slot].devmem && snoops[slot].checked
          && !snoops[slot].device_bias
          && snoops[slot].snp.line_addr[LineAddrWidth-1:6] == bias_host_hold_page) begin
        busy_expect_q = 1;
      end
    end

    // events
    message_events += host_ctrl_event_message ? 1 : 0;
    snoop_events += host_ctrl_event_snoop ? 1 : 0;

    // request path
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (host_bank_req_ready[bank]) begin
        host_req_t req;
        check(req_presented[bank], "request taken from an idle bank");
        req = req_offer[bank];
        loaded.push_back(req);
        ids[bank][0][req.id.index] = 1'b1;
        req_line[bank][req.id.index] = req.line_addr;
        req_presented[bank] = 0;
      end
      if (host_bank_wb_ready[bank]) begin
        host_wb_t wb;
        check(wb_presented[bank], "writeback taken from an idle bank");
        wb = wb_offer[bank];
        wb_loaded.push_back(wb);
        ids[bank][1][wb.id.index] = 1'b1;
        wb_presented[bank] = 0;
      end
    end
    both_cycles += (host_req_valid && host_req_ready && host_wb_valid && host_wb_ready) ? 1 : 0;
    foreach (loaded[index]) begin
      if (data_answer_waiting(loaded[index].line_addr)) begin
        held_requests++;
        break;
      end
    end
    if (host_wb_valid && host_wb_ready) begin
      host_wb_t expected;
      writebacks_seen++;
      check(wb_loaded.size() > 0, "writeback on the host link that no bank sent");
      if (wb_loaded.size() > 0) begin
        expected = wb_loaded.pop_front();
        check(host_wb == expected, "host writeback differs from the bank's, or out of order");
        ack_replies.push_back('{ack: '{id: expected.id},
                              due: cycle_count + longint'($urandom_range(60, 3)), bad: 1'b0});
      end
    end
    if (host_req_valid && host_req_ready) begin
      host_req_t expected;
      messages_seen++;
      check(
          !data_answer_waiting(host_req.line_addr), $sformatf(
          "request for line %h sent while a snoop response with its data waits", host_req.line_addr
          ));
      if (sent_count.exists(host_req.line_addr)) begin
        sent_count[host_req.line_addr]++;
      end else begin
        sent_count[host_req.line_addr] = 1;
      end
      check(loaded.size() > 0, "request on the host link that no bank sent");
      if (loaded.size() > 0) begin
        expected = loaded.pop_front();
        check(host_req == expected, "host request differs from the bank's, or out of order");
        replies.push_back('{rsp: good_reply(expected),
                          due: cycle_count + longint'($urandom_range(60, 3)), bad: 1'b0});
        // a reply of a kind or form the request does not allow
        if ($urandom_range(99) < bad_pct * 4) begin
          host_rsp_t wrong;
          wrong = good_reply(expected);
          if (!is_devmem(
                  expected.line_addr
              ) && expected.op != HREQ_UPGRADE && $urandom_range(
                  1
              ) == 0) begin
            wrong.has_data = 0;
          end else begin
            wrong.op = host_rsp_op_e'(2'd3);
          end
          replies.push_front('{rsp: wrong, due: cycle_count + 1, bad: 1'b1});
          bad_responses++;
        end
      end
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (host_bank_rsp_valid[bank]) begin
        int found;
        found = -1;
        foreach (delivered_expect[index]) begin
          if (found < 0 && delivered_expect[index] == host_bank_rsp[bank]) begin
            found = index;
          end
        end
        check(found >= 0 && int'(host_bank_rsp[bank].id.bank) == int'(bank),
              "response delivered that the host did not send, or to the wrong bank");
        if (found >= 0) begin
          host_rsp_t rsp;
          rsp = delivered_expect[found];
          delivered_expect.delete(found);
          ids[bank][0][rsp.id.index] = 0;
          responses_delivered++;
        end
      end
      if (host_bank_ack_valid[bank]) begin
        int found;
        found = -1;
        foreach (ack_expect[index]) begin
          if (found < 0 && int'(ack_expect[index].id.bank) == int'(bank)
              && EvictIdWidth'(ack_expect[index].id.index) == host_bank_ack_entry[bank]) begin
            found = index;
          end
        end
        check(found >= 0, "acknowledgement delivered that the host did not send, or to the wrong bank");
        if (found >= 0) begin
          ack_expect.delete(found);
          ids[bank][1][host_bank_ack_entry[bank]] = 0;
          acks_delivered++;
        end
      end
    end

    // error records
    if (host_ctrl_err_valid) begin
      int found;
      found = -1;
      foreach (error_expect[index]) begin
        if (found < 0 && error_expect[index] == host_ctrl_err) begin
          found = index;
        end
      end
      check(found >= 0, $sformatf("unexpected error record %p", host_ctrl_err));
      if (found >= 0) begin
        error_expect.delete(found);
      end
    end

    if (bias_host_rsp_valid) begin
      check_due[bias_host_rsp_id] = -1;
      snoops[bias_host_rsp_id].checked = 1;
    end
    if (host_bias_req_valid && bias_host_req_ready) begin
      check(snoops[host_bias_req_id].open && snoops[host_bias_req_id].devmem
            && !snoops[host_bias_req_id].check_sent
            && host_bias_req_page == snoops[host_bias_req_id].snp.line_addr[LineAddrWidth-1:6],
            "bias check for a snoop that is not an open device memory snoop, or twice");
      snoops[host_bias_req_id].check_sent = 1;
      check_due[host_bias_req_id] = longint'(cycle_count) + longint'($urandom_range(40, 1));
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (host_bank_snp_valid[bank] && bank_host_snp_ready[bank]) begin
        host_snp_t snp;
        snp = host_bank_snp[bank];
        check(snoops[snp.id].open && !snoops[snp.id].delivered && snoops[snp.id].snp == snp,
              "snoop delivered that the host did not send, or twice");
        check(int'(bank_of(snp.line_addr, BankBits)) == int'(bank), "snoop sent to the wrong bank");
        check(!snoops[snp.id].devmem || snoops[snp.id].checked,
              "device memory snoop delivered before its bias check was answered");
        snoops[snp.id].delivered = 1;
        device_snoops += snoops[snp.id].device_bias ? 1 : 0;
        bank_answers[bank].push_back('{
                                     rsp: '{
                                         op: SRSP_I,
                                         id: snp.id,
                                         has_data:
                                         dirty_line.exists
                                         (
                                             snp.line_addr
                                         ) || (
                                         !
                                         line_requested
                                         (
                                             snp.line_addr
                                         ) && $urandom_range(
                                             99
                                         ) <
                                         answer_data_pct
                                         ),
                                         poison: 1'b0,
                                         data: random_line()
                                     },
                                     due: cycle_count + longint'($urandom_range(20, 2))});
        if (dirty_line.exists(snp.line_addr)) begin
          dirty_line.delete(snp.line_addr);
        end
      end
      if (bank_host_snp_rsp_valid[bank] && host_bank_snp_rsp_ready[bank]) begin
        host_answer_expect.push_back(bank_answers[bank][0].rsp);
        void'(bank_answers[bank].pop_front());
        bank_answer_presented[bank] = 0;
      end
    end
    if (host_snp_rsp_valid && host_snp_rsp_ready) begin
      int found;
      found = -1;
      foreach (host_answer_expect[index]) begin
        if (found < 0 && host_answer_expect[index] == host_snp_rsp) begin
          found = index;
        end
      end
      check(found >= 0, "snoop response the banks did not give");
      if (found >= 0) begin
        check(snoops[host_snp_rsp.id].open && snoops[host_snp_rsp.id].delivered,
              "snoop response for a snoop not delivered");
        snoops[host_snp_rsp.id].open = 0;
        host_answer_expect.delete(found);
        snoops_answered++;
      end
    end
    // snoop taken, after this cycle's answers have closed their snoops
    if (host_snp_valid && host_snp_ready) begin
      snoops_sent++;
      // the agent judges a repeated line as the snoop is taken
      snp_offer_duplicate = snoops[snp_offer.id].open || line_snooped(snp_offer.line_addr);
      if (snp_offer_duplicate) begin
        error_expect.push_back(snoop_record(snp_offer));
        duplicates++;
      end else begin
        bit devmem;
        devmem = is_devmem(snp_offer.line_addr);
        snoops[snp_offer.id] = '{
            open: 1'b1,
            snp: snp_offer,
            devmem: devmem,
            device_bias: devmem && page_device[page_index(snp_offer.line_addr)],
            check_sent: 1'b0,
            checked: !devmem,
            delivered: 1'b0
        };
      end
      snp_presented = 0;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    @(posedge clk);
    forever cycle();
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    // a falling edge starts the asynchronous reset from any initial value
    rst_n = 1;
    #1 rst_n = 0;
    ctrl_host_enable = 0;
    bank_host_req_valid = '0;
    bank_host_wb_valid = '0;
    host_rsp_valid = 0;
    host_ack_valid = 0;
    host_snp_valid = 0;
    bank_host_snp_rsp_valid = '0;
    bias_host_rsp_valid = 0;
    reset_models();
    repeat (3) begin
      @(negedge clk);
      #2;
      check(
          !host_req_valid && !host_wb_valid && !host_rsp_ready && !host_ack_ready
            && !host_snp_ready && !host_snp_rsp_valid && host_bank_snp_valid == '0
            && host_bank_req_ready == '0 && host_bank_wb_ready == '0,
          "agent active in reset");
    end
    @(posedge clk);
    #2 rst_n = 1;
  endtask

  task automatic drain();
    int unsigned waited;
    req_pct = 0;
    snoop_pct = 0;
    bad_pct = 0;
    host_ready_pct = 100;
    waited = 0;
    while ((replies.size() != 0 || loaded.size() != 0 || error_expect.size() != 0
            || delivered_expect.size() != 0 || host_answer_expect.size() != 0
            || wb_loaded.size() != 0 || ack_replies.size() != 0 || ack_expect.size() != 0)
           && waited < 3000) begin
      tick();
      waited++;
    end
    repeat (100) tick();
    check(replies.size() == 0 && loaded.size() == 0 && delivered_expect.size() == 0,
          "requests or responses left after the drain");
    check(wb_loaded.size() == 0 && ack_replies.size() == 0 && ack_expect.size() == 0,
          "writebacks or acknowledgements left after the drain");
    check(error_expect.size() == 0, $sformatf(
          "%0d expected error records never logged: %p", error_expect.size(), error_expect));
    foreach (snoops[slot]) begin
      check(!snoops[slot].open, $sformatf("snoop %0d never answered", slot));
    end
  endtask


  function automatic logic [LineAddrWidth-1:0] host_line_in_bank(input int unsigned bank);
    logic [LineAddrWidth-1:0] line_addr;
    do begin
      line_addr = random_host_line();
    end while (int'(bank_of(
        line_addr, BankBits
    )) != int'(bank));
    return line_addr;
  endfunction

  function automatic int unsigned times_sent(input logic [LineAddrWidth-1:0] line_addr);
    return sent_count.exists(line_addr) ? sent_count[line_addr] : 0;
  endfunction

  task automatic send_snoop(input int unsigned id, input logic [LineAddrWidth-1:0] line_addr);
    while (snp_presented) tick();
    snp_offer.id = SnoopIdWidth'(id);
    snp_offer.op = SNP_INV;
    snp_offer.line_addr = line_addr;
    snp_offer_duplicate = 0;
    snp_presented = 1;
    while (snp_presented) tick();
  endtask

  task automatic offer_request(input int unsigned bank, input int unsigned index,
                               input host_req_op_e op, input logic [LineAddrWidth-1:0] line_addr);
    while (req_presented[bank]) tick();
    check(!ids[bank][0][index], "request id of the directed case in use");
    req_offer[bank].id.kind = HID_MSHR;
    req_offer[bank].id.bank = BankIdWidth'(bank);
    req_offer[bank].id.index = MshrIdWidth'(index);
    req_offer[bank].op = op;
    req_offer[bank].line_addr = line_addr;
    req_presented[bank] = 1;
  endtask

  task automatic wait_sent(input logic [LineAddrWidth-1:0] line_addr, input int unsigned limit);
    for (int unsigned waited = 0; waited < limit && times_sent(line_addr) == 0; waited++) begin
      tick();
    end
  endtask

  task automatic test_random();

    // closed until the sweep ends
    req_pct = 50;
    snoop_pct = 20;
    host_ready_pct = 70;
    bad_pct = 2;
    repeat (20) begin
      tick();
      check(!host_rsp_ready && !host_ack_ready && !host_snp_ready && host_bank_req_ready == '0
            && host_bank_wb_ready == '0,
            "agent open before it is enabled");
    end
    ctrl_host_enable = 1;
    repeat (8000) tick();
    drain();

    // reset in mid-traffic, then traffic again from the first cycle
    req_pct = 50;
    snoop_pct = 20;
    bad_pct = 2;
    host_ready_pct = 70;
    repeat (500) tick();
    do_reset();
    ctrl_host_enable = 1;
    for (int unsigned page = 0; page < DevPages; page++) begin
      page_device[page] = $urandom_range(1);
    end
    message_events = 0;
    messages_seen = 0;
    snoop_events = 0;
    snoops_sent = 0;
    req_pct = 50;
    snoop_pct = 20;
    bad_pct = 2;
    host_ready_pct = 70;
    repeat (4000) tick();
    drain();

    check(message_events == messages_seen, "message counter events differ from requests sent");
    check(snoop_events == snoops_sent, "snoop counter events differ from snoops sent");
    check(bad_responses > 0 && bad_acks > 0 && duplicates > 0 && device_snoops > 0
          && busy_seen > 0, "error, device-bias or busy cases never ran");
    check(both_cycles > 0, "a request and a writeback never left in the same cycle");
    $display(
        "host_agent: %0d responses, %0d unexpected responses, %0d acknowledgements, %0d unexpected acknowledgements, %0d cycles with a request and a writeback, %0d snoops, %0d duplicate snoops, %0d device-bias snoops, %0d busy cycles, %0d cycles with a request behind an answer with data, %0d checks",
        responses_delivered, bad_responses, acks_delivered, bad_acks, both_cycles, snoops_answered,
        duplicates, device_snoops, busy_seen, held_requests, checks);
  endtask

  // requests to lines whose snoop responses with data wait on the host link
  task automatic test_snoop_data_hold();
    int unsigned bank_a;
    int unsigned bank_b;
    int unsigned bank_c;
    logic [LineAddrWidth-1:0] line_a;
    logic [LineAddrWidth-1:0] line_m1;
    logic [LineAddrWidth-1:0] line_m2;
    logic [LineAddrWidth-1:0] line_l2;
    logic [LineAddrWidth-1:0] line_n1;
    logic [LineAddrWidth-1:0] line_n2;

    req_pct = 0;
    snoop_pct = 0;
    bad_pct = 0;
    host_ready_pct = 100;
    answer_data_pct = 0;
    snooped_req_pct = 0;
    ctrl_host_enable = 1;
    repeat (20) tick();

    // a dirty line snooped while the host holds the snoop response channel, then requested
    bank_a = $urandom_range(Banks - 1);
    line_a = host_line_in_bank(bank_a);
    dirty_line[line_a] = 1;
    snp_rsp_ready_pct = 0;
    send_snoop(5, line_a);
    repeat (40) tick();
    check(host_snp_rsp_valid && host_snp_rsp.id == 5 && host_snp_rsp.has_data,
          "the answer with data does not wait on the snoop response channel");
    repeat ($urandom_range(120, 60)) tick();
    offer_request(bank_a, 3, HREQ_RD_OWN, line_a);
    repeat (200) tick();
    check(times_sent(line_a) == 0, "RD_OWN sent ahead of the snoop response with its line's data");
    snp_rsp_ready_pct = 100;
    wait_sent(line_a, 20);
    check(times_sent(line_a) == 1, "RD_OWN not sent once the snoop response was taken");
    repeat (100) tick();

    // the answer with data queued in its bank behind two answers without data
    bank_b = (bank_a + 1) % Banks;
    bank_c = (bank_a + 2) % Banks;
    line_m1 = host_line_in_bank(bank_b);
    line_m2 = host_line_in_bank(bank_b);
    line_l2 = host_line_in_bank(bank_b);
    line_n1 = host_line_in_bank(bank_c);
    line_n2 = host_line_in_bank(bank_c);
    dirty_line[line_l2] = 1;
    snp_rsp_ready_pct = 0;
    send_snoop(10, line_m1);
    repeat (30) tick();
    send_snoop(11, line_m2);
    repeat (30) tick();
    send_snoop(12, line_l2);
    repeat (30) tick();
    check(
        host_snp_rsp_valid && !host_snp_rsp.has_data && bank_answers[bank_b].size() == 2
          && bank_answers[bank_b][1].rsp.has_data,
        "the answer with data is not queued behind two answers");

    // a line with no snoop open still leaves
    offer_request(bank_c, 6, HREQ_RD_SHARED, line_n1);
    wait_sent(line_n1, 20);
    check(times_sent(line_n1) == 1, "request for a line with no snoop open was not sent");

    offer_request(bank_b, 4, HREQ_RD_SHARED, line_l2);
    repeat (5) tick();
    offer_request(bank_c, 7, HREQ_RD_OWN, line_n2);
    repeat (150) tick();
    check(times_sent(line_l2) == 0,
          "RD_SHARED sent ahead of a queued snoop response with its line's data");
    snp_rsp_ready_pct = 100;
    wait_sent(line_l2, 40);
    wait_sent(line_n2, 40);
    check(times_sent(line_l2) == 1 && times_sent(line_n2) == 1,
          "requests not sent once the snoop responses were taken");
    drain();

    // random traffic with requests to snooped lines and a slow snoop response channel
    held_requests = 0;
    req_pct = 50;
    snoop_pct = 20;
    bad_pct = 2;
    host_ready_pct = 70;
    answer_data_pct = 50;
    snp_rsp_ready_pct = 30;
    snooped_req_pct = 30;
    repeat (6000) tick();
    snp_rsp_ready_pct = 100;
    drain();
    check(held_requests > 0, "no request met a waiting answer with data");
    $display(
        "host_agent snoop_data_hold: %0d cycles with a request behind an answer with data, %0d checks",
        held_requests, checks);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle_count = 0;
    messages_seen = 0;
    message_events = 0;
    responses_delivered = 0;
    bad_responses = 0;
    acks_delivered = 0;
    writebacks_seen = 0;
    bad_acks = 0;
    both_cycles = 0;
    snoops_sent = 0;
    snoop_events = 0;
    snoops_answered = 0;
    device_snoops = 0;
    duplicates = 0;
    busy_seen = 0;
    for (int unsigned page = 0; page < DevPages; page++) begin
      page_device[page] = $urandom_range(1);
    end
    answer_data_pct = 50;
    snp_rsp_ready_pct = 80;
    snooped_req_pct = 10;
    held_requests = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    do_reset();
    if (test_name == "random") begin
      test_random();
    end else if (test_name == "snoop_data_hold") begin
      test_snoop_data_hold();
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
