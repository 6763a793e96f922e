module tb_devmem_port;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgLarge;
  localparam int unsigned ManagerId = 0;
  localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.num_axi;
  localparam int unsigned Sources = GroupBanks + 1;
  localparam int unsigned BiasSource = GroupBanks;
  localparam int unsigned BankMshrs = Cfg.num_mshrs;
  localparam int unsigned BiasSlots = 4;
  localparam int unsigned MemoryLatency = 32;
  localparam int unsigned ReadLimit = Cfg.axi_reads;

  logic clk;
  logic rst_n;

  logic [GroupBanks-1:0] bank_mem_rd_valid;
  logic [GroupBanks-1:0] mem_bank_rd_ready;
  mem_rd_req_t [GroupBanks-1:0] bank_mem_rd;
  logic [GroupBanks-1:0] mem_bank_rd_valid;
  mem_rd_rsp_t [GroupBanks-1:0] mem_bank_rd;
  logic [GroupBanks-1:0] bank_mem_wr_valid;
  logic [GroupBanks-1:0] mem_bank_wr_ready;
  mem_wr_req_t [GroupBanks-1:0] bank_mem_wr;
  logic [GroupBanks-1:0] mem_bank_wr_rsp_valid;
  mem_wr_rsp_t [GroupBanks-1:0] mem_bank_wr_rsp;
  logic bias_mem_rd_valid;
  logic mem_bias_rd_ready;
  mem_rd_req_t bias_mem_rd;
  logic mem_bias_rd_valid;
  mem_rd_rsp_t mem_bias_rd;
  logic bias_mem_wr_valid;
  logic mem_bias_wr_ready;
  mem_wr_req_t bias_mem_wr;
  logic mem_bias_wr_rsp_valid;
  mem_wr_rsp_t mem_bias_wr_rsp;
  logic mem_ctrl_err_valid;
  err_rec_t mem_ctrl_err;
  logic axi_aw_valid;
  logic axi_aw_ready;
  axi_ax_t axi_aw;
  logic axi_w_valid;
  logic axi_w_ready;
  axi_w_t axi_w;
  logic axi_b_valid;
  logic axi_b_ready;
  axi_b_t axi_b;
  logic axi_ar_valid;
  logic axi_ar_ready;
  axi_ax_t axi_ar;
  logic axi_r_valid;
  logic axi_r_ready;
  axi_r_t axi_r;

  ntw_devmem_port #(
      .Cfg(Cfg),
      .ManagerId(ManagerId)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bank_mem_rd_valid(bank_mem_rd_valid),
      .mem_bank_rd_ready(mem_bank_rd_ready),
      .bank_mem_rd(bank_mem_rd),
      .mem_bank_rd_valid(mem_bank_rd_valid),
      .mem_bank_rd(mem_bank_rd),
      .bank_mem_wr_valid(bank_mem_wr_valid),
      .mem_bank_wr_ready(mem_bank_wr_ready),
      .bank_mem_wr(bank_mem_wr),
      .mem_bank_wr_rsp_valid(mem_bank_wr_rsp_valid),
      .mem_bank_wr_rsp(mem_bank_wr_rsp),
      .bias_mem_rd_valid(bias_mem_rd_valid),
      .mem_bias_rd_ready(mem_bias_rd_ready),
      .bias_mem_rd(bias_mem_rd),
      .mem_bias_rd_valid(mem_bias_rd_valid),
      .mem_bias_rd(mem_bias_rd),
      .bias_mem_wr_valid(bias_mem_wr_valid),
      .mem_bias_wr_ready(mem_bias_wr_ready),
      .bias_mem_wr(bias_mem_wr),
      .mem_bias_wr_rsp_valid(mem_bias_wr_rsp_valid),
      .mem_bias_wr_rsp(mem_bias_wr_rsp),
      .mem_ctrl_err_valid(mem_ctrl_err_valid),
      .mem_ctrl_err(mem_ctrl_err),
      .axi_aw_valid(axi_aw_valid),
      .axi_aw_ready(axi_aw_ready),
      .axi_aw(axi_aw),
      .axi_w_valid(axi_w_valid),
      .axi_w_ready(axi_w_ready),
      .axi_w(axi_w),
      .axi_b_valid(axi_b_valid),
      .axi_b_ready(axi_b_ready),
      .axi_b(axi_b),
      .axi_ar_valid(axi_ar_valid),
      .axi_ar_ready(axi_ar_ready),
      .axi_ar(axi_ar),
      .axi_r_valid(axi_r_valid),
      .axi_r_ready(axi_r_ready),
      .axi_r(axi_r)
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

  function automatic logic [DataWidth-1:0] line_value(input logic [AxiAddrWidth-1:0] addr);
    logic [DataWidth-1:0] value;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      value[word*64+:64] = {addr[47:16] ^ 32'h5A5A_0000, addr[31:0]} * 64'(word + 3);
    end
    return value;
  endfunction

  function automatic logic [DataWidth-1:0] random_line();
    logic [DataWidth-1:0] value;
    for (int unsigned word = 0; word < DataWidth / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  // requester models: one per bank plus the bias tracker
  typedef struct {
    bit busy;
    logic [LineAddrWidth-1:0] line_addr;
  } slot_t;

  slot_t read_slots[Sources][32];
  slot_t write_slots[Sources][32];
  bit read_pending[Sources];
  mem_rd_req_t read_pending_req[Sources];
  bit write_pending[Sources];
  mem_wr_req_t write_pending_req[Sources];
  logic [DataWidth-1:0] write_data[Sources][32];
  bit write_poison[Sources][32];
  int unsigned read_pct;
  int unsigned write_pct;

  // subordinate model
  typedef struct {
    axi_id_t id;
    logic [AxiAddrWidth-1:0] addr;
    longint due;
  } sub_read_t;

  typedef struct {
    axi_id_t id;
    longint due;
    axi_resp_e resp;
  } sub_write_t;

  sub_read_t sub_reads[$];
  sub_write_t sub_writes[$];
  axi_ax_t sub_aw_queue[$];
  axi_w_t sub_w_queue[$];
  bit r_hold;
  axi_r_t r_presented;
  bit b_hold;
  axi_b_t b_presented;
  int unsigned ar_ready_pct;
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned read_error_pct;
  int unsigned write_error_pct;
  int unsigned poison_pct;
  int outstanding_axi_reads;

  // what each presented R carried, by id, for the routing check
  typedef struct {
    logic [DataWidth-1:0] data;
    bit poison;
    bit error;
    bit valid;
  } expect_rd_t;

  expect_rd_t expect_rd[Sources][32];
  bit expect_wr_error[Sources][32];
  err_rec_t expect_log[$];

  // statistics
  longint beats_in_window;
  bit measuring;
  int unsigned read_errors_seen;
  int unsigned write_errors_seen;
  int unsigned poison_seen;
  int unsigned reads_done;
  int unsigned writes_done;

  function automatic int source_of_id(input axi_id_t id);
    return id.from_bias ? int'(BiasSource) : int'(id.bank);
  endfunction

  function automatic axi_resp_e random_resp(input int unsigned error_pct);
    if ($urandom_range(99) < error_pct) begin
      return $urandom_range(1) ? AXI_SLVERR : AXI_DECERR;
    end
    return $urandom_range(3) == 0 ? AXI_EXOKAY : AXI_OKAY;
  endfunction

  function automatic logic [LineAddrWidth-1:0] read_line(input int unsigned source,
                                                         input int unsigned slot);
    return LineAddrWidth'({20'h01234, 4'(source), 5'(slot), 13'($urandom)});
  endfunction

  // writes use their own lines, so a line never has a read and a write outstanding
  function automatic logic [LineAddrWidth-1:0] write_line(input int unsigned source,
                                                          input int unsigned slot);
    return LineAddrWidth'({20'h0BEEF, 4'(source), 5'(slot), 13'($urandom)});
  endfunction

  function automatic int free_slot(input int unsigned source, input bit for_write);
    int unsigned slots;
    int unsigned start;
    slots = (source == BiasSource) ? BiasSlots : BankMshrs;
    start = $urandom_range(slots - 1);
    for (int unsigned step = 0; step < slots; step++) begin
      int unsigned slot;
      slot = (start + step) % slots;
      if (for_write ? !write_slots[source][slot].busy : !read_slots[source][slot].busy) begin
        return int'(slot);
      end
    end
    return -1;
  endfunction

  task automatic reset_models();
    for (int unsigned source = 0; source < Sources; source++) begin
      read_pending[source]  = 0;
      write_pending[source] = 0;
      for (int unsigned slot = 0; slot < 32; slot++) begin
        read_slots[source][slot].busy  = 0;
        write_slots[source][slot].busy = 0;
        expect_rd[source][slot].valid  = 0;
      end
    end
    sub_reads.delete();
    sub_writes.delete();
    sub_aw_queue.delete();
    sub_w_queue.delete();
    expect_log.delete();
    r_hold = 0;
    b_hold = 0;
    outstanding_axi_reads = 0;
  endtask

  // one clock cycle: drive, check after the inputs settle, update the models
  task automatic cycle();
    int pick;
    @(negedge clk);
    cycle_count++;

    // requesters present or keep their requests
    for (int unsigned source = 0; source < Sources; source++) begin
      if (!read_pending[source] && $urandom_range(99) < read_pct) begin
        int slot;
        slot = free_slot(source, 1'b0);
        if (slot >= 0) begin
          read_pending[source] = 1;
          read_pending_req[source].index = MshrIdWidth'(slot);
          read_pending_req[source].line_addr = read_line(source, slot);
        end
      end
      if (!write_pending[source] && $urandom_range(99) < write_pct) begin
        int slot;
        slot = free_slot(source, 1'b1);
        if (slot >= 0) begin
          write_pending[source] = 1;
          write_pending_req[source].index = MshrIdWidth'(slot);
          write_pending_req[source].line_addr = write_line(source, slot);
          write_pending_req[source].data = random_line();
          write_pending_req[source].poison = ($urandom_range(7) == 0);
        end
      end
    end
    for (int unsigned bank = 0; bank < GroupBanks; bank++) begin
      bank_mem_rd_valid[bank] = read_pending[bank];
      bank_mem_rd[bank] = read_pending_req[bank];
      bank_mem_wr_valid[bank] = write_pending[bank];
      bank_mem_wr[bank] = write_pending_req[bank];
    end
    bias_mem_rd_valid = read_pending[BiasSource];
    bias_mem_rd = read_pending_req[BiasSource];
    bias_mem_wr_valid = write_pending[BiasSource];
    bias_mem_wr = write_pending_req[BiasSource];

    // subordinate: read data from any due read, in any order
    if (!r_hold) begin
      int due_count;
      due_count = 0;
      foreach (sub_reads[index]) begin
        if (sub_reads[index].due <= cycle_count) begin
          due_count++;
        end
      end
      if (due_count > 0) begin
        int chosen;
        int seen;
        chosen = $urandom_range(due_count - 1);
        seen   = 0;
        pick   = -1;
        foreach (sub_reads[index]) begin
          if (pick < 0 && sub_reads[index].due <= cycle_count) begin
            if (seen == chosen) begin
              pick = index;
            end
            seen++;
          end
        end
        r_presented.id   = sub_reads[pick].id;
        r_presented.data = line_value(sub_reads[pick].addr);
        r_presented.resp = random_resp(read_error_pct);
        r_presented.last = 1'b1;
        r_presented.user = ($urandom_range(99) < poison_pct);
        sub_reads.delete(pick);
        r_hold = 1;
      end
    end
    axi_r_valid = r_hold;
    axi_r = r_presented;

    if (!b_hold) begin
      foreach (sub_writes[index]) begin
        if (!b_hold && sub_writes[index].due <= cycle_count) begin
          b_presented.id   = sub_writes[index].id;
          b_presented.resp = sub_writes[index].resp;
          sub_writes.delete(index);
          b_hold = 1;
        end
      end
    end
    axi_b_valid = b_hold;
    axi_b = b_presented;

    axi_ar_ready = ($urandom_range(99) < ar_ready_pct);
    axi_aw_ready = ($urandom_range(99) < aw_ready_pct);
    axi_w_ready = ($urandom_range(99) < w_ready_pct);
    #1;

    // AR transfer
    if (axi_ar_valid && axi_ar_ready) begin
      int source;
      source = source_of_id(axi_ar.id);
      outstanding_axi_reads++;
      check(outstanding_axi_reads <= int'(ReadLimit), "more than 48 reads outstanding");
      check(axi_ar.len == 0 && axi_ar.size == 6 && axi_ar.burst == 2'b01, "AR beat fields");
      check(
          read_slots[source][axi_ar.id.index].busy
            && axi_ar.addr == {read_slots[source][axi_ar.id.index].line_addr, 6'd0},
          "AR id or address does not match a request");
      sub_reads.push_back('{id: axi_ar.id, addr: axi_ar.addr,
                          due: cycle_count + longint'($urandom_range(latency_max, latency_min))});
    end

    // R transfer and its routing one cycle later
    if (axi_r_valid && axi_r_ready) begin
      int source;
      bit error;
      source = source_of_id(axi_r.id);
      error  = (axi_r.resp == AXI_SLVERR) || (axi_r.resp == AXI_DECERR);
      outstanding_axi_reads--;
      expect_rd[source][axi_r.id.index] = '{
          data: axi_r.data,
          poison: axi_r.user || error,
          error: error,
          valid: 1'b1
      };
      if (error) begin
        err_rec_t record;
        record = '0;
        record.kind = ERR_AXI_READ;
        record.bank = axi_r.id.from_bias ? '0 : BankIdWidth'(ManagerId * GroupBanks + source);
        record.set = SetIdxWidth'(axi_r.id.index);
        record.way = WayIdxWidth'(axi_r.id.from_bias);
        record.syndrome = EccWidth'(axi_r.resp);
        expect_log.push_back(record);
      end else if (axi_r.id.from_bias && axi_r.user) begin
        err_rec_t record;
        record = '0;
        record.kind = ERR_POISON_IN;
        record.set = SetIdxWidth'(axi_r.id.index);
        record.way = 4'd1;
        record.syndrome = EccWidth'(axi_r.resp);
        expect_log.push_back(record);
      end
      r_hold = 0;
      if (measuring) begin
        beats_in_window++;
      end
    end

    for (int unsigned source = 0; source < Sources; source++) begin
      bit valid;
      mem_rd_rsp_t response;
      valid = (source == BiasSource) ? mem_bias_rd_valid : mem_bank_rd_valid[source];
      response = (source == BiasSource) ? mem_bias_rd : mem_bank_rd[source];
      if (valid) begin
        int slot;
        slot = int'(response.index);
        check(read_slots[source][slot].busy && expect_rd[source][slot].valid, $sformatf(
              "read data routed to source %0d slot %0d that waits for none", source, slot));
        check(response.data == expect_rd[source][slot].data && response.data == line_value(
              {read_slots[source][slot].line_addr, 6'd0}), "read data differs from memory");
        check(
            response.poison == expect_rd[source][slot].poison
              && response.error == expect_rd[source][slot].error,
            "read poison or error flag");
        poison_seen += response.poison ? 1 : 0;
        read_errors_seen += response.error ? 1 : 0;
        read_slots[source][slot].busy = 0;
        expect_rd[source][slot].valid = 0;
        reads_done++;
      end
    end

    // requests taken by the port
    for (int unsigned source = 0; source < Sources; source++) begin
      bit read_taken;
      bit write_taken;
      read_taken  = (source == BiasSource) ? mem_bias_rd_ready : mem_bank_rd_ready[source];
      write_taken = (source == BiasSource) ? mem_bias_wr_ready : mem_bank_wr_ready[source];
      if (read_taken) begin
        check(read_pending[source], "read taken from an idle source");
        read_slots[source][read_pending_req[source].index] = '{
            busy: 1'b1,
            line_addr: read_pending_req[source].line_addr
        };
        read_pending[source] = 0;
      end
      if (write_taken) begin
        int unsigned slot;
        check(write_pending[source], "write taken from an idle source");
        slot = write_pending_req[source].index;
        write_slots[source][slot] = '{busy: 1'b1, line_addr: write_pending_req[source].line_addr};
        write_data[source][slot] = write_pending_req[source].data;
        write_poison[source][slot] = write_pending_req[source].poison;
        write_pending[source] = 0;
      end
    end

    // AW and W transfers pair in order
    if (axi_aw_valid && axi_aw_ready) begin
      sub_aw_queue.push_back(axi_aw);
    end
    if (axi_w_valid && axi_w_ready) begin
      sub_w_queue.push_back(axi_w);
    end
    while (sub_aw_queue.size() > 0 && sub_w_queue.size() > 0) begin
      axi_ax_t aw;
      axi_w_t w;
      int source;
      int unsigned slot;
      axi_resp_e resp;
      aw = sub_aw_queue.pop_front();
      w = sub_w_queue.pop_front();
      source = source_of_id(aw.id);
      slot = aw.id.index;
      check(
          write_slots[source][slot].busy && aw.addr == {write_slots[source][slot].line_addr, 6'd0},
          "AW id or address does not match a write");
      check(aw.len == 0 && aw.size == 6 && aw.burst == 2'b01 && w.last && w.strb == '1,
            "write beat fields");
      check(w.data == write_data[source][slot] && w.user == write_poison[source][slot],
            "W data or WUSER differs from the write");
      resp = random_resp(write_error_pct);
      expect_wr_error[source][slot] = (resp == AXI_SLVERR) || (resp == AXI_DECERR);
      if (expect_wr_error[source][slot]) begin
        err_rec_t record;
        record = '0;
        record.kind = ERR_AXI_WRITE;
        record.bank = aw.id.from_bias ? '0 : BankIdWidth'(ManagerId * GroupBanks + source);
        record.set = SetIdxWidth'(aw.id.index);
        record.way = WayIdxWidth'(aw.id.from_bias);
        record.syndrome = EccWidth'(resp);
        expect_log.push_back(record);
      end
      sub_writes.push_back('{id: aw.id, resp: resp,
                           due: cycle_count + longint'($urandom_range(latency_max, latency_min))});
    end
    if (axi_b_valid && axi_b_ready) begin
      b_hold = 0;
    end

    for (int unsigned source = 0; source < Sources; source++) begin
      bit valid;
      mem_wr_rsp_t response;
      valid = (source == BiasSource) ? mem_bias_wr_rsp_valid : mem_bank_wr_rsp_valid[source];
      response = (source == BiasSource) ? mem_bias_wr_rsp : mem_bank_wr_rsp[source];
      if (valid) begin
        check(write_slots[source][response.index].busy,
              "write response routed to a slot that waits for none");
        check(response.error == expect_wr_error[source][response.index], "write error flag");
        write_errors_seen += response.error ? 1 : 0;
        write_slots[source][response.index].busy = 0;
        writes_done++;
      end
    end

    // error log records, in any order
    if (mem_ctrl_err_valid) begin
      int found;
      found = -1;
      foreach (expect_log[index]) begin
        if (found < 0 && expect_log[index] == mem_ctrl_err) begin
          found = index;
        end
      end
      check(found >= 0, $sformatf("unexpected error record %p", mem_ctrl_err));
      if (found >= 0) begin
        expect_log.delete(found);
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic run_reset();
    // a falling edge starts the asynchronous reset from any initial value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    bank_mem_rd_valid = '0;
    bank_mem_wr_valid = '0;
    bias_mem_rd_valid = 0;
    bias_mem_wr_valid = 0;
    axi_r_valid = 0;
    axi_b_valid = 0;
    axi_ar_ready = 1;
    axi_aw_ready = 1;
    axi_w_ready = 1;
    reset_models();
    repeat (3) begin
      @(negedge clk);
      check(
          !axi_ar_valid && !axi_aw_valid && !axi_w_valid && !axi_r_ready && !axi_b_ready
            && mem_bank_rd_ready == '0 && mem_bank_wr_ready == '0 && !mem_bias_rd_ready,
          "outputs active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    real rate;
    int unsigned window;
    int unsigned settle;

    errors = 0;
    checks = 0;
    cycle_count = 0;
    measuring = 0;
    beats_in_window = 0;
    read_errors_seen = 0;
    write_errors_seen = 0;
    poison_seen = 0;
    reads_done = 0;
    writes_done = 0;
    run_reset();

    // functional traffic: reordering, backpressure, errors and poison
    read_pct = 60;
    write_pct = 30;
    ar_ready_pct = 70;
    aw_ready_pct = 60;
    w_ready_pct = 60;
    latency_min = 4;
    latency_max = 90;
    read_error_pct = 5;
    write_error_pct = 5;
    poison_pct = 6;
    repeat (6000) cycle();

    // reset in mid-traffic, with the models reset alongside
    run_reset();
    repeat (3000) cycle();

    // drain
    read_pct = 0;
    write_pct = 0;
    settle = 0;
    while ((reads_done == 0 || sub_reads.size() != 0 || sub_writes.size() != 0 || r_hold
            || b_hold || expect_log.size() != 0) && settle < 2000) begin
      cycle();
      settle++;
    end
    repeat (10) cycle();
    check(sub_reads.size() == 0 && sub_writes.size() == 0 && expect_log.size() == 0, $sformatf(
          "left after the drain: %0d reads, %0d writes, %0d error records %p",
          sub_reads.size(),
          sub_writes.size(),
          expect_log.size(),
          expect_log
          ));
    check(read_errors_seen > 0 && write_errors_seen > 0 && poison_seen > 0,
          "errors or poison never exercised");

    // read throughput at 32 cycles of memory latency, every bank streaming
    read_pct = 100;
    write_pct = 0;
    ar_ready_pct = 100;
    latency_min = MemoryLatency;
    latency_max = MemoryLatency;
    read_error_pct = 0;
    write_error_pct = 0;
    poison_pct = 0;
    repeat (300) cycle();
    window = 5000;
    measuring = 1;
    repeat (window) cycle();
    measuring = 0;
    rate = real'(beats_in_window) / real'(window);
    $display("RESULT devmem read beats per cycle: %0.3f (target at least 0.90)", rate);
    check(rate >= 0.90, "read throughput below 0.90 beats per cycle");

    $display("devmem_port: %0d reads, %0d writes, %0d read errors, %0d write errors, %0d checks",
             reads_done, writes_done, read_errors_seen, write_errors_seen, checks);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
