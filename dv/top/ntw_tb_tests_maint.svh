  // register offsets
  localparam logic [11:0] RegRangeStartLo = 12'h030;
  localparam logic [11:0] RegRangeStartHi = 12'h034;
  localparam logic [11:0] RegRangeEndLo = 12'h038;
  localparam logic [11:0] RegRangeEndHi = 12'h03C;
  localparam logic [11:0] RegRangeCmd = 12'h040;
  localparam logic [11:0] RegRangeStatus = 12'h044;
  localparam logic [11:0] RegIrqStatus = 12'h060;
  localparam logic [11:0] RegIrqEnable = 12'h064;
  localparam logic [11:0] RegErrStatus = 12'h080;
  localparam logic [11:0] RegErrRecord0 = 12'h084;
  localparam logic [11:0] RegErrRecord1 = 12'h088;
  localparam logic [11:0] RegErrPop = 12'h08C;
  localparam logic [11:0] RegCntCtrl = 12'h0F0;
  localparam logic [11:0] RegCntRead = 12'h100;
  localparam logic [11:0] RegCntWrite = 12'h108;
  localparam logic [11:0] RegCntAtomic = 12'h110;
  localparam logic [11:0] RegCntHit = 12'h118;
  localparam logic [11:0] RegCntMiss = 12'h120;
  localparam logic [11:0] RegCntHostMsg = 12'h128;
  localparam logic [11:0] RegCntSnoop = 12'h130;
  localparam logic [11:0] RegCntFlip = 12'h138;
  localparam logic [11:0] RegCntEccCe = 12'h140;
  localparam logic [11:0] RegCntEccUe = 12'h148;
  localparam logic [11:0] RegCntGroup = 12'h180;
  localparam logic [11:0] RegCntChain = 12'h1C0;
  localparam int unsigned ChainBuckets = 5;
  localparam int unsigned RangePolls = 50000;

  // maintenance regions: lines 200 to 263 of each class, page 3
  localparam int unsigned MaintLine = 200;
  localparam int unsigned MaintLines = 48;
  localparam int unsigned EvictBank = 0;
  localparam int unsigned EvictSet = 77;
  localparam int unsigned EvictLines = Ways + 4;

  // host link transfers seen at the ports, for the counters
  longint unsigned host_msgs_seen;
  longint unsigned snoops_seen;
  longint unsigned host_msgs_base;
  longint unsigned snoops_base;
  axi_id_t read_id_of[line_addr_t];
  axi_id_t write_id_of[line_addr_t];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_msgs_seen <= 0;
      snoops_seen <= 0;
    end else begin
      if (host_req_valid && host_req_ready) host_msgs_seen <= host_msgs_seen + 1;
      if (host_snp_valid && host_snp_ready) snoops_seen <= snoops_seen + 1;
      for (int m = 0; m < Managers; m++) begin
        if (axi_ar_valid[m] && axi_ar_ready[m]) begin
          read_id_of[axi_ar[m].addr[AddrWidth-1:LineOffsetWidth]] = axi_ar[m].id;
        end
        if (axi_aw_valid[m] && axi_aw_ready[m]) begin
          write_id_of[axi_aw[m].addr[AddrWidth-1:LineOffsetWidth]] = axi_aw[m].id;
        end
      end
    end
  end

  // outputs quiet from reset release until the sweep ends; the checker covers rst_n low
  bit sweep_check;
  int unsigned sweep_faults;

  always @(posedge clk) begin
    if (rst_n && !selftest) begin
      if (sweep_check && !ports_open && port_req_ready == '0) begin
        bit quiet;
        quiet = port_rsp_valid == '0 && !host_req_valid && !host_snp_rsp_valid
             && !host_rsp_ready && !host_snp_ready && axi_aw_valid == '0 && axi_w_valid == '0
             && axi_ar_valid == '0 && !irq;
        if (!quiet) begin
          sweep_faults++;
          if (sweep_faults <= 4) begin
            fail($sformatf({"output high during the tag sweep, %0d cycles after release: rsp_valid %b",
                            " host_req_valid %b snp_rsp_valid %b rsp_ready %b snp_ready %b",
                            " aw %b w %b ar %b irq %b"},
                           cycles_since_release, port_rsp_valid, host_req_valid,
                           host_snp_rsp_valid, host_rsp_ready, host_snp_ready, axi_aw_valid,
                           axi_w_valid, axi_ar_valid, irq));
          end
        end
      end
    end
  end

  // every manager's read latency at once
  function automatic void set_axi_latency(int unsigned cycles);
    for (int m = 0; m < Managers; m++) begin
      case (m)
        0: g_mem[0].u_mem.latency = cycles;
`ifndef NTW_SMALL
        1: g_mem[1].u_mem.latency = cycles;
        2: g_mem[2].u_mem.latency = cycles;
        3: g_mem[3].u_mem.latency = cycles;
`endif
        default: ;
      endcase
    end
  endfunction

  function automatic void inject_write_error(line_addr_t line_addr);
    for (int m = 0; m < Managers; m++) begin
      case (m)
        0: g_mem[0].u_mem.write_error_line[line_addr] = 1'b1;
`ifndef NTW_SMALL
        1: g_mem[1].u_mem.write_error_line[line_addr] = 1'b1;
        2: g_mem[2].u_mem.write_error_line[line_addr] = 1'b1;
        3: g_mem[3].u_mem.write_error_line[line_addr] = 1'b1;
`endif
        default: ;
      endcase
    end
  endfunction

  // array fault injection
  //
  // The fault is placed on the write port of a RAM wrapper of bank InjectBank: the next write
  // that enables the chosen word (data) or the chosen set (tag) stores its codeword with one or
  // two bits inverted. The wrapper's write_data is forced for that one cycle only.
  localparam int unsigned InjectBank = 1;
  localparam int unsigned DataSubArrays = 4;
  localparam int unsigned TagCodeWidth = 42;
  localparam int unsigned DataRamWidth = WordsPerLine * CodeWordWidth;
  localparam int unsigned TagRamWidth = Ways * TagCodeWidth;

  typedef enum int {
    FAULT_DATA,
    FAULT_TAG
  } fault_e;

  logic [DataRamWidth-1:0] fault_data_value;
  logic [TagRamWidth-1:0] fault_tag_value;

`ifndef NTW_MODELS_ONLY
`define NTW_TB_DATA_RAM(s) u_dut.u_top.g_bank[InjectBank].u_bank.u_data_array.g_sub[s].u_ram
`define NTW_TB_TAG_RAM u_dut.u_top.g_bank[InjectBank].u_bank.u_tag_pipe.u_tag_ram

  task automatic inject_fault(fault_e kind, int unsigned bits, int unsigned position,
                              logic [SetIdxWidth-1:0] set, int unsigned word, output bit done,
                              output int unsigned granule);
    int unsigned waited;
    done = 1'b0;
    granule = 0;
    waited = 0;
    while (!done && waited < 4000) begin
      @(negedge clk);
      waited++;
      if (kind == FAULT_DATA) begin
        for (int s = 0; s < DataSubArrays && !done; s++) begin
          logic enable;
          logic [WordsPerLine-1:0] mask;
          logic [DataRamWidth-1:0] value;
          case (s)
            0: begin
              enable = `NTW_TB_DATA_RAM(0).enable && `NTW_TB_DATA_RAM(0).write;
              mask = `NTW_TB_DATA_RAM(0).write_mask;
              value = `NTW_TB_DATA_RAM(0).write_data;
            end
            1: begin
              enable = `NTW_TB_DATA_RAM(1).enable && `NTW_TB_DATA_RAM(1).write;
              mask = `NTW_TB_DATA_RAM(1).write_mask;
              value = `NTW_TB_DATA_RAM(1).write_data;
            end
            2: begin
              enable = `NTW_TB_DATA_RAM(2).enable && `NTW_TB_DATA_RAM(2).write;
              mask = `NTW_TB_DATA_RAM(2).write_mask;
              value = `NTW_TB_DATA_RAM(2).write_data;
            end
            default: begin
              enable = `NTW_TB_DATA_RAM(3).enable && `NTW_TB_DATA_RAM(3).write;
              mask = `NTW_TB_DATA_RAM(3).write_mask;
              value = `NTW_TB_DATA_RAM(3).write_data;
            end
          endcase
          if (enable && mask[word]) begin
            granule = word;
            value[CodeWordWidth*word+position] = !value[CodeWordWidth*word+position];
            if (bits > 1) begin
              value[CodeWordWidth*word+(position+33)%CodeWordWidth]
                = !value[CodeWordWidth*word+(position+33)%CodeWordWidth];
            end
            fault_data_value = value;
            $display("fault: %0d bit(s) from bit %0d in word %0d of data sub-array %0d, write mask %b",
                     bits, position, word, s, mask);
            case (s)
              0: force `NTW_TB_DATA_RAM(0).write_data = fault_data_value;
              1: force `NTW_TB_DATA_RAM(1).write_data = fault_data_value;
              2: force `NTW_TB_DATA_RAM(2).write_data = fault_data_value;
              default: force `NTW_TB_DATA_RAM(3).write_data = fault_data_value;
            endcase
            @(negedge clk);
            case (s)
              0: release `NTW_TB_DATA_RAM(0).write_data;
              1: release `NTW_TB_DATA_RAM(1).write_data;
              2: release `NTW_TB_DATA_RAM(2).write_data;
              default: release `NTW_TB_DATA_RAM(3).write_data;
            endcase
            done = 1'b1;
          end
        end
      end else if (`NTW_TB_TAG_RAM.write_enable && `NTW_TB_TAG_RAM.write_addr == set) begin
        logic [Ways-1:0] mask;
        logic [TagRamWidth-1:0] value;
        int enabled;
        mask = `NTW_TB_TAG_RAM.write_mask;
        value = `NTW_TB_TAG_RAM.write_data;
        enabled = 0;
        for (int w = 0; w < Ways; w++) begin
          if (mask[w]) begin
            enabled++;
            granule = w;
          end
        end
        if (enabled == 1) begin
          value[TagCodeWidth*granule+position] = !value[TagCodeWidth*granule+position];
          if (bits > 1) begin
            value[TagCodeWidth*granule+(position+17)%TagCodeWidth]
              = !value[TagCodeWidth*granule+(position+17)%TagCodeWidth];
          end
          fault_tag_value = value;
          $display("fault: %0d bit(s) from bit %0d in the tag of way %0d, set %0d", bits, position,
                   granule, set);
          force `NTW_TB_TAG_RAM.write_data = fault_tag_value;
          @(negedge clk);
          release `NTW_TB_TAG_RAM.write_data;
          done = 1'b1;
        end
      end
    end
  endtask

`undef NTW_TB_DATA_RAM
`undef NTW_TB_TAG_RAM
`else
  task automatic inject_fault(fault_e kind, int unsigned bits, int unsigned position,
                              logic [SetIdxWidth-1:0] set, int unsigned word, output bit done,
                              output int unsigned granule);
    done = 1'b0;
    granule = 0;
  endtask
`endif

  // a fault placed by the write that the given request makes
  task automatic fault_by(fault_e kind, int unsigned bits, int unsigned position,
                          logic [AddrWidth-1:0] addr, req_t trigger);
    bit done;
    int unsigned granule;
    wait_cycles(40);
    fork
      inject_fault(kind, bits, position,
                   set_of(addr >> LineOffsetWidth, BankBits, SetBits), addr[5:3],
                   done, granule);
      begin
        send(0, trigger);
        drain();
      end
    join
    check(done, $sformatf("no %s write of line %h seen to place the fault", kind.name(), addr));
    wait_cycles(40);
  endtask

  // counters
  task automatic read_counter(logic [11:0] offset, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(offset, low);
    apb_read(offset + 12'h4, high);
    value = {high, low};
  endtask

  task automatic counters_clear();
    apb_write(RegCntCtrl, 32'h1);
    counts.clear();
    host_msgs_base = host_msgs_seen;
    snoops_base = snoops_seen;
  endtask

  function automatic void check_counter(string name, longint unsigned seen,
                                        longint unsigned expected);
    check(seen == expected, $sformatf("counter %s reads %0d, expected %0d", name, seen, expected));
  endfunction

  // every event counter and the group histogram against the model and the link monitors
  task automatic check_counters(string where, bit hits_known = 1'b0,
                                longint unsigned hits = 0, longint unsigned misses = 0,
                                bit groups_known = 1'b1);
    longint unsigned value;
    longint unsigned hit_count;
    longint unsigned miss_count;
    longint unsigned group_sum;
    counts.close_cycle();
    $display("counters %s: model reads %0d writes %0d atomics %0d entries %0d flips %0d", where,
             counts.reads, counts.writes, counts.atomics, counts.entries, counts.flips);
    read_counter(RegCntRead, value);
    check_counter({where, " CNT_READ"}, value, counts.reads);
    read_counter(RegCntWrite, value);
    check_counter({where, " CNT_WRITE"}, value, counts.writes);
    read_counter(RegCntAtomic, value);
    check_counter({where, " CNT_ATOMIC"}, value, counts.atomics);
    read_counter(RegCntHit, hit_count);
    read_counter(RegCntMiss, miss_count);
    if (groups_known) begin
      check_counter({where, " CNT_HIT + CNT_MISS"}, hit_count + miss_count, counts.entries);
    end else begin
      longint unsigned others;
      longint unsigned fewest;
      longint unsigned most;
      others = counts.entries;
      for (int n = 1; n <= MaxPorts; n++) others -= counts.group[n];
      fewest = others + (counts.combinable() + Ports - 1) / Ports;
      most = others + counts.combinable();
      check(hit_count + miss_count >= fewest && hit_count + miss_count <= most,
            $sformatf("%s: CNT_HIT + CNT_MISS reads %0d, outside %0d to %0d", where,
                      hit_count + miss_count, fewest, most));
    end
    if (hits_known) begin
      check_counter({where, " CNT_HIT"}, hit_count, hits);
      check_counter({where, " CNT_MISS"}, miss_count, misses);
    end
    read_counter(RegCntHostMsg, value);
    check_counter({where, " CNT_HOST_MSG"}, value, host_msgs_seen - host_msgs_base);
    read_counter(RegCntSnoop, value);
    check_counter({where, " CNT_SNOOP"}, value, snoops_seen - snoops_base);
    read_counter(RegCntFlip, value);
    check_counter({where, " CNT_FLIP"}, value, counts.flips);
    read_counter(RegCntEccCe, value);
    check_counter({where, " CNT_ECC_CE"}, value, counts.ecc_ce);
    read_counter(RegCntEccUe, value);
    check_counter({where, " CNT_ECC_UE"}, value, counts.ecc_ue);
    group_sum = 0;
    for (int n = 1; n <= MaxPorts; n++) begin
      read_counter(RegCntGroup + 12'(8 * (n - 1)), value);
      if (groups_known) begin
        check_counter($sformatf("%s CNT_GROUP_%0d", where, n), value, counts.group[n]);
      end
      group_sum += 64'(n) * value;
    end
    check_counter({where, " sum of n CNT_GROUP_n"}, group_sum, counts.combinable());
  endtask

  // error log
  function automatic err_expect_t line_record(err_type_e kind, line_addr_t line_addr,
                                              int unsigned word);
    /*verilator no_inline_task*/
    err_expect_t record;
    record.kind = kind;
    record.way = 0;
    record.syndrome = 0;
    record.way_known = 1'b0;
    record.syndrome_known = 1'b0;
    record.bank = bank_of(line_addr, BankBits);
    record.set = set_of(line_addr, BankBits, SetBits);
    record.word = word;
    record.bank_known = 1'b1;
    record.set_known = 1'b1;
    record.word_known = 1'b1;
    return record;
  endfunction

  function automatic void check_record(string where, err_log_model log_model, logic [31:0] record0,
                                       logic [31:0] record1);
    string why;
    why = log_model.compare(record0, record1);
    check(why == "", $sformatf("%s: error record %h %h:%s", where, record0, record1, why));
  endfunction

  // pops every record the model expects and compares it, then the log must be empty
  task automatic check_log(string where, output logic [31:0] last0, output logic [31:0] last1);
    logic [31:0] status;
    logic [31:0] record0;
    logic [31:0] record1;
    int unsigned expected;
    expected = error_log.records.size();
    apb_read(RegErrStatus, status);
    check(status[4:0] == 5'(expected) && status[8] == error_log.overflow,
          $sformatf("%s: ERR_STATUS count %0d overflow %0d, expected %0d and %0d", where,
                    status[4:0], status[8], expected, error_log.overflow));
    if (expected != 0 || error_log.overflow) begin
      apb_read(RegIrqStatus, record0);
      check(record0[0], $sformatf("%s: IRQ_STATUS.ERR clear with a record held", where));
    end
    last0 = '0;
    last1 = '0;
    for (int i = 0; i < expected; i++) begin
      apb_read(RegErrRecord0, record0);
      apb_read(RegErrRecord1, record1);
      check_record($sformatf("%s record %0d", where, i), error_log, record0, record1);
      last0 = record0;
      last1 = record1;
      error_log.pop();
      apb_write(RegErrPop, 32'h1);
    end

    // records beyond the expected ones are shown and removed, so the next step starts empty
    for (int i = 0; i < 20; i++) begin
      apb_read(RegErrStatus, status);
      if (status[4:0] == 0) break;
      apb_read(RegErrRecord0, record0);
      apb_read(RegErrRecord1, record1);
      fail($sformatf("%s: unexpected error record %h %h", where, record0, record1));
      apb_write(RegErrPop, 32'h1);
    end
    apb_read(RegErrStatus, status);
    check(status[4:0] == 0, $sformatf("%s: %0d records left in the log", where, status[4:0]));
    if (status[8]) apb_write(RegErrStatus, 32'h100);
    error_log.overflow = 1'b0;
    apb_read(RegErrRecord0, record0);
    apb_read(RegErrRecord1, record1);
    check(record0 == 0 && record1 == 0,
          $sformatf("%s: empty log reads %h %h, expected zero", where, record0, record1));
  endtask

  // range operations
  task automatic range_start(logic [AddrWidth-1:0] first, logic [AddrWidth-1:0] last,
                             bit invalidate);
    apb_write(RegRangeStartLo, first[31:0] & 32'hFFFF_FFC0);
    apb_write(RegRangeStartHi, 32'(first[47:32]));
    apb_write(RegRangeEndLo, last[31:0] & 32'hFFFF_FFC0);
    apb_write(RegRangeEndHi, 32'(last[47:32]));
    apb_write(RegRangeCmd, {30'b0, invalidate, 1'b1});
  endtask

  task automatic range_op(logic [AddrWidth-1:0] first, logic [AddrWidth-1:0] last,
                          bit invalidate);
    logic [31:0] status;
    int unsigned polls;
    range_start(first, last, invalidate);
    polls = 0;
    do begin
      apb_read(RegRangeStatus, status);
      polls++;
    end while (status[0] && polls < RangePolls);
    check(!status[0], $sformatf("range %s of %h to %h still busy after %0d polls",
                                invalidate ? "invalidate" : "flush", first, last, polls));
    apb_read(RegIrqStatus, status);
    check(status[1], "IRQ_STATUS.RANGE_DONE clear after a range operation");
    apb_write(RegIrqStatus, 32'h2);
  endtask

  // model lines in [first, last) whose backing memory differs from the model
  function automatic int unsigned store_mismatches(logic [AddrWidth-1:0] first,
                                                   logic [AddrWidth-1:0] last, string where);
    int unsigned count;
    count = 0;
    foreach (model.contents[line_addr]) begin
      logic [AddrWidth-1:0] addr;
      line_t stored;
      addr = {line_addr, 6'b0};
      if (addr >= first && addr < last) begin
        stored = model.is_device(line_addr) ? device_store.read(line_addr)
                                            : host_store.read(line_addr);
        if (stored !== model.contents[line_addr]) begin
          count++;
          if (count <= 4) $display("  %s: line %h differs in %s memory", where, addr,
                                   model.is_device(line_addr) ? "device" : "host");
        end
      end
    end
    return count;
  endfunction

  function automatic logic [AddrWidth-1:0] evict_first();
    /*verilator no_inline_task*/
    return set_addr(CLASS_HOST, EvictBank % Cfg.num_banks, EvictSet, 0);
  endfunction

  function automatic logic [AddrWidth-1:0] evict_last();
    /*verilator no_inline_task*/
    return set_addr(CLASS_HOST, EvictBank % Cfg.num_banks, EvictSet, EvictLines);
  endfunction

  // region lines in I, S, E, M, DC and DD, and dirty victims held in the eviction buffer
  task automatic maint_states();
    for (int c = 0; c < 3; c++) begin
      class_e line_class;
      line_class = class_e'(c);
      if (line_class == CLASS_DEV_BIAS) begin
        for (int i = 0; i < 8; i++) send(i % Ports, make_read(class_addr(line_class, MaintLine + i)));
        for (int i = 8; i < 16; i++) begin
          send(i % Ports, make_write(class_addr(line_class, MaintLine + i), random_line(), '1));
        end
        drain();
      end else begin
        u_host.exclusive_pct = 0;
        for (int i = 0; i < 8; i++) send(i % Ports, make_read(class_addr(line_class, MaintLine + i)));
        drain();
        u_host.exclusive_pct = 100;
        u_host.modified_pct = 0;
        for (int i = 8; i < 16; i++) send(i % Ports, make_read(class_addr(line_class, MaintLine + i)));
        drain();
        for (int i = 16; i < 24; i++) begin
          send(i % Ports, make_write(class_addr(line_class, MaintLine + i), random_line(), '1));
        end
        drain();
        u_host.exclusive_pct = 30;
        u_host.modified_pct = 50;
      end
    end
    u_host.writeback_latency = 1500;
    for (int i = 0; i < EvictLines; i++) begin
      send(i % Ports, make_write(set_addr(CLASS_HOST, EvictBank % Cfg.num_banks, EvictSet, i),
                                 random_line(), '1));
    end
    drain();
  endtask

  task automatic maint_ranges(bit invalidate);
    for (int c = 0; c < 3; c++) begin
      logic [AddrWidth-1:0] first;
      logic [AddrWidth-1:0] last;
      first = class_addr(class_e'(c), MaintLine);
      last = class_addr(class_e'(c), MaintLine + MaintLines);
      range_op(first, last, invalidate);
      check(store_mismatches(first, last, "region") == 0,
            $sformatf("memory differs from the model after the range %s of %h",
                      invalidate ? "invalidate" : "flush", first));
    end
    range_op(evict_first(), evict_last(), invalidate);
    check(store_mismatches(evict_first(), evict_last(), "eviction set") == 0,
          $sformatf("memory differs from the model after the range %s of the eviction set",
                    invalidate ? "invalidate" : "flush"));
  endtask

  // flips, snoop-started flips and range operations while the ports run
  bit maint_busy;

  task automatic maint_sequence();
    logic [AddrWidth-1:0] host_page;
    logic [AddrWidth-1:0] device_page;
    host_page = class_addr(CLASS_HOST_BIAS, 64 * 16);
    device_page = class_addr(CLASS_DEV_BIAS, 64 * 17);
    wait_cycles(200);
    maint_ranges(1'b0);
    u_host.writeback_latency = 160;
    flip(host_page, 1'b1, 1'b1);
    u_host.snoop((host_page >> LineOffsetWidth) + 42'd5, SNP_INV, 0);
    flip(device_page, 1'b0, 1'b1);
    u_host.snoop((class_addr(CLASS_DEV_BIAS, 64 * 18) >> LineOffsetWidth) + 42'd40, SNP_SHARED, 0);
    wait_cycles(1500);
    flip(device_page, 1'b1, 1'b1);
    flip(host_page, 1'b0, 1'b1);
    maint_ranges(1'b1);
    maint_busy = 1'b0;
  endtask

  // the whole of every traffic region and maintenance region, then the memories against the model
  task automatic final_image();
    int unsigned mismatches;
    for (int c = 0; c < 3; c++) begin
      range_op(class_addr(class_e'(c), 0), class_addr(class_e'(c), 2048), 1'b1);
    end
    range_op(evict_first(), evict_last(), 1'b1);
    wait_quiet();
    mismatches = 0;
    for (int c = 0; c < 3; c++) begin
      mismatches += store_mismatches(class_addr(class_e'(c), 0), class_addr(class_e'(c), 2048),
                                     "final");
    end
    mismatches += store_mismatches(evict_first(), evict_last(), "final");
    check(mismatches == 0, $sformatf("%0d lines of the final memory image differ from the model",
                                     mismatches));
  endtask

  // use case 4: maintenance and a reset while every port runs mixed traffic
  task automatic test_maint_traffic();
    start_test(90, 90);
    sweep_check = 1'b1;
    u_host.random_snoop_pct = 1;
    u_host.exclusive_pct = 30;
    maint_states();

    maint_busy = 1'b1;
    random_traffic(300, 1'b1);
    fork
      maint_sequence();
      begin
        while (maint_busy) begin
          if (queued() < 4 * Ports) random_traffic(50, 1'b0);
          wait_cycles(20);
        end
      end
    join
    drain();
    wait_snoops();
    close_slot(30);
    close_slot(31);
    read_back();

    // reset with a flip and a range invalidate in progress
    random_traffic(400, 1'b0);
    wait_cycles(300);
    flip(class_addr(CLASS_HOST_BIAS, 64 * 19), 1'b1, 1'b0);
    range_start(class_addr(CLASS_DEV_BIAS, 0), class_addr(CLASS_DEV_BIAS, 2048), 1'b1);
    // the ports are kept busy up to the reset, since the first requests can
    // all complete before it
    repeat (5 + $urandom % 40) begin
      if (queued() < 4 * Ports) random_traffic(20, 1'b0);
      wait_cycles(10);
    end
    check(flight_total != 0, "no traffic in flight at the reset");
    do_reset(3);
    for (int p = 0; p < Ports; p++) begin
      accept_cycle[p] = 0;
      issue_pct[p] = 100;
    end
    configure();
    for (int p = 0; p < Ports; p++) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(class_e'(p % 3), 1000 + 64 * p);
      send(p, make_read(addr));
      send(p, make_atomic(OP_ADD, 1'b1, addr + 8, 64'(p + 1)));
      send(p, make_write(addr, random_line(), '1));
    end
    wait_open();
    drain();
    for (int p = 0; p < Ports; p++) begin
      check(first_accept_cycle[p] == open_at, $sformatf("port %0d took its first request after the reset in cycle %0d, opened in %0d",
                                                  p, first_accept_cycle[p], open_at));
      issue_pct[p] = 90;
    end
    random_traffic(300, 1'b1);
    drain();
    wait_snoops();
    close_slot(30);
    close_slot(31);
    final_image();
    read_back();
    $display("worst snoop answer %0d cycles, %0d snoops answered", u_host.worst_snoop_cycles,
             u_host.snoops_answered);
    minimum_checks = 2000;
  endtask

  // correctable and uncorrectable errors in the tag and data arrays
  task automatic test_ecc_errors();
    logic [AddrWidth-1:0] addr;
    logic [31:0] record0;
    logic [31:0] record1;
    int unsigned data_way;
    req_t group[$];
    start_test();
    apb_write(RegIrqEnable, 32'h1);
    counters_clear();

    // correctable data error: corrected reply, record, then the scrubbed word reads clean
    addr = set_addr(CLASS_DEV_BIAS, InjectBank, 21, 0) + 24;
    send(0, make_write(addr, random_line(), '1));
    drain();
    fault_by(FAULT_DATA, 1, 5, addr, make_atomic(OP_STORE, 1'b1, addr, 64'h0123_4567_89AB_CDEF));
    error_log.push(line_record(ERR_DATA_CE, addr >> LineOffsetWidth, 3));
    counts.ecc_ce++;
    send(0, make_read(addr));
    drain();
    wait_cycles(2);
    check(irq, "irq low after a correctable data error with IRQ_ENABLE.ERR set");
    check_log("data CE", record0, record1);
    data_way = record0[11:8];
    check(data_way < Ways, $sformatf("DATA_CE way %0d outside the build", data_way));
    check(!irq, "irq high with the error log empty");
    send(0, make_read(addr));
    send(0, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));
    drain();
    check_log("after the scrub", record0, record1);

    // correctable data error under an atomic
    addr = addr + 16;
    fault_by(FAULT_DATA, 1, 40, addr, make_atomic(OP_STORE, 1'b1, addr, 64'h7777_0000_1111_2222));
    error_log.push(line_record(ERR_DATA_CE, addr >> LineOffsetWidth, 5));
    counts.ecc_ce++;
    send(0, make_atomic(OP_ADD, 1'b1, addr, 64'd3));
    drain();
    check_log("data CE under ADD", record0, record1);
    check(record0[11:8] == data_way, $sformatf("two records of one line name ways %0d and %0d",
                                                data_way, record0[11:8]));

    // correctable tag errors at a low and a middle bit: the access proceeds, the tag is rewritten
    for (int i = 0; i < 2; i++) begin
      addr = set_addr(CLASS_DEV_BIAS, InjectBank, 22 + 10 * i, 0);
      send(0, make_read(addr));
      drain();
      fault_by(FAULT_TAG, 1, i == 0 ? 3 : 20, addr, make_write(addr, random_line(), '1));
      error_log.push(line_record(ERR_TAG_CE, addr >> LineOffsetWidth, 0));
      counts.ecc_ce++;
      send(0, make_read(addr));
      drain();
      check_log($sformatf("tag CE %0d", i), record0, record1);
      send(0, make_read(addr));
      drain();
      check_log($sformatf("after tag scrub %0d", i), record0, record1);
    end

    // uncorrectable tag error on a dirty line: the way is dropped with its data
    addr = set_addr(CLASS_DEV_BIAS, InjectBank, 23, 0);
    send(0, make_read(addr));
    drain();
    fault_by(FAULT_TAG, 2, 10, addr, make_write(addr, random_line(), '1));
    model.contents.delete(addr >> LineOffsetWidth);
    model.poison.delete(addr >> LineOffsetWidth);
    error_log.push(line_record(ERR_TAG_UE, addr >> LineOffsetWidth, 0));
    counts.ecc_ue++;
    send(0, make_read(addr));
    drain();
    check_log("tag UE", record0, record1);

    // uncorrectable data error under a combined group: every reply POISON, one record
    addr = set_addr(CLASS_DEV_BIAS, InjectBank, 24, 0) + 16;
    send(0, make_write(addr, random_line(), '1));
    drain();
    fault_by(FAULT_DATA, 2, 12, addr, make_atomic(OP_STORE, 1'b1, addr, 64'h5555_0000_0000_0005));
    begin
      logic [WordsPerLine-1:0] poison_bits;
      poison_bits = model.poison_of(addr >> LineOffsetWidth);
      poison_bits[2] = 1'b1;
      model.set_line(addr >> LineOffsetWidth, model.read(addr >> LineOffsetWidth), poison_bits);
    end
    error_log.push(line_record(ERR_DATA_UE, addr >> LineOffsetWidth, 2));
    counts.ecc_ue++;
    for (int p = 0; p < Ports; p++) begin
      group.push_back(make_atomic(p % 2 ? OP_ADD : OP_UMAX, 1'b1, addr, 64'(p + 1)));
    end
    present_group(group);
    send(0, make_read(addr));
    send(0, make_atomic(OP_LOAD, 1'b1, addr, 64'd0));
    drain();
    check_log("data UE", record0, record1);
    check_counters("errors");
    read_back();
    minimum_checks = 60;
  endtask

  // error log sources reached through the ports, overflow and the interrupt
  task automatic test_error_log();
    logic [31:0] record0;
    logic [31:0] record1;
    logic [31:0] status;
    line_addr_t lines[$];
    line_addr_t line_addr;
    start_test();
    apb_write(RegIrqEnable, 32'h1);
    check(!irq, "irq high with an empty log");

    // read errors, four more than the log holds
    for (int i = 0; i < 20; i++) begin
      err_expect_t record;
      line_addr = class_addr(CLASS_DEV_BIAS, 3000 + 7 * i) >> LineOffsetWidth;
      inject_read_error(line_addr);
      model.set_line(line_addr, model.read(line_addr), '1);
      send(i % Ports, make_read({line_addr, 6'b0}));
      drain();
      lines.push_back(line_addr);
      record = line_record(ERR_AXI_READ, line_addr, 0);
      record.word_known = 1'b0;
      record.set = read_id_of.exists(line_addr) ? read_id_of[line_addr].index : 0;
      error_log.push(record);
    end
    check(irq, "irq low with the log full");
    apb_read(RegErrStatus, status);
    check(status[4:0] == 16 && status[8], $sformatf("ERR_STATUS %h after 20 records, expected 16 and overflow",
                                                    status));
    for (int i = 0; i < 16; i++) begin
      apb_read(RegErrRecord0, record0);
      apb_read(RegErrRecord1, record1);
      check_record($sformatf("read error %0d", i), error_log, record0, record1);
      check(record0[8] == 1'b0 && record1[1:0] == AXI_SLVERR,
            $sformatf("read error %0d: from_bias %0d, resp %0d", i, record0[8], record1[1:0]));
      error_log.pop();
      apb_write(RegErrPop, 32'h1);
    end
    apb_read(RegErrRecord0, record0);
    check(record0 == 0, $sformatf("ERR_RECORD0 %h with the log empty", record0));
    apb_write(RegErrPop, 32'h1);
    apb_read(RegErrStatus, status);
    check(status[4:0] == 0 && status[8], $sformatf("ERR_STATUS %h after a pop of an empty log", status));
    check(irq, "irq low with ERR_STATUS.OVERFLOW set");
    apb_write(RegErrStatus, 32'h100);
    error_log.overflow = 1'b0;
    apb_read(RegErrStatus, status);
    check(status == 0, $sformatf("ERR_STATUS %h after the overflow was cleared", status));
    wait_cycles(2);
    check(!irq, "irq high after the log was emptied and the overflow cleared");

    // write error from a range flush of a dirty device-bias line
    line_addr = class_addr(CLASS_DEV_BIAS, 3300) >> LineOffsetWidth;
    send(0, make_write({line_addr, 6'b0}, random_line(), '1));
    drain();
    inject_write_error(line_addr);
    range_op({line_addr, 6'b0}, {line_addr + 42'd1, 6'b0}, 1'b0);
    wait_quiet();
    begin
      err_expect_t record;
      record = line_record(ERR_AXI_WRITE, line_addr, 0);
      record.word_known = 1'b0;
      record.set = write_id_of.exists(line_addr) ? write_id_of[line_addr].index : 0;
      error_log.push(record);
    end
    apb_read(RegErrRecord1, record1);
    apb_read(RegErrRecord0, record0);
    check(record1[1:0] == AXI_SLVERR, $sformatf("write error resp %0d", record1[1:0]));
    check_log("write error", record0, record1);

    // poison received from device memory and from the host
    line_addr = class_addr(CLASS_DEV_BIAS, 3400) >> LineOffsetWidth;
    device_store.set_poison(line_addr, 1'b1);
    send(0, make_read({line_addr, 6'b0}));
    drain();
    begin
      err_expect_t record;
      record = line_record(ERR_POISON_IN, line_addr, 0);
      error_log.push(record);
    end
    line_addr = class_addr(CLASS_HOST, 3500) >> LineOffsetWidth;
    host_store.set_poison(line_addr, 1'b1);
    send(1 % Ports, make_read({line_addr, 6'b0}));
    drain();
    begin
      err_expect_t record;
      record = line_record(ERR_POISON_IN, line_addr, 0);
      error_log.push(record);
    end
    check(irq, "irq low with poison records held");
    apb_write(RegIrqEnable, 32'h0);
    wait_cycles(2);
    check(!irq, "irq high with IRQ_ENABLE clear");
    check_log("poison in", record0, record1);
    check_counters("error log");
    minimum_checks = 80;
  endtask

  // event counters and the group histogram
  task automatic test_counters();
    longint unsigned hits;
    longint unsigned misses;
    start_test();
    u_host.random_snoop_pct = 0;
    counters_clear();
    check_counters("after clear");

    // directed: groups of every size on fresh device-bias lines, each a miss, then a hit
    hits = 0;
    misses = 0;
    for (int n = 1; n <= Ports; n++) begin
      req_t group[$];
      logic [AddrWidth-1:0] word;
      word = class_addr(CLASS_DEV_BIAS, 100 + n) + 8;
      for (int i = 0; i < n; i++) begin
        group.push_back(make_atomic(opcode_e'(OP_LOAD + (i + n) % 11), 1'b1, word, 64'(i + 3)));
      end
      present_group(group);
      misses++;
      send(n % Ports, make_read(word));
      drain();
      hits++;
    end
    send(0, make_atomic(OP_CAS, 1'b1, class_addr(CLASS_DEV_BIAS, 101), 64'd9, 64'd0));
    drain();
    hits++;
    send(0, make_atomic(OP_ADD, 1'b1, class_addr(CLASS_DEV_BIAS, 101) + 4, 64'd1));
    send(0, make_atomic(OP_RSVD, 1'b1, class_addr(CLASS_DEV_BIAS, 101), 64'd1));
    send(0, make_write(class_addr(CLASS_DEV_BIAS, 102), random_line(), '1));
    drain();
    hits++;
    send(0, make_write(class_addr(CLASS_DEV_BIAS, 150), random_line(), 64'hFF));
    drain();
    misses++;
    check_counters("directed", 1'b1, hits, misses);

    // flips by command in both directions and one started by a snoop
    flip(class_addr(CLASS_HOST_BIAS, 64 * 40), 1'b1, 1'b1);
    flip(class_addr(CLASS_DEV_BIAS, 64 * 41), 1'b0, 1'b1);
    snoop_and_wait(class_addr(CLASS_DEV_BIAS, 64 * 42 + 3), SNP_INV);
    wait_quiet();
    wait_cycles(3000);
    counts.flips += 3;
    check_counters("flips");

    // random traffic with hot words and host messages
    u_host.exclusive_pct = 30;
    random_traffic(200, 1'b1);
    drain();
    close_slot(30);
    close_slot(31);
    wait_quiet();

    // which same-word atomics share a cycle at the router depends on credit stalls inside the
    // block, so only the sum over the histogram and the entry range are known here
    check_counters("random", 1'b0, 0, 0, 1'b0);

    // clear sets every counter to zero
    counters_clear();
    check_counters("second clear");
    read_back();
    minimum_checks = 100;
  endtask

  // chain histogram: an add misses and further adds join its MSHR before the fill; with
  // read_first a read misses ahead of the adds, which join the read's MSHR and ask for
  // ownership after it
  task automatic test_chain_counts(input bit read_first);
    int unsigned lengths[5] = '{1, 3, 5, 9, 17};
    longint unsigned value;
    longint unsigned expected[ChainBuckets];
    start_test();
    counters_clear();
    set_axi_latency(300);
    foreach (expected[b]) expected[b] = 0;
    foreach (lengths[i]) begin
      logic [AddrWidth-1:0] addr;
      addr = class_addr(CLASS_DEV_BIAS, 1600 + 64 * i);
      if (read_first) send(0, make_read(addr));
      for (int a = 0; a < lengths[i]; a++) begin
        send(0, make_atomic(OP_ADD, 1'b1, addr + 48'(8 * (a % WordsPerLine)), 64'(a + 1)));
      end
      drain();
      expected[chain_bucket(lengths[i])]++;
    end
    set_axi_latency(32);
    for (int b = 0; b < ChainBuckets; b++) begin
      read_counter(RegCntChain + 12'(8 * b), value);
      check_counter($sformatf("CNT_CHAIN_%0d", b), value, expected[b]);
    end
    read_back();
    minimum_checks = 20;
  endtask

  // self-test of the counter and error log models, run from the model self-test
  function automatic void selftest_maint_models();
    counter_model model_counts;
    err_log_model log_model;
    req_t request;
    err_expect_t record;
    model_counts = new;
    request = make_atomic(OP_ADD, 1'b1, DevBiasBase + 8, 64'd1);
    model_counts.note_request(request, 10);
    model_counts.note_request(request, 10);
    model_counts.note_request(make_atomic(OP_OR, 1'b1, DevBiasBase + 8, 64'd1), 10);
    model_counts.note_request(make_atomic(OP_ADD, 1'b1, DevBiasBase + 16, 64'd1), 10);
    model_counts.note_request(make_atomic(OP_CAS, 1'b1, DevBiasBase + 16, 64'd1), 10);
    model_counts.note_request(make_atomic(OP_ADD, 1'b1, DevBiasBase + 9, 64'd1), 10);
    model_counts.note_request(make_read(DevBiasBase), 11);
    model_counts.note_request(request, 11);
    model_counts.close_cycle();
    check(model_counts.group[3] == 1 && model_counts.group[1] == 2 && model_counts.entries == 5
          && model_counts.atomics == 6 && model_counts.reads == 1 && model_counts.combinable() == 5,
          $sformatf("self-test: counter model groups %0d %0d entries %0d atomics %0d",
                    model_counts.group[3], model_counts.group[1], model_counts.entries,
                    model_counts.atomics));
    check(chain_bucket(1) == 0 && chain_bucket(3) == 1 && chain_bucket(4) == 2
          && chain_bucket(15) == 3 && chain_bucket(16) == 4 && chain_bucket(0) == -1,
          "self-test: chain buckets");
    expect_errors_begin();
    check_counter("self-test CNT_GROUP_3", 2, model_counts.group[3]);
    expect_errors_end("a counter one above the model");

    log_model = new;
    record = line_record(ERR_DATA_CE, DevBiasBase >> LineOffsetWidth, 3);
    for (int i = 0; i < 17; i++) log_model.push(record);
    check(log_model.records.size() == 16 && log_model.overflow,
          "self-test: log model keeps 16 records and flags the overflow");
    check_record("self-test", log_model,
                 {1'b1, 7'b0, 8'(record.set), 1'b0, 3'd3, 4'd2, 4'(record.bank), 1'b0, 3'(ERR_DATA_CE)},
                 32'h0000_0011);
    expect_errors_begin();
    check_record("self-test", log_model,
                 {1'b1, 7'b0, 8'(record.set + 1), 1'b0, 3'd3, 4'd2, 4'(record.bank), 1'b0,
                  3'(ERR_DATA_CE)}, 32'h0000_0011);
    expect_errors_end("an error record with the wrong set");
    expect_errors_begin();
    check_record("self-test", log_model,
                 {1'b1, 7'b0, 8'(record.set), 1'b0, 3'd4, 4'd2, 4'(record.bank), 1'b0,
                  3'(ERR_DATA_CE)}, 32'h0000_0011);
    expect_errors_end("an error record with the wrong word");
    expect_errors_begin();
    check_record("self-test", log_model,
                 {1'b0, 7'b0, 8'(record.set), 1'b0, 3'd3, 4'd2, 4'(record.bank), 1'b0,
                  3'(ERR_TAG_CE)}, 32'h0000_0011);
    expect_errors_end("an error record with the wrong type and VALID clear");
  endfunction

  initial begin
    wait (test_go);
    if (test_name == "maint_traffic") begin
      test_matched = 1'b1;
      test_maint_traffic();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "ecc_errors") begin
      test_matched = 1'b1;
      test_ecc_errors();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "error_log") begin
      test_matched = 1'b1;
      test_error_log();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "counters") begin
      test_matched = 1'b1;
      test_counters();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "chain_counts") begin
      test_matched = 1'b1;
      test_chain_counts(1'b0);
      test_done = 1'b1;
    end
    if (test_name == "chain_counts_after_read") begin
      test_matched = 1'b1;
      test_chain_counts(1'b1);
      test_done = 1'b1;
    end
  end
