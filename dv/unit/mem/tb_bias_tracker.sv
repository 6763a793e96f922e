module tb_bias_tracker;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgLarge;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned Lookups = 8;
  localparam logic [AddrWidth-1:0] TableBase = 48'h0000_4000_0000;
  localparam logic [PageAddrWidth-1:0] DevPage0 = 36'h0_0010_0000;
  localparam int unsigned ConflictPages = 131072;
  localparam int unsigned HostLookupBound = 276;
  localparam int unsigned LossDelay = 4;
  localparam int unsigned RecordPlaces = 2 ** SnoopIdWidth;

  // Snoop table reads presented between the last line operation of a snoop-started walk and
  // its table write: 48 loaded while the update waits, one loaded before it, and two in the
  // cycles before the walker asks for the table.
  localparam int unsigned UpdateReadBound = 51;

  logic clk;
  logic rst_n;
  logic [Banks-1:0] bank_bias_req_valid;
  logic [Banks-1:0] bias_bank_req_ready;
  bias_req_t [Banks-1:0] bank_bias_req;
  logic [Banks-1:0] bias_bank_rsp_valid;
  bias_rsp_t [Banks-1:0] bias_bank_rsp;
  logic [Banks-1:0] bias_bank_op_valid;
  logic [Banks-1:0] bank_bias_op_ready;
  line_op_t [Banks-1:0] bias_bank_op;
  logic [Banks-1:0] bank_bias_op_done_valid;
  logic [Banks-1:0] bank_bias_op_done_owned;
  logic [Banks-1:0] bank_bias_op_done_acquire;
  logic bias_bank_flip_protect;
  logic bias_bank_flip_frozen;
  logic bias_bank_flip_committed;
  logic bias_bank_flip_abort;
  logic [PageAddrWidth-1:0] bias_bank_flip_page;
  logic [Banks-1:0] bank_bias_flip_lost;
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
  logic ctrl_bias_cmd_valid;
  logic bias_ctrl_cmd_ready;
  logic [PageAddrWidth-1:0] ctrl_bias_cmd_page;
  logic ctrl_bias_cmd_to_device;
  logic bias_ctrl_busy;
  logic bias_ctrl_done;
  logic bias_ctrl_aborted;
  logic bias_ctrl_event_flip;
  logic bias_ctrl_event_flip_abort;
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

  ntw_bias_tracker #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_bias_table_base(TableBase),
      .ctrl_bias_devmem_base({DevPage0, 6'd0}),
      .bank_bias_req_valid(bank_bias_req_valid),
      .bias_bank_req_ready(bias_bank_req_ready),
      .bank_bias_req(bank_bias_req),
      .bias_bank_rsp_valid(bias_bank_rsp_valid),
      .bias_bank_rsp(bias_bank_rsp),
      .bias_bank_op_valid(bias_bank_op_valid),
      .bank_bias_op_ready(bank_bias_op_ready),
      .bias_bank_op(bias_bank_op),
      .bank_bias_op_done_valid(bank_bias_op_done_valid),
      .bank_bias_op_done_owned(bank_bias_op_done_owned),
      .bank_bias_op_done_acquire(bank_bias_op_done_acquire),
      .bias_bank_flip_protect(bias_bank_flip_protect),
      .bias_bank_flip_frozen(bias_bank_flip_frozen),
      .bias_bank_flip_committed(bias_bank_flip_committed),
      .bias_bank_flip_abort(bias_bank_flip_abort),
      .bias_bank_flip_page(bias_bank_flip_page),
      .bank_bias_flip_lost(bank_bias_flip_lost),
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
      .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
      .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
      .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
      .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
      .bias_ctrl_busy(bias_ctrl_busy),
      .bias_ctrl_done(bias_ctrl_done),
      .bias_ctrl_aborted(bias_ctrl_aborted),
      .bias_ctrl_event_flip(bias_ctrl_event_flip),
      .bias_ctrl_event_flip_abort(bias_ctrl_event_flip_abort),
      .bias_mem_rd_valid(bias_mem_rd_valid),
      .mem_bias_rd_ready(mem_bias_rd_ready),
      .bias_mem_rd(bias_mem_rd),
      .mem_bias_rd_valid(mem_bias_rd_valid),
      .mem_bias_rd(mem_bias_rd),
      .bias_mem_wr_valid(bias_mem_wr_valid),
      .mem_bias_wr_ready(mem_bias_wr_ready),
      .bias_mem_wr(bias_mem_wr),
      .mem_bias_wr_rsp_valid(mem_bias_wr_rsp_valid),
      .mem_bias_wr_rsp(mem_bias_wr_rsp)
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

  // reference table in device memory
  logic [DataWidth-1:0] table_mem[logic [LineAddrWidth-1:0]];
  bit bad_line[logic [LineAddrWidth-1:0]];
  // lines that answer every read with SLVERR until the entry is deleted
  bit error_line[logic [LineAddrWidth-1:0]];

  // a walker's table read is made at most this many times while it returns an error
  localparam int unsigned TableReadTries = 2;

  function automatic logic [LineAddrWidth-1:0] table_line(input logic [PageAddrWidth-1:0] page);
    logic [PageAddrWidth-1:0] offset;
    offset = page - DevPage0;
    return TableBase[AddrWidth-1:6] + LineAddrWidth'(offset >> 9);
  endfunction

  function automatic int unsigned table_bit(input logic [PageAddrWidth-1:0] page);
    logic [PageAddrWidth-1:0] offset;
    offset = page - DevPage0;
    return int'(offset[8:0]);
  endfunction

  function automatic logic [DataWidth-1:0] initial_line(input logic [LineAddrWidth-1:0] line_addr);
    logic [DataWidth-1:0] value;
    for (int unsigned word = 0; word < 16; word++) begin
      value[word*32+:32] = 32'(line_addr) * 32'h9E37_79B9 ^ 32'(word * 32'h85EB_CA6B);
    end
    return value;
  endfunction

  // pages owed host bias: a flip to host bias whose update read failed leaves its page host bias
  // until a write of its table line, which clears every owed bit of the line
  bit owed_page[logic [PageAddrWidth-1:0]];
  int unsigned owed_writes;
  int unsigned line_reads[logic [LineAddrWidth-1:0]];

  function automatic bit line_failing(input logic [LineAddrWidth-1:0] line_addr);
    return bad_line.exists(line_addr) || error_line.exists(line_addr);
  endfunction

  function automatic logic [DataWidth-1:0] owed_bits(input logic [LineAddrWidth-1:0] line_addr);
    logic [DataWidth-1:0] bits;
    bits = '0;
    foreach (owed_page[page]) begin
      if (table_line(page) == line_addr) bits[table_bit(page)] = 1'b1;
    end
    return bits;
  endfunction

  function automatic void clear_owed(input logic [LineAddrWidth-1:0] line_addr);
    logic [PageAddrWidth-1:0] pages[$];
    foreach (owed_page[page]) begin
      if (table_line(page) == line_addr) pages.push_back(page);
    end
    foreach (pages[index]) owed_page.delete(pages[index]);
  endfunction

  function automatic bit ref_bias(input logic [PageAddrWidth-1:0] page);
    logic [LineAddrWidth-1:0] line_addr;
    line_addr = table_line(page);
    if (!table_mem.exists(line_addr)) begin
      table_mem[line_addr] = initial_line(line_addr);
    end
    return table_mem[line_addr][table_bit(page)];
  endfunction

  // flips seen by the testbench, with the first cause that aborts a flip to device
  typedef enum int unsigned {
    ABORT_NONE,
    ABORT_ACQUIRE_LOST,
    ABORT_HOST_BUSY,
    ABORT_BANK_LOSS,
    ABORT_HOST_CHECK,
    ABORT_MISS_CHECK
  } abort_kind_e;

  typedef struct {
    bit active;
    logic [PageAddrWidth-1:0] page;
    bit to_device;
    longint start;
    bit table_written;
    bit [63:0] invalidated;
    bit [63:0] acquired;
    bit [63:0] converted;
    longint last_acquired;
    bit abort_cause;
    abort_kind_e abort_kind;
    longint walked;
    int unsigned walk_reads;
    int unsigned ops;
    int unsigned late_ops;
    bit was_done;
    bit probed;
    bit probe_failed;
    bit update_failed;
    int unsigned probe_errors;
    int unsigned update_errors;
  } flip_t;

  flip_t command_flip;
  flip_t snoop_flips[logic [PageAddrWidth-1:0]];
  int unsigned flips_done;
  int unsigned snoop_flips_done;
  int unsigned commands_done;
  int unsigned aborts_seen;
  int unsigned abort_events;
  int unsigned lost_lines;
  int unsigned max_lost;

  function automatic bit in_command(input logic [PageAddrWidth-1:0] page);
    return command_flip.active && command_flip.page == page;
  endfunction

  function automatic bit in_snoop_flip(input logic [PageAddrWidth-1:0] page);
    return snoop_flips.exists(page) && snoop_flips[page].active;
  endfunction

  function automatic void abort_command(input abort_kind_e kind);
    if (!command_flip.abort_cause) begin
      command_flip.abort_kind = kind;
    end
    command_flip.abort_cause = 1;
  endfunction

  // bank responders: each bank's acquisitions complete apart and in any order, the other ops in
  // order
  typedef struct {
    line_op_t op;
    longint   due;
  } bank_op_t;

  bank_op_t bank_queue[Banks][$];
  bank_op_t bank_acquire[Banks][$];
  bit line_owned[logic [LineAddrWidth-1:0]];
  bit withhold_grants;
  // the tracker's loss report and drain, with every bank answering in the cycle after the abort
  localparam int unsigned AbortDrainLimit = 64;
  bit answer_on_abort;
  bit abort_answer;
  int unsigned op_ready_pct;

  // a bank miss whose table read fails once; its bank holds the acquisition of its line while
  // the lookup is unanswered, as the line's MSHR does
  bit miss_fail_armed;
  logic [PageAddrWidth-1:0] miss_fail_page;
  longint miss_fail_taken;
  longint miss_fail_answered;
  bit miss_fail_before_probe;
  bit miss_recorded[logic [PageAddrWidth-1:0]];
  bit miss_line_held;
  logic [LineAddrWidth-1:0] miss_line;
  int unsigned miss_requester;
  int unsigned miss_slot;

  // lookup requesters: banks 0..Banks-1 and the host as Banks
  typedef struct {
    bit presented;
    logic [PageAddrWidth-1:0] page;
    logic [SnoopIdWidth-1:0] index;
  } presented_t;

  typedef struct {
    bit busy;
    logic [PageAddrWidth-1:0] page;
    longint accepted;
    int unsigned reads_at_accept;
    bit snoop_flip_at_accept;
  } lookup_slot_t;

  presented_t presented[Banks + 1];
  lookup_slot_t slots[Banks + 1][Lookups];

  function automatic bit acquire_held(input logic [LineAddrWidth-1:0] line_addr);
    return miss_line_held && line_addr == miss_line
        && (presented[miss_requester].presented || slots[miss_requester][miss_slot].busy);
  endfunction
  bit answer_device[Banks + 1][Lookups];
  int unsigned lookup_pct;
  int unsigned lookups_answered;
  int unsigned host_lookups;
  int unsigned table_reads;
  int unsigned snoop_reads;
  int unsigned most_update_reads;
  int unsigned read_latency_min;
  int unsigned read_latency_max;
  bit banks_quiet;
  int host_open;
  int unsigned max_reads_ahead;
  longint last_table_write;
  logic [PageAddrWidth-1:0] last_written_page;
  logic [PageAddrWidth-1:0] page_pool[$];
  logic [PageAddrWidth-1:0] host_pool[$];
  bit host_page_busy_drive;
  int unsigned loss_pulse;

  // table memory responder, which can answer the probe or update reads of a flip's table line
  // with an error or poison and garbage data, for a given number of reads after FaultLatency, and
  // every read of a line in error_line with an error in the usual time; an update read answered with poison leaves its line
  // poisoned
  typedef enum int unsigned {
    FAULT_NONE,
    FAULT_ERROR,
    FAULT_POISON
  } read_fault_e;

  localparam int unsigned FaultLatency = 100;

  typedef struct {
    logic [LineAddrWidth-1:0] line_addr;
    logic [MshrIdWidth-1:0] index;
    longint due;
    read_fault_e fault;
    bit walker_read;
    bit final_error;
    bit miss_fail;
  } mem_pending_t;

  read_fault_e update_fault;
  int unsigned update_fault_reads;
  logic [LineAddrWidth-1:0] update_fault_line;
  int unsigned update_faults;
  read_fault_e probe_fault;
  int unsigned probe_fault_reads;
  int unsigned probe_faults;

  // a table unit read answered with an error must be followed by a read of the same line
  bit retry_open;
  logic [LineAddrWidth-1:0] retry_line;
  int unsigned repeats_beside_snoop_reads;
  // snoop table reads presented between a walker read's error and its repeat: the repeat goes to
  // the port ahead of them, so at most the one presented in the cycle of the error
  int unsigned reads_before_repeat;
  // an update that ends while the other flip context's update waits: that update's read comes
  // before any snoop read
  bit pair_open;
  int unsigned pairs_seen;
  localparam int unsigned ReadsBeforeRepeat = 1;

  mem_pending_t read_pending[$];
  longint write_rsp_due[$];
  int unsigned mem_ready_pct;
  int unsigned table_updates;
  bit clear_command;

  task automatic reset_models();
    foreach (bank_queue[bank]) bank_queue[bank].delete();
    foreach (bank_acquire[bank]) bank_acquire[bank].delete();
    line_owned.delete();
    read_pending.delete();
    write_rsp_due.delete();
    snoop_flips.delete();
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      presented[requester].presented = 0;
      for (int unsigned slot = 0; slot < Lookups; slot++) begin
        slots[requester][slot].busy = 0;
      end
    end
    command_flip.active = 0;
    owed_page.delete();
    retry_open = 0;
    reads_before_repeat = 0;
    pair_open = 0;
    miss_recorded.delete();
  endtask

  function automatic logic [PageAddrWidth-1:0] random_page(input bit host);
    if (host && host_pool.size() > 0) begin
      return host_pool[$urandom_range(host_pool.size()-1)];
    end
    return page_pool[$urandom_range(page_pool.size()-1)];
  endfunction

  // one cycle: drive, settle, check, advance
  task automatic cycle();
    @(negedge clk);
    cycle_count++;
    if (clear_command) begin
      ctrl_bias_cmd_valid = 0;
      clear_command = 0;
    end
    if (!rst_n) begin
      return;
    end

    // lookups; the host's checks carry their slot as the snoop id, and the host keeps a place
    // in the record of snoop-started pages for each check it has open or presents
    host_open = 0;
    for (int unsigned slot = 0; slot < Lookups; slot++) begin
      host_open += slots[Banks][slot].busy ? 1 : 0;
    end
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      if (!presented[requester].presented && $urandom_range(99) < lookup_pct
          && !(banks_quiet && requester < Banks)
          && (requester < Banks || host_open < int'(bias_host_record_free))) begin
        for (int unsigned slot = 0; slot < Lookups; slot++) begin
          if (!presented[requester].presented && !slots[requester][slot].busy) begin
            presented[requester] = '{
                presented: 1'b1,
                page: random_page(requester == Banks),
                index: SnoopIdWidth'(slot)
            };
          end
        end
      end
      if (requester == Banks) begin
        host_bias_req_valid = presented[requester].presented;
        host_bias_req_page  = presented[requester].page;
        host_bias_req_id    = presented[requester].index;
      end else begin
        bank_bias_req_valid[requester] = presented[requester].presented;
        bank_bias_req[requester].bank  = BankIdWidth'(requester);
        bank_bias_req[requester].index = MshrIdWidth'(presented[requester].index);
        bank_bias_req[requester].page  = presented[requester].page;
      end
    end
    host_bias_record_claim = (SnoopIdWidth + 1)'(host_open + (presented[Banks].presented ? 1 : 0));
    host_bias_page_busy = host_page_busy_drive;
    bank_bias_flip_lost = '0;
    if (loss_pulse > 0) begin
      bank_bias_flip_lost[$urandom_range(Banks - 1)] = 1'b1;
      loss_pulse--;
    end

    // bank op responders: an acquisition ends when the line is owned, or reports it lost, and
    // in the abort case every acquisition reports at once under the abort, unowned
    check(!bias_bank_flip_abort || (command_flip.active && command_flip.abort_cause),
          "abort to the banks outside an aborted flip to device");
    abort_answer = answer_on_abort && bias_bank_flip_abort;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      int acquire_due;
      acquire_due = -1;
      foreach (bank_acquire[bank][index]) begin
        if (acquire_due < 0
            && (bank_acquire[bank][index].due <= cycle_count || abort_answer)
            && (!acquire_held(bank_acquire[bank][index].op.line_addr) || abort_answer)) begin
          acquire_due = index;
        end
      end
      bank_bias_op_ready[bank] = ($urandom_range(99) < op_ready_pct);
      bank_bias_op_done_valid[bank] = 0;
      bank_bias_op_done_owned[bank] = 0;
      bank_bias_op_done_acquire[bank] = 0;
      if ((bank_queue[bank].size() > 0 && bank_queue[bank][0].due <= cycle_count)
          || (acquire_due >= 0 && (!withhold_grants || abort_answer))) begin
        line_op_t op;
        logic [PageAddrWidth-1:0] page;
        int unsigned line;
        if (bank_queue[bank].size() > 0 && bank_queue[bank][0].due <= cycle_count) begin
          op = bank_queue[bank][0].op;
          bank_queue[bank].pop_front();
        end else begin
          op = bank_acquire[bank][acquire_due].op;
          bank_acquire[bank].delete(acquire_due);
          bank_bias_op_done_acquire[bank] = 1;
        end
        page = op.line_addr[LineAddrWidth-1:6];
        line = int'(op.line_addr[5:0]);
        bank_bias_op_done_valid[bank] = 1;
        case (op.op)
          LOP_INVALIDATE: begin
            line_owned[op.line_addr] = 0;
            bank_bias_op_done_owned[bank] = 1;
            if (in_snoop_flip(page) && !snoop_flips[page].invalidated[line]) begin
              snoop_flips[page].invalidated[line] = 1;
              if (snoop_flips[page].invalidated == '1) begin
                snoop_flips[page].walked = cycle_count;
                snoop_flips[page].walk_reads = snoop_reads;
              end
            end
            if (in_command(page)) command_flip.invalidated[line] = 1;
          end
          LOP_ACQUIRE: begin
            if (abort_answer) begin
              bank_bias_op_done_owned[bank] = 0;
            end else begin
              bank_bias_op_done_owned[bank] = !(lost_lines < max_lost && $urandom_range(9) == 0);
              if (!bank_bias_op_done_owned[bank]) begin
                lost_lines++;
              end
            end
            line_owned[op.line_addr] = bank_bias_op_done_owned[bank];
            if (in_command(page)) begin
              command_flip.acquired[line] = bank_bias_op_done_owned[bank];
              if (!bank_bias_op_done_owned[bank]) begin
                abort_command(ABORT_ACQUIRE_LOST);
              end
              command_flip.last_acquired = cycle_count;
            end
          end
          LOP_TO_DEVICE: begin
            bank_bias_op_done_owned[bank] = 1;
            if (in_command(page)) command_flip.converted[line] = 1;
          end
          default: fail("unexpected line operation");
        endcase
      end
    end

    // table memory
    mem_bias_rd_ready = ($urandom_range(99) < mem_ready_pct);
    mem_bias_wr_ready = ($urandom_range(99) < mem_ready_pct);
    mem_bias_rd_valid = 0;
    // reads return in any order once due, each with its own index
    begin
      int pick;
      pick = -1;
      foreach (read_pending[index]) begin
        if (pick < 0 && read_pending[index].due <= cycle_count && $urandom_range(3) != 0) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        logic [LineAddrWidth-1:0] line_addr;
        read_fault_e fault;
        bit read_pending_final;
        bit read_miss_fail;
        line_addr = read_pending[pick].line_addr;
        read_miss_fail = read_pending[pick].miss_fail;
        fault = read_pending[pick].fault;
        read_pending_final = read_pending[pick].final_error || !read_pending[pick].walker_read;
        mem_bias_rd.index = read_pending[pick].index;
        read_pending.delete(pick);
        if (!table_mem.exists(line_addr)) begin
          table_mem[line_addr] = initial_line(line_addr);
        end
        mem_bias_rd_valid = 1;
        mem_bias_rd.data = table_mem[line_addr];
        mem_bias_rd.poison = bad_line.exists(line_addr);
        mem_bias_rd.error = 0;
        if (fault != FAULT_NONE) begin
          for (int unsigned word = 0; word < DataWidth / 32; word++) begin
            mem_bias_rd.data[word*32+:32] = $urandom();
          end
          mem_bias_rd.poison = (fault == FAULT_POISON);
          mem_bias_rd.error = (fault == FAULT_ERROR);
        end
        if (mem_bias_rd.index == '0 && mem_bias_rd.error && !read_pending_final) begin
          retry_open = 1;
          retry_line = line_addr;
        end

        // the failed lookup records its page for a walk, and aborts a flip of the page to
        // device bias that has not committed
        if (read_miss_fail) begin
          miss_fail_answered = cycle_count;
          miss_fail_before_probe = !command_flip.probed;
          if (!owed_page.exists(miss_fail_page)) begin
            miss_recorded[miss_fail_page] = 1;
          end
          if (in_command(miss_fail_page) && flip_abortable()) begin
            abort_command(ABORT_MISS_CHECK);
          end
        end
      end
    end
    mem_bias_wr_rsp_valid = 0;
    mem_bias_wr_rsp = '0;
    if (write_rsp_due.size() > 0 && write_rsp_due[0] <= cycle_count) begin
      void'(write_rsp_due.pop_front());
      mem_bias_wr_rsp_valid = 1;
      if (dut.snoop_table_req && dut.command_table_req && dut.command_table_update) begin
        pair_open = 1;
        pairs_seen++;
      end
    end
    #1;

    // the flip page and its protection reach the banks one cycle after the walker's state
    if (command_flip.active && command_flip.to_device && cycle_count > command_flip.start + 1
        && !bias_ctrl_done && command_flip.converted != '1 && !command_flip.abort_cause) begin
      check(bias_bank_flip_protect && bias_bank_flip_page == command_flip.page,
            "page of a flip to device not protected from victim choice");
    end
    if (!command_flip.active || !command_flip.to_device) begin
      check(!bias_bank_flip_protect || cycle_count <= command_flip.start + 2,
            "victim protection outside a flip to device");
    end

    // lookup handshakes and answers
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      bit taken;
      taken = (requester == Banks) ? bias_host_req_ready : bias_bank_req_ready[requester];
      if (taken) begin
        logic [PageAddrWidth-1:0] page;
        page = presented[requester].page;
        check(presented[requester].presented, "lookup taken while none presented");
        // bank lookups of a page flipping to host bias wait for the table write
        check(requester == Banks || !(in_command(page) && command_flip.start < cycle_count
                                      && !command_flip.to_device), $sformatf(
              "bank lookup of page %h taken while it flips to host bias", page));
        slots[requester][presented[requester].index] = '{
            busy: 1'b1,
            page: page,
            accepted: cycle_count,
            reads_at_accept: table_reads,
            snoop_flip_at_accept: in_snoop_flip(page)
        };
        presented[requester].presented = 0;
      end
    end
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      bit valid;
      bit device;
      int unsigned slot;
      valid  = (requester == Banks) ? bias_host_rsp_valid : bias_bank_rsp_valid[requester];
      device = (requester == Banks) ? bias_host_rsp_device : bias_bank_rsp[requester].device_bias;
      slot = (requester == Banks) ? int'(bias_host_rsp_id) : int'(bias_bank_rsp[requester].index);
      if (valid) begin
        check(slot < Lookups && slots[requester][slot].busy, $sformatf(
              "answer to requester %0d slot %0d that waits for none", requester, slot));
        if (slot < Lookups && slots[requester][slot].busy) begin
          logic [PageAddrWidth-1:0] page;
          bit expected;
          page = slots[requester][slot].page;
          expected = (line_failing(table_line(page)) || owed_page.exists(page))
              ? 1'b0 : ref_bias(page);
          // a table write between acceptance and answer leaves either value; a page under a
          // snoop-started flip answers the host device bias
          if (requester == Banks && in_snoop_flip(page)
              && snoop_flips[page].start + 2 < slots[requester][slot].accepted) begin
            check(device, $sformatf("host check of page %h under a snoop flip answered host",
                                    page));
          end else if (requester == Banks && slots[requester][slot].snoop_flip_at_accept) begin
            check(device, $sformatf("host check of page %h taken during its flip answered host",
                                    page));
          end else if (!(last_written_page == page
                         && last_table_write >= slots[requester][slot].accepted)
                       && !(in_command(page) && command_flip.to_device)
                       && !(requester == Banks && in_snoop_flip(page))) begin
            check(device == expected, $sformatf(
                  "lookup of page %h answered %0b, table holds %0b", page, device, expected));
          end
          // a host check of a page flipping to device bias before its commit answers host bias
          // and aborts the flip
          if (requester == Banks && in_command(page) && command_flip.to_device
              && command_flip.converted == '0 && !bias_ctrl_done) begin
            check(!device || command_flip.acquired == '1, $sformatf(
                  "host check of page %h answered device bias before the commit", page));
            if (!device) begin
              abort_command(ABORT_HOST_CHECK);
            end
          end
          if (requester == Banks) begin
            check(cycle_count - slots[requester][slot].accepted <= HostLookupBound, $sformatf(
                  "host lookup answered after %0d cycles",
                  cycle_count - slots[requester][slot].accepted
                  ));
            if (table_reads - slots[requester][slot].reads_at_accept > max_reads_ahead) begin
              max_reads_ahead = table_reads - slots[requester][slot].reads_at_accept;
            end
            host_lookups++;
            // a device-bias answer starts a flip of the page to host bias
            if (device && !in_snoop_flip(page)
                && !slots[requester][slot].snoop_flip_at_accept) begin
              snoop_flips[page] = '{active: 1'b1, page: page, to_device: 1'b0,
                                    start: cycle_count, abort_kind: ABORT_NONE,
                                    default: '0};
            end
          end
          answer_device[requester][slot] = device;
          slots[requester][slot].busy = 0;
          lookups_answered++;
        end
      end
    end

    // ops presented to the banks
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bias_bank_op_valid[bank] && bank_bias_op_ready[bank]) begin
        logic [PageAddrWidth-1:0] page;
        int unsigned line;
        page = bias_bank_op[bank].line_addr[LineAddrWidth-1:6];
        line = int'(bias_bank_op[bank].line_addr[5:0]);
        check(int'(bank_of(bias_bank_op[bank].line_addr, BankBits)) == int'(bank),
              "line operation sent to the wrong bank");
        // a check whose table read failed starts a flip of its page to host bias
        if (!in_command(page) && !in_snoop_flip(page)
            && (line_failing(table_line(page)) || miss_recorded.exists(page))
            && !owed_page.exists(page)) begin
          snoop_flips[page] = '{active: 1'b1, page: page, to_device: 1'b0, start: cycle_count,
                                abort_kind: ABORT_NONE, default: '0};
          miss_recorded.delete(page);
        end
        check(in_command(page) || in_snoop_flip(page), $sformatf(
              "line operation for page %h, not flipping", page));
        if (in_command(page)) begin
          check(!(command_flip.probe_failed && command_flip.to_device), $sformatf(
                "line operation for page %h to device after its probe read was poisoned", page));
          command_flip.ops++;
          if (command_flip.to_device) begin
            check(bias_bank_op[bank].op != LOP_INVALIDATE, "invalidate in a flip to device");
            // the operation registers may still hold one acquisition per bank after an abort
            if (bias_bank_op[bank].op == LOP_ACQUIRE && command_flip.abort_cause) begin
              command_flip.late_ops++;
              check(command_flip.late_ops <= Banks, "acquisitions sent after the flip was aborted");
            end
            if (bias_bank_op[bank].op == LOP_TO_DEVICE) begin
              check(command_flip.acquired == '1 && !command_flip.abort_cause,
                    "tags converted before every line was owned, or after a loss");
              check(cycle_count >= command_flip.last_acquired + LossDelay,
                    "commit before the loss-report delay had passed");
            end
          end else begin
            check(bias_bank_op[bank].op == LOP_INVALIDATE, "acquire in a flip to host");
          end
        end else begin
          check(bias_bank_op[bank].op == LOP_INVALIDATE, "snoop flip sends other than invalidate");
        end
        if (bias_bank_op[bank].op == LOP_ACQUIRE) begin
          check(bank_acquire[bank].size() < acquire_slots(Banks, Cfg.num_mshrs),
                "more acquisitions in a bank than it has slots");
          bank_acquire[bank].push_back('{op: bias_bank_op[bank],
                                       due: cycle_count + longint'($urandom_range(20, 2))});
        end else begin
          bank_queue[bank].push_back('{op: bias_bank_op[bank],
                                     due: cycle_count + longint'($urandom_range(20, 2))});
        end
      end
    end

    // table memory transfers
    if (bias_mem_rd_valid && mem_bias_rd_ready) begin
      read_fault_e fault;
      bit handled;
      bit final_error;
      bit miss_fail;
      fault = error_line.exists(bias_mem_rd.line_addr) ? FAULT_ERROR : FAULT_NONE;
      handled = 0;
      final_error = 0;
      miss_fail = 0;
      // a read after an error repeats it
      if (bias_mem_rd.index != '0 && retry_open) begin
        reads_before_repeat++;
      end
      check(!(pair_open && bias_mem_rd.index != '0),
            "snoop table read presented between one flip context's update and the other's");
      if (bias_mem_rd.index == '0) begin
        pair_open = 0;
      end
      if (bias_mem_rd.index == '0 && retry_open) begin
        check(bias_mem_rd.line_addr == retry_line, $sformatf(
              "table line %h read after an error of line %h", bias_mem_rd.line_addr, retry_line));
        check(reads_before_repeat <= ReadsBeforeRepeat, $sformatf(
              "%0d snoop table reads presented between an error of line %h and its repeat",
              reads_before_repeat, retry_line));
        reads_before_repeat = 0;
        retry_open = 0;
        foreach (read_pending[index]) begin
          if (read_pending[index].index != '0) begin
            repeats_beside_snoop_reads++;
            break;
          end
        end
      end
      // the probe of a command flip is the table unit's first read of its line after the
      // command, made once more after an error; a second error fails it
      if (bias_mem_rd.index == '0 && command_flip.active && !command_flip.probed
          && bias_mem_rd.line_addr == table_line(command_flip.page)) begin
        handled = 1;
        if (probe_fault_reads > 0) begin
          fault = probe_fault;
          probe_fault_reads--;
          probe_faults++;
        end
        if (fault == FAULT_ERROR) begin
          command_flip.probe_errors++;
          final_error = (command_flip.probe_errors == TableReadTries);
        end
        if (fault != FAULT_ERROR || final_error) begin
          command_flip.probed = 1;
          command_flip.probe_failed = (fault != FAULT_NONE)
              || bad_line.exists(bias_mem_rd.line_addr);
        end
      end
      // the update read is the table unit's first read of the line after a walk of a page in
      // that line has finished, made once more after an error; a second error fails it
      if (!handled && bias_mem_rd.index == '0) begin
        bit command_update;
        logic [PageAddrWidth-1:0] snoop_page;
        command_update = command_flip.active && command_flip.probed
            && table_line(command_flip.page) == bias_mem_rd.line_addr
            && (command_flip.to_device ? command_flip.converted == '1
                                       : command_flip.invalidated == '1);
        foreach (snoop_flips[page]) begin
          if (!command_update && !handled && snoop_flips[page].active
              && table_line(page) == bias_mem_rd.line_addr
              && snoop_flips[page].invalidated == '1) begin
            handled = 1;
            snoop_page = page;
          end
        end
        handled |= command_update;
        if (handled && update_fault_reads > 0 && bias_mem_rd.line_addr == update_fault_line) begin
          fault = update_fault;
          update_fault_reads--;
          update_faults++;
          if (fault == FAULT_POISON) begin
            bad_line[bias_mem_rd.line_addr] = 1;
          end
        end
        if (handled) begin
          if (command_update && fault == FAULT_ERROR) begin
            command_flip.update_errors++;
            final_error = (command_flip.update_errors % TableReadTries == 0);
            command_flip.update_failed = final_error;
          end else if (command_update) begin
            command_flip.update_failed = bad_line.exists(bias_mem_rd.line_addr);
          end else if (fault == FAULT_ERROR) begin
            snoop_flips[snoop_page].update_errors++;
            final_error = (snoop_flips[snoop_page].update_errors % TableReadTries == 0);
            snoop_flips[snoop_page].update_failed = final_error;
          end else begin
            snoop_flips[snoop_page].update_failed = bad_line.exists(bias_mem_rd.line_addr);
          end
        end
      end
      // the armed bank miss's read, the first table unit read of its line that no walker makes
      if (!handled && miss_fail_armed && bias_mem_rd.index == '0
          && bias_mem_rd.line_addr == table_line(miss_fail_page)) begin
        fault = FAULT_ERROR;
        miss_fail = 1;
        miss_fail_armed = 0;
        miss_fail_taken = cycle_count;
      end
      read_pending.push_back('{
          line_addr: bias_mem_rd.line_addr,
          index: bias_mem_rd.index,
          due: cycle_count + ((fault != FAULT_NONE && !error_line.exists(bias_mem_rd.line_addr))
              ? longint'(FaultLatency)
              : longint'($urandom_range(read_latency_max, read_latency_min))),
          fault: fault,
          walker_read: handled,
          final_error: final_error,
          miss_fail: miss_fail
      });
      table_reads++;
      line_reads[bias_mem_rd.line_addr] = line_reads.exists(bias_mem_rd.line_addr)
          ? line_reads[bias_mem_rd.line_addr] + 1 : 1;
      if (bias_mem_rd.index != '0) begin
        snoop_reads++;
      end
    end
    if (bias_mem_wr_valid && mem_bias_wr_ready) begin
      logic [LineAddrWidth-1:0] line_addr;
      logic [DataWidth-1:0] old_line;
      logic [DataWidth-1:0] changed;
      bit found;
      line_addr = bias_mem_wr.line_addr;
      // nothing is written between a failed read and its repeat, after a poisoned update
      // read, or by a flip to device whose probe was poisoned
      check(!retry_open, $sformatf("table line %h written before a failed read was repeated",
                                   line_addr));
      check(!(command_flip.active && (command_flip.update_failed
                                      || (command_flip.to_device && command_flip.probe_failed))),
            $sformatf("table line %h written after a poisoned read of page %h", line_addr,
                      command_flip.page));
      foreach (snoop_flips[page]) begin
        check(!(snoop_flips[page].active && snoop_flips[page].update_failed
                && table_line(page) == line_addr), $sformatf(
              "table line %h written after the poisoned update read of page %h", line_addr, page));
      end
      // no snoop read may be in flight across a table write
      foreach (read_pending[index]) begin
        check(read_pending[index].index == '0, "table write with a snoop table read in flight");
      end
      old_line = table_mem.exists(line_addr) ? table_mem[line_addr] : initial_line(line_addr);
      // owed bits are written host bias by every write of their line, and by a write of their
      // own
      check((bias_mem_wr.data & owed_bits(line_addr)
             & ~((command_flip.active && command_flip.to_device
                  && table_line(command_flip.page) == line_addr)
                 ? (DataWidth'(1) << table_bit(command_flip.page)) : '0)) == '0, $sformatf(
            "table line %h written with a bit owed host bias set", line_addr));
      changed = (old_line ^ bias_mem_wr.data) & ~owed_bits(line_addr);
      found = 0;
      if (command_flip.active && table_line(command_flip.page) == line_addr
          && (changed == (DataWidth'(1) << table_bit(command_flip.page)) || changed == '0)) begin
        found = 1;
        check(bias_mem_wr.data[table_bit(command_flip.page)] == command_flip.to_device,
              "command table write sets the wrong bias");
        if (command_flip.to_device) begin
          check(command_flip.converted == '1, "flip to device written before every tag converted");
        end else begin
          check(command_flip.invalidated == '1, "flip to host written before every line flushed");
        end
        command_flip.table_written = 1;
        last_written_page = command_flip.page;
      end
      foreach (snoop_flips[page]) begin
        if (!found && snoop_flips[page].active && table_line(page) == line_addr
            && (changed == (DataWidth'(1) << table_bit(page)) || changed == '0)
            && snoop_flips[page].invalidated == '1) begin
          found = 1;
          check(!bias_mem_wr.data[table_bit(page)], "snoop flip writes device bias");
          check(snoop_reads - snoop_flips[page].walk_reads <= UpdateReadBound, $sformatf(
                "table write of page %h after %0d snoop table reads and %0d cycles from its walk",
                page, snoop_reads - snoop_flips[page].walk_reads,
                cycle_count - snoop_flips[page].walked));
          if (snoop_reads - snoop_flips[page].walk_reads > most_update_reads) begin
            most_update_reads = snoop_reads - snoop_flips[page].walk_reads;
          end
          snoop_flips[page].table_written = 1;
          last_written_page = page;
        end
      end
      // a write of owed bits alone
      if (!found && changed == '0 && owed_bits(line_addr) != '0) begin
        found = 1;
        owed_writes++;
      end
      check(found, "table write outside a flip, or of more than the flipped page's bit");
      table_mem[line_addr] = bias_mem_wr.data;
      clear_owed(line_addr);
      last_table_write = cycle_count;
      table_updates++;
      write_rsp_due.push_back(cycle_count + longint'($urandom_range(40, 8)));
    end

    // completions
    if (bias_ctrl_done) begin
      check(command_flip.active, "command done without a command");
      check(bias_ctrl_aborted == (command_flip.to_device
                                  && ((command_flip.abort_cause && !command_flip.was_done)
                                      || command_flip.probe_failed
                                      || command_flip.update_failed)), $sformatf(
            "flip to %0s ended with aborted %0b, abort cause %0b, poisoned probe %0b, update %0b",
            command_flip.to_device ? "device" : "host", bias_ctrl_aborted,
            command_flip.abort_cause, command_flip.probe_failed, command_flip.update_failed));
      check(bias_ctrl_aborted || command_flip.table_written || command_flip.ops == 0
            || command_flip.update_failed, "command done before the table write");
      check(!retry_open, "command done before a failed read was repeated");
      check(!bias_ctrl_aborted || !command_flip.table_written, "aborted flip wrote the table");
      check(bias_ctrl_event_flip_abort == bias_ctrl_aborted, "abort event differs from status");
      aborts_seen += bias_ctrl_aborted ? 1 : 0;
      if (!command_flip.to_device && command_flip.update_failed) begin
        owed_page[command_flip.page] = 1;
      end
      command_flip.active = 0;
      commands_done++;
    end else begin
      check(!bias_ctrl_aborted && !bias_ctrl_event_flip_abort, "aborted without done");
    end
    if (bias_ctrl_event_flip) begin
      flips_done++;
    end
    foreach (snoop_flips[page]) begin
      if (snoop_flips[page].active
          && (snoop_flips[page].table_written || snoop_flips[page].update_failed)
          && bias_ctrl_event_flip && !bias_ctrl_done) begin
        check(!retry_open, "snoop-started flip done before a failed read was repeated");
        if (snoop_flips[page].update_failed) begin
          owed_page[page] = 1;
        end
        snoop_flips[page].active = 0;
        snoop_flips_done++;
        break;
      end
    end

    // causes are taken before a new command, because a loss or busy page in the command's own
    // cycle comes from before its flip
    if (command_flip.active && command_flip.to_device
        && (host_page_busy_drive || bank_bias_flip_lost != '0) && command_flip.converted == '0
        && !(command_flip.acquired == '1 && cycle_count > command_flip.last_acquired + LossDelay)) begin
      abort_command(host_page_busy_drive ? ABORT_HOST_BUSY : ABORT_BANK_LOSS);
      abort_events++;
    end

    // new commands
    if (ctrl_bias_cmd_valid && bias_ctrl_cmd_ready) begin
      command_flip = '{
          active: 1'b1,
          page: ctrl_bias_cmd_page,
          to_device: ctrl_bias_cmd_to_device,
          start: cycle_count,
          was_done: ref_bias(ctrl_bias_cmd_page) == ctrl_bias_cmd_to_device,
          abort_kind: ABORT_NONE,
          default: '0
      };
      clear_command = 1;
    end
  endtask

  task automatic wait_command(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((command_flip.active || ctrl_bias_cmd_valid) && waited < limit) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(!command_flip.active && !ctrl_bias_cmd_valid, "flip command did not complete");
  endtask

  task automatic start_command(input logic [PageAddrWidth-1:0] page, input bit to_device);
    ctrl_bias_cmd_valid = 1;
    ctrl_bias_cmd_page = page;
    ctrl_bias_cmd_to_device = to_device;
    @(posedge clk);
    #1;
  endtask

  function automatic logic [PageAddrWidth-1:0] page_with_bias(input bit device,
                                                              input int unsigned from);
    for (int unsigned offset = from; offset < from + 4096; offset++) begin
      if (ref_bias(DevPage0 + PageAddrWidth'(offset)) == device) begin
        return DevPage0 + PageAddrWidth'(offset);
      end
    end
    return DevPage0;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    @(posedge clk);
    forever cycle();
  end

  // the sequence changes inputs just after a rising edge, never at it
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    // a falling edge starts the asynchronous reset from any initial value
    rst_n = 1;
    #1 rst_n = 0;
    bank_bias_req_valid = '0;
    host_bias_req_valid = 0;
    ctrl_bias_cmd_valid = 0;
    mem_bias_rd_valid = 0;
    mem_bias_wr_rsp_valid = 0;
    bank_bias_op_done_valid = '0;
    bank_bias_op_done_acquire = '0;
    bank_bias_flip_lost = '0;
    host_bias_page_busy = 0;
    reset_models();
    repeat (3) begin
      @(negedge clk);
      #2;
      check(
          bias_bank_req_ready == '0 && !bias_host_req_ready && !bias_ctrl_cmd_ready
            && bias_bank_op_valid == '0 && !bias_mem_rd_valid && !bias_mem_wr_valid,
          "tracker active in reset");
    end
    @(posedge clk);
    #2 rst_n = 1;
  endtask

  // A host check of a page taken before GO and answered after it aborts a flip to device, so a
  // directed flip starts only once the host has no check of its page presented or open.
  task automatic quiet_host_checks(input logic [PageAddrWidth-1:0] page);
    bit open;
    int unsigned waited;
    host_pool = host_pool.find(candidate) with (candidate != page);
    waited = 0;
    do begin
      open = presented[Banks].presented && presented[Banks].page == page;
      for (int unsigned slot = 0; slot < Lookups; slot++) begin
        open |= slots[Banks][slot].busy && slots[Banks][slot].page == page;
      end
      if (open) begin
        tick();
        waited++;
      end
    end while (open && waited < 2000);
    check(!open, $sformatf("host checks of page %h still open before its flip", page));
  endtask

  // a flip to device that is running and not yet committed, so a cause now aborts it
  function automatic bit flip_abortable();
    return command_flip.active && command_flip.to_device && !command_flip.abort_cause
        && command_flip.converted == '0
        && !(command_flip.acquired == '1 && cycle_count > command_flip.last_acquired + LossDelay);
  endfunction

  function automatic int open_host_checks();
    int count;
    count = 0;
    for (int unsigned slot = 0; slot < Lookups; slot++) begin
      count += slots[Banks][slot].busy ? 1 : 0;
    end
    return count;
  endfunction

  task automatic wait_snoop_flips(input int unsigned limit);
    int unsigned waited;
    bit open;
    waited = 0;
    do begin
      tick();
      waited++;
      open = 0;
      foreach (snoop_flips[page]) open |= snoop_flips[page].active;
    end while (open && waited < limit);
    check(!open, "snoop-started flip did not complete");
  endtask

  task automatic finish_test();
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  // A host check of a page whose flip to device has committed, answered before the flip's table
  // write, and after both flips a host check of a host-bias page of the same table word.
  task automatic commit_check();
    localparam logic [SnoopIdWidth-1:0] CommitId = 1;
    localparam logic [SnoopIdWidth-1:0] WordId = 2;
    logic [PageAddrWidth-1:0] flip_page;
    logic [PageAddrWidth-1:0] word_page;
    int unsigned updates_before;

    lookup_pct = 0;
    repeat (100) tick();
    flip_page = page_with_bias(1'b0, 64 * 20);
    word_page = page_with_bias(1'b0, int'(flip_page - DevPage0) + 1);
    check((word_page - DevPage0) / 64 == (flip_page - DevPage0) / 64, $sformatf(
          "pages %h and %h not in one table word", flip_page, word_page));
    updates_before = table_updates;

    start_command(flip_page, 1'b1);
    for (int unsigned waited = 0; waited < 20000 && !bias_bank_flip_committed; waited++) begin
      tick();
    end
    check(bias_bank_flip_committed, "flip to device never committed");
    presented[Banks] = '{presented: 1'b1, page: flip_page, index: CommitId};
    for (int unsigned waited = 0; waited < 500
         && (presented[Banks].presented || slots[Banks][CommitId].busy); waited++) begin
      tick();
    end
    check(!slots[Banks][CommitId].busy, "check of the committed page never answered");
    check(command_flip.active && !command_flip.table_written,
          "check of the committed page answered after the flip's table write");
    check(snoop_flips.exists(flip_page), "check of the committed page recorded no flip to host");

    wait_command(20000);
    wait_snoop_flips(20000);
    check(table_updates == updates_before + 2, $sformatf(
          "%0d table writes for the two flips", table_updates - updates_before));
    check(!ref_bias(flip_page), "flip back to host left the table bit set");

    presented[Banks] = '{presented: 1'b1, page: word_page, index: WordId};
    for (int unsigned waited = 0; waited < 500
         && (presented[Banks].presented || slots[Banks][WordId].busy); waited++) begin
      tick();
    end
    check(!slots[Banks][WordId].busy, "check of the table word's host-bias page never answered");
    repeat (20) tick();
  endtask

  // one lookup of a page from a bank or the host, answered before it returns
  task automatic lookup_page(input int unsigned requester, input logic [PageAddrWidth-1:0] page,
                             output bit device);
    int unsigned slot;
    for (int unsigned waited = 0; waited < 2000 && presented[requester].presented; waited++) begin
      tick();
    end
    slot = Lookups;
    for (int unsigned candidate = 0; candidate < Lookups; candidate++) begin
      if (slot == Lookups && !slots[requester][candidate].busy) slot = candidate;
    end
    check(!presented[requester].presented && slot < Lookups, $sformatf(
          "no lookup slot of requester %0d free", requester));
    presented[requester] = '{presented: 1'b1, page: page, index: SnoopIdWidth'(slot)};
    for (int unsigned waited = 0; waited < 20000
         && (presented[requester].presented || slots[requester][slot].busy); waited++) begin
      tick();
    end
    check(!presented[requester].presented && !slots[requester][slot].busy, $sformatf(
          "lookup of page %h by requester %0d never answered", page, requester));
    device = answer_device[requester][slot];
  endtask

  // A lookup of a page of a poisoned or failing table line answers host bias. For a page owed
  // host bias it reads the line once; any other page is first walked, as a flip to host bias
  // that the failed read starts, and is owed host bias after it.
  task automatic lookup_failed(input int unsigned requester,
                               input logic [PageAddrWidth-1:0] page);
    int unsigned reads_before;
    bit owed_before;
    bit device;
    reads_before = line_reads.exists(table_line(page)) ? line_reads[table_line(page)] : 0;
    owed_before = owed_page.exists(page);
    lookup_page(requester, page, device);
    check(!device, $sformatf("page %h of a failed table line answered device bias", page));
    if (owed_before) begin
      check(line_reads[table_line(page)] == reads_before + 1, $sformatf(
            "%0d table reads for a lookup of page %h owed host bias, its word still cached",
            line_reads[table_line(page)] - reads_before, page));
    end else begin
      for (int unsigned waited = 0; waited < 2000 && !snoop_flips.exists(page); waited++) begin
        tick();
      end
      check(snoop_flips.exists(page), $sformatf(
            "failed lookup of page %h started no flip to host bias", page));
      wait_snoop_flips(20000);
      check(owed_page.exists(page), $sformatf(
            "page %h of a failed table line not owed host bias after its walk", page));
    end
  endtask

  // one command flip, waited for, with the number of aborts and table writes it added
  task automatic run_command(input logic [PageAddrWidth-1:0] page, input bit to_device,
                             output int unsigned aborts, output int unsigned writes);
    int unsigned aborts_before;
    int unsigned updates_before;
    aborts_before = aborts_seen;
    updates_before = table_updates;
    start_command(page, to_device);
    wait_command(20000);
    aborts = aborts_seen - aborts_before;
    writes = table_updates - updates_before;
  endtask

  // a host check of a device-bias page and the snoop-started flip it records, waited for
  task automatic run_snoop_flip(input logic [PageAddrWidth-1:0] page, output int unsigned writes);
    int unsigned updates_before;
    bit device;
    updates_before = table_updates;
    lookup_page(Banks, page, device);
    check(device, $sformatf("host check of device-bias page %h answered host bias", page));
    check(snoop_flips.exists(page), $sformatf("host check of page %h started no flip", page));
    wait_snoop_flips(20000);
    writes = table_updates - updates_before;
    repeat (5) tick();
    check(int'(bias_host_record_free) == RecordPlaces, $sformatf(
          "%0d places of the record free after the snoop-started flip of page %h",
          bias_host_record_free, page));
  endtask

  // An update read answered with SLVERR and garbage data, for a command flip of each direction
  // and a snoop-started flip of pages in one table line, is read once more and the flips then
  // complete, each writing only its own bit. Update reads answered with user = 1 leave the line
  // poisoned: nothing is written, a flip to host bias (command or snoop-started) completes, a
  // flip to device bias ends aborted, and every page of the line then answers host bias.
  task automatic update_error();
    logic [PageAddrWidth-1:0] host_page;
    logic [PageAddrWidth-1:0] device_page;
    logic [PageAddrWidth-1:0] snoop_page;
    logic [PageAddrWidth-1:0] other_page;
    logic [LineAddrWidth-1:0] line_addr;
    logic [DataWidth-1:0] line_before;
    int unsigned faults_before;
    int unsigned aborts_before;
    int unsigned updates_before;
    int unsigned aborts;
    int unsigned writes;
    bit device;

    lookup_pct = 0;
    repeat (100) tick();
    host_page = page_with_bias(1'b1, 512 * 5);
    device_page = page_with_bias(1'b0, 512 * 5);
    snoop_page = page_with_bias(1'b1, int'(host_page - DevPage0) + 1);
    line_addr = table_line(host_page);
    check(table_line(device_page) == line_addr && table_line(snoop_page) == line_addr,
          "pages not in one table line");
    line_before = table_mem[line_addr];
    update_fault_line = line_addr;

    // command flip to host bias, its first update read answered with an error
    faults_before = update_faults;
    update_fault = FAULT_ERROR;
    update_fault_reads = 1;
    run_command(host_page, 1'b0, aborts, writes);
    check(update_faults == faults_before + 1 && command_flip.update_errors == 1, $sformatf(
          "%0d update reads of the flip to host answered with an error, 1 armed",
          command_flip.update_errors));
    check(aborts == 0, "flip to host with a repeated update read aborted");
    check(writes == 1, $sformatf("%0d table writes for the flip to host", writes));
    line_before[table_bit(host_page)] = 1'b0;
    check(table_mem[line_addr] == line_before, "flip to host wrote more than its own bit");
    lookup_page(0, host_page, device);
    check(!device, "page of the flip to host not host bias after it");

    // command flip to device bias, one update read answered with an error
    faults_before = update_faults;
    update_fault = FAULT_ERROR;
    update_fault_reads = 1;
    run_command(device_page, 1'b1, aborts, writes);
    check(update_faults == faults_before + 1 && command_flip.update_errors == 1,
          "update read of the flip to device not answered with an error");
    check(aborts == 0, "flip to device with a repeated update read aborted");
    check(writes == 1, $sformatf("%0d table writes for the flip to device", writes));
    line_before[table_bit(device_page)] = 1'b1;
    check(table_mem[line_addr] == line_before, "flip to device wrote more than its own bit");
    lookup_page(0, device_page, device);
    check(device, "page of the flip to device not device bias after it");

    // snoop-started flip, its first update read answered with an error
    faults_before = update_faults;
    update_fault = FAULT_ERROR;
    update_fault_reads = 1;
    run_snoop_flip(snoop_page, writes);
    check(update_faults == faults_before + 1 && snoop_flips[snoop_page].update_errors == 1,
          "first update read of the snoop-started flip not answered with an error");
    check(writes == 1, $sformatf("%0d table writes for the snoop-started flip", writes));
    line_before[table_bit(snoop_page)] = 1'b0;
    check(table_mem[line_addr] == line_before,
          "snoop-started flip wrote more than its own bit");
    check(!retry_open && update_fault_reads == 0, "armed update read errors not all used");

    // command flip to host bias whose update read is poisoned: completed, nothing written, and
    // every page of the line answers host bias
    host_page = page_with_bias(1'b1, 512 * 9);
    other_page = page_with_bias(1'b1, int'(host_page - DevPage0) + 1);
    line_addr = table_line(host_page);
    check(table_line(other_page) == line_addr, "pages not in one table line");
    line_before = table_mem[line_addr];
    lookup_page(0, host_page, device);
    update_fault_line = line_addr;
    update_fault = FAULT_POISON;
    update_fault_reads = 1;
    run_command(host_page, 1'b0, aborts, writes);
    check(command_flip.update_failed, "update read of the flip to host not poisoned");
    check(aborts == 0, "flip to host with a poisoned update read aborted");
    check(writes == 0, $sformatf("%0d table writes after a poisoned update read", writes));
    check(table_mem[line_addr] == line_before, "table line changed by a poisoned update");
    lookup_failed(0, host_page);
    lookup_failed(1, other_page);

    // command flip to device bias whose update read is poisoned: aborted and nothing written; a
    // host check taken while the read is out answers device bias and records a flip to host
    // bias, whose update read meets the poisoned line and completes with nothing written
    device_page = page_with_bias(1'b0, 512 * 11);
    line_addr = table_line(device_page);
    line_before = table_mem[line_addr];
    lookup_page(0, device_page, device);
    update_fault_line = line_addr;
    update_fault = FAULT_POISON;
    update_fault_reads = 1;
    faults_before = update_faults;
    aborts_before = aborts_seen;
    updates_before = table_updates;
    start_command(device_page, 1'b1);
    for (int unsigned waited = 0; waited < 20000 && update_faults == faults_before; waited++) begin
      tick();
    end
    check(update_faults == faults_before + 1, "update read of the flip to device not poisoned");
    lookup_page(Banks, device_page, device);
    check(command_flip.active, "flip to device ended before the host check was answered");
    check(device, "host check during the poisoned update of a flip to device answered host bias");
    wait_command(20000);
    check(aborts_seen == aborts_before + 1,
          "flip to device with a poisoned update read not aborted");
    check(snoop_flips.exists(device_page), "host check of the committed page started no flip");
    wait_snoop_flips(20000);
    check(snoop_flips[device_page].update_failed,
          "update read of the snoop-started flip on a poisoned line not poisoned");
    check(table_updates == updates_before, $sformatf(
          "%0d table writes after poisoned update reads", table_updates - updates_before));
    check(table_mem[line_addr] == line_before, "table line changed by a poisoned update");
    repeat (5) tick();
    check(int'(bias_host_record_free) == RecordPlaces,
          "record place of the snoop-started flip not freed");
    lookup_failed(0, device_page);

    // snoop-started flip whose own update read is poisoned
    snoop_page = page_with_bias(1'b1, 512 * 13);
    line_addr = table_line(snoop_page);
    line_before = table_mem[line_addr];
    update_fault_line = line_addr;
    update_fault = FAULT_POISON;
    update_fault_reads = 1;
    run_snoop_flip(snoop_page, writes);
    check(snoop_flips[snoop_page].update_failed,
          "update read of the snoop-started flip not poisoned");
    check(writes == 0, $sformatf("%0d table writes after a poisoned update read", writes));
    check(table_mem[line_addr] == line_before, "table line changed by a poisoned update");
    lookup_failed(Banks, snoop_page);
    check(!snoop_flips[snoop_page].active, "host check of a poisoned line started a flip");

    $display("update reads answered bad: %0d, table writes: %0d", update_faults, table_updates);
    repeat (20) tick();
  endtask

  // A probe read answered with SLVERR and garbage data, with snoop table reads on the port, is
  // read once more and the flips then complete and write their own bits. A poisoned probe of a flip
  // to host bias walks the page and, with the line still poisoned at the update, completes with
  // nothing written, or, with a clean update read, writes its bit. A poisoned probe of a flip to
  // device bias ends it aborted with nothing sent or written.
  task automatic probe_error();
    logic [PageAddrWidth-1:0] host_page;
    logic [PageAddrWidth-1:0] device_page;
    logic [LineAddrWidth-1:0] line_addr;
    logic [DataWidth-1:0] line_before;
    logic [PageAddrWidth-1:0] saved_hosts[$];
    logic [PageAddrWidth-1:0] check_pages[$];
    int unsigned aborts;
    int unsigned writes;
    int unsigned flips_before;
    int unsigned reads_before;
    bit device;

    lookup_pct = 0;
    repeat (100) tick();
    host_page = page_with_bias(1'b1, 512 * 7);
    device_page = page_with_bias(1'b0, 512 * 7);
    line_addr = table_line(host_page);
    check(table_line(device_page) == line_addr, "pages not in one table line");
    line_before = table_mem[line_addr];

    // the first probe read answered with an error, for a flip to host and a flip to device,
    // while the host's checks of host-bias pages elsewhere keep snoop table reads on the port
    saved_hosts = host_pool;
    check_pages.delete();
    for (int unsigned offset = 20480; offset < 20480 + 512; offset++) begin
      if (!ref_bias(DevPage0 + PageAddrWidth'(offset))) begin
        check_pages.push_back(DevPage0 + PageAddrWidth'(offset));
      end
    end
    for (int unsigned round = 0; round < 2; round++) begin
      bit to_device;
      logic [PageAddrWidth-1:0] page;
      to_device = (round == 1);
      page = to_device ? device_page : host_page;
      flips_before = flips_done;
      probe_fault = FAULT_ERROR;
      probe_fault_reads = 1;
      reads_before = snoop_reads;
      host_pool = check_pages;
      banks_quiet = 1;
      lookup_pct = 100;
      // the port takes a read in one cycle of five, so the host's snoop reads queue behind it
      mem_ready_pct = 20;
      repeat (10) tick();
      run_command(page, to_device, aborts, writes);
      mem_ready_pct = 80;
      lookup_pct = 0;
      for (int unsigned waited = 0; waited < 2000
           && (presented[Banks].presented || open_host_checks() > 0); waited++) begin
        tick();
      end
      banks_quiet = 0;
      host_pool = saved_hosts;
      check(snoop_reads > reads_before + 10, $sformatf(
            "%0d snoop table reads during the flip of page %h", snoop_reads - reads_before, page));
      check(command_flip.probe_errors == 1 && probe_fault_reads == 0,
            $sformatf("%0d probe reads of page %h answered with an error",
                      command_flip.probe_errors, page));
      check(aborts == 0, $sformatf("flip of page %h with a repeated probe aborted", page));
      check(flips_done == flips_before + 1, "flip with a repeated probe not counted");
      check(command_flip.ops == (to_device ? 2 : 1) * LinesPerPage, $sformatf(
            "%0d line operations for the flip of page %h", command_flip.ops, page));
      check(writes == 1, $sformatf("%0d table writes for the flip of page %h", writes, page));
      line_before[table_bit(page)] = to_device;
      check(table_mem[line_addr] == line_before, "flip wrote more than its own bit");
      lookup_page(0, page, device);
      check(device == to_device, $sformatf("page %h answered %0s bias after its flip", page,
                                           device ? "device" : "host"));
    end

    // flip to host bias of a poisoned line: walked, completed, nothing written
    host_page = page_with_bias(1'b1, 512 * 15);
    line_addr = table_line(host_page);
    line_before = table_mem[line_addr];
    lookup_page(0, host_page, device);
    bad_line[line_addr] = 1;
    run_command(host_page, 1'b0, aborts, writes);
    check(command_flip.probe_failed && command_flip.update_failed,
          "probe and update reads of a poisoned line not both poisoned");
    check(aborts == 0, "flip to host of a poisoned line aborted");
    check(command_flip.invalidated == '1, "flip to host with a poisoned probe did not walk");
    check(writes == 0, $sformatf("%0d table writes for a flip of a poisoned line", writes));
    check(table_mem[line_addr] == line_before, "table line changed by a flip of a poisoned line");
    lookup_failed(0, host_page);

    // flip to host bias whose probe alone is poisoned: walked and its bit written
    host_page = page_with_bias(1'b1, 512 * 17);
    line_addr = table_line(host_page);
    line_before = table_mem[line_addr];
    probe_fault = FAULT_POISON;
    probe_fault_reads = 1;
    run_command(host_page, 1'b0, aborts, writes);
    check(command_flip.probe_failed && !command_flip.update_failed,
          "flip to host not poisoned at its probe alone");
    check(aborts == 0, "flip to host with a poisoned probe aborted");
    check(command_flip.invalidated == '1, "flip to host with a poisoned probe did not walk");
    check(writes == 1, $sformatf("%0d table writes after a clean update read", writes));
    line_before[table_bit(host_page)] = 1'b0;
    check(table_mem[line_addr] == line_before, "flip wrote more than its own bit");

    // flip to device bias of a poisoned line: aborted at the probe, nothing sent or written
    device_page = page_with_bias(1'b0, 512 * 19);
    line_addr = table_line(device_page);
    line_before = table_mem[line_addr];
    lookup_page(0, device_page, device);
    bad_line[line_addr] = 1;
    flips_before = flips_done;
    run_command(device_page, 1'b1, aborts, writes);
    check(command_flip.probe_failed, "probe of a poisoned line not poisoned");
    check(aborts == 1, "flip to device with a poisoned probe not aborted");
    check(flips_done == flips_before + 1, "flip with a poisoned probe not counted");
    check(command_flip.ops == 0, $sformatf("%0d line operations after a poisoned probe",
                                           command_flip.ops));
    check(writes == 0, $sformatf("%0d table writes after a poisoned probe", writes));
    check(table_mem[line_addr] == line_before, "table line changed by a poisoned probe");
    lookup_failed(0, device_page);

    check(!retry_open && probe_fault_reads == 0, "armed probe faults not all used");
    check(repeats_beside_snoop_reads > 0,
          "no repeated probe read presented with a snoop table read in flight");
    $display("probe reads answered bad: %0d, repeats beside snoop reads: %0d, table writes: %0d",
             probe_faults, repeats_beside_snoop_reads, table_updates);
    repeat (20) tick();
  endtask

  // Host checks of host-bias pages in table line 40, which never fails, and which the bias
  // cache does not hold, so that every check is a snoop table read; the bank lookups stop.
  task automatic start_other_checks(ref logic [PageAddrWidth-1:0] saved_hosts[$]);
    logic [PageAddrWidth-1:0] check_pages[$];
    for (int unsigned offset = 20480; offset < 20480 + 512; offset++) begin
      if (!ref_bias(DevPage0 + PageAddrWidth'(offset))) begin
        check_pages.push_back(DevPage0 + PageAddrWidth'(offset));
      end
    end
    saved_hosts = host_pool;
    host_pool = check_pages;
    banks_quiet = 1;
    lookup_pct = 100;
  endtask

  task automatic stop_other_checks(ref logic [PageAddrWidth-1:0] saved_hosts[$]);
    lookup_pct = 0;
    for (int unsigned waited = 0; waited < 2000
         && (presented[Banks].presented || open_host_checks() > 0); waited++) begin
      tick();
    end
    banks_quiet = 0;
    host_pool = saved_hosts;
  endtask

  // A table line that answers every read with SLVERR fails a walker's read at its second error,
  // and the flip ends with nothing written: a command flip to host bias whose update reads fail
  // completes with its page owed host bias, one to device bias ends aborted after its walk, one
  // to device bias whose probe reads fail ends aborted with nothing sent, and one to host bias
  // whose probe and update reads fail walks the page and completes. Host checks of pages in
  // another line go on while the line fails, and the pages of the failing lines answer host
  // bias, uncached, each walked once before it is owed. With the four owed lines taken, a
  // snoop-started flip of a fifth failing line keeps its place and walks its page again until
  // one of the four reads again, is written and frees its entry; the flip then completes and
  // frees its place.
  task automatic error_line_flips();
    logic [PageAddrWidth-1:0] page;
    logic [LineAddrWidth-1:0] line_addr;
    logic [DataWidth-1:0] line_before;
    logic [PageAddrWidth-1:0] saved_hosts[$];
    logic [PageAddrWidth-1:0] first_page;
    int unsigned aborts_before;
    int unsigned updates_before;
    int unsigned checks_before;
    int unsigned owed_writes_before;
    int unsigned aborts;
    int unsigned writes;
    longint started;
    bit device;

    lookup_pct = 0;
    repeat (100) tick();
    first_page = page_with_bias(1'b1, 512 * 21);

    // command flips whose line starts to fail after their probe read, in each direction
    for (int unsigned round = 0; round < 2; round++) begin
      bit to_device;
      to_device = (round == 1);
      page = page_with_bias(!to_device, 512 * (21 + 2 * round));
      line_addr = table_line(page);
      line_before = table_mem[line_addr];
      aborts_before = aborts_seen;
      updates_before = table_updates;
      start_other_checks(saved_hosts);
      repeat (10) tick();
      start_command(page, to_device);
      started = cycle_count;
      for (int unsigned waited = 0; waited < 5000 && !command_flip.probed; waited++) begin
        tick();
      end
      check(command_flip.probed && !command_flip.probe_failed, $sformatf(
            "probe of page %h not read cleanly", page));
      error_line[line_addr] = 1;
      checks_before = host_lookups;
      wait_command(20000);
      check(host_lookups > checks_before + 10, $sformatf(
            "%0d host checks of another line answered while the line of page %h failed",
            host_lookups - checks_before, page));
      stop_other_checks(saved_hosts);
      aborts = aborts_seen - aborts_before;
      writes = table_updates - updates_before;
      $display("flip to %0s bias of page %h on a failing line ended after %0d cycles",
               to_device ? "device" : "host", page, cycle_count - started);
      check(command_flip.update_errors == TableReadTries && command_flip.update_failed,
            $sformatf("%0d update reads of the flip of page %h answered with an error",
                      command_flip.update_errors, page));
      check(aborts == (to_device ? 1 : 0), $sformatf(
            "flip to %0s bias with failed update reads ended with %0d aborts",
            to_device ? "device" : "host", aborts));
      check(command_flip.ops == LinesPerPage * (to_device ? 2 : 1), $sformatf(
            "%0d line operations for the flip of page %h", command_flip.ops, page));
      check(writes == 0, $sformatf("%0d table writes after failed update reads", writes));
      check(table_mem[line_addr] == line_before, "table line changed by a failed update");
      lookup_failed(0, page);
    end

    // command flip to device bias whose probe reads fail: aborted, nothing sent or written
    page = page_with_bias(1'b0, 512 * 25);
    line_addr = table_line(page);
    line_before = table_mem[line_addr];
    error_line[line_addr] = 1;
    run_command(page, 1'b1, aborts, writes);
    check(command_flip.probe_errors == TableReadTries && command_flip.probe_failed,
          "probe of a failing line not failed after two errors");
    check(aborts == 1, "flip to device with failed probe reads not aborted");
    check(command_flip.ops == 0, $sformatf("%0d line operations after failed probe reads",
                                           command_flip.ops));
    check(writes == 0, $sformatf("%0d table writes after failed probe reads", writes));
    check(table_mem[line_addr] == line_before, "table line changed by failed probe reads");
    lookup_failed(0, page);

    // command flip to host bias whose probe and update reads fail: walked and completed
    page = page_with_bias(1'b1, 512 * 27);
    line_addr = table_line(page);
    line_before = table_mem[line_addr];
    error_line[line_addr] = 1;
    run_command(page, 1'b0, aborts, writes);
    check(command_flip.probe_failed && command_flip.update_failed
          && command_flip.probe_errors == TableReadTries
          && command_flip.update_errors == TableReadTries,
          "probe and update reads of a failing line not both failed after two errors");
    check(aborts == 0, "flip to host of a failing line aborted");
    check(command_flip.invalidated == '1, "flip to host with failed probe reads did not walk");
    check(writes == 0, $sformatf("%0d table writes for a flip of a failing line", writes));
    check(table_mem[line_addr] == line_before, "table line changed by a flip of a failing line");
    lookup_failed(0, page);

    // snoop-started flip whose line starts to fail after the host check that started it, with
    // four failing lines owed
    page = page_with_bias(1'b1, 512 * 29);
    line_addr = table_line(page);
    line_before = table_mem[line_addr];
    lookup_page(0, page, device);
    check(device, $sformatf("device-bias page %h answered host bias", page));
    updates_before = table_updates;
    lookup_page(Banks, page, device);
    check(device && snoop_flips.exists(page), $sformatf(
          "host check of device-bias page %h started no flip", page));
    error_line[line_addr] = 1;
    for (int unsigned waited = 0; waited < 20000
         && snoop_flips[page].update_errors < 2 * TableReadTries; waited++) begin
      tick();
    end
    check(snoop_flips[page].active && snoop_flips[page].update_errors >= 2 * TableReadTries,
          $sformatf("snoop-started flip of a fifth failing line ended after %0d update reads",
                    snoop_flips[page].update_errors));
    check(int'(bias_host_record_free) == RecordPlaces - 1,
          "snoop-started flip held for an owed entry did not keep its place");

    // the first owed line reads again: a check of its page reads it, answers host bias and the
    // line is written, which frees the entry that the held flip takes
    error_line.delete(table_line(first_page));
    owed_writes_before = owed_writes;
    lookup_page(0, first_page, device);
    check(!device, $sformatf("page %h owed host bias answered device bias once its line read again",
                             first_page));
    wait_snoop_flips(20000);
    check(owed_writes > owed_writes_before && !owed_page.exists(first_page)
          && !ref_bias(first_page), $sformatf(
          "owed bit of page %h not written once its line read again", first_page));
    check(snoop_flips[page].update_failed && owed_page.exists(page),
          "update reads of the snoop-started flip on a failing line not failed");
    check(table_updates == updates_before + owed_writes - owed_writes_before, $sformatf(
          "%0d table writes after failed update reads", table_updates - updates_before));
    check(table_mem[line_addr] == line_before, "table line changed by a failed update");
    repeat (5) tick();
    check(int'(bias_host_record_free) == RecordPlaces,
          "record place of the snoop-started flip on a failing line not freed");
    lookup_failed(Banks, page);
    check(!snoop_flips[page].active, "host check of a failing line started a flip");

    // a host check of another page of a failing line answers host bias and walks the page,
    // which its line's entry then owes host bias
    page = page_with_bias(1'b1, int'(page - DevPage0) + 1);
    check(table_line(page) == line_addr && !owed_page.exists(page),
          "second page not in the failing line");
    lookup_failed(Banks, page);

    error_line.delete();
    check(!retry_open, "a failed read not repeated");
    repeat (20) tick();
  endtask

  // A snoop-started flip and a command flip to host bias walk at once while the host's checks of
  // another line keep snoop table reads loading and the port takes one read in two cycles. When
  // one context's update ends with the other's waiting, the waiting one's read goes first.
  task automatic update_pair();
    logic [PageAddrWidth-1:0] command_page;
    logic [PageAddrWidth-1:0] snoop_page;
    logic [PageAddrWidth-1:0] saved_hosts[$];
    bit device;

    lookup_pct = 0;
    repeat (100) tick();
    for (int unsigned round = 0; round < 8; round++) begin
      command_page = page_with_bias(1'b1, 512 * (31 + 2 * round));
      snoop_page = page_with_bias(1'b1, 512 * (32 + 2 * round));
      lookup_page(0, snoop_page, device);
      check(device, $sformatf("device-bias page %h answered host bias", snoop_page));
      mem_ready_pct = 50;
      lookup_page(Banks, snoop_page, device);
      check(device && snoop_flips.exists(snoop_page), $sformatf(
            "host check of device-bias page %h started no flip", snoop_page));
      repeat (8 * round) tick();
      start_command(command_page, 1'b0);
      start_other_checks(saved_hosts);
      wait_command(20000);
      wait_snoop_flips(20000);
      stop_other_checks(saved_hosts);
      mem_ready_pct = 80;
      check(snoop_flips[snoop_page].table_written && !ref_bias(snoop_page)
            && !ref_bias(command_page), $sformatf(
            "flips of pages %h and %h not both written", command_page, snoop_page));
    end
    $display("updates that ended with the other context's update waiting: %0d", pairs_seen);
    check(pairs_seen > 0, "no update ended with the other context's update waiting");
    repeat (20) tick();
  endtask

  // A bank miss of a host-bias page whose table read fails once, with a flip of the page to
  // device bias started while that read is outstanding. The failed lookup records the page for a
  // walk behind the flip, and the bank holds the flip's acquisition of the miss's line until the
  // lookup answers, so the flip must abort at the failed answer: it ends with DONE and ABORTED,
  // sends no line operation and writes nothing, and the walk then answers the lookup host bias.
  task automatic miss_during_flip();
    localparam int unsigned MissLine = 17;
    logic [PageAddrWidth-1:0] page;
    logic [LineAddrWidth-1:0] table_addr;
    logic [DataWidth-1:0] line_before;
    int unsigned aborts_before;
    int unsigned updates_before;
    longint started;

    lookup_pct = 0;
    repeat (100) tick();
    page = page_with_bias(1'b0, 512 * 50);
    table_addr = table_line(page);
    line_before = table_mem[table_addr];
    miss_line = {page, 6'(MissLine)};
    miss_requester = int'(bank_of(miss_line, BankBits));
    miss_slot = 0;
    check(!ref_bias(page) && !owed_page.exists(page) && !line_failing(table_addr)
          && !presented[miss_requester].presented && !slots[miss_requester][miss_slot].busy,
          $sformatf("page %h not a host-bias page of a good line with a free lookup slot", page));
    aborts_before = aborts_seen;
    updates_before = table_updates;

    // the bank's lookup, whose table read fails
    miss_fail_page = page;
    miss_fail_taken = -1;
    miss_fail_answered = -1;
    miss_fail_armed = 1;
    miss_line_held = 1;
    presented[miss_requester] = '{presented: 1'b1, page: page, index: SnoopIdWidth'(miss_slot)};
    for (int unsigned waited = 0; waited < 2000 && miss_fail_armed; waited++) begin
      tick();
    end
    check(!miss_fail_armed, $sformatf("lookup of page %h by bank %0d made no table read", page,
                                      miss_requester));

    // GO while that read is outstanding
    start_command(page, 1'b1);
    started = cycle_count;
    wait_command(20000);
    $display("miss of page %h: table read at %0d, answered with an error at %0d; flip to device bias from %0d, %0d line operations, %s %0d",
             page, miss_fail_taken, miss_fail_answered, started, command_flip.ops,
             command_flip.active ? string'("still busy at") : string'("ended by"), cycle_count);
    check(miss_fail_answered > started && miss_fail_before_probe, $sformatf(
          "case not reached: failed read answered at %0d, flip started at %0d, probe read before it %0b",
          miss_fail_answered, started, !miss_fail_before_probe));
    check(aborts_seen == aborts_before + 1 && command_flip.abort_kind == ABORT_MISS_CHECK, $sformatf(
          "flip to device with a failed lookup of its page not aborted by it: %0d aborts, cause %s",
          aborts_seen - aborts_before, command_flip.abort_kind.name()));
    check(command_flip.ops == 0, $sformatf(
          "%0d line operations of a flip aborted before its probe answered", command_flip.ops));

    // the recorded walk, then the lookup answers host bias
    for (int unsigned waited = 0; waited < 20000
         && (presented[miss_requester].presented || slots[miss_requester][miss_slot].busy);
         waited++) begin
      tick();
    end
    $display("lookup of page %h %s at %0d", page,
             slots[miss_requester][miss_slot].busy ? string'("unanswered") : string'("answered"), cycle_count);
    check(!slots[miss_requester][miss_slot].busy, $sformatf(
          "lookup of page %h never answered after its failed read", page));
    check(!answer_device[miss_requester][miss_slot], $sformatf(
          "lookup of host-bias page %h answered device bias", page));
    check(snoop_flips.exists(page) && snoop_flips[page].invalidated == '1, $sformatf(
          "failed lookup of page %h not followed by a walk of the page", page));
    wait_snoop_flips(20000);
    check(table_updates == updates_before + 1 && table_mem[table_addr] == line_before, $sformatf(
          "%0d table writes, expected the walk's write of the unchanged line", table_updates - updates_before));
    repeat (5) tick();
    check(int'(bias_host_record_free) == RecordPlaces, $sformatf(
          "%0d places of the record free after the walk", bias_host_record_free));
    miss_line_held = 0;
    repeat (20) tick();
  endtask

  initial begin
    logic [PageAddrWidth-1:0] flip_page;
    logic [PageAddrWidth-1:0] snoop_page;
    logic [PageAddrWidth-1:0] saved_hosts[$];
    int unsigned reads_before;
    int unsigned aborts_before;
    int unsigned acquisitions_held;

    errors = 0;
    checks = 0;
    cycle_count = 0;
    lookups_answered = 0;
    host_lookups = 0;
    table_reads = 0;
    snoop_reads = 0;
    most_update_reads = 0;
    read_latency_min = 8;
    read_latency_max = 40;
    banks_quiet = 0;
    table_updates = 0;
    flips_done = 0;
    snoop_flips_done = 0;
    commands_done = 0;
    aborts_seen = 0;
    abort_events = 0;
    lost_lines = 0;
    max_lost = 0;
    max_reads_ahead = 0;
    loss_pulse = 0;
    host_page_busy_drive = 0;
    last_table_write = -1;
    last_written_page = '0;
    withhold_grants = 0;
    answer_on_abort = 0;
    clear_command = 0;
    update_fault = FAULT_NONE;
    update_fault_reads = 0;
    update_faults = 0;
    owed_writes = 0;
    probe_fault = FAULT_NONE;
    probe_fault_reads = 0;
    probe_faults = 0;
    retry_open = 0;
    repeats_beside_snoop_reads = 0;
    reads_before_repeat = 0;
    pair_open = 0;
    pairs_seen = 0;
    miss_fail_armed = 0;
    miss_line_held = 0;
    op_ready_pct = 70;
    mem_ready_pct = 80;
    lookup_pct = 30;
    bias_host_hold_page = '0;
    ctrl_bias_cmd_page = '0;
    ctrl_bias_cmd_to_device = 0;
    for (int unsigned offset = 0; offset < 256; offset++) begin
      page_pool.push_back(DevPage0 + PageAddrWidth'(offset));
    end
    for (int unsigned offset = 0; offset < 16; offset++) begin
      page_pool.push_back(DevPage0 + PageAddrWidth'(ConflictPages + offset));
    end
    // the host checks only host-bias pages until the snoop-started flips are exercised
    for (int unsigned offset = 0; offset < 256; offset++) begin
      if (!ref_bias(DevPage0 + PageAddrWidth'(offset))) begin
        host_pool.push_back(DevPage0 + PageAddrWidth'(offset));
      end
    end
    do_reset();
    if ($test$plusargs("commit_check")) begin
      commit_check();
      finish_test();
    end
    if ($test$plusargs("update_error")) begin
      update_error();
      finish_test();
    end
    if ($test$plusargs("probe_error")) begin
      probe_error();
      finish_test();
    end
    if ($test$plusargs("error_line")) begin
      error_line_flips();
      finish_test();
    end
    if ($test$plusargs("update_pair")) begin
      update_pair();
      finish_test();
    end
    if ($test$plusargs("miss_during_flip")) begin
      miss_during_flip();
      finish_test();
    end

    // lookups fill the cache, then mostly hit
    repeat (3000) tick();
    $display("lookups answered in the first 3000 cycles: %0d", lookups_answered);
    check(lookups_answered > 500, "too few lookups answered");
    check(table_reads < lookups_answered / 4, $sformatf(
          "%0d table reads for %0d lookups, the cache does not hold words",
          table_reads,
          lookups_answered
          ));

    // lookup rate with every bank asking in every cycle for pages of cached words
    begin
      logic [PageAddrWidth-1:0] saved_pool[$];
      int unsigned answered_before;
      real rate;
      saved_pool = page_pool;
      page_pool.delete();
      for (int unsigned offset = 64; offset < 256; offset++) begin
        page_pool.push_back(DevPage0 + PageAddrWidth'(offset));
      end
      lookup_pct = 100;
      repeat (500) tick();
      answered_before = lookups_answered;
      repeat (2000) tick();
      rate = real'(lookups_answered - answered_before) / (2000.0 * real'(Cfg.bias_copies));
      $display("RESULT bias lookups per cycle per copy, cached words: %0d.%03d (0.90 needed)",
               int'(rate), int'(rate * 1000.0) % 1000);
      check(rate >= 0.90, "bias lookups below 0.90 per cycle per copy");
      page_pool  = saved_pool;
      lookup_pct = 30;
    end

    // device to host under lookups
    flip_page = page_with_bias(1'b1, 3);
    page_pool.push_back(flip_page);
    start_command(flip_page, 1'b0);
    wait_command(5000);
    check(!ref_bias(flip_page), "device to host flip left the table bit set");

    // host to device with no snoop of the page: every line acquired once, then converted
    flip_page = page_with_bias(1'b0, 7);
    page_pool.push_back(flip_page);
    quiet_host_checks(flip_page);
    aborts_before = aborts_seen;
    start_command(flip_page, 1'b1);
    wait_command(20000);
    check(aborts_seen == aborts_before, "flip to device aborted with no loss");
    check(ref_bias(flip_page), "host to device flip left the table bit clear");

    // a flip to the bias the page already has
    start_command(flip_page, 1'b1);
    wait_command(2000);
    check(command_flip.ops == 0, "flip to the current bias walked the page");

    // aborts: a line lost to its own acquisition, a snoop of the page still open, a loss reported
    // by a bank, a snoop check of the page, and one of a page that a bank looked up just before
    // GO, so that the check finds the page's word in the bias cache
    for (int unsigned cause = 0; cause < 5; cause++) begin
      abort_kind_e kind;
      kind = (cause < 4) ? abort_kind_e'(cause + 1) : ABORT_HOST_CHECK;
      flip_page = page_with_bias(1'b0, 30 + 8 * cause);
      quiet_host_checks(flip_page);
      aborts_before = aborts_seen;
      if (cause == 4) begin
        int unsigned bank_slot;
        for (int unsigned waited = 0; waited < 5000 && presented[0].presented; waited++) begin
          tick();
        end
        bank_slot = Lookups;
        for (int unsigned slot = 0; slot < Lookups; slot++) begin
          if (!slots[0][slot].busy) bank_slot = slot;
        end
        check(!presented[0].presented && bank_slot < Lookups, "no bank lookup slot free");
        presented[0] = '{presented: 1'b1, page: flip_page, index: SnoopIdWidth'(bank_slot)};
        for (int unsigned waited = 0; waited < 5000
             && (presented[0].presented || slots[0][bank_slot].busy); waited++) begin
          tick();
        end
      end
      if (cause == 0) max_lost = lost_lines + 1;
      start_command(flip_page, 1'b1);
      repeat (20 + $urandom_range(60)) tick();
      if (cause == 1) begin
        check(flip_abortable(), "flip to device not running when the host holds its page");
        bias_host_hold_page = flip_page;
        host_page_busy_drive = 1;
        tick();
        host_page_busy_drive = 0;
      end
      if (cause == 2) begin
        check(flip_abortable(), "flip to device not running when a bank reports a loss");
        loss_pulse = 1;
      end
      if (cause >= 3) begin
        for (int unsigned waited = 0; waited < 5000
             && (presented[Banks].presented || slots[Banks][Lookups-1].busy); waited++) begin
          tick();
        end
        check(!presented[Banks].presented && !slots[Banks][Lookups-1].busy,
              "host check never answered");
        check(flip_abortable(), "flip to device not running when the host checks its page");
        presented[Banks] = '{presented: 1'b1, page: flip_page, index: SnoopIdWidth'(Lookups - 1)};
      end
      wait_command(20000);
      check(aborts_seen == aborts_before + 1, $sformatf("flip to device not aborted, cause %0d",
                                                        cause));
      check(command_flip.abort_kind == kind, $sformatf(
            "flip to device aborted by %s, not by cause %0d", command_flip.abort_kind.name(),
            cause));
      check(!ref_bias(flip_page), "aborted flip changed the table");
    end
    max_lost = lost_lines;

    // snoop-started flips: the host checks device-bias pages, each recorded once and walked
    host_pool.delete();
    for (int unsigned offset = 512; offset < 512 + 256; offset++) begin
      if (ref_bias(DevPage0 + PageAddrWidth'(offset)) && host_pool.size() < 64) begin
        host_pool.push_back(DevPage0 + PageAddrWidth'(offset));
      end
    end
    lookup_pct = 60;
    repeat (2000) tick();
    lookup_pct = 30;
    foreach (host_pool[index]) begin
      page_pool.push_back(host_pool[index]);
    end
    host_pool.delete();
    for (int unsigned offset = 0; offset < 256; offset++) begin
      if (!ref_bias(DevPage0 + PageAddrWidth'(offset))) begin
        host_pool.push_back(DevPage0 + PageAddrWidth'(offset));
      end
    end
    wait_snoop_flips(200000);
    check(snoop_flips_done >= 16, $sformatf("only %0d snoop-started flips", snoop_flips_done));

    // a snoop-started flip while a flip to device waits for grants; its walk needs no grant, so
    // it ends while they are still held
    flip_page = page_with_bias(1'b0, 1100);
    host_pool = host_pool.find(candidate) with (candidate != flip_page);
    withhold_grants = 1;
    start_command(flip_page, 1'b1);
    repeat (300) tick();
    check(command_flip.active, "flip to device finished without grants");
    // every line of the page waits for its grant at once, in its bank's acquisition slots
    acquisitions_held = 0;
    foreach (bank_acquire[bank]) begin
      acquisitions_held += bank_acquire[bank].size();
    end
    check(acquisitions_held == LinesPerPage, $sformatf(
          "%0d of the page's %0d acquisitions wait for grants together", acquisitions_held,
          LinesPerPage));
    saved_hosts = host_pool;
    snoop_page = page_with_bias(1'b1, 1200);
    host_pool = '{snoop_page};
    repeat (400) tick();
    host_pool = saved_hosts;
    check(snoop_flips.exists(snoop_page), "no snoop-started flip while the grants were held");
    wait_snoop_flips(20000);
    check(command_flip.active, "flip to device finished without grants");
    withhold_grants = 0;
    wait_command(20000);

    // the same wait ended by a loss: the banks report every acquisition at once under the
    // abort, so the flip ends without its grants and leaves no report for the next flip
    flip_page = page_with_bias(1'b0, 1300);
    aborts_before = aborts_seen;
    withhold_grants = 1;
    answer_on_abort = 1;
    start_command(flip_page, 1'b1);
    repeat (300) tick();
    check(command_flip.active, "flip to device finished without grants");
    loss_pulse = 1;
    wait_command(AbortDrainLimit);
    check(aborts_seen == aborts_before + 1, "flip to device with its grants held not aborted");
    acquisitions_held = 0;
    foreach (bank_acquire[bank]) begin
      acquisitions_held += bank_acquire[bank].size();
    end
    check(acquisitions_held == 0, $sformatf(
          "%0d acquisitions of the aborted flip still open at its end", acquisitions_held));
    withhold_grants = 0;
    answer_on_abort = 0;

    // a poisoned table line: host bias, not cached; the first lookup walks the page, which is
    // owed host bias after it, and each later lookup reads the line once
    flip_page = DevPage0 + PageAddrWidth'(512 * 3);
    bad_line[table_line(flip_page)] = 1;
    lookup_pct = 0;
    repeat (1500) tick();
    lookup_failed(0, flip_page);
    reads_before = table_reads;
    for (int unsigned round = 0; round < 3; round++) begin
      lookup_failed(0, flip_page);
    end
    check(table_reads - reads_before == 3, $sformatf(
          "poisoned table word cached (%0d reads for 3 lookups)", table_reads - reads_before));
    bad_line.delete();

    // a snoop-started flip's table write while the host's checks keep missing the bias cache;
    // snoop reads do not fill the cache, so every check of these pages reads the table
    begin
      logic [PageAddrWidth-1:0] missing_pages[$];
      saved_hosts = host_pool;
      for (int unsigned offset = 8192; offset < 8192 + 1024; offset++) begin
        if (!ref_bias(DevPage0 + PageAddrWidth'(offset))) begin
          missing_pages.push_back(DevPage0 + PageAddrWidth'(offset));
        end
      end
      snoop_page = page_with_bias(1'b1, 9500);
      banks_quiet = 1;
      read_latency_min = 30;
      host_pool = '{snoop_page};
      lookup_pct = 100;
      for (int unsigned waited = 0; waited < 1000 && !snoop_flips.exists(snoop_page);
           waited++) begin
        tick();
      end
      check(snoop_flips.exists(snoop_page), "no snoop-started flip for the missing-check case");
      host_pool = missing_pages;
      for (int unsigned waited = 0; waited < 6000 && in_snoop_flip(snoop_page)
           && !snoop_flips[snoop_page].table_written; waited++) begin
        tick();
      end
      check(!in_snoop_flip(snoop_page) || snoop_flips[snoop_page].table_written, $sformatf(
            "table write of a snoop-started flip held off by %0d snoop reads",
            snoop_reads - snoop_flips[snoop_page].walk_reads));
      lookup_pct = 0;
      read_latency_min = 8;
      banks_quiet = 0;
      host_pool = saved_hosts;
      wait_snoop_flips(20000);
    end

    // the record of snoop-started pages filled to its last place with checks open: the banks
    // hold the walks and device memory holds the checks' table reads
    begin
      localparam int unsigned OpenChecks = 4;
      logic [PageAddrWidth-1:0] record_pages[$];
      logic [PageAddrWidth-1:0] open_pages[$];
      repeat (500) tick();
      check(int'(bias_host_record_free) == RecordPlaces, $sformatf(
            "%0d places of the record free with no snoop-started flip", bias_host_record_free));
      for (int unsigned offset = 12288; record_pages.size() < RecordPlaces - OpenChecks;
           offset++) begin
        if (ref_bias(DevPage0 + PageAddrWidth'(offset))) begin
          record_pages.push_back(DevPage0 + PageAddrWidth'(offset));
        end
      end
      for (int unsigned offset = 13312; open_pages.size() <= OpenChecks; offset++) begin
        if (!ref_bias(DevPage0 + PageAddrWidth'(offset))) begin
          open_pages.push_back(DevPage0 + PageAddrWidth'(offset));
        end
      end
      op_ready_pct = 0;
      foreach (record_pages[index]) begin
        presented[Banks] = '{presented: 1'b1, page: record_pages[index], index: '0};
        for (int unsigned waited = 0; waited < 500
             && (presented[Banks].presented || slots[Banks][0].busy); waited++) begin
          tick();
        end
      end
      tick();
      check(int'(bias_host_record_free) == OpenChecks, $sformatf(
            "%0d places of the record free, %0d expected", bias_host_record_free, OpenChecks));
      mem_ready_pct = 0;
      for (int unsigned slot = 0; slot < OpenChecks; slot++) begin
        presented[Banks] = '{presented: 1'b1, page: open_pages[slot], index: SnoopIdWidth'(slot)};
        for (int unsigned waited = 0; waited < 50 && presented[Banks].presented; waited++) begin
          tick();
        end
        check(!presented[Banks].presented, "check not taken with a place of the record free");
      end

      // every free place of the record is held by an open check, so the host keeps its next
      // check back until a place is free for it
      repeat (60) begin
        tick();
        check(int'(bias_host_record_free) == OpenChecks && open_host_checks() == OpenChecks,
              $sformatf("%0d places of the record free and %0d checks open, %0d of each held",
                        bias_host_record_free, open_host_checks(), OpenChecks));
      end
      mem_ready_pct = 80;
      for (int unsigned waited = 0; waited < 500
           && open_host_checks() >= int'(bias_host_record_free); waited++) begin
        tick();
      end
      check(open_host_checks() < int'(bias_host_record_free),
            "no place of the record freed for the held check");
      presented[Banks] = '{
          presented: 1'b1,
          page: open_pages[OpenChecks],
          index: SnoopIdWidth'(OpenChecks)
      };
      for (int unsigned waited = 0; waited < 50 && presented[Banks].presented; waited++) begin
        tick();
      end
      check(!presented[Banks].presented, "check not taken once a place was free");
      op_ready_pct = 70;
      wait_snoop_flips(200000);
    end

    // reset in the middle of a flip, then lookups from an empty cache
    lookup_pct = 30;
    flip_page  = page_with_bias(1'b0, 60);
    start_command(flip_page, 1'b1);
    repeat (40) tick();
    do_reset();
    reads_before = table_reads;
    repeat (2000) tick();
    check(table_reads > reads_before, "no table reads after reset");

    // drain
    lookup_pct = 0;
    repeat (3000) tick();
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      for (int unsigned slot = 0; slot < Lookups; slot++) begin
        check(!slots[requester][slot].busy, $sformatf(
              "lookup never answered: requester %0d slot %0d page %h taken at %0d",
              requester,
              slot,
              slots[requester][slot].page,
              slots[requester][slot].accepted
              ));
      end
    end

    check(host_lookups > 0, "no host lookup ran");
    $display("RESULT most table reads started while a host check waited: %0d", max_reads_ahead);
    $display("RESULT most snoop table reads between a snoop-started walk and its table write: %0d",
             most_update_reads);
    $display(
        "bias_tracker: %0d lookups (%0d host), %0d table reads, %0d table updates, %0d flips, %0d snoop-started, %0d aborted, %0d checks",
        lookups_answered, host_lookups, table_reads, table_updates, flips_done, snoop_flips_done,
        aborts_seen, checks);
    finish_test();
  end

endmodule
