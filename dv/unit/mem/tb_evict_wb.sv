module tb_evict_wb;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgLarge;
  localparam int unsigned Entries = Cfg.evict_entries;
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned TestBank = 5;
  localparam int unsigned PoolLines = 6;

  logic clk;
  logic rst_n;

  logic bank_evict_alloc_valid_s2;
  logic bank_evict_flush_valid_s2;
  logic [LineAddrWidth-1:0] bank_evict_line_s2;
  line_state_e bank_evict_state_s2;
  line_class_e bank_evict_class_s2;
  logic [EvictIdWidth-1:0] evict_bank_entry_s2;
  logic [CountWidth-1:0] evict_bank_free_count;
  logic bank_evict_data_valid_s6;
  logic [EvictIdWidth-1:0] bank_evict_data_entry_s6;
  logic [DataWidth-1:0] bank_evict_data_s6;
  logic bank_evict_data_poison_s6;
  logic [LineAddrWidth-1:0] bank_evict_match_line_s1;
  logic evict_bank_match_hit_s1;
  logic [EvictIdWidth-1:0] evict_bank_match_entry_s1;
  line_class_e evict_bank_match_class_s1;
  logic evict_bank_match_data_valid_s1;
  logic [DataWidth-1:0] evict_bank_match_data_s1;
  logic evict_bank_match_poison_s1;
  logic evict_bank_match_write_s1;
  logic evict_bank_match_taken_s1;
  logic bank_evict_snoop_taken_valid;
  logic [EvictIdWidth-1:0] bank_evict_snoop_taken_entry;
  logic evict_mem_wr_valid;
  logic mem_evict_wr_ready;
  mem_wr_req_t evict_mem_wr;
  logic mem_evict_wr_rsp_valid;
  mem_wr_rsp_t mem_evict_wr_rsp;
  logic evict_host_wb_valid;
  logic host_evict_wb_ready;
  host_wb_t evict_host_wb;
  logic host_evict_ack_valid;
  logic [EvictIdWidth-1:0] host_evict_ack_entry;
  logic evict_bank_release_valid;
  logic [EvictIdWidth-1:0] evict_bank_release_entry;
  logic [Entries-1:0] evict_bank_release_mask;
  logic [LineAddrWidth-1:0] evict_bank_release_line;

  ntw_evict_wb #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id(BankIdWidth'(TestBank)),
      .bank_evict_alloc_valid_s2(bank_evict_alloc_valid_s2),
      .bank_evict_flush_valid_s2(bank_evict_flush_valid_s2),
      .bank_evict_line_s2(bank_evict_line_s2),
      .bank_evict_state_s2(bank_evict_state_s2),
      .bank_evict_class_s2(bank_evict_class_s2),
      .evict_bank_entry_s2(evict_bank_entry_s2),
      .evict_bank_free_count(evict_bank_free_count),
      .bank_evict_data_valid_s6(bank_evict_data_valid_s6),
      .bank_evict_data_entry_s6(bank_evict_data_entry_s6),
      .bank_evict_data_s6(bank_evict_data_s6),
      .bank_evict_data_poison_s6(bank_evict_data_poison_s6),
      .bank_evict_match_line_s1(bank_evict_match_line_s1),
      .evict_bank_match_hit_s1(evict_bank_match_hit_s1),
      .evict_bank_match_entry_s1(evict_bank_match_entry_s1),
      .evict_bank_match_class_s1(evict_bank_match_class_s1),
      .evict_bank_match_data_valid_s1(evict_bank_match_data_valid_s1),
      .evict_bank_match_data_s1(evict_bank_match_data_s1),
      .evict_bank_match_poison_s1(evict_bank_match_poison_s1),
      .evict_bank_match_write_s1(evict_bank_match_write_s1),
      .evict_bank_match_taken_s1(evict_bank_match_taken_s1),
      .bank_evict_snoop_taken_valid(bank_evict_snoop_taken_valid),
      .bank_evict_snoop_taken_entry(bank_evict_snoop_taken_entry),
      .evict_mem_wr_valid(evict_mem_wr_valid),
      .mem_evict_wr_ready(mem_evict_wr_ready),
      .evict_mem_wr(evict_mem_wr),
      .mem_evict_wr_rsp_valid(mem_evict_wr_rsp_valid),
      .mem_evict_wr_rsp(mem_evict_wr_rsp),
      .evict_host_wb_valid(evict_host_wb_valid),
      .host_evict_wb_ready(host_evict_wb_ready),
      .evict_host_wb(evict_host_wb),
      .host_evict_ack_valid(host_evict_ack_valid),
      .host_evict_ack_entry(host_evict_ack_entry),
      .evict_bank_release_valid(evict_bank_release_valid),
      .evict_bank_release_entry(evict_bank_release_entry),
      .evict_bank_release_mask(evict_bank_release_mask),
      .evict_bank_release_line(evict_bank_release_line)
  );

  // reference model of the buffer, one record per allocation
  typedef struct {
    bit valid;
    longint seq;
    logic [LineAddrWidth-1:0] line_addr;
    line_class_e line_class;
    bit keep;
    bit data_sent;
    bit data_present;
    logic [DataWidth-1:0] data;
    bit poison;
    bit write_sent;
    bit write_acked;
    bit wb_sent;
    bit wb_acked;
    bit taken;
    bit write_allowed;
    bit wb_allowed;
  } model_entry_t;

  model_entry_t model[Entries];
  longint alloc_seq;
  int unsigned errors;
  int unsigned checks;
  int unsigned releases;
  int unsigned allocations;
  int unsigned cancelled_steps;
  longint cycle_count;

  // stimulus knobs
  bit knob_alloc;
  bit knob_flush;
  logic [LineAddrWidth-1:0] knob_line;
  line_class_e knob_class;
  bit knob_taken;
  int unsigned knob_taken_entry;
  bit hold_write_rsp;
  bit hold_ack;
  int unsigned write_ready_pct;
  int unsigned host_ready_pct;
  int unsigned rsp_delay_max;
  logic [LineAddrWidth-1:0] knob_match_line;
  int last_alloc_entry;

  // responders: pending responses with their due cycle
  typedef struct {
    int unsigned entry;
    longint due;
  } pending_t;

  pending_t write_rsp_queue[$];
  pending_t ack_queue[$];
  pending_t data_queue[$];

  // per-cycle event log for directed checks
  int unsigned writes_by_entry[Entries];
  int unsigned wb_by_entry[Entries];
  int release_order[$];

  function automatic logic [LineAddrWidth-1:0] pool_line(input int unsigned index);
    return LineAddrWidth'(42'h2_0000_1000 + 42'(index) * 42'h111);
  endfunction

  function automatic line_class_e pool_class(input int unsigned index);
    case (index % 3)
      0: return LC_HOST_MEM;
      1: return LC_HOST_BIAS;
      default: return LC_DEV_BIAS;
    endcase
  endfunction

  function automatic logic [DataWidth-1:0] random_line();
    logic [DataWidth-1:0] value;
    for (int unsigned word = 0; word < DataWidth / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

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

  function automatic bit needs_wb(input int unsigned entry);
    return model[entry].line_class == LC_HOST_MEM
        || (model[entry].line_class == LC_HOST_BIAS && !model[entry].keep);
  endfunction

  function automatic bit older_same_line(input int unsigned entry);
    for (int unsigned other = 0; other < Entries; other++) begin
      if (other != entry && model[other].valid && model[other].line_addr == model[entry].line_addr
          && model[other].seq < model[entry].seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int newest_of(input logic [LineAddrWidth-1:0] line_addr);
    int best;
    best = -1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (model[entry].valid && model[entry].line_addr == line_addr
          && (best < 0 || model[entry].seq > model[best].seq)) begin
        best = int'(entry);
      end
    end
    return best;
  endfunction

  function automatic int unsigned model_free();
    int unsigned count;
    count = 0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      count += model[entry].valid ? 0 : 1;
    end
    return count;
  endfunction

  function automatic int pop_due(ref pending_t queue[$]);
    for (int index = 0; index < queue.size(); index++) begin
      if (queue[index].due <= cycle_count) begin
        int unsigned entry;
        entry = queue[index].entry;
        queue.delete(index);
        return int'(entry);
      end
    end
    return -1;
  endfunction

  // one clock cycle: drive inputs, check outputs against the model, advance the model
  task automatic cycle();
    int data_entry;
    int rsp_entry;
    int ack_entry;
    int expected;
    logic [DataWidth-1:0] delivered_data;
    bit delivered_poison;

    @(negedge clk);
    cycle_count++;

    bank_evict_alloc_valid_s2 = knob_alloc && !knob_flush;
    bank_evict_flush_valid_s2 = knob_alloc && knob_flush;
    bank_evict_line_s2 = knob_line;
    bank_evict_class_s2 = knob_class;
    bank_evict_state_s2 = (knob_class == LC_DEV_BIAS) ? LS_DD : LS_M;
    bank_evict_match_line_s1 = knob_match_line;
    bank_evict_snoop_taken_valid = knob_taken;
    bank_evict_snoop_taken_entry = EvictIdWidth'(knob_taken_entry);

    data_entry = pop_due(data_queue);
    delivered_data = random_line();
    delivered_poison = ($urandom_range(7) == 0);
    bank_evict_data_valid_s6 = (data_entry >= 0);
    bank_evict_data_entry_s6 = EvictIdWidth'(data_entry);
    bank_evict_data_s6 = delivered_data;
    bank_evict_data_poison_s6 = delivered_poison;

    rsp_entry = hold_write_rsp ? -1 : pop_due(write_rsp_queue);
    mem_evict_wr_rsp_valid = (rsp_entry >= 0);
    mem_evict_wr_rsp.index = MshrIdWidth'(rsp_entry);
    mem_evict_wr_rsp.error = 1'b0;
    ack_entry = hold_ack ? -1 : pop_due(ack_queue);
    host_evict_ack_valid = (ack_entry >= 0);
    host_evict_ack_entry = EvictIdWidth'(ack_entry);
    mem_evict_wr_ready = ($urandom_range(99) < write_ready_pct);
    host_evict_wb_ready = ($urandom_range(99) < host_ready_pct);
    #1;

    // free count and allocation
    check(int'(evict_bank_free_count) == int'(model_free()), $sformatf(
          "free count %0d, model %0d", evict_bank_free_count, model_free()));

    // a writeback whose entry a snoop took is not offered again
    if (evict_host_wb_valid) begin
      check(!model[int'(evict_host_wb.id.index)].taken, $sformatf(
            "writeback of entry %0d offered after the snoop took it", evict_host_wb.id.index));
    end

    // address match, the allocation of this cycle included
    expected = newest_of(knob_match_line);
    if (knob_alloc && knob_line == knob_match_line) begin
      check(
          evict_bank_match_hit_s1 && evict_bank_match_entry_s1 == evict_bank_entry_s2
            && !evict_bank_match_data_valid_s1 && !evict_bank_match_taken_s1,
          "match misses the allocation of this cycle");
    end else if (expected < 0) begin
      check(!evict_bank_match_hit_s1, $sformatf("match hit on absent line %h", knob_match_line));
    end else begin
      bit want_data;
      logic [DataWidth-1:0] want_value;
      bit want_poison;
      want_data   = model[expected].data_present;
      want_value  = model[expected].data;
      want_poison = model[expected].poison;
      if (data_entry == expected) begin
        want_data   = 1'b1;
        want_value  = delivered_data;
        want_poison = delivered_poison;
      end
      check(
          evict_bank_match_hit_s1 && int'(evict_bank_match_entry_s1) == expected
            && evict_bank_match_class_s1 == model[expected].line_class,
          $sformatf(
          "match of line %h: hit %0b entry %0d, model entry %0d",
          knob_match_line,
          evict_bank_match_hit_s1,
          evict_bank_match_entry_s1,
          expected
          ));
      check(evict_bank_match_data_valid_s1 == want_data, $sformatf(
            "match data valid %0b, model %0b", evict_bank_match_data_valid_s1, want_data));
      // a snoop waits while the entry's device memory write is queued or unanswered
      check(evict_bank_match_write_s1 == ((model[expected].line_class != LC_HOST_MEM)
                                          && !model[expected].write_acked
                                          && !(model[expected].taken
                                               && !model[expected].write_allowed)),
            $sformatf("match write pending %0b for entry %0d", evict_bank_match_write_s1,
                      expected));
      // a take in this cycle is seen by the match, so the snoop behind it finds the line gone
      check(evict_bank_match_taken_s1 == (model[expected].taken
                                          || (knob_taken && int'(knob_taken_entry) == expected)),
            $sformatf("match taken %0b for entry %0d", evict_bank_match_taken_s1, expected));
      if (want_data) begin
        check(evict_bank_match_data_s1 == want_value && evict_bank_match_poison_s1 == want_poison,
              "match data differs from the victim data");
      end
    end

    // Snoop takes the newest host entry. A device memory write already presented completes, and
    // so does a writeback already handed on or handed on in this cycle.
    if (knob_taken) begin
      int unsigned entry;
      entry = knob_taken_entry;
      model[entry].taken = 1'b1;
      model[entry].write_allowed = model[entry].write_sent
          || (evict_mem_wr_valid && int'(evict_mem_wr.index) == int'(entry));
      model[entry].wb_allowed = model[entry].wb_sent
          || (evict_host_wb_valid && host_evict_wb_ready
              && int'(evict_host_wb.id.index) == int'(entry));
    end

    // device memory write handshake
    if (evict_mem_wr_valid && mem_evict_wr_ready) begin
      int unsigned entry;
      entry = int'(evict_mem_wr.index);
      writes_by_entry[entry]++;
      check(entry < Entries && model[entry].valid, "write from an unallocated entry");
      check(model[entry].line_class != LC_HOST_MEM, "device write of a host-memory victim");
      check(model[entry].data_sent && !model[entry].write_sent, "write without data or twice");
      check(!model[entry].taken || model[entry].write_allowed, "write after the snoop took it");
      check(!older_same_line(entry), $sformatf(
            "write of line %h before the older entry of the line released", model[entry].line_addr
            ));
      check(
          evict_mem_wr.line_addr == model[entry].line_addr && evict_mem_wr.data == model[entry].data
            && evict_mem_wr.poison == model[entry].poison,
          "write payload differs from the victim");
      for (int unsigned other = 0; other < Entries; other++) begin
        if (other != entry && model[other].valid && model[other].write_sent
            && !model[other].write_acked && model[other].line_addr == model[entry].line_addr) begin
          fail($sformatf("two writes of line %h outstanding", model[entry].line_addr));
        end
      end
      model[entry].write_sent = 1'b1;
      if (model[entry].line_class == LC_DEV_BIAS) begin
        model[entry].data_present = 1'b0;
      end
      write_rsp_queue.push_back('{entry: entry,
                                due: cycle_count + longint'($urandom_range(rsp_delay_max, 4))});
    end

    // host writeback handshake
    if (evict_host_wb_valid && host_evict_wb_ready) begin
      int unsigned entry;
      entry = int'(evict_host_wb.id.index);
      wb_by_entry[entry]++;
      check(entry < Entries && model[entry].valid, "writeback from an unallocated entry");
      check(
          evict_host_wb.id.kind == HID_EVICT
            && int'(evict_host_wb.id.bank) == TestBank,
          "writeback id");
      check(needs_wb(entry), "writeback of a device-bias victim or a flushed host-bias line");
      check(!model[entry].wb_sent, "second writeback of one entry");
      check(!model[entry].taken || model[entry].wb_allowed, "writeback after the snoop took it");
      check(!older_same_line(entry), "writeback before the older entry of the line released");
      check(
          evict_host_wb.line_addr == model[entry].line_addr
            && evict_host_wb.keep == model[entry].keep,
          "writeback line or keep");
      if (model[entry].line_class == LC_HOST_MEM) begin
        check(
            evict_host_wb.has_data && model[entry].data_sent
              && evict_host_wb.data == model[entry].data
              && evict_host_wb.poison == model[entry].poison,
            "writeback data");
      end else begin
        check(!evict_host_wb.has_data && model[entry].write_acked,
              "host-bias writeback must carry no data and follow the write response");
      end
      model[entry].wb_sent = 1'b1;
      ack_queue.push_back('{entry: entry,
                          due: cycle_count + longint'($urandom_range(rsp_delay_max, 4))});
    end

    // responses delivered this cycle
    if (rsp_entry >= 0) begin
      model[rsp_entry].write_acked = 1'b1;
    end
    if (ack_entry >= 0) begin
      model[ack_entry].wb_acked = 1'b1;
    end

    // release
    if (evict_bank_release_valid) begin
      int unsigned entry;
      bit write_done;
      bit wb_done;
      entry = 32'(evict_bank_release_entry);
      releases++;
      release_order.push_back(int'(entry));
      check(entry < Entries && model[entry].valid, "release of a free entry");
      check(evict_bank_release_line == model[entry].line_addr, "release line");
      write_done = (model[entry].line_class == LC_HOST_MEM) || model[entry].write_acked
          || (model[entry].taken && !model[entry].write_allowed);
      wb_done = !needs_wb(entry) || model[entry].wb_acked ||
          (model[entry].taken && !model[entry].wb_allowed);
      check(write_done && wb_done, $sformatf("entry %0d released before its writes completed", entry
            ));
      check(!older_same_line(entry), "release before the older entry of the line");
      if (model[entry].taken && !model[entry].write_sent && model[entry].line_class != LC_HOST_MEM) begin
        cancelled_steps++;
      end
      if (model[entry].taken && !model[entry].wb_sent && needs_wb(entry)) begin
        cancelled_steps++;
      end
      model[entry].valid = 1'b0;
    end

    // data delivered this cycle
    if (data_entry >= 0) begin
      model[data_entry].data_sent = 1'b1;
      model[data_entry].data_present = 1'b1;
      model[data_entry].data = delivered_data;
      model[data_entry].poison = delivered_poison;
    end

    // new entry
    last_alloc_entry = -1;
    if (knob_alloc) begin
      int unsigned entry;
      entry = 32'(evict_bank_entry_s2);
      check(entry < Entries && !model[entry].valid, "allocation entry is not free");
      model[entry] = '{
          valid: 1'b1,
          seq: alloc_seq,
          line_addr: knob_line,
          line_class: knob_class,
          keep: knob_flush,
          data: '0,
          default: 1'b0
      };
      alloc_seq++;
      allocations++;
      last_alloc_entry = int'(entry);
      writes_by_entry[entry] = 0;
      wb_by_entry[entry] = 0;
      data_queue.push_back('{entry: entry, due: cycle_count + longint'($urandom_range(4, 2))});
    end

    knob_alloc = 1'b0;
    knob_taken = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) cycle();
  endtask

  task automatic allocate(input logic [LineAddrWidth-1:0] line_addr, input line_class_e line_class,
                          input bit flush, output int entry);
    knob_alloc = 1'b1;
    knob_flush = flush;
    knob_line  = line_addr;
    knob_class = line_class;
    cycle();
    entry = last_alloc_entry;
  endtask

  // reset in mid-traffic; the responders forget what they held, as the block's
  // subordinates are reset with it
  task automatic mid_reset();
    bank_evict_alloc_valid_s2 = 0;
    bank_evict_flush_valid_s2 = 0;
    bank_evict_data_valid_s6 = 0;
    bank_evict_snoop_taken_valid = 0;
    mem_evict_wr_rsp_valid = 0;
    host_evict_ack_valid = 0;
    rst_n = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      model[entry].valid = 1'b0;
    end
    write_rsp_queue.delete();
    ack_queue.delete();
    data_queue.delete();
    release_order.delete();
    allocations = releases;
    repeat (3) begin
      @(negedge clk);
      #1;
      check(
          !evict_mem_wr_valid && !evict_host_wb_valid && !evict_bank_release_valid
            && int'(evict_bank_free_count) == Entries,
          "buffer active in reset");
    end
    @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  // pick a host entry that is the newest of its line, holds data and has no device memory
  // write outstanding, since a snoop waits for that write's response
  function automatic int taken_candidate();
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (model[entry].valid && model[entry].line_class != LC_DEV_BIAS && model[entry].data_present
          && (model[entry].line_class == LC_HOST_MEM || model[entry].write_acked)
          && !model[entry].taken && newest_of(
              model[entry].line_addr
          ) == int'(entry)) begin
        return int'(entry);
      end
    end
    return -1;
  endfunction

  // Take a line from each place a host writeback can be: handed on and waiting for its WB_ACK,
  // in the output register, and queued. Each entry is taken once, and later matches see it
  // taken until it is released.
  task automatic snoop_taken_cases();
    logic [LineAddrWidth-1:0] lines[3];
    int entries[3];
    int order[3];
    int sent_entry;
    int held_entry;
    int queued_entry;
    int unsigned timeout;

    host_ready_pct = 0;
    hold_ack = 1;
    for (int unsigned index = 0; index < 3; index++) begin
      lines[index] = pool_line(PoolLines + 1 + index);
      allocate(lines[index], LC_HOST_MEM, 1'b0, entries[index]);
    end
    idle(6);
    check(evict_host_wb_valid && int'(evict_host_wb.id.index) == entries[0],
          "first writeback not in the output register");
    sent_entry = entries[0];

    // the first writeback is handed on and the second loads behind it
    host_ready_pct = 100;
    cycle();
    host_ready_pct = 0;
    idle(2);
    check(wb_by_entry[sent_entry] == 1, "first writeback not handed on");
    check(evict_host_wb_valid && int'(evict_host_wb.id.index) != sent_entry,
          "no second writeback in the output register");
    held_entry   = int'(evict_host_wb.id.index);
    queued_entry = (held_entry == entries[1]) ? entries[2] : entries[1];

    // the queued entry goes first, because the held one's withdrawal would load it
    order = '{queued_entry, held_entry, sent_entry};
    foreach (order[index]) begin
      int entry;
      entry = order[index];
      knob_match_line = model[entry].line_addr;
      idle(1);
      check(evict_bank_match_hit_s1 && int'(evict_bank_match_entry_s1) == entry
              && evict_bank_match_data_valid_s1 && !evict_bank_match_taken_s1,
            $sformatf("entry %0d not offered to its first snoop", entry));
      knob_taken = 1'b1;
      knob_taken_entry = entry;
      cycle();
      idle(3);
      if (model[entry].valid) begin
        check(evict_bank_match_hit_s1 && int'(evict_bank_match_entry_s1) == entry
                && evict_bank_match_taken_s1,
              $sformatf("entry %0d offered again after the snoop took it", entry));
      end
      if (entry == held_entry) begin
        check(!evict_host_wb_valid, "taken writeback still in the output register");
      end
      if (entry == queued_entry) begin
        check(evict_host_wb_valid && int'(evict_host_wb.id.index) == held_entry,
              "held writeback left the output register");
      end
    end

    // the dropped writebacks free their entries, the one handed on waits for its WB_ACK
    idle(10);
    check(!model[held_entry].valid && !model[queued_entry].valid,
          "entries with dropped writebacks not released");
    check(model[sent_entry].valid, "entry released before the WB_ACK of its writeback");
    host_ready_pct = 100;
    hold_ack = 0;
    timeout = 0;
    while (model[sent_entry].valid && timeout < 100) begin
      cycle();
      timeout++;
    end
    check(!model[sent_entry].valid, "entry handed on not released after its WB_ACK");
    check(wb_by_entry[sent_entry] == 1 && wb_by_entry[held_entry] == 0
            && wb_by_entry[queued_entry] == 0,
          "writebacks sent differ from those handed on before the snoops");
    release_order.delete();
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int first_entry;
    int second_entry;
    int flush_entry;
    int evict_entry;
    int unsigned timeout;
    logic [LineAddrWidth-1:0] line_x;
    logic [LineAddrWidth-1:0] line_y;
    bit directed_only;

    directed_only = $test$plusargs("directed_only");
    errors = 0;
    checks = 0;
    releases = 0;
    allocations = 0;
    cancelled_steps = 0;
    cycle_count = 0;
    alloc_seq = 0;
    knob_alloc = 0;
    knob_flush = 0;
    knob_taken = 0;
    knob_taken_entry = 0;
    knob_line = '0;
    knob_class = LC_DEV_BIAS;
    knob_match_line = '0;
    hold_write_rsp = 0;
    hold_ack = 0;
    write_ready_pct = 100;
    host_ready_pct = 100;
    rsp_delay_max = 8;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      model[entry] = '{
          valid: 1'b0,
          seq: 0,
          line_addr: '0,
          line_class: LC_HOST_MEM,
          keep: 1'b0,
          data: '0,
          default: 1'b0
      };
    end

    bank_evict_alloc_valid_s2 = 0;
    bank_evict_flush_valid_s2 = 0;
    bank_evict_data_valid_s6 = 0;
    bank_evict_snoop_taken_valid = 0;
    mem_evict_wr_rsp_valid = 0;
    host_evict_ack_valid = 0;
    mem_evict_wr_ready = 0;
    host_evict_wb_ready = 0;
    // a falling edge starts the asynchronous reset from any initial value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    idle(2);

    // a second write of one line waits for the first one's response
    line_x = pool_line(2);
    knob_match_line = line_x;
    hold_write_rsp = 1;
    allocate(line_x, LC_DEV_BIAS, 1'b0, first_entry);
    timeout = 0;
    while (writes_by_entry[first_entry] == 0 && timeout < 50) begin
      cycle();
      timeout++;
    end
    check(writes_by_entry[first_entry] == 1, "first write of line x never issued");
    allocate(line_x, LC_DEV_BIAS, 1'b0, second_entry);
    idle(40);
    check(writes_by_entry[second_entry] == 0, "second write of line x issued before the response");
    check(
        evict_bank_match_hit_s1 && int'(evict_bank_match_entry_s1) == second_entry
          && evict_bank_match_data_valid_s1,
        "line x refill data not offered by the newer entry");
    check(release_order.size() == 0, "release before any write response");
    hold_write_rsp = 0;
    timeout = 0;
    while (release_order.size() < 2 && timeout < 100) begin
      cycle();
      timeout++;
    end
    check(
        release_order.size() == 2 && release_order[0] == first_entry
          && release_order[1] == second_entry,
        "line x releases missing or out of order");
    check(writes_by_entry[second_entry] == 1, "second write of line x never issued");
    release_order.delete();

    // snoop answered from the buffer, then takes a writeback that has not started
    line_y = pool_line(3);
    knob_match_line = line_y;
    host_ready_pct = 0;
    allocate(line_y, LC_HOST_MEM, 1'b1, flush_entry);
    idle(6);
    allocate(line_y, LC_HOST_MEM, 1'b0, evict_entry);
    idle(6);
    check(
        wb_by_entry[flush_entry] == 0 && evict_host_wb_valid
          && int'(evict_host_wb.id.index) == flush_entry && evict_host_wb.keep,
        "flush writeback not presented with keep");
    check(
        evict_bank_match_hit_s1 && int'(evict_bank_match_entry_s1) == evict_entry
          && evict_bank_match_data_valid_s1 && evict_bank_match_data_s1 == model[evict_entry].data,
        "snoop answer data for line y");
    knob_taken = 1'b1;
    knob_taken_entry = evict_entry;
    cycle();
    host_ready_pct = 100;
    timeout = 0;
    while (release_order.size() < 2 && timeout < 100) begin
      cycle();
      timeout++;
    end
    check(
        release_order.size() == 2 && release_order[0] == flush_entry
          && release_order[1] == evict_entry,
        "line y releases missing or out of order");
    check(wb_by_entry[flush_entry] == 1 && wb_by_entry[evict_entry] == 0,
          "taken writeback was sent, or the flush writeback was not");
    release_order.delete();

    snoop_taken_cases();

    // random traffic over a few lines, with backpressure and slow responses
    write_ready_pct = 70;
    host_ready_pct  = 60;
    rsp_delay_max   = 60;
    for (int unsigned step = 0; step < (directed_only ? 0 : 20000); step++) begin
      int unsigned pick;
      if (step == 10000) begin
        mid_reset();
      end
      pick = $urandom_range(PoolLines - 1);
      knob_match_line = pool_line($urandom_range(PoolLines - 1));
      if (model_free() > 0 && $urandom_range(99) < 35) begin
        knob_alloc = 1'b1;
        knob_flush = ($urandom_range(4) == 0);
        knob_line  = pool_line(pick);
        knob_class = pool_class(pick);
      end
      if ($urandom_range(9) == 0) begin
        int candidate;
        candidate = taken_candidate();
        if (candidate >= 0 && !(knob_alloc && knob_line == model[candidate].line_addr)) begin
          knob_taken = 1'b1;
          knob_taken_entry = candidate;
        end
      end
      cycle();
    end

    // drain
    write_ready_pct = 100;
    host_ready_pct = 100;
    timeout = 0;
    while (model_free() != Entries && timeout < 2000) begin
      cycle();
      timeout++;
    end
    check(model_free() == Entries, "buffer did not drain");
    check(releases == allocations, $sformatf(
          "%0d releases for %0d allocations", releases, allocations));
    check(cancelled_steps > 0, "random traffic never cancelled a step");

    $display("evict_wb: %0d allocations, %0d releases, %0d cancelled steps, %0d checks",
             allocations, releases, cancelled_steps, checks);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
