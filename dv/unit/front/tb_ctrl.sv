// helpers take whole records and wide values
/* verilator lint_off UNUSEDSIGNAL */
module tb_ctrl;
  import ntw_pkg::*;

  localparam cfg_t Cfg = CfgLarge;
  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned Managers = Cfg.num_axi;
  localparam int unsigned LogDepth = 16;

  logic clk;
  logic rst_n;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [Banks-1:0] bank_ctrl_sweep_done;
  logic ctrl_port_enable;
  logic [LineAddrWidth-1:0] ctrl_devmem_base;
  logic [LineAddrWidth-1:0] ctrl_devmem_limit;
  logic [AddrWidth-1:0] ctrl_bias_table_base;
  logic [Banks-1:0] ctrl_bank_range_valid;
  logic [Banks-1:0] bank_ctrl_range_ready;
  range_op_t ctrl_bank_range;
  logic [Banks-1:0] bank_ctrl_range_done;
  logic ctrl_bias_cmd_valid;
  logic bias_ctrl_cmd_ready;
  logic [PageAddrWidth-1:0] ctrl_bias_cmd_page;
  logic ctrl_bias_cmd_to_device;
  logic bias_ctrl_busy;
  logic bias_ctrl_done;
  logic bias_ctrl_event_flip;
  logic bias_ctrl_aborted;
  logic bias_ctrl_event_flip_abort;
  logic [Ports-1:0] router_ctrl_read;
  logic [Ports-1:0] router_ctrl_write;
  logic [Ports-1:0] router_ctrl_atomic;
  logic [Ports-1:0][3:0] router_ctrl_group_size;
  bank_events_t [Banks-1:0] bank_ctrl_events;
  logic [Banks-1:0] bank_ctrl_err_valid;
  err_rec_t [Banks-1:0] bank_ctrl_err;
  logic [Banks-1:0] bank_ctrl_tag_err_valid;
  err_rec_t [Banks-1:0] bank_ctrl_tag_err;
  logic host_ctrl_err_valid;
  err_rec_t host_ctrl_err;
  logic host_ctrl_event_message;
  logic host_ctrl_event_snoop;
  logic [Managers-1:0] mem_ctrl_err_valid;
  err_rec_t [Managers-1:0] mem_ctrl_err;

  ntw_ctrl #(
    .Cfg(Cfg)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq),
    .bank_ctrl_sweep_done(bank_ctrl_sweep_done),
    .ctrl_port_enable(ctrl_port_enable),
    .ctrl_devmem_base(ctrl_devmem_base),
    .ctrl_devmem_limit(ctrl_devmem_limit),
    .ctrl_bias_table_base(ctrl_bias_table_base),
    .ctrl_bank_range_valid(ctrl_bank_range_valid),
    .bank_ctrl_range_ready(bank_ctrl_range_ready),
    .ctrl_bank_range(ctrl_bank_range),
    .bank_ctrl_range_done(bank_ctrl_range_done),
    .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
    .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
    .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
    .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
    .bias_ctrl_busy(bias_ctrl_busy),
    .bias_ctrl_done(bias_ctrl_done),
    .bias_ctrl_event_flip(bias_ctrl_event_flip),
    .bias_ctrl_aborted(bias_ctrl_aborted),
    .bias_ctrl_event_flip_abort(bias_ctrl_event_flip_abort),
    .router_ctrl_read(router_ctrl_read),
    .router_ctrl_write(router_ctrl_write),
    .router_ctrl_atomic(router_ctrl_atomic),
    .router_ctrl_group_size(router_ctrl_group_size),
    .bank_ctrl_events(bank_ctrl_events),
    .bank_ctrl_err_valid(bank_ctrl_err_valid),
    .bank_ctrl_err(bank_ctrl_err),
    .bank_ctrl_tag_err_valid(bank_ctrl_tag_err_valid),
    .bank_ctrl_tag_err(bank_ctrl_tag_err),
    .host_ctrl_err_valid(host_ctrl_err_valid),
    .host_ctrl_err(host_ctrl_err),
    .host_ctrl_event_message(host_ctrl_event_message),
    .host_ctrl_event_snoop(host_ctrl_event_snoop),
    .mem_ctrl_err_valid(mem_ctrl_err_valid),
    .mem_ctrl_err(mem_ctrl_err)
  );

  int unsigned checks;
  int unsigned errors;
  logic [31:0] read_data;
  logic read_error;

  always #1 clk = !clk;

  function automatic void check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR %s at %0t", what, $time);
    end
  endfunction

  // register map as written in the interface specification
  typedef struct {
    logic [11:0] offset;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$];
  logic [11:0] mapped[$];

  function automatic void build_map();
    rw_regs = '{
        '{12'h010, 32'hFFFF_F000}, '{12'h014, 32'h0000_FFFF}, '{12'h018, 32'hFFFF_F000},
        '{12'h01C, 32'h0000_FFFF}, '{12'h020, 32'hFFFF_FFC0}, '{12'h024, 32'h0000_FFFF},
        '{12'h030, 32'hFFFF_FFC0}, '{12'h034, 32'h0000_FFFF}, '{12'h038, 32'hFFFF_FFC0},
        '{12'h03C, 32'h0000_FFFF}, '{12'h050, 32'hFFFF_F000}, '{12'h054, 32'h0000_FFFF},
        '{12'h064, 32'h0000_0007}};
    mapped = '{12'h000, 12'h004, 12'h040, 12'h044, 12'h058, 12'h05C, 12'h060, 12'h080,
               12'h084, 12'h088, 12'h08C, 12'h0F0};
    foreach (rw_regs[index]) mapped.push_back(rw_regs[index].offset);
    for (int counter = 0; counter < 11; counter++) begin
      mapped.push_back(12'(12'h100 + 8 * counter));
      mapped.push_back(12'(12'h104 + 8 * counter));
    end
    for (int counter = 0; counter < 8; counter++) begin
      mapped.push_back(12'(12'h180 + 8 * counter));
      mapped.push_back(12'(12'h184 + 8 * counter));
    end
    for (int counter = 0; counter < 5; counter++) begin
      mapped.push_back(12'(12'h1C0 + 8 * counter));
      mapped.push_back(12'(12'h1C4 + 8 * counter));
    end
  endfunction

  function automatic logic is_mapped(input logic [11:0] offset);
    foreach (mapped[index]) if (mapped[index] == offset) return 1'b1;
    return 1'b0;
  endfunction

  // apb transfers, setup then access
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe);
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = strobe;
    @(posedge clk);
    #0.1;
    apb_penable = 1;
    #0.5;
    check(apb_pready, "pready in the access phase");
    read_data = apb_prdata;
    read_error = apb_pslverr;
    @(posedge clk);
    #0.1;
    apb_psel = 0;
    apb_penable = 0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error = 0);
    apb_transfer(1, addr, data, 4'hF);
    check(read_error == expect_error, $sformatf("write error flag at %03h", addr));
  endtask

  task automatic apb_read_check(input logic [11:0] addr, input logic [31:0] expected,
                                input logic [31:0] mask = '1);
    apb_transfer(0, addr, 32'h0, 4'h0);
    check(!read_error, $sformatf("read error at %03h", addr));
    check((read_data & mask) == (expected & mask),
          $sformatf("read %03h got %08h expected %08h", addr, read_data, expected));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask

  task automatic apply_reset();
    rst_n = 0;
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    bank_ctrl_sweep_done = '0;
    bank_ctrl_range_ready = '0;
    bank_ctrl_range_done = '0;
    bias_ctrl_cmd_ready = 0;
    bias_ctrl_busy = 0;
    bias_ctrl_done = 0;
    bias_ctrl_event_flip = 0;
    bias_ctrl_aborted = 0;
    bias_ctrl_event_flip_abort = 0;
    router_ctrl_read = '0;
    router_ctrl_write = '0;
    router_ctrl_atomic = '0;
    router_ctrl_group_size = '0;
    bank_ctrl_events = '0;
    bank_ctrl_err_valid = '0;
    bank_ctrl_err = '0;
    bank_ctrl_tag_err_valid = '0;
    bank_ctrl_tag_err = '0;
    host_ctrl_err_valid = 0;
    host_ctrl_err = '0;
    host_ctrl_event_message = 0;
    host_ctrl_event_snoop = 0;
    mem_ctrl_err_valid = '0;
    mem_ctrl_err = '0;
    idle(3);
    check(!apb_pready && !apb_pslverr && !irq && !ctrl_port_enable && ctrl_bank_range_valid == '0 &&
          !ctrl_bias_cmd_valid, "outputs low in reset");
    rst_n = 1;
  endtask

  // identification, reset values and read-write fields
  task automatic run_registers();
    apb_read_check(12'h000, 32'h4E54_5701);
    apb_read_check(12'h004, 32'h1810_1008);
    foreach (rw_regs[index]) apb_read_check(rw_regs[index].offset, 32'h0);
    for (int round = 0; round < 4; round++) begin
      logic [31:0] values[$];
      foreach (rw_regs[index]) begin
        values.push_back($urandom);
        apb_write(rw_regs[index].offset, values[index]);
      end
      foreach (rw_regs[index]) begin
        apb_read_check(rw_regs[index].offset, values[index] & rw_regs[index].mask);
      end
    end

    // window outputs follow the registers
    apb_write(12'h010, 32'h1234_5000);
    apb_write(12'h014, 32'h0000_00AB);
    apb_write(12'h018, 32'h0020_0000);
    apb_write(12'h01C, 32'h0000_0000);
    apb_write(12'h020, 32'h8765_4340);
    apb_write(12'h024, 32'h0000_0012);
    idle(2);
    check(ctrl_devmem_base == 42'({48'h00AB_1234_5000} >> 6), "devmem base output");
    check(ctrl_devmem_limit == 42'({48'h00AB_1254_5000} >> 6), "devmem limit output");
    check(ctrl_bias_table_base == 48'h0012_8765_4340, "bias table base output");
  endtask

  // refused transfers: unmapped, unaligned, bad strobe, read only
  task automatic run_errors();
    logic [31:0] previous;
    for (int trial = 0; trial < 300; trial++) begin
      logic [11:0] addr;
      addr = 12'($urandom);
      if (addr[1:0] == 0 && is_mapped(addr)) continue;
      apb_transfer(1'($urandom), addr, $urandom, 4'hF);
      check(read_error, $sformatf("pslverr for offset %03h", addr));
    end
    for (int offset = 0; offset < 12'h200; offset += 4) begin
      apb_transfer(0, 12'(offset), 32'h0, 4'h0);
      check(read_error == !is_mapped(12'(offset)), $sformatf("read decode of %03h", offset));
    end

    // registers unchanged by refused writes
    apb_write(12'h010, 32'hAAAA_A000);
    apb_transfer(1, 12'h010, 32'h5555_5000, 4'h7);
    check(read_error, "pslverr for a partial strobe");
    apb_transfer(1, 12'h012, 32'h5555_5000, 4'hF);
    check(read_error, "pslverr for an unaligned write");
    apb_read_check(12'h010, 32'hAAAA_A000);
    foreach (mapped[index]) begin
      logic [11:0] offset;
      offset = mapped[index];
      if (offset inside {12'h000, 12'h004, 12'h044, 12'h05C, 12'h084, 12'h088} ||
          (offset >= 12'h100)) begin
        apb_transfer(0, offset, 32'h0, 4'h0);
        previous = read_data;
        apb_write(offset, 32'hFFFF_FFFF, 1);
        apb_read_check(offset, previous);
      end
    end
    apb_read_check(12'h000, 32'h4E54_5701);
  endtask

  // error log: several records a cycle, overflow and the interrupt
  err_rec_t log_model[$];
  logic overflow_model;
  int unsigned cycle_sizes[$];
  err_rec_t cycle_sets[$][$];

  function automatic err_rec_t random_record();
    err_rec_t record;
    record.kind = err_type_e'($urandom_range(7));
    record.bank = 4'($urandom);
    record.set = 8'($urandom);
    record.way = 4'($urandom);
    record.word = 3'($urandom);
    record.syndrome = 8'($urandom);
    return record;
  endfunction

  task automatic inject_records(input int unsigned sources_per_cycle, input int cycles);
    repeat (cycles) begin
      err_rec_t this_cycle[$];
      int unsigned free;
      bank_ctrl_err_valid = '0;
      host_ctrl_err_valid = 0;
      mem_ctrl_err_valid = '0;
      for (int source = 0; source < Banks + 1 + Managers; source++) begin
        err_rec_t record;
        if ($urandom_range(Banks + Managers) >= sources_per_cycle) continue;
        record = random_record();
        this_cycle.push_back(record);
        if (source < Banks) begin
          bank_ctrl_err_valid[source] = 1;
          bank_ctrl_err[source] = record;
        end else if (source == Banks) begin
          host_ctrl_err_valid = 1;
          host_ctrl_err = record;
        end else begin
          mem_ctrl_err_valid[source-Banks-1] = 1;
          mem_ctrl_err[source-Banks-1] = record;
        end
      end
      // records of one cycle enter in a free order; keep a set per cycle
      free = LogDepth - log_model.size();
      if (this_cycle.size() > free) overflow_model = 1;
      foreach (this_cycle[index]) begin
        if (index < free) log_model.push_back(this_cycle[index]);
      end
      cycle_sizes.push_back(this_cycle.size() > free ? free : this_cycle.size());
      cycle_sets.push_back(this_cycle);
      @(posedge clk);
      #0.1;
    end
    bank_ctrl_err_valid = '0;
    host_ctrl_err_valid = 0;
    mem_ctrl_err_valid = '0;
    idle(3);
  endtask

  function automatic logic [31:0] record_word0(input err_rec_t record);
    return {1'b1, 7'd0, record.set, 1'b0, record.word, record.way, record.bank, 1'b0, record.kind};
  endfunction

  // pops the log and checks each record against the records sent in its cycle
  task automatic drain_log(input int unsigned expected_count);
    int unsigned popped;
    popped = 0;
    apb_read_check(12'h080, {23'd0, overflow_model, 3'd0, 5'(expected_count)});
    while (cycle_sizes.size() != 0) begin
      int unsigned take;
      err_rec_t pool[$];
      take = cycle_sizes.pop_front();
      pool = cycle_sets.pop_front();
      repeat (take) begin
        int match;
        logic [31:0] word1;
        apb_transfer(0, 12'h088, 32'h0, 4'h0);
        word1 = read_data;
        apb_transfer(0, 12'h084, 32'h0, 4'h0);
        match = -1;
        foreach (pool[index]) begin
          if (match < 0 && record_word0(pool[index]) == read_data &&
              {24'd0, pool[index].syndrome} == word1) begin
            match = index;
          end
        end
        check(match >= 0, $sformatf("log record %08h not sent in its cycle", read_data));
        if (match >= 0) pool.delete(match);
        apb_write(12'h08C, 32'h1);
        popped++;
      end
    end
    check(popped == expected_count, "records popped");
    apb_read_check(12'h084, 32'h0);
    apb_read_check(12'h088, 32'h0);
    log_model.delete();
  endtask

  task automatic run_log();
    overflow_model = 0;
    apb_write(12'h064, 32'h1);
    idle(2);
    check(!irq, "irq low with an empty log");
    inject_records(3, 3);
    check(irq, "irq with records held");
    drain_log(log_model.size());
    apb_read_check(12'h080, 32'h0);
    idle(2);
    check(!irq, "irq low after the log drains");

    // overflow: more records than slots, several in one cycle
    inject_records(8, 4);
    check(overflow_model, "overflow reached");
    apb_read_check(12'h080, {23'd0, 1'b1, 3'd0, 5'd16});
    apb_read_check(12'h060, 32'h1, 32'h1);
    drain_log(LogDepth);
    idle(2);
    check(irq, "irq held by the overflow flag");
    apb_write(12'h080, 32'h100);
    apb_read_check(12'h080, 32'h0);
    idle(2);
    check(!irq, "irq low after the overflow clears");
    apb_write(12'h08C, 32'h1);
    apb_read_check(12'h080, 32'h0);
    apb_write(12'h064, 32'h0);
  endtask

  // counters against event totals kept here
  longint unsigned counter_model[24];

  function automatic int unsigned chain_bin(input int unsigned length);
    if (length >= 16) return 4;
    if (length >= 8) return 3;
    if (length >= 4) return 2;
    if (length >= 2) return 1;
    return 0;
  endfunction

  task automatic run_counters();
    apb_write(12'h0F0, 32'h1);
    idle(3);
    foreach (counter_model[index]) counter_model[index] = 0;
    for (int cycle = 0; cycle < 3000; cycle++) begin
      router_ctrl_read = Ports'($urandom);
      router_ctrl_write = Ports'($urandom) & ~router_ctrl_read;
      router_ctrl_atomic = Ports'($urandom) & ~router_ctrl_read & ~router_ctrl_write;
      for (int port = 0; port < Ports; port++) begin
        router_ctrl_group_size[port] = router_ctrl_atomic[port] ? 4'($urandom_range(8)) : 4'd0;
        counter_model[0] += router_ctrl_read[port];
        counter_model[1] += router_ctrl_write[port];
        counter_model[2] += router_ctrl_atomic[port];
        if (router_ctrl_group_size[port] != 0) counter_model[9+router_ctrl_group_size[port]]++;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        bank_ctrl_events[bank] = bank_events_t'({$urandom, $urandom});
        counter_model[3] += bank_ctrl_events[bank].hit;
        counter_model[4] += bank_ctrl_events[bank].miss;
        counter_model[8] += bank_ctrl_events[bank].ecc_ce;
        counter_model[9] += bank_ctrl_events[bank].ecc_ue;
        counter_model[8] += bank_ctrl_events[bank].tag_ce;
        counter_model[9] += bank_ctrl_events[bank].tag_ue;
        if (bank_ctrl_events[bank].chain_valid && bank_ctrl_events[bank].chain_length != 0) begin
          counter_model[18+chain_bin(32'(bank_ctrl_events[bank].chain_length))]++;
        end
      end
      host_ctrl_event_message = 1'($urandom);
      host_ctrl_event_snoop = 1'($urandom);
      bias_ctrl_event_flip = 1'($urandom);
      bias_ctrl_event_flip_abort = 1'($urandom);
      counter_model[5] += host_ctrl_event_message;
      counter_model[6] += host_ctrl_event_snoop;
      counter_model[7] += bias_ctrl_event_flip;
      counter_model[23] += bias_ctrl_event_flip_abort;
      @(posedge clk);
      #0.1;
    end
    router_ctrl_read = '0;
    router_ctrl_write = '0;
    router_ctrl_atomic = '0;
    router_ctrl_group_size = '0;
    bank_ctrl_events = '0;
    host_ctrl_event_message = 0;
    host_ctrl_event_snoop = 0;
    bias_ctrl_event_flip = 0;
    bias_ctrl_event_flip_abort = 0;
    idle(4);
    for (int counter = 0; counter < 23; counter++) begin
      logic [11:0] offset;
      if (counter < 10) offset = 12'(12'h100 + 8 * counter);
      else if (counter < 18) offset = 12'(12'h180 + 8 * (counter - 10));
      else offset = 12'(12'h1C0 + 8 * (counter - 18));
      apb_read_check(offset, counter_model[counter][31:0]);
      apb_read_check(offset + 12'h4, counter_model[counter][63:32]);
    end
    apb_read_check(12'h150, counter_model[23][31:0]);
    apb_read_check(12'h154, counter_model[23][63:32]);

    // a high half read returns the last capture
    apb_read_check(12'h100, counter_model[0][31:0]);
    apb_read_check(12'h1E4, counter_model[0][63:32]);
    apb_write(12'h0F0, 32'h1);
    idle(2);
    for (int counter = 0; counter < 10; counter++) apb_read_check(12'(12'h100 + 8 * counter), 0);
  endtask

  // range commands to every bank, and busy until every bank is done
  task automatic run_range(input logic invalidate);
    int unsigned delay[Banks];
    logic [Banks-1:0] accepted;
    logic [Banks-1:0] finished;
    apb_write(12'h030, 32'h0000_1000);
    apb_write(12'h034, 32'h0000_0001);
    apb_write(12'h038, 32'h0002_0040);
    apb_write(12'h03C, 32'h0000_0001);
    apb_write(12'h064, 32'h2);
    apb_write(12'h040, {30'd0, invalidate, 1'b1});
    apb_read_check(12'h044, 32'h1);
    apb_write(12'h040, 32'h1, 1);
    check(ctrl_bank_range.start_line == 42'(48'h1_0000_1000 >> 6), "range start");
    check(ctrl_bank_range.end_line == 42'(48'h1_0002_0040 >> 6), "range end");
    check(ctrl_bank_range.invalidate == invalidate, "range kind");
    accepted = '0;
    finished = '0;
    foreach (delay[bank]) delay[bank] = $urandom_range(60);
    // bank 0 finishes only after the status has been read as busy
    delay[0] = 1000;
    for (int cycle = 0; cycle < 200; cycle++) begin
      bank_ctrl_range_ready = Banks'($urandom);
      bank_ctrl_range_done = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (accepted[bank] && !finished[bank]) begin
          if (delay[bank] == 0) begin
            bank_ctrl_range_done[bank] = 1;
            finished[bank] = 1;
          end else begin
            delay[bank]--;
          end
        end
      end
      // bank 1 reports done in the cycle it takes the command
      if (!finished[1] && ctrl_bank_range_valid[1] && bank_ctrl_range_ready[1]) begin
        bank_ctrl_range_done[1] = 1;
        finished[1] = 1;
      end
      #0.5;
      for (int bank = 0; bank < Banks; bank++) begin
        if (ctrl_bank_range_valid[bank] && bank_ctrl_range_ready[bank]) begin
          check(!accepted[bank], "range sent twice to a bank");
          accepted[bank] = 1;
        end
      end
      @(posedge clk);
      #0.1;
    end
    bank_ctrl_range_ready = '0;
    bank_ctrl_range_done = '0;
    check(accepted == '1 && finished == ~Banks'(1), "every bank got the range");
    apb_read_check(12'h044, 32'h1);
    bank_ctrl_range_done[0] = 1;
    idle(1);
    bank_ctrl_range_done[0] = 0;
    idle(1);
    apb_read_check(12'h044, 32'h0);
    apb_read_check(12'h060, 32'h2, 32'h6);
    idle(2);
    check(irq, "range done interrupt");
    apb_write(12'h060, 32'h2);
    apb_read_check(12'h060, 32'h0, 32'h6);

    // an empty range completes at once without the banks
    apb_write(12'h038, 32'h0000_1000);
    apb_write(12'h040, 32'h1);
    idle(1);
    check(ctrl_bank_range_valid == '0, "empty range not sent");
    apb_read_check(12'h044, 32'h0);
    apb_read_check(12'h060, 32'h2, 32'h6);
    apb_write(12'h060, 32'h2);
    apb_write(12'h064, 32'h0);
  endtask

  // flips: refused outside the window, else sent to the tracker
  task automatic run_flip();
    apb_write(12'h010, 32'h0010_0000);
    apb_write(12'h014, 32'h0000_0002);
    apb_write(12'h018, 32'h0001_0000);
    apb_write(12'h01C, 32'h0000_0000);
    apb_write(12'h064, 32'h4);
    apb_write(12'h050, 32'h0011_0000);
    apb_write(12'h054, 32'h0000_0002);
    apb_write(12'h058, 32'h3);
    apb_read_check(12'h05C, 32'h6);
    check(!ctrl_bias_cmd_valid, "refused flip not sent");
    apb_write(12'h060, 32'h4);

    apb_write(12'h050, 32'h0010_F000);
    apb_write(12'h058, 32'h3);
    apb_read_check(12'h05C, 32'h1);
    check(ctrl_bias_cmd_valid && ctrl_bias_cmd_page == 36'h2_0010_F && ctrl_bias_cmd_to_device,
          "flip command");
    apb_write(12'h058, 32'h1, 1);
    idle(5);
    check(ctrl_bias_cmd_valid, "flip command held");
    bias_ctrl_cmd_ready = 1;
    idle(1);
    bias_ctrl_cmd_ready = 0;
    check(!ctrl_bias_cmd_valid, "flip command taken");
    idle(20);
    apb_read_check(12'h05C, 32'h1);
    bias_ctrl_done = 1;
    idle(1);
    bias_ctrl_done = 0;
    apb_read_check(12'h05C, 32'h2);
    idle(1);
    check(irq, "flip done interrupt");
    apb_write(12'h060, 32'h4);
    idle(2);
    check(!irq, "flip interrupt cleared");

    // an aborted flip ends with done and aborted, cleared by the next go
    apb_write(12'h058, 32'h3);
    bias_ctrl_cmd_ready = 1;
    idle(1);
    bias_ctrl_cmd_ready = 0;
    idle(4);
    bias_ctrl_done = 1;
    bias_ctrl_aborted = 1;
    idle(1);
    bias_ctrl_done = 0;
    bias_ctrl_aborted = 0;
    apb_read_check(12'h05C, 32'hA);
    apb_write(12'h058, 32'h3);
    apb_read_check(12'h05C, 32'h1);
    bias_ctrl_cmd_ready = 1;
    idle(1);
    bias_ctrl_cmd_ready = 0;
    idle(4);
    bias_ctrl_done = 1;
    idle(1);
    bias_ctrl_done = 0;
    apb_read_check(12'h05C, 32'h2);
    apb_write(12'h060, 32'h4);
    apb_write(12'h064, 32'h0);
  endtask

  // ports open only when every bank has swept
  task automatic run_enable();
    for (int bank = 0; bank < Banks; bank++) begin
      idle(3);
      check(!ctrl_port_enable, "enable previous every sweep");
      bank_ctrl_sweep_done[bank] = 1;
    end
    idle(2);
    check(ctrl_port_enable, "enable after every sweep");
  endtask

  initial begin
    clk = 0;
    checks = 0;
    errors = 0;
    build_map();
    apply_reset();
    run_enable();
    run_registers();
    run_errors();
    run_log();
    run_counters();
    run_range(0);
    run_range(1);
    run_flip();

    // reset in the middle of a range command, then an access in the first cycle after it
    apb_write(12'h038, 32'h0002_0040);
    apb_write(12'h040, 32'h1);
    apply_reset();
    apb_read_check(12'h044, 32'h0);
    apb_read_check(12'h038, 32'h0);
    check(ctrl_bank_range_valid == '0 && !ctrl_port_enable, "state cleared by reset");

    $display("checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
