module ntw_host_agent
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_host_enable,
    input logic [LineAddrWidth-1:0] ctrl_host_devmem_base,
    input logic [LineAddrWidth-1:0] ctrl_host_devmem_limit,

    // host link
    output logic host_req_valid,
    input logic host_req_ready,
    output host_req_t host_req,
    output logic host_wb_valid,
    input logic host_wb_ready,
    output host_wb_t host_wb,
    input logic host_rsp_valid,
    output logic host_rsp_ready,
    input host_rsp_t host_rsp,
    input logic host_ack_valid,
    output logic host_ack_ready,
    input host_ack_t host_ack,
    input logic host_snp_valid,
    output logic host_snp_ready,
    input host_snp_t host_snp,
    output logic host_snp_rsp_valid,
    input logic host_snp_rsp_ready,
    output host_snp_rsp_t host_snp_rsp,

    // banks
    input logic [Cfg.num_banks-1:0] bank_host_req_valid,
    output logic [Cfg.num_banks-1:0] host_bank_req_ready,
    input host_req_t [Cfg.num_banks-1:0] bank_host_req,
    input logic [Cfg.num_banks-1:0] bank_host_wb_valid,
    output logic [Cfg.num_banks-1:0] host_bank_wb_ready,
    input host_wb_t [Cfg.num_banks-1:0] bank_host_wb,
    output logic [Cfg.num_banks-1:0] host_bank_rsp_valid,
    output host_rsp_t [Cfg.num_banks-1:0] host_bank_rsp,
    output logic [Cfg.num_banks-1:0] host_bank_ack_valid,
    output logic [Cfg.num_banks-1:0][EvictIdWidth-1:0] host_bank_ack_entry,
    output logic [Cfg.num_banks-1:0] host_bank_snp_valid,
    input logic [Cfg.num_banks-1:0] bank_host_snp_ready,
    output host_snp_t [Cfg.num_banks-1:0] host_bank_snp,
    input logic [Cfg.num_banks-1:0] bank_host_snp_rsp_valid,
    output logic [Cfg.num_banks-1:0] host_bank_snp_rsp_ready,
    input host_snp_rsp_t [Cfg.num_banks-1:0] bank_host_snp_rsp,

    // bias checks of snooped device-memory pages, answered by snoop id
    output logic host_bias_req_valid,
    input logic bias_host_req_ready,
    output logic [PageAddrWidth-1:0] host_bias_req_page,
    output logic [SnoopIdWidth-1:0] host_bias_req_id,
    input logic bias_host_rsp_valid,
    input logic bias_host_rsp_device,
    input logic [SnoopIdWidth-1:0] bias_host_rsp_id,
    input logic [PageAddrWidth-1:0] bias_host_hold_page,
    output logic host_bias_page_busy,
    input logic [SnoopIdWidth:0] bias_host_record_free,
    output logic [SnoopIdWidth:0] host_bias_record_claim,

    // errors and counters
    output logic host_ctrl_err_valid,
    output err_rec_t host_ctrl_err,
    output logic host_ctrl_event_message,
    output logic host_ctrl_event_snoop
);

  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned IdEntries = 1 << HostIdWidth;
  localparam int unsigned AckSlotWidth = BankIdWidth + EvictIdWidth;
  localparam int unsigned AckSlots = 1 << AckSlotWidth;
  localparam int unsigned SnoopSlots = 1 << SnoopIdWidth;
  localparam int unsigned PageLineBits = PageOffsetWidth - LineOffsetWidth;

  typedef struct packed {
    host_req_op_e op;
    logic host_memory;
  } wait_info_t;

  function automatic logic in_devmem(input logic [LineAddrWidth-1:0] line_addr);
    return (line_addr >= ctrl_host_devmem_base) && (line_addr < ctrl_host_devmem_limit);
  endfunction

  function automatic logic grant_allowed(input host_req_op_e request, input host_rsp_op_e response);
    case (request)
      HREQ_RD_SHARED: return response inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M};
      default: return response inside {HRSP_GRANT_E, HRSP_GRANT_M};
    endcase
  endfunction

  // eviction entries of all banks, one acknowledge slot each
  function automatic logic [AckSlotWidth-1:0] ack_slot(input logic [BankIdWidth-1:0] bank,
                                                       input logic [EvictIdWidth-1:0] entry);
    return {bank, entry};
  endfunction

  // requests: round robin over the banks, a snoop check, then the output register
  logic req_load;
  host_req_t req_next;
  logic req_check_valid;
  logic req_check_ready;
  host_req_t req_check;

  ntw_rr_arb_reg #(
      .T(host_req_t),
      .Width(Banks)
  ) u_req_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(ctrl_host_enable),
      .in_valid(bank_host_req_valid),
      .in_ready(host_bank_req_ready),
      .in_data(bank_host_req),
      .load(req_load),
      .load_data(req_next),
      .out_valid(req_check_valid),
      .out_ready(req_check_ready),
      .out_data(req_check)
  );

  assign host_ctrl_event_message = host_req_valid && host_req_ready;

  // writebacks: their own round robin and output register
  logic wb_load;
  // only the id of the winner is needed here, for its acknowledgement slot
  /* verilator lint_off UNUSEDSIGNAL */
  host_wb_t wb_next;
  /* verilator lint_on UNUSEDSIGNAL */

  ntw_rr_arb_reg #(
      .T(host_wb_t),
      .Width(Banks)
  ) u_wb_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(ctrl_host_enable),
      .in_valid(bank_host_wb_valid),
      .in_ready(host_bank_wb_ready),
      .in_data(bank_host_wb),
      .load(wb_load),
      .load_data(wb_next),
      .out_valid(host_wb_valid),
      .out_ready(host_wb_ready),
      .out_data(host_wb)
  );

  // table of request ids waiting for a response
  logic [IdEntries-1:0] waiting_q;
  wait_info_t wait_write;
  wait_info_t wait_read;

  assign wait_write.op = req_next.op;
  assign wait_write.host_memory = !in_devmem(req_next.line_addr);

  ntw_ram_1r1w #(
      .Width($bits(wait_info_t)),
      .Depth(IdEntries)
  ) u_wait_info (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(host_rsp_valid && host_rsp_ready),
      .read_addr(host_rsp.id),
      .read_data(wait_read),
      .write_enable(req_load),
      .write_addr(req_next.id),
      .write_mask(1'b1),
      .write_data(wait_write)
  );

  // responses: checked against the table, then routed by id
  logic rsp_valid_q;
  host_rsp_t rsp_q;
  logic rsp_waiting;
  logic rsp_data_ok;
  logic rsp_good;
  logic rsp_bad;

  assign host_rsp_ready = ctrl_host_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= host_rsp_valid && host_rsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (host_rsp_valid && host_rsp_ready) begin
      rsp_q <= host_rsp;
    end
  end

  // an upgrade may be granted without data, other host memory grants carry it
  assign rsp_waiting = (rsp_q.id.kind != 2'd3) && waiting_q[rsp_q.id];
  assign rsp_data_ok = !wait_read.host_memory || rsp_q.has_data || (wait_read.op == HREQ_UPGRADE);
  assign rsp_good = rsp_valid_q && rsp_waiting && grant_allowed(
      wait_read.op, rsp_q.op
  ) && rsp_data_ok;
  assign rsp_bad = rsp_valid_q && !rsp_good;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      host_bank_rsp_valid[bank] = rsp_good && (rsp_q.id.bank == BankIdWidth'(bank));
      host_bank_rsp[bank] = rsp_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      if (rsp_good) begin
        waiting_q[rsp_q.id] <= 1'b0;
      end
      if (req_load) begin
        waiting_q[req_next.id] <= 1'b1;
      end
    end
  end

  // writeback acknowledgements: checked against the slots, then routed by id
  logic [AckSlots-1:0] ack_waiting_q;
  logic ack_valid_q;
  host_ack_t ack_q;
  logic [AckSlotWidth-1:0] ack_slot_q;
  logic ack_good;
  logic ack_bad;

  assign host_ack_ready = ctrl_host_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
    end else begin
      ack_valid_q <= host_ack_valid && host_ack_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (host_ack_valid && host_ack_ready) begin
      ack_q <= host_ack;
    end
  end

  assign ack_slot_q = ack_slot(ack_q.id.bank, ack_q.id.index[EvictIdWidth-1:0]);
  assign ack_good = ack_valid_q && (ack_q.id.kind == HID_EVICT)
      && (ack_q.id.index[MshrIdWidth-1:EvictIdWidth] == '0) && ack_waiting_q[ack_slot_q];
  assign ack_bad  = ack_valid_q && !ack_good;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      host_bank_ack_valid[bank] = ack_good && (ack_q.id.bank == BankIdWidth'(bank));
      host_bank_ack_entry[bank] = ack_q.id.index[EvictIdWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_waiting_q <= '0;
    end else begin
      if (ack_good) begin
        ack_waiting_q[ack_slot_q] <= 1'b0;
      end
      if (wb_load) begin
        ack_waiting_q[ack_slot(wb_next.id.bank, wb_next.id.index[EvictIdWidth-1:0])] <= 1'b1;
      end
    end
  end

  // an unexpected acknowledgement that meets a response error waits a cycle for the log port
  logic ack_err_valid_q;
  host_ack_t ack_err_q;
  logic ack_err_log;

  assign ack_err_log = ack_err_valid_q && !rsp_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_err_valid_q <= 1'b0;
    end else if (ack_bad) begin
      ack_err_valid_q <= 1'b1;
    end else if (ack_err_log) begin
      ack_err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_bad) begin
      ack_err_q <= ack_q;
    end
  end

  // snoops: input register, open-snoop table, bias checks
  logic snp_valid_q;
  host_snp_t snp_q;
  logic snp_advance;
  logic snp_duplicate;
  logic snp_devmem;
  logic snp_drop;
  logic snp_enter;
  logic check_room;
  logic [SnoopSlots-1:0] open_q;
  logic [SnoopSlots-1:0] open_checked_q;
  logic [SnoopSlots-1:0] open_host_bias_q;
  logic [SnoopSlots-1:0] open_device_line_q;
  logic [SnoopSlots-1:0] open_ready_q;
  host_snp_t open_snp_q[SnoopSlots];
  logic [LineAddrWidth-1:0] open_line_q[SnoopSlots];
  logic [SnoopSlots-1:0][Banks-1:0] open_bank_q;
  logic open_close;
  logic [SnoopIdWidth-1:0] open_close_id;

  logic [Banks-1:0] snp_out_valid_q;
  host_snp_t snp_out_q[Banks];
  logic [Banks-1:0] snp_out_free;
  logic [Banks-1:0] snp_out_load;
  logic [SnoopSlots-1:0] forward_request;
  logic [SnoopSlots-1:0] forward_grant;
  logic forward_load;
  logic [SnoopIdWidth-1:0] forward_id;
  host_snp_t forward_snp;

  // the record of snoop-started pages keeps a place for every snoop from its transfer to its
  // bias check's answer, so a check never waits for room and no device-bias page is missed
  logic [SnoopIdWidth:0] record_claim_q;
  logic [SnoopIdWidth:0] record_claim;
  logic record_full;

  assign record_claim = record_claim_q + (SnoopIdWidth + 1)'(snp_valid_q);
  assign record_full = (record_claim >= bias_host_record_free);
  assign host_bias_record_claim = record_claim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_claim_q <= '0;
    end else begin
      record_claim_q <= record_claim_q + (SnoopIdWidth + 1)'(snp_enter && snp_devmem)
          - (SnoopIdWidth + 1)'(bias_host_rsp_valid);
    end
  end

  assign host_snp_ready = ctrl_host_enable && (!snp_valid_q || snp_advance) && !record_full;
  assign host_ctrl_event_snoop = host_snp_valid && host_snp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_valid_q <= 1'b0;
    end else if (host_snp_valid && host_snp_ready) begin
      snp_valid_q <= 1'b1;
    end else if (snp_advance) begin
      snp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (host_snp_valid && host_snp_ready) begin
      snp_q <= host_snp;
    end
  end

  // a second snoop to a line, or a reused id, is unexpected; the check is made
  // as the snoop is taken, with snoops answered in that cycle already closed
  logic snp_duplicate_q;
  logic snp_duplicate_in;

  always_comb begin
    snp_duplicate_in = open_q[host_snp.id] && !(open_close && (open_close_id == host_snp.id));
    for (int unsigned slot = 0; slot < SnoopSlots; slot++) begin
      if (open_q[slot] && (open_line_q[slot] == host_snp.line_addr)
          && !(open_close && (open_close_id == SnoopIdWidth'(slot)))) begin
        snp_duplicate_in = 1'b1;
      end
    end
    if (snp_valid_q && !snp_duplicate && ((snp_q.line_addr == host_snp.line_addr)
                                          || (snp_q.id == host_snp.id))) begin
      snp_duplicate_in = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (host_snp_valid && host_snp_ready) begin
      snp_duplicate_q <= snp_duplicate_in;
    end
  end

  assign snp_duplicate = snp_duplicate_q;
  assign snp_devmem = in_devmem(snp_q.line_addr);

  // response and acknowledgement errors take the log port first, and the snoop waits
  assign snp_drop = snp_valid_q && snp_duplicate && !rsp_bad && !ack_err_valid_q;
  assign snp_enter = snp_valid_q && !snp_duplicate && (!snp_devmem || check_room);
  assign snp_advance = snp_drop || snp_enter;

  // device memory snoops queue for their bias checks, which are pipelined in the tracker and
  // answered by id in any order; there is a place for every open snoop
  typedef struct packed {
    logic [SnoopIdWidth-1:0] id;
    logic [PageAddrWidth-1:0] page;
  } check_t;

  logic check_valid;
  check_t check_in;
  check_t check_head;
  logic [$clog2(SnoopSlots + 1)-1:0] unused_check_count;
  logic unused_check;

  assign check_in.id = snp_q.id;
  assign check_in.page = snp_q.line_addr[LineAddrWidth-1:PageLineBits];

  ntw_fifo #(
      .T(check_t),
      .Depth(SnoopSlots)
  ) u_check_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(snp_enter && snp_devmem),
      .push_ready(check_room),
      .push_data(check_in),
      .pop_valid(check_valid),
      .pop_ready(bias_host_req_ready),
      .pop_data(check_head),
      .count(unused_check_count)
  );

  assign host_bias_req_valid = check_valid;
  assign unused_check = ^unused_check_count;
  assign host_bias_req_page = check_head.page;
  assign host_bias_req_id = check_head.id;

  // open snoops: entered, checked, and ready for their bank until sent there; closed when
  // their response goes to the host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      open_checked_q <= '0;
      open_host_bias_q <= '0;
      open_device_line_q <= '0;
      open_ready_q <= '0;
    end else begin
      if (open_close) begin
        open_q[open_close_id] <= 1'b0;
        open_checked_q[open_close_id] <= 1'b0;
      end
      if (snp_out_load != '0) begin
        open_ready_q[forward_id] <= 1'b0;
      end
      if (bias_host_rsp_valid) begin
        open_ready_q[bias_host_rsp_id] <= 1'b1;
        open_checked_q[bias_host_rsp_id] <= 1'b1;
        open_host_bias_q[bias_host_rsp_id] <= !bias_host_rsp_device;
      end
      if (snp_enter) begin
        open_q[snp_q.id] <= 1'b1;
        open_ready_q[snp_q.id] <= !snp_devmem;
        open_device_line_q[snp_q.id] <= snp_devmem;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snp_enter) begin
      open_snp_q[snp_q.id] <= snp_q;
      open_line_q[snp_q.id] <= snp_q.line_addr;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        open_bank_q[snp_q.id][bank] <= (bank_of(snp_q.line_addr, BankBits) == BankIdWidth'(bank));
      end
    end
  end

  // checked snoops go to their bank's register, round robin over the ids

  always_comb begin
    for (int unsigned slot = 0; slot < SnoopSlots; slot++) begin
      forward_request[slot] = open_ready_q[slot] && ((open_bank_q[slot] & snp_out_free) != '0);
    end
    forward_id = '0;
    for (int unsigned slot = 0; slot < SnoopSlots; slot++) begin
      if (forward_grant[slot]) begin
        forward_id |= SnoopIdWidth'(slot);
      end
    end
  end

  assign forward_load = (forward_request != '0);
  assign forward_snp  = open_snp_q[forward_id];

  ntw_rr_arb #(
      .Width(SnoopSlots)
  ) u_forward_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(forward_request),
      .advance(forward_load),
      .grant(forward_grant)
  );

  // host-bias snoops of the page of a flip to device bias, from their check until their answer
  logic page_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_busy_q <= 1'b0;
    end else begin
      page_busy_q <= 1'b0;
      for (int unsigned slot = 0; slot < SnoopSlots; slot++) begin
        if (open_device_line_q[slot] && open_checked_q[slot] && open_host_bias_q[slot]
            && (open_line_q[slot][LineAddrWidth-1:PageLineBits] == bias_host_hold_page)) begin
          page_busy_q <= 1'b1;
        end
      end
    end
  end

  assign host_bias_page_busy = page_busy_q;

  // per-bank snoop registers
  for (genvar bank = 0; bank < Banks; bank++) begin : g_snp_out_free
    assign snp_out_free[bank] = !snp_out_valid_q[bank] || bank_host_snp_ready[bank];
    assign snp_out_load[bank] = forward_load && open_bank_q[forward_id][bank];
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_snp_out
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snp_out_valid_q[bank] <= 1'b0;
      end else if (snp_out_load[bank]) begin
        snp_out_valid_q[bank] <= 1'b1;
      end else if (bank_host_snp_ready[bank]) begin
        snp_out_valid_q[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (snp_out_load[bank]) begin
        snp_out_q[bank] <= forward_snp;
      end
    end

    assign host_bank_snp_valid[bank] = snp_out_valid_q[bank];
    assign host_bank_snp[bank] = snp_out_q[bank];
  end

  // snoop responses: round robin over the banks into the output register
  logic unused_snp_rsp_load;
  host_snp_rsp_t unused_snp_rsp_next;

  ntw_rr_arb_reg #(
      .T(host_snp_rsp_t),
      .Width(Banks)
  ) u_snp_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .in_valid(bank_host_snp_rsp_valid),
      .in_ready(host_bank_snp_rsp_ready),
      .in_data(bank_host_snp_rsp),
      .load(unused_snp_rsp_load),
      .load_data(unused_snp_rsp_next),
      .out_valid(host_snp_rsp_valid),
      .out_ready(host_snp_rsp_ready),
      .out_data(host_snp_rsp)
  );

  assign open_close = host_snp_rsp_valid && host_snp_rsp_ready;
  assign open_close_id = host_snp_rsp.id;

  // request output register, held behind snoops of its line
  logic [SnoopSlots-1:0] req_snoop_match;
  logic [SnoopSlots-1:0] req_snoop_close;
  logic [SnoopSlots-1:0] out_wait_q;
  logic [SnoopSlots-1:0] out_wait_next;
  logic out_valid_q;
  logic out_present_q;
  host_req_t out_req_q;
  logic out_send;
  logic out_free;
  logic out_load;
  logic out_valid_next;

  // The answer of a snoop open at the check may carry the line's dirty data, and the snoop
  // response channel is not ordered against the request channel. So the request is not
  // presented until each such snoop has been answered on the host link. A snoop opened later
  // reached its bank after the request left it, when the bank held no dirty copy of the line.
  always_comb begin
    for (int unsigned slot = 0; slot < SnoopSlots; slot++) begin
      req_snoop_match[slot] = open_q[slot] && (open_line_q[slot] == req_check.line_addr);
    end
  end

  assign req_snoop_close = open_close ? (SnoopSlots'(1) << open_close_id) : '0;

  assign out_send = host_req_valid && host_req_ready;
  assign out_free = !out_valid_q || out_send;
  assign req_check_ready = out_free;
  assign out_load = req_check_valid && out_free;
  assign out_valid_next = out_load || (out_valid_q && !out_send);
  assign out_wait_next = (out_load ? req_snoop_match : out_wait_q) & ~req_snoop_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_present_q <= 1'b0;
      out_wait_q <= '0;
    end else begin
      out_valid_q   <= out_valid_next;
      out_present_q <= out_valid_next && (out_wait_next == '0);
      if (out_load || out_valid_q) begin
        out_wait_q <= out_wait_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_req_q <= req_check;
    end
  end

  assign host_req_valid = out_present_q;
  assign host_req = out_req_q;

  // unexpected messages
  always_comb begin
    host_ctrl_err_valid = rsp_bad || ack_err_log || snp_drop;
    host_ctrl_err = '0;
    host_ctrl_err.kind = ERR_HOST_UNEXP;
    if (rsp_bad) begin
      host_ctrl_err.bank = rsp_q.id.bank;
      host_ctrl_err.set  = SetIdxWidth'({rsp_q.id.kind, rsp_q.id.index});
      host_ctrl_err.way  = WayIdxWidth'(rsp_q.op);
    end else if (ack_err_log) begin
      host_ctrl_err.bank = ack_err_q.id.bank;
      host_ctrl_err.set  = SetIdxWidth'({ack_err_q.id.kind, ack_err_q.id.index});
      host_ctrl_err.way  = {2'b01, 2'b00};
    end else begin
      host_ctrl_err.bank = bank_of(snp_q.line_addr, BankBits);
      host_ctrl_err.set  = set_of(snp_q.line_addr, BankBits, line_set_bits(Cfg));
      host_ctrl_err.way  = {1'b1, 2'b00, snp_q.op};
    end
  end

endmodule
