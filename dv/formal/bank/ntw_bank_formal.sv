module ntw_bank_formal
  import ntw_pkg::*;
#(
`ifdef BANK_ONE_SET
    parameter cfg_t Cfg = '{
        num_ports: 2,
        num_banks: 1,
        num_ways: 2,
        num_sets: 1,
        num_mshrs: 2,
        cbuf_entries: 4,
        replay_entries: 4,
        evict_entries: 2,
        num_axi: 1,
        axi_reads: 4,
        queue_depth: 4,
        bias_entries: 4,
        bias_copies: 1,
        word_width: 4
    },
`elsif BANK_PROGRESS
    parameter cfg_t Cfg = '{
        num_ports: 2,
        num_banks: 1,
        num_ways: 2,
        num_sets: 1,
        num_mshrs: 2,
        cbuf_entries: 2,
        replay_entries: 2,
        evict_entries: 2,
        num_axi: 1,
        axi_reads: 4,
        queue_depth: 4,
        bias_entries: 4,
        bias_copies: 1,
        word_width: 4
    },
`else
    parameter cfg_t Cfg = CfgFormal,
`endif
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned Evicts = Cfg.evict_entries
) (
    input logic clk,

    // queue head: a single read, write or 64-bit add from one port
    input logic entry_valid,
    input logic [1:0] entry_set,
    input logic [1:0] entry_tag,
    input logic [WordIdxWidth-1:0] entry_word,
    input logic entry_port,
    input logic [1:0] entry_kind,
    input logic [ReqTagWidth-1:0] entry_tag_id,

    // response lanes
    input logic [Ports-1:0] port_bank_rsp_ready,

    // host
    input logic host_bank_req_ready,
    input logic host_bank_rsp_valid,
    input host_id_t host_rsp_id,
    input logic host_rsp_exclusive,
    input logic host_rsp_modified,
    input logic host_bank_snp_valid,
    input snoop_op_e snoop_op,
    input logic snoop_id,
    input logic [1:0] snoop_set,
    input logic [1:0] snoop_tag,
    input logic host_bank_snp_rsp_ready,

    // device memory and bias tracker
    input logic mem_bank_rd_ready,
    input logic mem_bank_rd_valid,
    input logic [MshrIdWidth-1:0] mem_rd_index,
    input logic mem_bank_wr_ready,
    input logic mem_bank_wr_rsp_valid,
    input logic [MshrIdWidth-1:0] mem_wr_index,
    input logic bias_bank_req_ready,
    input logic bias_bank_rsp_valid,
    input logic [MshrIdWidth-1:0] bias_rsp_index,

    // tracker flips and range operations
    input logic flip_start,
    input logic flip_page_pick,
    input logic flip_abort,
    input logic unflip_start,
    input logic unflip_page_pick,
    input logic op_pick,
    input logic range_valid,
    input logic [1:0] range_start_tag,
    input logic [2:0] range_end_tag,
    input logic range_invalidate
);

  // lines: two set bits and two tag bits; tags 2 and 3 are device memory
  localparam logic [1:0] SetMask = 2'(Cfg.num_sets - 1);

  // the wrapper keeps a line by its tag and set bits, the only ones its lines use
  function automatic logic [3:0] key_at(input logic [LineAddrWidth-1:0] line_addr);
    return {line_addr[9:8], line_addr[1:0]};
  endfunction

  function automatic logic [LineAddrWidth-1:0] line_at(input logic [1:0] set,
                                                       input logic [1:0] tag);
    return LineAddrWidth'({tag, 6'b0, set & SetMask});
  endfunction

  localparam logic [LineAddrWidth-1:0] DevmemBase = LineAddrWidth'(1 << 9);
  localparam logic [LineAddrWidth-1:0] DevmemLimit = LineAddrWidth'(1 << 10);

  // bias table of the two device memory pages (tags 2 and 3, one page each). read_slang drops
  // the anyconst attribute, so the table starts from the free initial value of its flops.
  logic [1:0] page_device_q;
  logic table_write;
  logic table_write_page;
  logic table_write_device;

  always_ff @(posedge clk) begin
    if (table_write) begin
      page_device_q[table_write_page] <= table_write_device;
    end
  end

  // reset in the first cycle only. The reset is driven rather than assumed, so that the solver
  // sees the reset state as the initial state and can drop the registers that keep it.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // dut
  logic bank_ctrl_sweep_done;
  logic router_bank_valid;
  bank_entry_t router_bank_entry;
  logic bank_router_pop;
  logic [Ports-1:0] bank_port_rsp_valid;
  lane_rsp_t [Ports-1:0] bank_port_rsp;
  logic bank_host_req_valid;
  host_req_t bank_host_req;
  logic bank_host_wb_valid;
  host_wb_t bank_host_wb;
  host_rsp_t host_bank_rsp;
  logic host_grant_valid;
  logic host_ack_valid;
  logic bank_host_snp_ready;
  host_snp_t host_bank_snp;
  logic bank_host_snp_rsp_valid;
  host_snp_rsp_t bank_host_snp_rsp;
  logic bank_mem_rd_valid;
  mem_rd_req_t bank_mem_rd;
  mem_rd_rsp_t mem_bank_rd;
  logic bank_mem_wr_valid;
  mem_wr_req_t bank_mem_wr;
  mem_wr_rsp_t mem_bank_wr_rsp;
  logic bank_bias_req_valid;
  bias_req_t bank_bias_req;
  bias_rsp_t bias_bank_rsp;
  logic bank_bias_op_ready;
  logic bank_bias_op_done_valid;
  logic bank_bias_op_done_owned;
  logic bank_bias_op_done_acquire;
  logic bias_bank_flip_protect;
  logic bias_bank_flip_frozen;
  logic bias_bank_flip_committed;
  logic [PageAddrWidth-1:0] bias_bank_flip_page;
  logic bias_bank_op_valid;
  line_op_t bias_bank_op;
  logic ctrl_bank_range_valid;
  range_op_t ctrl_bank_range;
  logic bank_ctrl_range_ready;
  logic bank_ctrl_range_done;
  bank_events_t bank_ctrl_events;
  logic bank_ctrl_err_valid;
  err_rec_t bank_ctrl_err;

  ntw_bank #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id('0),
      .bank_ctrl_sweep_done(bank_ctrl_sweep_done),
      .ctrl_bank_devmem_base(DevmemBase),
      .ctrl_bank_devmem_limit(DevmemLimit),
      .router_bank_valid(router_bank_valid),
      .router_bank_entry(router_bank_entry),
      .bank_router_pop(bank_router_pop),
      .bank_port_rsp_valid(bank_port_rsp_valid),
      .port_bank_rsp_ready(port_bank_rsp_ready),
      .bank_port_rsp(bank_port_rsp),
      .bank_host_req_valid(bank_host_req_valid),
      .host_bank_req_ready(host_bank_req_ready),
      .bank_host_req(bank_host_req),
      .bank_host_wb_valid(bank_host_wb_valid),
      .host_bank_wb_ready(host_bank_req_ready),
      .bank_host_wb(bank_host_wb),
      .host_bank_rsp_valid(host_grant_valid),
      .host_bank_rsp(host_bank_rsp),
      .host_bank_ack_valid(host_ack_valid),
      .host_bank_ack_entry(EvictIdWidth'(host_rsp_id.index)),
      .host_bank_snp_valid(host_bank_snp_valid),
      .bank_host_snp_ready(bank_host_snp_ready),
      .host_bank_snp(host_bank_snp),
      .bank_host_snp_rsp_valid(bank_host_snp_rsp_valid),
      .host_bank_snp_rsp_ready(host_bank_snp_rsp_ready),
      .bank_host_snp_rsp(bank_host_snp_rsp),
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
      .bank_bias_req_valid(bank_bias_req_valid),
      .bias_bank_req_ready(bias_bank_req_ready),
      .bank_bias_req(bank_bias_req),
      .bias_bank_rsp_valid(bias_bank_rsp_valid),
      .bias_bank_rsp(bias_bank_rsp),
      .bias_bank_flip_protect(bias_bank_flip_protect),
      .bias_bank_flip_frozen(bias_bank_flip_frozen),
      .bias_bank_flip_committed(bias_bank_flip_committed),
      // the flip model aborts only once its acquisition has reported
      .bias_bank_flip_abort(1'b0),
      .bias_bank_flip_page(bias_bank_flip_page),
      .bank_bias_flip_lost(),
      .bias_bank_op_valid(bias_bank_op_valid),
      .bank_bias_op_ready(bank_bias_op_ready),
      .bias_bank_op(bias_bank_op),
      .bank_bias_op_done_valid(bank_bias_op_done_valid),
      .bank_bias_op_done_owned(bank_bias_op_done_owned),
      .bank_bias_op_done_acquire(bank_bias_op_done_acquire),
      .ctrl_bank_range_valid(ctrl_bank_range_valid),
      .bank_ctrl_range_ready(bank_ctrl_range_ready),
      .ctrl_bank_range(ctrl_bank_range),
      .bank_ctrl_range_done(bank_ctrl_range_done),
      .bank_ctrl_events(bank_ctrl_events),
      .bank_ctrl_err_valid(bank_ctrl_err_valid),
      .bank_ctrl_err(bank_ctrl_err)
  );

  // queue head, held until popped
  always_comb begin
    router_bank_entry = '0;
    router_bank_entry.line_addr = line_at(entry_set, entry_tag);
    router_bank_entry.word_idx = entry_word;
    router_bank_entry.port = PortIdWidth'(entry_port);
    router_bank_entry.member[entry_port].valid = 1'b1;
    router_bank_entry.member[entry_port].size64 = 1'b1;
    router_bank_entry.member[entry_port].tag = entry_tag_id;
    unique case (entry_kind)
      2'd0: router_bank_entry.member[entry_port].op = OP_READ;
      2'd1: begin
        router_bank_entry.member[entry_port].op = OP_WRITE;
        router_bank_entry.be = '1;
      end
      default: router_bank_entry.member[entry_port].op = OP_ADD;
    endcase
  end

  assign router_bank_valid = entry_valid;

  logic head_held_q;
  logic [1:0] head_set_q;
  logic [1:0] head_tag_q;
  logic [WordIdxWidth-1:0] head_word_q;
  logic head_port_q;
  logic [1:0] head_kind_q;
  logic [ReqTagWidth-1:0] head_tag_id_q;

  always_ff @(posedge clk) begin
    head_held_q <= rst_n && entry_valid && !bank_router_pop;
    head_set_q <= entry_set;
    head_tag_q <= entry_tag;
    head_word_q <= entry_word;
    head_port_q <= entry_port;
    head_kind_q <= entry_kind;
    head_tag_id_q <= entry_tag_id;
  end

  always_comb begin
    if (head_held_q) begin
      assume (entry_valid && (entry_set == head_set_q) && (entry_tag == head_tag_q)
              && (entry_word == head_word_q) && (entry_port == head_port_q)
              && (entry_kind == head_kind_q) && (entry_tag_id == head_tag_id_q));
    end
    assume (entry_kind != 2'd3);
  end

  // host requests waiting for an answer, by id kind and index
  localparam int unsigned Keys = 8;

  function automatic logic [2:0] key_of(input host_id_t id);
    return {id.kind, id.index[0]};
  endfunction

  logic [Keys-1:0] host_open_q;
  // packed arrays, so that the proof keeps them as registers and its traces can name them
  host_req_op_e [Keys-1:0] host_open_op_q;
  logic [Keys-1:0][3:0] host_open_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q <= '0;
    end else begin
      if (host_bank_rsp_valid) begin
        host_open_q[key_of(host_rsp_id)] <= 1'b0;
      end
      if (bank_host_req_valid && host_bank_req_ready) begin
        host_open_q[key_of(bank_host_req.id)] <= 1'b1;
        host_open_op_q[key_of(bank_host_req.id)] <= bank_host_req.op;
        host_open_line_q[key_of(bank_host_req.id)] <= key_at(bank_host_req.line_addr);
      end
      if (bank_host_wb_valid && host_bank_req_ready) begin
        host_open_q[key_of(bank_host_wb.id)] <= 1'b1;
        host_open_op_q[key_of(bank_host_wb.id)] <= HREQ_RD_SHARED;
        host_open_line_q[key_of(bank_host_wb.id)] <= key_at(bank_host_wb.line_addr);
      end
    end
  end

  // one answer per cycle: a WB_ACK for an eviction id, else a grant of a kind the grant
  // table allows, always with data
  host_req_op_e answered_op;

  assign answered_op = host_open_op_q[key_of(host_rsp_id)];
  assign host_ack_valid = host_bank_rsp_valid && (host_rsp_id.kind == HID_EVICT);
  assign host_grant_valid = host_bank_rsp_valid && (host_rsp_id.kind != HID_EVICT);

  always_comb begin
    host_bank_rsp = '0;
    host_bank_rsp.id = host_rsp_id;
    host_bank_rsp.has_data = 1'b1;
    unique case (answered_op)
      HREQ_RD_SHARED: host_bank_rsp.op = host_rsp_exclusive ? HRSP_GRANT_E : HRSP_GRANT_S;
      default: host_bank_rsp.op = host_rsp_modified ? HRSP_GRANT_M : HRSP_GRANT_E;
    endcase
  end

  // snoops: ids 0 and 1, one at a time per line, none while a request for the line is open
  logic [1:0] snoop_open_q;
  logic [1:0][3:0] snoop_open_line_q;
  logic snoop_held_q;
  logic [5:0] snoop_held_value_q;
  logic snoop_line_busy;

  always_comb begin
    host_bank_snp = '0;
    host_bank_snp.op = snoop_op;
    host_bank_snp.id = SnoopIdWidth'(snoop_id);
    host_bank_snp.line_addr = line_at(snoop_set, snoop_tag);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_open_q <= '0;
      snoop_held_q <= 1'b0;
    end else begin
      if (bank_host_snp_rsp_valid && host_bank_snp_rsp_ready) begin
        snoop_open_q[bank_host_snp_rsp.id[0]] <= 1'b0;
      end
      if (host_bank_snp_valid && bank_host_snp_ready) begin
        snoop_open_q[snoop_id] <= 1'b1;
        snoop_open_line_q[snoop_id] <= key_at(host_bank_snp.line_addr);
      end
      snoop_held_q <= host_bank_snp_valid && !bank_host_snp_ready;
      snoop_held_value_q <= {snoop_op, snoop_id, snoop_set & SetMask, snoop_tag};
    end
  end

  always_comb begin
    snoop_line_busy = 1'b0;
    for (int unsigned id = 0; id < 2; id++) begin
      if (snoop_open_q[id] && (snoop_open_line_q[id] == key_at(host_bank_snp.line_addr))) begin
        snoop_line_busy = 1'b1;
      end
    end
    for (int unsigned key = 0; key < Keys; key++) begin
      if (host_open_q[key] && (host_open_line_q[key] == key_at(host_bank_snp.line_addr))) begin
        snoop_line_busy = 1'b1;
      end
    end
  end

  always_comb begin
    if (snoop_held_q) begin
      assume (host_bank_snp_valid
              && ({snoop_op, snoop_id, snoop_set & SetMask, snoop_tag} == snoop_held_value_q));
    end else if (host_bank_snp_valid) begin
      assume (!snoop_open_q[snoop_id] && !snoop_line_busy);
`ifdef BANK_PROGRESS
      // a snoop to a device-bias page would start a flip, which the progress tasks leave out
      assume (!(snoop_tag[1] && page_device_q[snoop_tag[0]]));
`endif
    end
  end

`ifndef BANK_PROGRESS
  // the checker's followed line is one of the wrapper's lines
  always_comb begin
    assume ((dut.u_bank_formal_sva.watch_line_q & ~LineAddrWidth'(10'h303)) == '0);
  end
`endif

`ifdef BANK_REACH_FOCUS
  // a witness may narrow its search to the followed line, with no flips or range operations,
  // because a case reached here is reached at the same step by the full environment
  always_comb begin
    assume (line_at(entry_set, entry_tag) == dut.u_bank_formal_sva.watch_line_q);
    assume (host_bank_snp.line_addr == dut.u_bank_formal_sva.watch_line_q);
    assume (!flip_start && !unflip_start && !range_valid);
  end
`endif

  // no answer for a line while a snoop of it is outstanding, as a home agent serializes them
  logic answer_line_snooped;

  always_comb begin
    answer_line_snooped = 1'b0;
    for (int unsigned id = 0; id < 2; id++) begin
      if (snoop_open_q[id]
          && (snoop_open_line_q[id] == host_open_line_q[key_of(host_rsp_id)])) begin
        answer_line_snooped = 1'b1;
      end
    end
  end

  always_comb begin
    if (host_bank_rsp_valid) begin
      assume (host_open_q[key_of(host_rsp_id)] && (host_rsp_id.bank == '0) &&
              (host_rsp_id.index[MshrIdWidth-1:1] == '0) && !answer_line_snooped);
    end
  end

`ifdef BANK_PROGRESS
  assign table_write = 1'b0;
  assign table_write_page = 1'b0;
  assign table_write_device = 1'b0;
  assign bias_bank_flip_protect = 1'b0;
  assign bias_bank_flip_frozen = 1'b0;
  assign bias_bank_flip_committed = 1'b0;
  assign bias_bank_flip_page = '0;
  assign bias_bank_op_valid = 1'b0;
  assign bias_bank_op = '0;
  assign ctrl_bank_range_valid = 1'b0;
  assign ctrl_bank_range = '0;

  logic [1:0] page_held;

  assign page_held = '0;
`else
  // flip to device bias, as the tracker's command walker runs it: acquire the line, then from
  // the commit convert its tag, then write the table word
  typedef enum logic [1:0] {
    FLIP_IDLE,
    FLIP_ACQUIRE,
    FLIP_CONVERT,
    FLIP_UPDATE
  } flip_state_e;

  flip_state_e flip_state_q;
  logic flip_page_q;
  logic flip_sent_q;

  // flip to host bias, as the snoop context runs it after a snoop to a device-bias page:
  // invalidate the line, then write the table word
  logic unflip_busy_q;
  logic unflip_page_q;
  logic unflip_sent_q;

  // one line operation is in the bank at a time; this says whose
  logic line_op_unflip_q;

  logic op_acquire_wanted;
  logic op_convert_wanted;
  logic op_invalidate_wanted;
  logic op_take;
  logic acquire_done;
  logic line_done;
  logic flip_line_snooped;

  assign op_acquire_wanted = (flip_state_q == FLIP_ACQUIRE) && !flip_sent_q;
  assign op_convert_wanted = (flip_state_q == FLIP_CONVERT) && !flip_sent_q;
  assign op_invalidate_wanted = unflip_busy_q && !unflip_sent_q;
  assign op_take = bias_bank_op_valid && bank_bias_op_ready;
  assign acquire_done = bank_bias_op_done_valid && bank_bias_op_done_acquire;
  assign line_done = bank_bias_op_done_valid && !bank_bias_op_done_acquire;

  // op presented: a free pick among those wanted, held until taken
  always_comb begin
    bias_bank_op_valid = op_acquire_wanted || op_convert_wanted || op_invalidate_wanted;
    bias_bank_op.op = LOP_ACQUIRE;
    bias_bank_op.line_addr = line_at(2'd0, {1'b1, flip_page_q});
    if (op_invalidate_wanted && (op_pick || !(op_acquire_wanted || op_convert_wanted))) begin
      bias_bank_op.op = LOP_INVALIDATE;
      bias_bank_op.line_addr = line_at(2'd0, {1'b1, unflip_page_q});
    end else if (op_convert_wanted) begin
      bias_bank_op.op = LOP_TO_DEVICE;
    end
  end

  logic op_held_q;
  logic [5:0] op_held_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_held_q <= 1'b0;
    end else begin
      op_held_q <= bias_bank_op_valid && !bank_bias_op_ready;
    end
  end

  always_ff @(posedge clk) begin
    op_held_value_q <= {bias_bank_op.op, key_at(bias_bank_op.line_addr)};
  end

  always_comb begin
    if (op_held_q) begin
      assume ({bias_bank_op.op, key_at(bias_bank_op.line_addr)} == op_held_value_q);
    end
  end

  // the completion starts only with no snoop of the line open
  always_comb begin
    flip_line_snooped = host_bank_snp_valid
        && (host_bank_snp.line_addr == line_at(2'd0, {1'b1, flip_page_q}));
    for (int unsigned id = 0; id < 2; id++) begin
      if (snoop_open_q[id] && (snoop_open_line_q[id] == {1'b1, flip_page_q, 2'b0})) begin
        flip_line_snooped = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_state_q <= FLIP_IDLE;
      flip_page_q <= 1'b0;
      flip_sent_q <= 1'b0;
      unflip_busy_q <= 1'b0;
      unflip_page_q <= 1'b0;
      unflip_sent_q <= 1'b0;
      line_op_unflip_q <= 1'b0;
    end else begin
      if (op_take) begin
        if (bias_bank_op.op == LOP_INVALIDATE) begin
          unflip_sent_q <= 1'b1;
        end else begin
          flip_sent_q <= 1'b1;
        end
        if (bias_bank_op.op != LOP_ACQUIRE) begin
          line_op_unflip_q <= (bias_bank_op.op == LOP_INVALIDATE);
        end
      end

      unique case (flip_state_q)
        FLIP_IDLE: begin
          if (flip_start && !page_device_q[flip_page_pick]
              && !(unflip_busy_q && (unflip_page_q == flip_page_pick))) begin
            flip_state_q <= FLIP_ACQUIRE;
            flip_page_q <= flip_page_pick;
            flip_sent_q <= 1'b0;
          end
        end
        FLIP_ACQUIRE: begin
          if (acquire_done) begin
            flip_sent_q <= 1'b0;
            if (bank_bias_op_done_owned && !flip_line_snooped) begin
              flip_state_q <= FLIP_CONVERT;
            end else if (flip_abort) begin
              flip_state_q <= FLIP_IDLE;
            end
          end
        end
        FLIP_CONVERT: begin
          if (line_done && !line_op_unflip_q) begin
            flip_sent_q <= 1'b0;
            flip_state_q <= FLIP_UPDATE;
          end
        end
        default: begin
          flip_state_q <= FLIP_IDLE;
        end
      endcase

      if (!unflip_busy_q) begin
        if (unflip_start && page_device_q[unflip_page_pick]
            && !((flip_state_q != FLIP_IDLE) && (flip_page_q == unflip_page_pick))) begin
          unflip_busy_q <= 1'b1;
          unflip_page_q <= unflip_page_pick;
          unflip_sent_q <= 1'b0;
        end
      end else if (line_done && line_op_unflip_q) begin
        unflip_busy_q <= 1'b0;
        unflip_sent_q <= 1'b0;
      end
    end
  end

  // table word: written at the end of each flip
  always_comb begin
    table_write = 1'b0;
    table_write_page = flip_page_q;
    table_write_device = 1'b1;
    if (flip_state_q == FLIP_UPDATE) begin
      table_write = 1'b1;
    end else if (unflip_busy_q && line_done && line_op_unflip_q) begin
      table_write = 1'b1;
      table_write_page = unflip_page_q;
      table_write_device = 1'b0;
    end
  end

  assign bias_bank_flip_protect = (flip_state_q == FLIP_ACQUIRE) || (flip_state_q == FLIP_CONVERT);
  assign bias_bank_flip_frozen = (flip_state_q == FLIP_CONVERT);
  assign bias_bank_flip_committed = (flip_state_q == FLIP_CONVERT);
  assign bias_bank_flip_page = PageAddrWidth'({1'b1, flip_page_q, 2'b0});

  // bank lookups of a page wait from the commit of a flip to device bias, and through a flip to
  // host bias, until the table word is written
  logic [1:0] page_held;

  always_comb begin
    page_held = '0;
    if ((flip_state_q == FLIP_CONVERT) || (flip_state_q == FLIP_UPDATE)) begin
      page_held[flip_page_q] = 1'b1;
    end
    if (unflip_busy_q) begin
      page_held[unflip_page_q] = 1'b1;
    end
  end

  // range flush or invalidate over whole lines of set 0, held until taken
  logic range_held_q;
  logic [5:0] range_held_value_q;

  always_comb begin
    ctrl_bank_range_valid = range_valid;
    ctrl_bank_range.start_line = line_at(2'd0, range_start_tag);
    ctrl_bank_range.end_line = LineAddrWidth'({range_end_tag, 8'b0});
    ctrl_bank_range.invalidate = range_invalidate;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_held_q <= 1'b0;
    end else begin
      range_held_q <= ctrl_bank_range_valid && !bank_ctrl_range_ready;
    end
  end

  always_ff @(posedge clk) begin
    range_held_value_q <= {range_start_tag, range_end_tag, range_invalidate};
  end

  always_comb begin
    if (range_held_q) begin
      assume (ctrl_bank_range_valid
              && ({range_start_tag, range_end_tag, range_invalidate} == range_held_value_q));
    end
  end
`endif

  // device memory and bias answers go to waiting indices only, with zero data
  logic [ Mshrs-1:0] read_open_q;
  logic [Evicts-1:0] write_open_q;
  logic [ Mshrs-1:0] bias_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q  <= '0;
      write_open_q <= '0;
      bias_open_q  <= '0;
    end else begin
      if (mem_bank_rd_valid) begin
        read_open_q[mem_rd_index[0]] <= 1'b0;
      end
      if (bank_mem_rd_valid && mem_bank_rd_ready) begin
        read_open_q[bank_mem_rd.index[0]] <= 1'b1;
      end
      if (mem_bank_wr_rsp_valid) begin
        write_open_q[mem_wr_index[0]] <= 1'b0;
      end
      if (bank_mem_wr_valid && mem_bank_wr_ready) begin
        write_open_q[bank_mem_wr.index[0]] <= 1'b1;
      end
      if (bias_bank_rsp_valid) begin
        bias_open_q[bias_rsp_index[0]] <= 1'b0;
      end
      if (bank_bias_req_valid && bias_bank_req_ready) begin
        bias_open_q[bank_bias_req.index[0]] <= 1'b1;
      end
    end
  end

  // page of a lookup: the line's tag bits sit at page bits 2 and 3
  logic [Mshrs-1:0][1:0] bias_page_q;

  always_ff @(posedge clk) begin
    if (bank_bias_req_valid && bias_bank_req_ready) begin
      bias_page_q[bank_bias_req.index[0]] <= bank_bias_req.page[3:2];
    end
  end

  assign mem_bank_rd = '{index: mem_rd_index, data: '0, poison: 1'b0, error: 1'b0};
  assign mem_bank_wr_rsp = '{index: mem_wr_index, error: 1'b0};
  logic [1:0] answered_page;

  assign answered_page = bias_page_q[bias_rsp_index[0]];
  assign bias_bank_rsp = '{
          index: bias_rsp_index,
          device_bias: answered_page[1] && page_device_q[answered_page[0]]
      };

  always_comb begin
    if (mem_bank_rd_valid) begin
      assume (read_open_q[mem_rd_index[0]] && (mem_rd_index[MshrIdWidth-1:1] == '0));
    end
    if (mem_bank_wr_rsp_valid) begin
      assume (write_open_q[mem_wr_index[0]] && (mem_wr_index[MshrIdWidth-1:1] == '0));
    end
    if (bias_bank_rsp_valid) begin
      assume (bias_open_q[bias_rsp_index[0]] && (bias_rsp_index[MshrIdWidth-1:1] == '0)
              && !(answered_page[1] && page_held[answered_page[0]]));
    end
  end

  // latencies of the environment: every handshake completes within ReadyWait cycles of its
  // valid, and every open request is answered within AnswerWait cycles of its handshake. The
  // ownership tasks take every handshake at once and answer in one or two cycles, and the
  // focused tasks answer in exactly one.
`ifdef BANK_PROGRESS
  localparam int unsigned ReadyWait = 1;
  localparam int unsigned AnswerWait = 1;
`elsif BANK_REACH_FOCUS
  localparam int unsigned ReadyWait = 0;
  localparam int unsigned AnswerWait = 0;
`else
  localparam int unsigned ReadyWait = 0;
  localparam int unsigned AnswerWait = 1;
`endif
  localparam int unsigned Channels = 5 + Ports;
  localparam int unsigned Opens = Keys + Mshrs + Evicts + Mshrs;

  logic [Channels-1:0] channel_valid;
  logic [Channels-1:0] channel_ready;
  logic [Opens-1:0] open;
  logic [Channels-1:0][2:0] channel_wait_q;
  logic [Opens-1:0][2:0] open_wait_q;

  assign channel_valid = {bank_port_rsp_valid, bank_host_req_valid, bank_mem_rd_valid,
                          bank_mem_wr_valid, bank_bias_req_valid, bank_host_snp_rsp_valid};
  assign channel_ready = {port_bank_rsp_ready, host_bank_req_ready, mem_bank_rd_ready,
                          mem_bank_wr_ready, bias_bank_req_ready, host_bank_snp_rsp_ready};

  // a request whose line is being snooped waits for the snoop response first
  logic [Keys-1:0] host_snooped;

  always_comb begin
    for (int unsigned key = 0; key < Keys; key++) begin
      host_snooped[key] = 1'b0;
      for (int unsigned id = 0; id < 2; id++) begin
        if (snoop_open_q[id] && (snoop_open_line_q[id] == host_open_line_q[key])) begin
          host_snooped[key] = 1'b1;
        end
      end
    end
  end

  // a lookup of a page in a flip waits for the flip's table write
  logic [Mshrs-1:0] bias_held;

  always_comb begin
    for (int unsigned index = 0; index < Mshrs; index++) begin
      bias_held[index] = bias_page_q[index][1] && page_held[bias_page_q[index][0]];
    end
  end

  assign open = {host_open_q & ~host_snooped, read_open_q, write_open_q, bias_open_q & ~bias_held};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_wait_q <= '0;
      open_wait_q <= '0;
    end else begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        channel_wait_q[channel] <= (channel_valid[channel] && !channel_ready[channel])
            ? channel_wait_q[channel] + 1'b1 : '0;
      end
      for (int unsigned key = 0; key < Opens; key++) begin
        open_wait_q[key] <= open[key] ? open_wait_q[key] + 1'b1 : '0;
      end
    end
  end

  // an open request at its limit is answered now
  logic [Opens-1:0] answered;

  always_comb begin
    answered = '0;
    if (host_bank_rsp_valid) begin
      answered[Mshrs+Evicts+Mshrs+key_of(host_rsp_id)] = 1'b1;
    end
    if (mem_bank_rd_valid) begin
      answered[Evicts+Mshrs+mem_rd_index[0]] = 1'b1;
    end
    if (mem_bank_wr_rsp_valid) begin
      answered[Mshrs+mem_wr_index[0]] = 1'b1;
    end
    if (bias_bank_rsp_valid) begin
      answered[bias_rsp_index[0]] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (channel_valid[channel] && (channel_wait_q[channel] >= 3'(ReadyWait))) begin
        assume (channel_ready[channel]);
      end
    end
    for (int unsigned key = 0; key < Opens; key++) begin
      if (open[key] && (open_wait_q[key] >= 3'(AnswerWait))) begin
        assume (answered[key]);
      end
    end
  end

endmodule
