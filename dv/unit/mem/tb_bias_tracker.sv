module tb_bias_tracker;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgLarge;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned Lookups = 8;
  localparam logic [AddrWidth-1:0] TableBase = 48'h0000_4000_0000;
  localparam logic [PageAddrWidth-1:0] DevPage0 = 36'h0_0010_0000;
  localparam int unsigned ConflictPages = 131072;
  localparam int unsigned SnoopBound = 400;
  localparam int unsigned HostLookupBound = 276;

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
  logic [Banks-1:0] bias_bank_snoop_valid;
  logic [Banks-1:0] bank_bias_snoop_ready;
  snoop_flush_t [Banks-1:0] bias_bank_snoop;
  logic [Banks-1:0] bank_bias_snoop_done_valid;
  logic [Banks-1:0][SnoopIdWidth-1:0] bank_bias_snoop_done_id;
  logic host_bias_req_valid;
  logic bias_host_req_ready;
  logic [PageAddrWidth-1:0] host_bias_req_page;
  logic bias_host_rsp_valid;
  logic bias_host_rsp_device;
  logic host_bias_flip_valid;
  logic bias_host_flip_ready;
  logic [PageAddrWidth-1:0] host_bias_flip_page;
  logic [LineAddrWidth-1:0] host_bias_flip_line;
  logic [SnoopIdWidth-1:0] host_bias_flip_id;
  logic [63:0] bias_host_flush_done;
  // the walk waits only for the snoops of its page that the host agent reports open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PageAddrWidth-1:0] bias_host_walk_page;
  /* verilator lint_on UNUSEDSIGNAL */
  // snoops answered during a flip are modelled as lost lines, reported by the flip's own checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PageAddrWidth-1:0] bias_host_hold_page;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ctrl_bias_cmd_valid;
  logic bias_ctrl_cmd_ready;
  logic [PageAddrWidth-1:0] ctrl_bias_cmd_page;
  logic ctrl_bias_cmd_to_device;
  logic bias_ctrl_busy;
  logic bias_ctrl_done;
  logic bias_ctrl_event_flip;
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
      .bias_bank_snoop_valid(bias_bank_snoop_valid),
      .bank_bias_snoop_ready(bank_bias_snoop_ready),
      .bias_bank_snoop(bias_bank_snoop),
      .bank_bias_snoop_done_valid(bank_bias_snoop_done_valid),
      .bank_bias_snoop_done_id(bank_bias_snoop_done_id),
      .bank_bias_snoop_written_valid('0),
      .bank_bias_snoop_written_id('0),
      .host_bias_req_valid(host_bias_req_valid),
      .bias_host_req_ready(bias_host_req_ready),
      .host_bias_req_page(host_bias_req_page),
      .bias_host_rsp_valid(bias_host_rsp_valid),
      .bias_host_rsp_device(bias_host_rsp_device),
      .host_bias_flip_valid(host_bias_flip_valid),
      .bias_host_flip_ready(bias_host_flip_ready),
      .host_bias_flip_page(host_bias_flip_page),
      .host_bias_flip_line(host_bias_flip_line),
      .host_bias_flip_id(host_bias_flip_id),
      .bias_host_flush_done(bias_host_flush_done),
      .bias_host_walk_page(bias_host_walk_page),
      .host_bias_walk_busy(1'b0),
      .bias_host_hold_page(bias_host_hold_page),
      .host_bias_page_busy(1'b0),
      .host_bias_snoop_done_valid(1'b0),
      .host_bias_snoop_done_line('0),
      .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
      .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
      .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
      .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
      .bias_ctrl_busy(bias_ctrl_busy),
      .bias_ctrl_done(bias_ctrl_done),
      .bias_ctrl_event_flip(bias_ctrl_event_flip),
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

  // ----- reference table in device memory -----
  logic [DataWidth-1:0] table_mem[logic [LineAddrWidth-1:0]];
  bit bad_line[logic [LineAddrWidth-1:0]];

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

  function automatic bit ref_bias(input logic [PageAddrWidth-1:0] page);
    logic [LineAddrWidth-1:0] line_addr;
    line_addr = table_line(page);
    if (!table_mem.exists(line_addr)) begin
      table_mem[line_addr] = initial_line(line_addr);
    end
    return table_mem[line_addr][table_bit(page)];
  endfunction

  // ----- flips seen by the testbench -----
  typedef struct {
    bit active;
    logic [PageAddrWidth-1:0] page;
    bit to_device;
    bit from_snoop;
    longint start;
    longint snoop_line;
    bit snoop_line_done;
    bit table_written;
    bit [63:0] invalidated;
    bit [63:0] acquired;
    bit [63:0] checked_owned;
    bit completing;
    int unsigned ops;
  } flip_t;

  flip_t command_flip;
  flip_t snoop_flip;
  int unsigned flips_done;
  int unsigned snoop_flips_done;
  int unsigned commands_done;
  int unsigned lost_lines;
  int unsigned max_lost;
  longint snoop_done_cycle;
  bit ops_seen_for_noop;

  function automatic bit in_flip(input flip_t flip, input logic [PageAddrWidth-1:0] page);
    return flip.active && flip.page == page;
  endfunction

  // ----- bank responders: ops complete in order -----
  typedef struct {
    line_op_t op;
    longint   due;
  } bank_op_t;

  bank_op_t bank_queue[Banks][$];

  typedef struct {
    snoop_flush_t line;
    longint due;
  } bank_snoop_t;

  bank_snoop_t snoop_queue[Banks][$];
  bit line_owned[logic [LineAddrWidth-1:0]];
  bit line_device[logic [LineAddrWidth-1:0]];
  longint grant_due[logic [LineAddrWidth-1:0]];
  bit withhold_grants;
  int unsigned op_ready_pct;

  // ----- lookup requesters: banks 0..Banks-1 and the host as Banks -----
  typedef struct {
    bit presented;
    logic [PageAddrWidth-1:0] page;
    logic [MshrIdWidth-1:0] index;
  } presented_t;

  typedef struct {
    bit busy;
    logic [PageAddrWidth-1:0] page;
    longint accepted;
  } lookup_slot_t;

  presented_t presented[Banks + 1];
  lookup_slot_t slots[Banks + 1][Lookups];
  int unsigned lookup_pct;
  int unsigned lookups_answered;
  int unsigned host_lookups;
  int unsigned table_reads;
  longint last_table_write;
  logic [PageAddrWidth-1:0] last_written_page;
  logic [PageAddrWidth-1:0] page_pool[$];

  // ----- table memory responder -----
  typedef struct {
    logic [LineAddrWidth-1:0] line_addr;
    longint due;
  } mem_pending_t;

  mem_pending_t read_pending[$];
  longint write_rsp_due[$];
  int unsigned mem_ready_pct;
  int unsigned table_updates;
  bit clear_command;
  bit clear_snoop_flip;
  logic [SnoopIdWidth-1:0] snoop_flip_id;

  task automatic reset_models();
    foreach (bank_queue[bank]) bank_queue[bank].delete();
    foreach (snoop_queue[bank]) snoop_queue[bank].delete();
    line_owned.delete();
    line_device.delete();
    grant_due.delete();
    read_pending.delete();
    write_rsp_due.delete();
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      presented[requester].presented = 0;
      for (int unsigned slot = 0; slot < Lookups; slot++) begin
        slots[requester][slot].busy = 0;
      end
    end
    command_flip.active = 0;
    snoop_flip.active   = 0;
  endtask

  function automatic bit host_lookup_open();
    for (int unsigned slot = 0; slot < Lookups; slot++) begin
      if (slots[Banks][slot].busy) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [PageAddrWidth-1:0] random_page();
    return page_pool[$urandom_range(page_pool.size()-1)];
  endfunction

  // the host's lookups all go to the page of a flip to device, to meet its completion step
  bit host_on_flip_page;

  // one cycle: drive, settle, check, advance
  task automatic cycle();
    bit flip_done_seen;
    @(negedge clk);
    cycle_count++;
    if (clear_command) begin
      ctrl_bias_cmd_valid = 0;
      clear_command = 0;
    end
    if (clear_snoop_flip) begin
      host_bias_flip_valid = 0;
      clear_snoop_flip = 0;
    end
    if (!rst_n) begin
      return;
    end

    // lookups
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      // the host agent has one lookup open at a time, and its answers carry no index
      if (!presented[requester].presented && $urandom_range(
              99
          ) < lookup_pct && !(requester == Banks && host_lookup_open())) begin
        for (int unsigned slot = 0; slot < Lookups; slot++) begin
          if (!presented[requester].presented && !slots[requester][slot].busy) begin
            presented[requester] = '{
                presented: 1'b1,
                page: (requester == Banks && host_on_flip_page && command_flip.active)
                    ? command_flip.page : random_page(),
                index: MshrIdWidth'(slot)
            };
          end
        end
      end
      if (requester == Banks) begin
        host_bias_req_valid = presented[requester].presented;
        host_bias_req_page  = presented[requester].page;
      end else begin
        bank_bias_req_valid[requester] = presented[requester].presented;
        bank_bias_req[requester].bank  = BankIdWidth'(requester);
        bank_bias_req[requester].index = presented[requester].index;
        bank_bias_req[requester].page  = presented[requester].page;
      end
    end

    // snooped-line slots of the banks, each reported by snoop id
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_bias_snoop_ready[bank] = ($urandom_range(99) < op_ready_pct);
      bank_bias_snoop_done_valid[bank] = 0;
      bank_bias_snoop_done_id[bank] = '0;
      if (snoop_queue[bank].size() > 0 && snoop_queue[bank][0].due <= cycle_count) begin
        snoop_flush_t line;
        line = snoop_queue[bank][0].line;
        snoop_queue[bank].pop_front();
        bank_bias_snoop_done_valid[bank] = 1;
        bank_bias_snoop_done_id[bank] = line.id;
        line_owned[line.line_addr] = 0;
        line_device[line.line_addr] = 0;
        if (in_flip(snoop_flip, line.line_addr[LineAddrWidth-1:6])) begin
          snoop_flip.invalidated[line.line_addr[5:0]] = 1;
          if (int'(line.line_addr[5:0]) == snoop_flip.snoop_line) begin
            snoop_flip.snoop_line_done = 1;
          end
        end
      end
    end

    // bank op responders
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_bias_op_ready[bank] = ($urandom_range(99) < op_ready_pct);
      bank_bias_op_done_valid[bank] = 0;
      bank_bias_op_done_owned[bank] = 0;
      if (bank_queue[bank].size() > 0 && bank_queue[bank][0].due <= cycle_count) begin
        line_op_t op;
        op = bank_queue[bank][0].op;
        bank_queue[bank].pop_front();
        bank_bias_op_done_valid[bank] = 1;
        case (op.op)
          LOP_INVALIDATE: begin
            line_owned[op.line_addr]  = 0;
            line_device[op.line_addr] = 0;
          end
          LOP_ACQUIRE: begin
            // a line already held is reported owned, as the bank does
            bank_bias_op_done_owned[bank] = line_owned.exists(op.line_addr) &&
                line_owned[op.line_addr];
            if (!(line_owned.exists(op.line_addr) && line_owned[op.line_addr])) begin
              grant_due[op.line_addr] = cycle_count + longint'($urandom_range(80, 10));
            end
          end
          LOP_TO_DEVICE: begin
            bank_bias_op_done_owned[bank] = line_owned.exists(op.line_addr) &&
                line_owned[op.line_addr];
            if (bank_bias_op_done_owned[bank]) begin
              line_device[op.line_addr] = 1;
            end
          end
          default: fail("unexpected line operation");
        endcase
        // ops of the flip contexts, counted by line
        begin
          logic [PageAddrWidth-1:0] page;
          int unsigned line;
          page = op.line_addr[LineAddrWidth-1:6];
          line = int'(op.line_addr[5:0]);
          if (in_flip(snoop_flip, page) && op.op == LOP_INVALIDATE) begin
            snoop_flip.invalidated[line] = 1;
          end
          if (in_flip(command_flip, page)) begin
            if (op.op == LOP_INVALIDATE) command_flip.invalidated[line] = 1;
            if (op.op == LOP_ACQUIRE) command_flip.acquired[line] = 1;
            if (op.op == LOP_TO_DEVICE) begin
              command_flip.checked_owned[line] = bank_bias_op_done_owned[bank];
              command_flip.completing = 1;
            end
          end
        end
      end
    end

    // grants arrive, and snoops take owned lines that are not yet in device bias
    foreach (grant_due[line_addr]) begin
      if (!withhold_grants && grant_due[line_addr] <= cycle_count) begin
        line_owned[line_addr] = 1;
        grant_due.delete(line_addr);
      end
    end
    if (command_flip.active && command_flip.to_device && lost_lines < max_lost && $urandom_range(
            4
        ) == 0) begin
      logic [LineAddrWidth-1:0] victim;
      victim = {command_flip.page, 6'($urandom_range(63))};
      if (line_owned.exists(victim) && line_owned[victim] && !line_device[victim]) begin
        line_owned[victim] = 0;
        command_flip.checked_owned[victim[5:0]] = 0;
        lost_lines++;
      end
    end

    // table memory
    mem_bias_rd_ready = ($urandom_range(99) < mem_ready_pct);
    mem_bias_wr_ready = ($urandom_range(99) < mem_ready_pct);
    mem_bias_rd_valid = 0;
    if (read_pending.size() > 0 && read_pending[0].due <= cycle_count) begin
      logic [LineAddrWidth-1:0] line_addr;
      line_addr = read_pending[0].line_addr;
      read_pending.pop_front();
      if (!table_mem.exists(line_addr)) begin
        table_mem[line_addr] = initial_line(line_addr);
      end
      mem_bias_rd_valid  = 1;
      mem_bias_rd.index  = '0;
      mem_bias_rd.data   = table_mem[line_addr];
      mem_bias_rd.poison = bad_line.exists(line_addr);
      mem_bias_rd.error  = 0;
    end
    mem_bias_wr_rsp_valid = 0;
    mem_bias_wr_rsp = '0;
    if (write_rsp_due.size() > 0 && write_rsp_due[0] <= cycle_count) begin
      void'(write_rsp_due.pop_front());
      mem_bias_wr_rsp_valid = 1;
    end
    #1;

    // lookup handshakes and answers
    for (int unsigned requester = 0; requester <= Banks; requester++) begin
      bit taken;
      taken = (requester == Banks) ? bias_host_req_ready : bias_bank_req_ready[requester];
      if (taken) begin
        logic [PageAddrWidth-1:0] page;
        page = presented[requester].page;
        check(presented[requester].presented, "lookup taken while none presented");
        // lookups of a page flipping to device bias go on as host bias, except while the
        // completion step moves its lines to device states, which this bench does not time
        // a bank lookup is compared with the pages under snoop-started flips one cycle ahead, and
        // the host's lookup of a page flipping to host bias is answered device bias after the probe
        check(!(in_flip(command_flip, page) && command_flip.start < cycle_count
                && !command_flip.to_device && requester != Banks)
              && !(in_flip(snoop_flip, page) && snoop_flip.start + 1 < cycle_count), $sformatf(
              "lookup of page %h taken while it flips", page));
        slots[requester][presented[requester].index] = '{
            busy: 1'b1,
            page: page,
            accepted: cycle_count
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
      if (valid) begin
        if (requester == Banks) begin
          slot = Lookups;
          for (int unsigned index = 0; index < Lookups; index++) begin
            if (slot == Lookups && slots[requester][index].busy) begin
              slot = index;
            end
          end
        end else begin
          slot = int'(bias_bank_rsp[requester].index);
        end
        check(slot < Lookups && slots[requester][slot].busy, $sformatf(
              "answer to requester %0d slot %0d that waits for none", requester, slot));
        if (slot < Lookups && slots[requester][slot].busy) begin
          logic [PageAddrWidth-1:0] page;
          bit expected;
          page = slots[requester][slot].page;
          check(!(in_flip(command_flip, page) && cycle_count > command_flip.start + 1
                  && !command_flip.to_device && requester != Banks)
                && !(in_flip(snoop_flip, page) && cycle_count > snoop_flip.start + 2), $sformatf(
                "lookup of page %h answered while the page flips (taken %0d, flips from %0d and %0d, requester %0d)",
                page,
                slots[requester][slot].accepted,
                command_flip.start,
                snoop_flip.start,
                requester
                ));
          expected = bad_line.exists(table_line(page)) ? 1'b0 : ref_bias(page);
          // a table write between acceptance and answer leaves either value, and a snoop lookup
          // during the completion of a flip to device may already see device bias
          if (!(last_written_page == page && last_table_write >= slots[requester][slot].accepted)
              && !(requester == Banks && device && in_flip(command_flip, page)
                   && command_flip.to_device && command_flip.completing)) begin
            check(device == expected, $sformatf(
                  "lookup of page %h answered %0b, table holds %0b", page, device, expected));
          end
          // the snoop bound allows a snooped page's lookup 276 cycles, miss included
          if (requester == Banks && in_flip(command_flip, page) && !command_flip.to_device) begin
            check(device, $sformatf("host lookup of page %h flipping to host answered host bias",
                                    page));
          end
          if (requester == Banks) begin
            check(cycle_count - slots[requester][slot].accepted <= HostLookupBound, $sformatf(
                  "host lookup answered after %0d cycles",
                  cycle_count - slots[requester][slot].accepted
                  ));
            host_lookups++;
          end
          slots[requester][slot].busy = 0;
          lookups_answered++;
        end
      end
    end

    // ops presented to the banks
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bias_bank_op_valid[bank] && bank_bias_op_ready[bank]) begin
        logic [PageAddrWidth-1:0] page;
        page = bias_bank_op[bank].line_addr[LineAddrWidth-1:6];
        check(int'(bank_of(bias_bank_op[bank].line_addr, BankBits)) == int'(bank),
              "line operation sent to the wrong bank");
        check(in_flip(command_flip, page) || in_flip(snoop_flip, page), $sformatf(
              "line operation for page %h, not flipping (command %0b %h)",
              page,
              command_flip.active,
              command_flip.page
              ));
        if (in_flip(snoop_flip, page)) begin
          check(bias_bank_op[bank].op == LOP_INVALIDATE, "snoop flip sends other than invalidate");
        end
        if (in_flip(command_flip, page)) begin
          command_flip.ops++;
          if (command_flip.to_device) begin
            check(bias_bank_op[bank].op != LOP_INVALIDATE, "invalidate in a flip to device");
            if (bias_bank_op[bank].op == LOP_TO_DEVICE) begin
              check(command_flip.acquired == '1, "to-device step before every line was acquired");
            end
          end else begin
            check(bias_bank_op[bank].op == LOP_INVALIDATE, "acquire in a flip to host");
          end
        end
        bank_queue[bank].push_back('{op: bias_bank_op[bank],
                                   due: cycle_count + longint'($urandom_range(20, 2))});
      end
    end

    // snooped lines go to their banks ahead of the page walk
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bias_bank_snoop_valid[bank] && bank_bias_snoop_ready[bank]) begin
        snoop_flush_t line;
        line = bias_bank_snoop[bank];
        check(int'(bank_of(line.line_addr, BankBits)) == int'(bank), "snooped line sent to the wrong bank");
        check(in_flip(snoop_flip, line.line_addr[LineAddrWidth-1:6])
              && int'(line.line_addr[5:0]) == snoop_flip.snoop_line && line.id == snoop_flip_id,
              "snooped line other than the snoop's own");
        check(snoop_flip.invalidated == '0, "page walk ahead of the snooped line");
        snoop_queue[bank].push_back('{line: line, due: cycle_count + longint'($urandom_range(20, 2))});
      end
    end

    // table memory transfers
    if (bias_mem_rd_valid && mem_bias_rd_ready) begin
      read_pending.push_back('{line_addr: bias_mem_rd.line_addr,
                             due: cycle_count + longint'($urandom_range(40, 8))});
      table_reads++;
    end
    if (bias_mem_wr_valid && mem_bias_wr_ready) begin
      logic [LineAddrWidth-1:0] line_addr;
      logic [DataWidth-1:0] old_line;
      logic [DataWidth-1:0] changed;
      flip_t flip;
      line_addr = bias_mem_wr.line_addr;
      old_line = table_mem.exists(line_addr) ? table_mem[line_addr] : initial_line(line_addr);
      changed = old_line ^ bias_mem_wr.data;
      flip = (snoop_flip.active && table_line(snoop_flip.page) == line_addr &&
              !snoop_flip.table_written && snoop_flip.invalidated == '1) ? snoop_flip :
          command_flip;
      check(flip.active && table_line(flip.page) == line_addr, "table write outside a flip");
      check(changed == (DataWidth'(1) << table_bit(flip.page)) && bias_mem_wr.data[table_bit(
            flip.page)] == flip.to_device, "table write changes other than the flipped page's bit");
      if (flip.to_device) begin
        check(flip.checked_owned == '1, "flip to device written before every line was owned");
      end else begin
        check(flip.invalidated == '1, "flip to host written before every line was flushed");
      end
      table_mem[line_addr] = bias_mem_wr.data;
      last_table_write = cycle_count;
      last_written_page = flip.page;
      table_updates++;
      if (flip.from_snoop) snoop_flip.table_written = 1;
      else command_flip.table_written = 1;
      write_rsp_due.push_back(cycle_count + longint'($urandom_range(40, 8)));
    end

    // completions
    flip_done_seen = 0;
    if (bias_host_flush_done != '0) begin
      check(bias_host_flush_done == (64'(1) << snoop_flip_id), "flush reported for another snoop");
      check(snoop_flip.active && snoop_flip.snoop_line_done,
            "snoop flip reported before its line was flushed");
      check(cycle_count - snoop_flip.start <= SnoopBound, $sformatf(
            "snooped line flushed %0d cycles after the snoop", cycle_count - snoop_flip.start));
      snoop_done_cycle = cycle_count;
    end
    if (bias_ctrl_done) begin
      check(command_flip.active, "command done without a command");
      check(command_flip.table_written || command_flip.ops == 0,
            "command done before the table write");
      command_flip.active = 0;
      commands_done++;
    end
    if (bias_ctrl_event_flip) begin
      flips_done++;
      if (snoop_flip.active && snoop_flip.table_written && !bias_ctrl_done) begin
        check(snoop_flip.invalidated == '1, "snoop flip ended with lines not flushed");
        snoop_flip.active = 0;
        snoop_flips_done++;
      end
    end

    // new commands and snoop flips
    if (ctrl_bias_cmd_valid && bias_ctrl_cmd_ready) begin
      command_flip = '{
          active: 1'b1,
          page: ctrl_bias_cmd_page,
          to_device: ctrl_bias_cmd_to_device,
          from_snoop: 1'b0,
          start: cycle_count,
          snoop_line: 0,
          default: '0
      };
      clear_command = 1;
    end
    if (host_bias_flip_valid && bias_host_flip_ready) begin
      if (!snoop_flip.active) begin
        snoop_flip = '{
            active: 1'b1,
            page: host_bias_flip_page,
            to_device: 1'b0,
            from_snoop: 1'b1,
            start: cycle_count,
            snoop_line: longint'(host_bias_flip_line[5:0]),
            default: '0
        };
      end
      clear_snoop_flip = 1;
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
    host_bias_flip_valid = 0;
    ctrl_bias_cmd_valid = 0;
    mem_bias_rd_valid = 0;
    mem_bias_wr_rsp_valid = 0;
    bank_bias_op_done_valid = '0;
    reset_models();
    repeat (3) begin
      @(negedge clk);
      #2;
      check(
          bias_bank_req_ready == '0 && !bias_host_req_ready && !bias_ctrl_cmd_ready
            && !bias_host_flip_ready && bias_bank_op_valid == '0 && !bias_mem_rd_valid
            && !bias_mem_wr_valid,
          "tracker active in reset");
    end
    @(posedge clk);
    #2 rst_n = 1;
  endtask

  initial begin
    logic [PageAddrWidth-1:0] flip_page;
    logic [PageAddrWidth-1:0] snoop_page;
    int unsigned reads_before;
    int unsigned waited;

    errors = 0;
    checks = 0;
    cycle_count = 0;
    lookups_answered = 0;
    host_lookups = 0;
    table_reads = 0;
    table_updates = 0;
    flips_done = 0;
    snoop_flips_done = 0;
    commands_done = 0;
    lost_lines = 0;
    max_lost = 0;
    last_table_write = -1;
    last_written_page = '0;
    withhold_grants = 0;
    clear_command = 0;
    clear_snoop_flip = 0;
    op_ready_pct = 70;
    mem_ready_pct = 80;
    lookup_pct = 30;
    host_bias_flip_line = '0;
    host_bias_flip_page = '0;
    host_bias_flip_id = '0;
    snoop_flip_id = '0;
    ctrl_bias_cmd_page = '0;
    ctrl_bias_cmd_to_device = 0;
    for (int unsigned offset = 0; offset < 256; offset++) begin
      page_pool.push_back(DevPage0 + PageAddrWidth'(offset));
    end
    for (int unsigned offset = 0; offset < 16; offset++) begin
      page_pool.push_back(DevPage0 + PageAddrWidth'(ConflictPages + offset));
    end
    do_reset();

    // lookups fill the cache, then mostly hit
    repeat (3000) tick();
    $display("lookups answered in the first 3000 cycles: %0d", lookups_answered);
    check(lookups_answered > 500, "too few lookups answered");
    check(table_reads < lookups_answered / 4, $sformatf(
          "%0d table reads for %0d lookups, the cache does not hold words",
          table_reads,
          lookups_answered
          ));

    // lookup rate with every bank asking in every cycle for pages of cached
    // words; a device memory read needs one lookup per line, so 0.90 read beats
    // per cycle per manager need 0.90 lookups per cycle per copy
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
      $display("RESULT bias lookups per cycle per copy, cached words: %0.3f (0.90 needed)", rate);
      check(rate >= 0.90, "bias lookups below 0.90 per cycle per copy");
      page_pool  = saved_pool;
      lookup_pct = 30;
    end

    // every bank asks in every cycle for pages of two words not yet cached; the
    // lookups queued behind a word's fetch are answered from it, so each word is
    // read once for the banks and at most once more for the host's own slot
    begin
      logic [PageAddrWidth-1:0] saved_pool[$];
      int unsigned cold_reads_before;
      saved_pool = page_pool;
      page_pool.delete();
      for (int unsigned offset = 1024; offset < 1088; offset++) begin
        page_pool.push_back(DevPage0 + PageAddrWidth'(offset));
        page_pool.push_back(DevPage0 + PageAddrWidth'(offset + 128));
      end
      lookup_pct = 100;
      cold_reads_before = table_reads;
      repeat (1500) tick();
      $display("table reads for two new words under full lookup load: %0d",
               table_reads - cold_reads_before);
      check(table_reads - cold_reads_before <= 4, $sformatf(
            "%0d table reads for two words, queued misses read their word again",
            table_reads - cold_reads_before));
      page_pool  = saved_pool;
      lookup_pct = 30;
    end

    // device to host under lookups, the flipping page among them
    flip_page = page_with_bias(1'b1, 3);
    page_pool.push_back(flip_page);
    page_pool.push_back(flip_page);
    start_command(flip_page, 1'b0);
    wait_command(5000);
    check(!ref_bias(flip_page), "device to host flip left the table bit set");

    // host to device with lines lost to snoops during the flip
    flip_page = page_with_bias(1'b0, 7);
    page_pool.push_back(flip_page);
    max_lost = lost_lines + 6;
    host_on_flip_page = 1;
    start_command(flip_page, 1'b1);
    wait_command(20000);
    host_on_flip_page = 0;
    check(ref_bias(flip_page), "host to device flip left the table bit clear");
    check(lost_lines > 0, "no line was lost during the flip to device");
    max_lost = lost_lines;

    // a flip to the bias the page already has
    start_command(flip_page, 1'b1);
    wait_command(2000);
    check(command_flip.ops == 0, "flip to the current bias walked the page");

    // snoop flip while a host to device flip waits for grants
    flip_page  = page_with_bias(1'b0, 20);
    snoop_page = page_with_bias(1'b1, 40);
    page_pool.push_back(snoop_page);
    withhold_grants = 1;
    start_command(flip_page, 1'b1);
    repeat (300) tick();
    check(command_flip.active, "flip to device finished without grants");
    host_bias_flip_valid = 1;
    host_bias_flip_page = snoop_page;
    host_bias_flip_line = {snoop_page, 6'd37};
    host_bias_flip_id = SnoopIdWidth'(21);
    snoop_flip_id = SnoopIdWidth'(21);
    snoop_done_cycle = -1;
    waited = 0;
    while ((snoop_flip.active || host_bias_flip_valid) && waited < 3000) begin
      tick();
      waited++;
    end
    check(snoop_done_cycle >= 0, "snoop flip never reported its line");
    check(!snoop_flip.active && !ref_bias(snoop_page), "snoop flip did not complete");
    withhold_grants = 0;
    wait_command(20000);
    check(ref_bias(flip_page), "flip to device after the snoop flip did not complete");

    // a poisoned table line: host bias, not cached
    flip_page = DevPage0 + PageAddrWidth'(512 * 3);
    bad_line[table_line(flip_page)] = 1;
    lookup_pct = 0;
    repeat (1500) tick();
    reads_before = table_reads;
    for (int unsigned round = 0; round < 3; round++) begin
      presented[0] = '{presented: 1'b1, page: flip_page, index: '0};
      repeat (120) tick();
    end
    check(table_reads - reads_before == 3, $sformatf(
          "poisoned table word cached (%0d reads for 3 lookups)", table_reads - reads_before));
    bad_line.delete();

    // reset in the middle of a flip, then lookups from an empty cache
    lookup_pct = 30;
    flip_page  = page_with_bias(1'b1, 60);
    start_command(flip_page, 1'b0);
    repeat (40) tick();
    do_reset();
    reads_before = table_reads;
    repeat (2000) tick();
    check(table_reads > reads_before, "no table reads after reset");

    // drain; bank misses wait for one table read each, in turn
    lookup_pct = 0;
    repeat (1500) tick();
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
    $display("bias_tracker: %0d host lookups", host_lookups);
    $display(
        "bias_tracker: %0d lookups, %0d table reads, %0d table updates, %0d flips, %0d lost lines, %0d checks",
        lookups_answered, table_reads, table_updates, flips_done, lost_lines, checks);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
