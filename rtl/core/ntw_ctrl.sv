module ntw_ctrl
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned GroupSizeWidth = 4
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic irq,

    // configuration
    input logic [Cfg.num_banks-1:0] bank_ctrl_sweep_done,
    output logic ctrl_port_enable,
    output logic [LineAddrWidth-1:0] ctrl_devmem_base,
    output logic [LineAddrWidth-1:0] ctrl_devmem_limit,
    output logic [AddrWidth-1:0] ctrl_bias_table_base,

    // range operations
    output logic [Cfg.num_banks-1:0] ctrl_bank_range_valid,
    input logic [Cfg.num_banks-1:0] bank_ctrl_range_ready,
    output range_op_t ctrl_bank_range,
    input logic [Cfg.num_banks-1:0] bank_ctrl_range_done,

    // bias flips
    output logic ctrl_bias_cmd_valid,
    input logic bias_ctrl_cmd_ready,
    output logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
    output logic ctrl_bias_cmd_to_device,
    // completion is taken from done, and busy also covers flips started by snoops
    /* verilator lint_off UNUSEDSIGNAL */
    input logic bias_ctrl_busy,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic bias_ctrl_done,
    input logic bias_ctrl_aborted,
    input logic bias_ctrl_event_flip,
    input logic bias_ctrl_event_flip_abort,

    // counters and error log
    input logic [Cfg.num_ports-1:0] router_ctrl_read,
    input logic [Cfg.num_ports-1:0] router_ctrl_write,
    input logic [Cfg.num_ports-1:0] router_ctrl_atomic,
    input logic [Cfg.num_ports-1:0][GroupSizeWidth-1:0] router_ctrl_group_size,
    input bank_events_t [Cfg.num_banks-1:0] bank_ctrl_events,
    input logic [Cfg.num_banks-1:0] bank_ctrl_err_valid,
    input err_rec_t [Cfg.num_banks-1:0] bank_ctrl_err,
    input logic [Cfg.num_banks-1:0] bank_ctrl_tag_err_valid,
    input err_rec_t [Cfg.num_banks-1:0] bank_ctrl_tag_err,
    input logic host_ctrl_err_valid,
    input err_rec_t host_ctrl_err,
    input logic host_ctrl_event_message,
    input logic host_ctrl_event_snoop,
    input logic [Cfg.num_axi-1:0] mem_ctrl_err_valid,
    input err_rec_t [Cfg.num_axi-1:0] mem_ctrl_err
);

  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountWidth = $clog2(LogDepth + 1);
  localparam int unsigned LogSources = 2 * Cfg.num_banks + 1 + Cfg.num_axi;
  localparam int unsigned Counters = 24;
  localparam int unsigned EventCounters = 11;
  localparam int unsigned GroupCounters = 8;
  localparam int unsigned ChainCounters = 5;
  localparam int unsigned PageWidth = AddrWidth - PageOffsetWidth;
  localparam logic [7:0] Revision = 8'h01;
  localparam logic [23:0] Magic = 24'h4E5457;
  localparam logic [7:0] BuildMshrs = 8'(Cfg.num_mshrs);
  localparam logic [7:0] BuildWays = 8'(Cfg.num_ways);
  localparam logic [7:0] BuildBanks = 8'(Cfg.num_banks);
  localparam logic [7:0] BuildPorts = 8'(Cfg.num_ports);

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegDevmemBaseLo = 12'h010;
  localparam logic [11:0] RegDevmemBaseHi = 12'h014;
  localparam logic [11:0] RegDevmemSizeLo = 12'h018;
  localparam logic [11:0] RegDevmemSizeHi = 12'h01C;
  localparam logic [11:0] RegBiasBaseLo = 12'h020;
  localparam logic [11:0] RegBiasBaseHi = 12'h024;
  localparam logic [11:0] RegRangeStartLo = 12'h030;
  localparam logic [11:0] RegRangeStartHi = 12'h034;
  localparam logic [11:0] RegRangeEndLo = 12'h038;
  localparam logic [11:0] RegRangeEndHi = 12'h03C;
  localparam logic [11:0] RegRangeCmd = 12'h040;
  localparam logic [11:0] RegRangeStatus = 12'h044;
  localparam logic [11:0] RegFlipPageLo = 12'h050;
  localparam logic [11:0] RegFlipPageHi = 12'h054;
  localparam logic [11:0] RegFlipCmd = 12'h058;
  localparam logic [11:0] RegFlipStatus = 12'h05C;
  localparam logic [11:0] RegIrqStatus = 12'h060;
  localparam logic [11:0] RegIrqEnable = 12'h064;
  localparam logic [11:0] RegErrStatus = 12'h080;
  localparam logic [11:0] RegErrRecord0 = 12'h084;
  localparam logic [11:0] RegErrRecord1 = 12'h088;
  localparam logic [11:0] RegErrPop = 12'h08C;
  localparam logic [11:0] RegCntCtrl = 12'h0F0;
  localparam logic [11:0] RegEventFirst = 12'h100;
  localparam logic [11:0] RegGroupFirst = 12'h180;
  localparam logic [11:0] RegChainFirst = 12'h1C0;

  // irq status bits
  localparam int unsigned IrqErr = 0;
  localparam int unsigned IrqRangeDone = 1;
  localparam int unsigned IrqFlipDone = 2;
  localparam int unsigned IrqBits = 3;

  // no wait states, but held low through reset
  logic pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  assign apb_pready = pready_q;

  logic access;
  logic write_access;
  logic read_access;

  assign access = apb_psel && apb_penable && pready_q;
  assign write_access = access && apb_pwrite;
  assign read_access = access && !apb_pwrite;

  // register state
  logic [PageWidth-1:0] devmem_base_q;
  logic [PageWidth-1:0] devmem_size_q;
  logic [LineAddrWidth-1:0] bias_base_q;
  logic [LineAddrWidth-1:0] range_start_q;
  logic [LineAddrWidth-1:0] range_end_q;
  logic [PageWidth-1:0] flip_page_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic irq_range_done_q;
  logic irq_flip_done_q;
  logic range_busy_q;
  logic range_invalidate_q;
  logic [Cfg.num_banks-1:0] range_pending_q;
  logic [Cfg.num_banks-1:0] range_done_q;
  logic flip_busy_q;
  logic flip_pending_q;
  logic flip_to_device_q;
  logic flip_done_q;
  logic flip_refused_q;
  logic flip_aborted_q;
  logic [31:0] capture_q;
  logic window_changed_q;
  logic [PageWidth-1:0] devmem_limit_q;
  logic port_enable_q;
  logic irq_q;
  logic [IrqBits-1:0] irq_status;

  // error log and counters
  logic log_valid;
  err_rec_t log_record;
  logic [LogCountWidth-1:0] log_count;
  logic log_overflow;
  logic log_pop;
  logic log_overflow_clear;
  logic counters_clear;
  logic [Counters-1:0][63:0] counter_value;

  // address decode
  logic [31:0] read_value;
  logic decode_hit;
  logic decode_writable;
  logic decode_busy;
  logic [4:0] counter_index;
  logic counter_hit;
  logic counter_high;

  always_comb begin
    counter_hit   = 1'b0;
    counter_index = '0;
    counter_high  = apb_paddr[2];
    if ((apb_paddr >= RegEventFirst) && (apb_paddr < RegEventFirst + 12'(8 * EventCounters))) begin
      counter_hit   = 1'b1;
      counter_index = 5'((apb_paddr - RegEventFirst) >> 3);
    end else if ((apb_paddr >= RegGroupFirst) &&
                 (apb_paddr < RegGroupFirst + 12'(8 * GroupCounters))) begin
      counter_hit   = 1'b1;
      counter_index = 5'(EventCounters) + 5'((apb_paddr - RegGroupFirst) >> 3);
    end else if ((apb_paddr >= RegChainFirst) &&
                 (apb_paddr < RegChainFirst + 12'(8 * ChainCounters))) begin
      counter_hit   = 1'b1;
      counter_index = 5'(EventCounters + GroupCounters) + 5'((apb_paddr - RegChainFirst) >> 3);
    end
  end

  always_comb begin
    read_value = '0;
    decode_hit = 1'b1;
    decode_writable = 1'b1;
    decode_busy = 1'b0;
    unique case (apb_paddr)
      RegId: begin
        read_value = {Magic, Revision};
        decode_writable = 1'b0;
      end
      RegBuild: begin
        read_value = {BuildMshrs, BuildWays, BuildBanks, BuildPorts};
        decode_writable = 1'b0;
      end
      RegDevmemBaseLo: read_value = {devmem_base_q[19:0], 12'd0};
      RegDevmemBaseHi: read_value = {16'd0, devmem_base_q[35:20]};
      RegDevmemSizeLo: read_value = {devmem_size_q[19:0], 12'd0};
      RegDevmemSizeHi: read_value = {16'd0, devmem_size_q[35:20]};
      RegBiasBaseLo: read_value = {bias_base_q[25:0], 6'd0};
      RegBiasBaseHi: read_value = {16'd0, bias_base_q[41:26]};
      RegRangeStartLo: read_value = {range_start_q[25:0], 6'd0};
      RegRangeStartHi: read_value = {16'd0, range_start_q[41:26]};
      RegRangeEndLo: read_value = {range_end_q[25:0], 6'd0};
      RegRangeEndHi: read_value = {16'd0, range_end_q[41:26]};
      RegRangeCmd: decode_busy = range_busy_q && apb_pwdata[0];
      RegRangeStatus: begin
        read_value = {31'd0, range_busy_q};
        decode_writable = 1'b0;
      end
      RegFlipPageLo: read_value = {flip_page_q[19:0], 12'd0};
      RegFlipPageHi: read_value = {16'd0, flip_page_q[35:20]};
      RegFlipCmd: decode_busy = flip_busy_q && apb_pwdata[0];
      RegFlipStatus: begin
        read_value = {28'd0, flip_aborted_q, flip_refused_q, flip_done_q, flip_busy_q};
        decode_writable = 1'b0;
      end
      RegIrqStatus: read_value = {29'd0, irq_status};
      RegIrqEnable: read_value = {29'd0, irq_enable_q};
      RegErrStatus: read_value = {23'd0, log_overflow, 3'd0, log_count};
      RegErrRecord0: begin
        if (log_valid) begin
          read_value = {
            1'b1,
            7'd0,
            log_record.set,
            1'b0,
            log_record.word,
            log_record.way,
            log_record.bank,
            1'b0,
            log_record.kind
          };
        end
        decode_writable = 1'b0;
      end
      RegErrRecord1: begin
        if (log_valid) begin
          read_value = {24'd0, log_record.syndrome};
        end
        decode_writable = 1'b0;
      end
      RegErrPop: read_value = '0;
      RegCntCtrl: read_value = '0;
      default: begin
        decode_hit = counter_hit;
        decode_writable = 1'b0;
        if (counter_hit) begin
          read_value = counter_high ? capture_q : counter_value[counter_index][31:0];
        end
      end
    endcase
  end

  // refused transfers have no effect
  logic transfer_error;
  logic write_fire;

  assign transfer_error = !decode_hit ||
                          (apb_paddr[1:0] != 2'd0) ||
                          (apb_pwrite && ((apb_pstrb != 4'hF) || !decode_writable || decode_busy));
  assign write_fire = write_access && !transfer_error;

  assign apb_pslverr = access && transfer_error;
  assign apb_prdata = (read_access && !transfer_error) ? read_value : '0;

  logic range_go;
  logic range_empty;
  logic flip_go;
  logic flip_inside;
  logic range_complete;
  logic flip_complete;

  assign range_go = write_fire && (apb_paddr == RegRangeCmd) && apb_pwdata[0];
  assign range_empty = (range_end_q <= range_start_q);
  assign flip_go = write_fire && (apb_paddr == RegFlipCmd) && apb_pwdata[0];
  assign flip_inside = (flip_page_q >= devmem_base_q) &&
                       ((flip_page_q - devmem_base_q) < devmem_size_q);
  assign range_complete = range_busy_q &&
                          (range_pending_q == '0) &&
                          (range_done_q == {Cfg.num_banks{1'b1}});
  assign flip_complete = flip_busy_q && !flip_pending_q && bias_ctrl_done;
  assign log_pop = write_fire && (apb_paddr == RegErrPop) && apb_pwdata[0];
  assign log_overflow_clear = write_fire && (apb_paddr == RegErrStatus) && apb_pwdata[8];
  assign counters_clear = write_fire && (apb_paddr == RegCntCtrl) && apb_pwdata[0];

  // configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      devmem_base_q <= '0;
      devmem_size_q <= '0;
      bias_base_q   <= '0;
      range_start_q <= '0;
      range_end_q   <= '0;
      flip_page_q   <= '0;
      irq_enable_q  <= '0;
    end else if (write_fire) begin
      unique case (apb_paddr)
        RegDevmemBaseLo: devmem_base_q[19:0] <= apb_pwdata[31:12];
        RegDevmemBaseHi: devmem_base_q[35:20] <= apb_pwdata[15:0];
        RegDevmemSizeLo: devmem_size_q[19:0] <= apb_pwdata[31:12];
        RegDevmemSizeHi: devmem_size_q[35:20] <= apb_pwdata[15:0];
        RegBiasBaseLo: bias_base_q[25:0] <= apb_pwdata[31:6];
        RegBiasBaseHi: bias_base_q[41:26] <= apb_pwdata[15:0];
        RegRangeStartLo: range_start_q[25:0] <= apb_pwdata[31:6];
        RegRangeStartHi: range_start_q[41:26] <= apb_pwdata[15:0];
        RegRangeEndLo: range_end_q[25:0] <= apb_pwdata[31:6];
        RegRangeEndHi: range_end_q[41:26] <= apb_pwdata[15:0];
        RegFlipPageLo: flip_page_q[19:0] <= apb_pwdata[31:12];
        RegFlipPageHi: flip_page_q[35:20] <= apb_pwdata[15:0];
        RegIrqEnable: irq_enable_q <= apb_pwdata[IrqBits-1:0];
        default: ;
      endcase
    end
  end

  // window end, registered off the bank lookup path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_changed_q <= 1'b0;
      devmem_limit_q   <= '0;
    end else begin
      window_changed_q <= write_fire && (apb_paddr inside {RegDevmemBaseLo, RegDevmemBaseHi,
                                                           RegDevmemSizeLo, RegDevmemSizeHi});
      if (window_changed_q) begin
        devmem_limit_q <= devmem_base_q + devmem_size_q;
      end
    end
  end

  assign ctrl_devmem_base = {devmem_base_q, 6'd0};
  assign ctrl_devmem_limit = {devmem_limit_q, 6'd0};
  assign ctrl_bias_table_base = {bias_base_q, 6'd0};

  // range command, broadcast to every bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_busy_q <= 1'b0;
      range_invalidate_q <= 1'b0;
      range_pending_q <= '0;
      range_done_q <= '0;
    end else begin
      if (range_go) begin
        range_invalidate_q <= apb_pwdata[1];
      end
      if (range_go && !range_empty) begin
        range_busy_q <= 1'b1;
        range_pending_q <= '1;
        range_done_q <= '0;
      end else begin
        if (range_complete) begin
          range_busy_q <= 1'b0;
        end
        range_pending_q <= range_pending_q & ~bank_ctrl_range_ready;
        range_done_q <= range_done_q | (bank_ctrl_range_done & (~range_pending_q | bank_ctrl_range_ready));
      end
    end
  end

  assign ctrl_bank_range_valid = range_pending_q;
  assign ctrl_bank_range.start_line = range_start_q;
  assign ctrl_bank_range.end_line = range_end_q;
  assign ctrl_bank_range.invalidate = range_invalidate_q;

  // flip command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_busy_q <= 1'b0;
      flip_pending_q <= 1'b0;
      flip_to_device_q <= 1'b0;
      flip_done_q <= 1'b0;
      flip_refused_q <= 1'b0;
      flip_aborted_q <= 1'b0;
    end else begin
      if (flip_go) begin
        flip_to_device_q <= apb_pwdata[1];
        flip_busy_q <= flip_inside;
        flip_pending_q <= flip_inside;
        flip_done_q <= !flip_inside;
        flip_refused_q <= !flip_inside;
        flip_aborted_q <= 1'b0;
      end else begin
        if (flip_pending_q && bias_ctrl_cmd_ready) begin
          flip_pending_q <= 1'b0;
        end
        if (flip_complete) begin
          flip_busy_q <= 1'b0;
          flip_done_q <= 1'b1;
          flip_aborted_q <= bias_ctrl_aborted;
        end
      end
    end
  end

  assign ctrl_bias_cmd_valid = flip_pending_q;
  assign ctrl_bias_cmd_page = flip_page_q;
  assign ctrl_bias_cmd_to_device = flip_to_device_q;

  // interrupt causes; a cause set with its clear stays set
  logic range_done_set;
  logic flip_done_set;
  logic irq_clear_write;

  assign range_done_set  = range_complete || (range_go && range_empty);
  assign flip_done_set   = flip_complete || (flip_go && !flip_inside);
  assign irq_clear_write = write_fire && (apb_paddr == RegIrqStatus);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_range_done_q <= 1'b0;
      irq_flip_done_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      if (range_done_set) begin
        irq_range_done_q <= 1'b1;
      end else if (irq_clear_write && apb_pwdata[IrqRangeDone]) begin
        irq_range_done_q <= 1'b0;
      end
      if (flip_done_set) begin
        irq_flip_done_q <= 1'b1;
      end else if (irq_clear_write && apb_pwdata[IrqFlipDone]) begin
        irq_flip_done_q <= 1'b0;
      end
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  always_comb begin
    irq_status = '0;
    irq_status[IrqErr] = log_valid || log_overflow;
    irq_status[IrqRangeDone] = irq_range_done_q;
    irq_status[IrqFlipDone] = irq_flip_done_q;
  end

  assign irq = irq_q;

  // counter high halves are captured by the low-half read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
    end else if (read_access && counter_hit && !counter_high && !transfer_error) begin
      capture_q <= counter_value[counter_index][63:32];
    end
  end

  // ports open once every bank has swept its tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= &bank_ctrl_sweep_done;
    end
  end

  assign ctrl_port_enable = port_enable_q;

  ntw_ctrl_log #(
      .Sources(LogSources),
      .Depth  (LogDepth)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .source_log_valid({
        mem_ctrl_err_valid, host_ctrl_err_valid, bank_ctrl_tag_err_valid, bank_ctrl_err_valid
      }),
      .source_log_record({mem_ctrl_err, host_ctrl_err, bank_ctrl_tag_err, bank_ctrl_err}),
      .ctrl_log_pop(log_pop),
      .ctrl_log_overflow_clear(log_overflow_clear),
      .log_ctrl_valid(log_valid),
      .log_ctrl_record(log_record),
      .log_ctrl_count(log_count),
      .log_ctrl_overflow(log_overflow)
  );

  ntw_ctrl_counters #(
      .Cfg(Cfg),
      .Counters(Counters)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_counters_clear(counters_clear),
      .router_ctrl_read(router_ctrl_read),
      .router_ctrl_write(router_ctrl_write),
      .router_ctrl_atomic(router_ctrl_atomic),
      .router_ctrl_group_size(router_ctrl_group_size),
      .bank_ctrl_events(bank_ctrl_events),
      .host_ctrl_event_message(host_ctrl_event_message),
      .host_ctrl_event_snoop(host_ctrl_event_snoop),
      .bias_ctrl_event_flip(bias_ctrl_event_flip),
      .bias_ctrl_event_flip_abort(bias_ctrl_event_flip_abort),
      .counters_ctrl_value(counter_value)
  );

endmodule
