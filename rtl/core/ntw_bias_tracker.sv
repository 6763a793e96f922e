module ntw_bias_tracker
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk,
    input logic rst_n,
    input logic [AddrWidth-1:0] ctrl_bias_table_base,
    input logic [LineAddrWidth-1:0] ctrl_bias_devmem_base,

    // lookups from bank misses
    input logic [Cfg.num_banks-1:0] bank_bias_req_valid,
    output logic [Cfg.num_banks-1:0] bias_bank_req_ready,
    input bias_req_t [Cfg.num_banks-1:0] bank_bias_req,
    output logic [Cfg.num_banks-1:0] bias_bank_rsp_valid,
    output bias_rsp_t [Cfg.num_banks-1:0] bias_bank_rsp,

    // per-line flip operations, answered in order by each bank
    output logic [Cfg.num_banks-1:0] bias_bank_op_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_op_ready,
    output line_op_t [Cfg.num_banks-1:0] bias_bank_op,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_owned,
    input logic [Cfg.num_banks-1:0] bank_bias_op_done_acquire,

    // page of a flip to device bias, for victim choice, range walks and loss reports
    output logic bias_bank_flip_protect,
    output logic bias_bank_flip_frozen,
    output logic bias_bank_flip_committed,
    output logic [PageAddrWidth-1:0] bias_bank_flip_page,
    input logic [Cfg.num_banks-1:0] bank_bias_flip_lost,

    // host agent: snoop bias checks, answered by snoop id in any order
    input logic host_bias_req_valid,
    output logic bias_host_req_ready,
    input logic [PageAddrWidth-1:0] host_bias_req_page,
    input logic [SnoopIdWidth-1:0] host_bias_req_id,
    output logic bias_host_rsp_valid,
    output logic bias_host_rsp_device,
    output logic [SnoopIdWidth-1:0] bias_host_rsp_id,
    output logic [PageAddrWidth-1:0] bias_host_hold_page,
    input logic host_bias_page_busy,
    output logic [SnoopIdWidth:0] bias_host_record_free,

    // flip commands from control
    input logic ctrl_bias_cmd_valid,
    output logic bias_ctrl_cmd_ready,
    input logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
    input logic ctrl_bias_cmd_to_device,
    output logic bias_ctrl_busy,
    output logic bias_ctrl_done,
    output logic bias_ctrl_aborted,
    output logic bias_ctrl_event_flip,
    output logic bias_ctrl_event_flip_abort,

    // bias table in device memory, through manager 0
    output logic bias_mem_rd_valid,
    input logic mem_bias_rd_ready,
    output mem_rd_req_t bias_mem_rd,
    input logic mem_bias_rd_valid,
    input mem_rd_rsp_t mem_bias_rd,
    output logic bias_mem_wr_valid,
    input logic mem_bias_wr_ready,
    output mem_wr_req_t bias_mem_wr,
    input logic mem_bias_wr_rsp_valid,
    input mem_wr_rsp_t mem_bias_wr_rsp
);

  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned Copies = Cfg.bias_copies;
  localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.bias_copies;
  localparam int unsigned Requesters = GroupBanks + 1;
  localparam int unsigned HostRequester = GroupBanks;
  localparam int unsigned RequesterWidth = $clog2(Requesters);
  localparam int unsigned CopyWidth = (Copies > 1) ? $clog2(Copies) : 1;
  localparam int unsigned Entries = Cfg.bias_entries;
  localparam int unsigned EntryIdxWidth = $clog2(Cfg.bias_entries);
  localparam int unsigned PageBitWidth = $clog2(BiasWordPages);
  localparam int unsigned TableWordWidth = PageAddrWidth - PageBitWidth;
  localparam int unsigned EntryTagWidth = TableWordWidth - EntryIdxWidth;
  localparam int unsigned TableWordBits = 64;
  localparam int unsigned LineWords = DataWidth / TableWordBits;
  localparam int unsigned LineWordBits = $clog2(LineWords);
  localparam logic [MshrIdWidth-1:0] TableSlot = '0;
  localparam int unsigned MissDepth = 4;
  localparam int unsigned RecentWords = 4;
  localparam int unsigned RecentIdxWidth = $clog2(RecentWords);
  localparam int unsigned MissCountWidth = $clog2(MissDepth + 1);
  localparam int unsigned PendingPages = 2 ** SnoopIdWidth;
  localparam int unsigned PendingCountWidth = $clog2(PendingPages + 1);
  localparam int unsigned IndexWidth = (SnoopIdWidth > MshrIdWidth) ? SnoopIdWidth : MshrIdWidth;

  // every open snoop can have its check missed at once, so snoop misses never wait for room
  localparam int unsigned HostDepth = PendingPages;
  localparam int unsigned HostCountWidth = $clog2(HostDepth + 1);

  typedef struct packed {
    logic [EntryTagWidth-1:0] tag;
    logic [TableWordBits-1:0] word;
  } bias_entry_t;

  typedef struct packed {
    logic [RequesterWidth-1:0] requester;
    logic [IndexWidth-1:0] index;
    logic [PageAddrWidth-1:0] page;
  } lookup_t;


  // page offset inside the device memory window and its table coordinates
  function automatic logic [PageAddrWidth-1:0] window_page(input logic [PageAddrWidth-1:0] page);
    return page - ctrl_bias_devmem_base[LineAddrWidth-1:PageOffsetWidth-LineOffsetWidth];
  endfunction

  function automatic logic [TableWordWidth-1:0] word_of(input logic [PageAddrWidth-1:0] page);
    return window_page(page) [PageAddrWidth-1:PageBitWidth];
  endfunction

  function automatic logic [PageBitWidth-1:0] bit_of(input logic [PageAddrWidth-1:0] page);
    return window_page(page) [PageBitWidth-1:0];
  endfunction


  // pages in flight, from the walker
  logic command_flipping;
  logic [PageAddrWidth-1:0] command_page;
  logic command_to_device;
  logic command_device;
  logic command_protect;
  logic command_frozen;
  logic command_committed;
  logic [PageAddrWidth-1:0] snoop_page;
  logic [PendingPages-1:0] pending_valid;
  logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page;
  logic [PendingCountWidth-1:0] pending_free;
  logic record_valid;
  logic [PageAddrWidth-1:0] record_page;
  logic snoop_checked;
  logic rst_n_active_q;
  logic [PageAddrWidth-1:0] command_next_page;

  // page the command holds in the next cycle, so a check compared with it in one stage meets a
  // command started in that stage
  assign command_next_page = (ctrl_bias_cmd_valid && bias_ctrl_cmd_ready) ? ctrl_bias_cmd_page
                                                                           : command_page;

  // pages under snoop-started flips; the compare is registered wherever a lookup can wait
  function automatic logic snoop_pending(input logic [PageAddrWidth-1:0] page);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < PendingPages; slot++) begin
      hit |= pending_valid[slot] && (pending_page[slot] == page);
    end
    return hit;
  endfunction

  // misses to a page flipping to host bias wait for the table write
  function automatic logic page_flipping(input logic [PageAddrWidth-1:0] page);
    return command_flipping && !command_to_device && (page == command_page);
  endfunction

  // table unit, declared ahead of the lookup pipeline
  typedef enum logic [2:0] {
    TU_IDLE,
    TU_READ,
    TU_READ_WAIT,
    TU_WRITE,
    TU_WRITE_WAIT,
    TU_FINISH,
    TU_ANSWER
  } table_state_e;

  typedef enum logic [2:0] {
    TU_OWN_FILL,
    TU_OWN_COMMAND,
    TU_OWN_SNOOP
  } table_owner_e;

  table_state_e table_state_q;
  table_owner_e table_owner_q;
  logic table_update_q;
  logic table_new_bit_q;
  logic [CopyWidth-1:0] table_copy_q;
  lookup_t table_lookup_q;
  logic [LineWords-1:0][TableWordBits-1:0] table_line_q;
  logic table_bad_q;
  logic table_poison_q;

  // table coordinates of the request, found as it is taken
  logic [TableWordWidth-1:0] table_word_idx_q;
  logic [PageBitWidth-1:0] table_bit_q;
  logic [LineWords-1:0] table_word_select_q;
  logic [TableWordBits-1:0] table_word_q;

  logic [TableWordWidth-1:0] table_word_idx;
  logic [TableWordBits-1:0] table_word;
  logic table_install;
  logic table_drop;
  logic [EntryIdxWidth-1:0] table_entry_idx;
  bias_entry_t table_entry;

  assign table_word_idx = table_word_idx_q;
  assign table_word = table_word_q;
  assign table_entry_idx = table_word_idx[EntryIdxWidth-1:0];
  assign table_entry.tag = table_word_idx[TableWordWidth-1:EntryIdxWidth];
  assign table_entry.word = table_word;
  assign table_install = (table_state_q == TU_FINISH) && !table_bad_q;
  assign table_drop = (table_state_q == TU_FINISH) && table_bad_q && table_update_q;

  // lookup pipeline, one copy per group of banks
  logic [Entries-1:0] entry_valid_q;
  logic [Copies-1:0] miss_pop;
  logic [Copies-1:0] miss_pending;
  logic [Copies-1:0] fill_ready;
  lookup_t miss_head[Copies];
  logic [Banks-1:0] hit_rsp_valid;
  bias_rsp_t hit_rsp[Banks];
  logic [Banks-1:0] lookup_ready;

  // host checks: stage b answers and misses, counted from acceptance to answer
  logic host_lookup_ready;
  logic host_hit_valid;
  logic host_hit_device;
  logic host_hit_record;
  logic host_hit_command;
  logic [SnoopIdWidth-1:0] host_hit_id;
  logic [PageAddrWidth-1:0] host_hit_page;
  logic host_miss_push;
  lookup_t host_miss_data;
  logic host_miss_valid;
  logic host_miss_pop;
  lookup_t host_miss_head;
  logic [HostCountWidth-1:0] host_miss_count;
  logic [HostCountWidth-1:0] host_open_q;
  logic host_answer;
  logic host_room;

  // snoop table reads in flight and their answers
  localparam int unsigned SnoopReads = 16;
  localparam int unsigned SnoopReadIdxWidth = $clog2(SnoopReads);

  // snoop table reads that may pass a waiting table unit read before it goes first
  localparam int unsigned SnoopPassLimit = 64;
  localparam int unsigned SnoopPassWidth = $clog2(SnoopPassLimit + 1);

  // snoop table reads loaded while a walker's table update waits, before the loads stop for it
  localparam int unsigned UpdatePassLimit = 48;
  localparam int unsigned UpdatePassWidth = $clog2(UpdatePassLimit + 1);

  typedef struct packed {
    lookup_t lookup;
    logic device;
  } snoop_answer_t;

  logic engine_empty;
  logic engine_present;
  logic table_present;
  logic table_rsp;
  logic answer_valid;
  logic answer_take;
  logic answer_device;
  logic answer_pending_q;
  logic answer_command_q;
  snoop_answer_t answer_head_entry;

  // a host check is taken only while the pending-page list has room for every open check, so a
  // device-bias answer is always recorded; the host agent holds snoops off the channel to keep
  // this true for every check it presents
  assign host_room = (PendingCountWidth'(host_open_q) < pending_free)
      && (host_open_q < HostCountWidth'(HostDepth));

  // a bank lookup enters one cycle after its page was compared with the pending pages
  logic [Banks-1:0][PageAddrWidth-1:0] bank_page_q;
  logic [Banks-1:0] bank_pending_q;
  logic [Banks-1:0] bank_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pending_q <= '1;
    end else begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        bank_pending_q[bank] <= snoop_pending(bank_bias_req[bank].page);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_page_q[bank] <= bank_bias_req[bank].page;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_checked[bank] = !bank_pending_q[bank] && (bank_page_q[bank] == bank_bias_req[bank].page);
    end
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    logic [Requesters-1:0] request;
    lookup_t candidate[Requesters];
    logic [Requesters-1:0] grant;
    logic [RequesterWidth-1:0] winner;
    logic [MissCountWidth-1:0] miss_count;
    logic bank_room;
    logic unused_miss_room;
    logic accept_a;
    logic host_a;
    lookup_t lookup_a;
    logic [EntryIdxWidth-1:0] entry_idx_a;
    logic valid_b_q;
    logic pending_b_q;
    logic command_b_q;
    lookup_t lookup_b_q;
    logic [EntryTagWidth-1:0] tag_b_q;
    logic [PageBitWidth-1:0] bit_b_q;
    logic entry_valid_b_q;
    bias_entry_t entry_b;
    logic host_b;
    logic forced_b;
    logic hit_b;
    logic miss_b;
    logic device_b;

    // bank lookups enter while the miss queue has room for them and for the one ahead of them
    assign bank_room = (miss_count < MissCountWidth'(MissDepth - 1));

    // requesters of this copy, the host agent on copy 0 only
    always_comb begin
      for (int unsigned member = 0; member < GroupBanks; member++) begin
        candidate[member].requester = RequesterWidth'(member);
        candidate[member].index = IndexWidth'(bank_bias_req[copy*GroupBanks+member].index);
        candidate[member].page = bank_bias_req[copy*GroupBanks+member].page;
        request[member] = bank_bias_req_valid[copy*GroupBanks+member]
            && bank_checked[copy*GroupBanks+member] && bank_room
            && !page_flipping(bank_bias_req[copy*GroupBanks+member].page);
      end
      candidate[HostRequester].requester = RequesterWidth'(HostRequester);
      candidate[HostRequester].index = IndexWidth'(host_bias_req_id);
      candidate[HostRequester].page = host_bias_req_page;
      request[HostRequester] = (copy == 0) && host_bias_req_valid && host_room && !answer_valid;
    end

    // hits go on under misses, and nothing enters in the install cycle, so the answer of a
    // fill in the next cycle meets no hit of the same copy
    assign accept_a = rst_n_active_q && (table_state_q != TU_FINISH) && (request != '0);

    ntw_rr_arb #(
        .Width(Requesters)
    ) u_lookup_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(request),
        .advance(accept_a),
        .grant(grant)
    );

    always_comb begin
      winner = '0;
      for (int unsigned member = 0; member < Requesters; member++) begin
        if (grant[member]) begin
          winner |= RequesterWidth'(member);
        end
      end
      lookup_a = candidate[winner];
      host_a = (winner == RequesterWidth'(HostRequester));
      entry_idx_a = word_of(lookup_a.page) [EntryIdxWidth-1:0];
      for (int unsigned member = 0; member < GroupBanks; member++) begin
        lookup_ready[copy*GroupBanks+member] = accept_a && grant[member];
      end
    end

    if (copy == 0) begin : g_host_ready
      assign host_lookup_ready = accept_a && grant[HostRequester];
    end

    ntw_ram_1r1w #(
        .Width($bits(bias_entry_t)),
        .Depth(Entries)
    ) u_entries (
        .clk(clk),
        .read_enable(accept_a),
        .read_addr(entry_idx_a),
        .read_data(entry_b),
        .write_enable(table_install),
        .write_addr(table_entry_idx),
        .write_mask(1'b1),
        .write_data(table_entry)
    );

    // a snoop's page is compared with the pending pages here, with a page recorded in this
    // cycle bypassed in, so a page is recorded once however many of its snoops are in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_b_q <= 1'b0;
        pending_b_q <= 1'b0;
        command_b_q <= 1'b0;
        entry_valid_b_q <= 1'b0;
      end else begin
        valid_b_q <= accept_a;
        if (accept_a) begin
          entry_valid_b_q <= entry_valid_q[entry_idx_a];
          pending_b_q <= host_a && (snoop_pending(lookup_a.page)
                                    || (record_valid && (record_page == lookup_a.page)));
          command_b_q <= (lookup_a.page == command_next_page);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (accept_a) begin
        lookup_b_q <= lookup_a;
        tag_b_q <= word_of(lookup_a.page) [TableWordWidth-1:EntryIdxWidth];
        bit_b_q <= bit_of(lookup_a.page);
      end
    end

    // tag compare and answer, from the table coordinates registered in stage a, so the window
    // base does not reach the answer ports; the command page's state is taken in this cycle
    assign host_b = (lookup_b_q.requester == RequesterWidth'(HostRequester));
    assign forced_b = pending_b_q || (command_b_q && command_device);
    assign hit_b = valid_b_q && (forced_b || (entry_valid_b_q && (entry_b.tag == tag_b_q)));
    assign miss_b = valid_b_q && !hit_b;
    assign device_b = forced_b || entry_b.word[bit_b_q];

    always_comb begin
      for (int unsigned member = 0; member < GroupBanks; member++) begin
        hit_rsp_valid[copy*GroupBanks+member] = hit_b
            && (lookup_b_q.requester == RequesterWidth'(member));
        hit_rsp[copy*GroupBanks+member].index = lookup_b_q.index[MshrIdWidth-1:0];
        hit_rsp[copy*GroupBanks+member].device_bias = device_b;
      end
    end

    if (copy == 0) begin : g_host
      assign host_hit_valid = hit_b && host_b;
      assign host_hit_device = device_b;
      assign host_hit_record = device_b && !pending_b_q;
      assign host_hit_command = command_b_q;
      assign host_hit_id = lookup_b_q.index[SnoopIdWidth-1:0];
      assign host_hit_page = lookup_b_q.page;
      assign host_miss_push = miss_b && host_b;
      assign host_miss_data = lookup_b_q;
    end

    // bank misses wait for the table unit here; snoop misses have a queue of their own
    ntw_fifo #(
        .T(lookup_t),
        .Depth(MissDepth)
    ) u_miss_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(miss_b && !host_b),
        .push_ready(unused_miss_room),
        .push_data(lookup_b_q),
        .pop_valid(miss_pending[copy]),
        .pop_ready(miss_pop[copy]),
        .pop_data(miss_head[copy]),
        .count(miss_count)
    );
  end

  // snoop checks that missed, each fetched ahead of every bank miss
  logic unused_host_room;

  ntw_fifo #(
      .T(lookup_t),
      .Depth(HostDepth)
  ) u_host_miss_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(host_miss_push),
      .push_ready(unused_host_room),
      .push_data(host_miss_data),
      .pop_valid(host_miss_valid),
      .pop_ready(host_miss_pop),
      .pop_data(host_miss_head),
      .count(host_miss_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q <= '0;
    end else begin
      host_open_q <= host_open_q + HostCountWidth'(host_lookup_ready)
          - HostCountWidth'(host_answer);
    end
  end

  // lookup ports open one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_active_q <= 1'b0;
    end else begin
      rst_n_active_q <= 1'b1;
    end
  end

  assign bias_bank_req_ready = lookup_ready;
  assign bias_host_req_ready = host_lookup_ready;

  // valid bits of the cached table words, shared by every copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      if (table_install) begin
        entry_valid_q[table_entry_idx] <= 1'b1;
      end else if (table_drop) begin
        entry_valid_q[table_entry_idx] <= 1'b0;
      end
    end
  end

  // last table words installed, so that misses queued behind a fetch of their
  // word are answered without reading device memory again
  logic [RecentWords-1:0] recent_valid_q;
  logic [TableWordWidth-1:0] recent_word_q[RecentWords];
  logic [TableWordBits-1:0] recent_bits_q[RecentWords];
  logic [RecentIdxWidth-1:0] recent_next_q;
  logic [RecentWords-1:0] recent_same;
  logic [RecentIdxWidth-1:0] recent_slot;
  logic [RecentWords-1:0] recent_same_q;
  logic [RecentWords-1:0] recent_target_q;
  logic take_recent;
  logic [RecentWords-1:0] take_recent_slot;

  always_comb begin
    recent_slot = recent_next_q;
    for (int unsigned slot = 0; slot < RecentWords; slot++) begin
      recent_same[slot] = recent_valid_q[slot] && (recent_word_q[slot] == table_word_idx);
      if (recent_same[slot]) begin
        recent_slot = RecentIdxWidth'(slot);
      end
    end
  end

  // The slot an install writes is chosen a cycle ahead, off the install's enables. The words
  // change only at an install or drop, and the table unit spends at least a cycle on its word
  // before either. A fill answered from the registers takes the slot its own compare found.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_same_q   <= '0;
      recent_target_q <= '0;
    end else if (take_recent) begin
      recent_same_q   <= take_recent_slot;
      recent_target_q <= take_recent_slot;
    end else begin
      recent_same_q   <= recent_same;
      recent_target_q <= RecentWords'(1) << recent_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
      recent_next_q  <= '0;
    end else if (table_install) begin
      recent_valid_q <= recent_valid_q | recent_target_q;
      if (recent_same_q == '0) begin
        recent_next_q <= recent_next_q + 1'b1;
      end
    end else if (table_drop) begin
      recent_valid_q <= recent_valid_q & ~recent_same_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < RecentWords; slot++) begin
      if (table_install && recent_target_q[slot]) begin
        recent_word_q[slot] <= table_word_idx;
        recent_bits_q[slot] <= table_word;
      end
    end
  end

  // table unit: fills, probes and read-modify-write updates, one at a time
  logic command_table_req;
  logic command_table_update;
  logic snoop_table_req;
  logic table_take_snoop;
  logic table_take_command;
  logic table_take_fill;
  logic fill_answer;
  logic [Copies-1:0] fill_grant;
  logic [CopyWidth-1:0] fill_copy;
  logic table_done_command;
  logic table_done_snoop;
  logic table_result_bit;
  logic [PageAddrWidth-1:0] table_request_page;
  logic [LineAddrWidth-1:0] table_line_addr;
  logic [PageAddrWidth-1:0] take_page;
  logic [LineAddrWidth-1:0] table_line_addr_q;
  logic [Copies-1:0][RecentWords-1:0] fill_recent_slot_q;
  logic [Copies-1:0] fill_recent;
  logic [TableWordBits-1:0] fill_recent_bits[Copies];
  logic [TableWordBits-1:0] take_recent_bits;

  // a bank miss to a flipping page is fetched only after the flip, because a walker that passed
  // over its waiting lookup would not see a line filled with the old bias
  logic [Copies-1:0][PageAddrWidth-1:0] miss_page_q;
  logic [Copies-1:0] miss_pending_page_q;
  logic table_pending_q;
  logic table_command_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_pending_page_q <= '1;
      table_pending_q <= 1'b1;
      table_command_q <= 1'b0;
    end else begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        miss_pending_page_q[copy] <= snoop_pending(miss_head[copy].page);
      end
      table_pending_q <= snoop_pending(table_lookup_q.page)
          || (record_valid && (record_page == table_lookup_q.page));
      table_command_q <= (table_lookup_q.page == command_page);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      miss_page_q[copy] <= miss_head[copy].page;
    end
  end

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      fill_ready[copy] = miss_pending[copy] && !page_flipping(miss_head[copy].page) &&
          !miss_pending_page_q[copy] && (miss_page_q[copy] == miss_head[copy].page);
    end
  end

  // Waiting misses are compared with the installed words a cycle ahead. A fill is taken only
  // with its head unchanged for a cycle and never in the cycle after an install or drop, so the
  // registered compare is current.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_recent_slot_q <= '0;
    end else begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        for (int unsigned slot = 0; slot < RecentWords; slot++) begin
          fill_recent_slot_q[copy][slot] <= recent_valid_q[slot]
              && (recent_word_q[slot] == word_of(miss_head[copy].page));
        end
      end
    end
  end

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      fill_recent[copy] = (fill_recent_slot_q[copy] != '0);
      fill_recent_bits[copy] = '0;
      for (int unsigned slot = 0; slot < RecentWords; slot++) begin
        if (fill_recent_slot_q[copy][slot]) begin
          fill_recent_bits[copy] = recent_bits_q[slot];
        end
      end
    end
  end

  // the walkers' table words first, then bank misses; a read-modify-write starts only with no
  // snoop read in flight, so that no snoop read returns a line from before a write of it
  assign table_take_snoop = (table_state_q == TU_IDLE) && snoop_table_req && engine_empty;
  assign table_take_command = (table_state_q == TU_IDLE) && !snoop_table_req && command_table_req
      && (!command_table_update || engine_empty);
  assign table_take_fill = (table_state_q == TU_IDLE) && !snoop_table_req && !command_table_req
      && (fill_ready != '0);

  // a bank fetch that a flip of its page overtook is dropped and made again after the flip, so
  // a lookup passed over by the walker never gets the old bias
  logic fill_page_open;

  assign fill_page_open = (table_owner_q != TU_OWN_FILL)
      || (!page_flipping(table_lookup_q.page) && !table_pending_q);
  assign fill_answer = (table_state_q == TU_ANSWER) && fill_page_open;

  if (Copies > 1) begin : g_fill_arb
    ntw_rr_arb #(
        .Width(Copies)
    ) u_fill_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(fill_ready),
        .advance(table_take_fill),
        .grant(fill_grant)
    );
  end else begin : g_fill_single
    assign fill_grant = fill_ready;
  end

  always_comb begin
    fill_copy = '0;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      if (fill_grant[copy]) begin
        fill_copy |= CopyWidth'(copy);
      end
    end
    table_request_page = table_take_snoop ? snoop_page : command_page;
  end

  assign take_recent = table_take_fill && fill_recent[fill_copy];
  assign take_recent_bits = fill_recent_bits[fill_copy];
  assign take_recent_slot = fill_recent_slot_q[fill_copy];

  // the table line is found when a request is taken, so the base registers
  // reach no device memory port in the same cycle
  always_comb begin
    if (table_take_snoop || table_take_command) begin
      take_page = table_request_page;
    end else begin
      take_page = miss_head[fill_copy].page;
    end
  end

  always_ff @(posedge clk) begin
    if (table_state_q == TU_IDLE) begin
      table_line_addr_q <= ctrl_bias_table_base[AddrWidth-1:LineOffsetWidth]
          + LineAddrWidth'(word_of(take_page) [TableWordWidth-1:LineWordBits]);
      table_word_idx_q <= word_of(take_page);
      table_bit_q <= bit_of(take_page);
      table_word_select_q <= LineWords'(1) << word_of(take_page) [LineWordBits-1:0];
    end
  end

  assign table_line_addr = table_line_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state_q <= TU_IDLE;
      table_owner_q <= TU_OWN_FILL;
      table_update_q <= 1'b0;
      table_new_bit_q <= 1'b0;
      table_copy_q <= '0;
      table_bad_q <= 1'b0;
      table_poison_q <= 1'b0;
    end else begin
      unique case (table_state_q)
        TU_IDLE: begin
          if (table_take_snoop) begin
            table_state_q   <= TU_READ;
            table_owner_q   <= TU_OWN_SNOOP;
            table_update_q  <= 1'b1;
            table_new_bit_q <= 1'b0;
          end else if (table_take_command) begin
            table_state_q   <= TU_READ;
            table_owner_q   <= TU_OWN_COMMAND;
            table_update_q  <= command_table_update;
            table_new_bit_q <= command_to_device;
          end else if (table_take_fill) begin
            table_state_q  <= take_recent ? TU_FINISH : TU_READ;
            table_owner_q  <= TU_OWN_FILL;
            table_update_q <= 1'b0;
            table_copy_q   <= fill_copy;
            table_bad_q    <= 1'b0;
          end
        end
        TU_READ: begin
          if (mem_bias_rd_ready && table_present) begin
            table_state_q <= TU_READ_WAIT;
          end
        end
        TU_READ_WAIT: begin
          if (table_rsp) begin
            table_bad_q <= mem_bias_rd.poison || mem_bias_rd.error;
            table_poison_q <= mem_bias_rd.poison;
            table_state_q <= table_update_q ? TU_WRITE : TU_FINISH;
          end
        end
        TU_WRITE: begin
          if (mem_bias_wr_ready) begin
            table_state_q <= TU_WRITE_WAIT;
          end
        end
        TU_WRITE_WAIT: begin
          if (mem_bias_wr_rsp_valid) begin
            table_state_q <= TU_FINISH;
          end
        end
        TU_FINISH: begin
          table_state_q <= TU_ANSWER;
        end
        default: begin
          table_state_q <= TU_IDLE;
        end
      endcase
    end
  end

  // page's word of the arriving line, through a one-hot select; its bit is chosen a cycle later
  logic [LineWords-1:0][TableWordBits-1:0] table_rsp_line;
  logic [TableWordBits-1:0] table_rsp_word;

  assign table_rsp_line = mem_bias_rd.data;

  always_comb begin
    table_rsp_word = '0;
    for (int unsigned word = 0; word < LineWords; word++) begin
      table_rsp_word |= table_rsp_line[word] & {TableWordBits{table_word_select_q[word]}};
    end
  end

  // request page, table line and word; the flipped bit is replaced as the line arrives
  always_ff @(posedge clk) begin
    if (table_take_snoop || table_take_command) begin
      table_lookup_q.requester <= '0;
      table_lookup_q.index <= '0;
      table_lookup_q.page <= table_request_page;
    end else if (table_take_fill) begin
      table_lookup_q <= miss_head[fill_copy];
    end
    if (take_recent) begin
      table_word_q <= take_recent_bits;
    end else if ((table_state_q == TU_READ_WAIT) && table_rsp) begin
      table_word_q <= table_rsp_word;
      if (table_update_q) begin
        table_word_q[table_bit_q] <= table_new_bit_q;
      end
    end
    if ((table_state_q == TU_READ_WAIT) && table_rsp) begin
      table_line_q <= mem_bias_rd.data;
      if (table_update_q) begin
        table_line_q[table_word_idx_q[LineWordBits-1:0]][table_bit_q] <= table_new_bit_q;
      end
    end
  end

  assign bias_mem_rd_valid = table_present || engine_present;
  assign bias_mem_wr_valid = (table_state_q == TU_WRITE);
  assign bias_mem_wr.index = TableSlot;
  assign bias_mem_wr.line_addr = table_line_addr;
  assign bias_mem_wr.data = table_line_q;
  assign bias_mem_wr.poison = table_poison_q;

  // results; a bad table read answers host bias and is not cached
  logic table_result_q;
  logic table_device;

  always_ff @(posedge clk) begin
    if (table_state_q == TU_FINISH) begin
      table_result_q <= !table_bad_q && table_word[table_bit_q];
    end
  end

  assign table_result_bit = table_result_q;
  assign table_device = table_result_q || (table_command_q && command_device);
  assign table_done_command = (table_state_q == TU_ANSWER) && (table_owner_q == TU_OWN_COMMAND);
  assign table_done_snoop = (table_state_q == TU_ANSWER) && (table_owner_q == TU_OWN_SNOOP);

  always_comb begin
    miss_pop = '0;
    if (fill_answer && (table_owner_q == TU_OWN_FILL)) begin
      miss_pop[table_copy_q] = 1'b1;
    end
  end

  // lookup answers: hits from the copies, bank misses from the table unit and snoop misses
  // from their own reads
  logic host_table_answer;
  logic host_table_device;

  assign host_table_answer = answer_take;
  assign host_table_device = answer_device;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bias_bank_rsp_valid[bank] = hit_rsp_valid[bank];
      bias_bank_rsp[bank] = hit_rsp[bank];
      if (fill_answer && (table_owner_q == TU_OWN_FILL)
          && (int'(table_copy_q) * GroupBanks + int'(table_lookup_q.requester) == int'(bank))) begin
        bias_bank_rsp_valid[bank] = 1'b1;
        bias_bank_rsp[bank].index = table_lookup_q.index[MshrIdWidth-1:0];
        bias_bank_rsp[bank].device_bias = table_device;
      end
    end
    bias_host_rsp_valid = host_hit_valid || host_table_answer;
    bias_host_rsp_device = host_hit_valid ? host_hit_device : host_table_device;
    bias_host_rsp_id = host_hit_valid ? host_hit_id : answer_head_entry.lookup.index[SnoopIdWidth-1:0];
  end

  assign host_answer = bias_host_rsp_valid;

  // a device-bias answer records its page for a flip to host bias, once, unless a command is
  // flipping the page to host bias, from its probe on; a host-bias answer for the page of a
  // flip to device bias aborts that flip
  logic command_to_host;

  assign command_to_host = command_flipping && !command_to_device;

  always_comb begin
    record_valid = 1'b0;
    record_page = host_hit_page;
    snoop_checked = 1'b0;
    if (host_hit_valid) begin
      record_valid  = host_hit_record && !(host_hit_command && command_to_host);
      snoop_checked = host_hit_command;
    end else if (host_table_answer) begin
      record_valid = answer_device && !answer_pending_q
          && !(answer_command_q && command_to_host);
      record_page = answer_head_entry.lookup.page;
      snoop_checked = answer_command_q;
    end
  end


  // snoop table reads, several in flight, each answered from its own line
  typedef struct packed {
    lookup_t lookup;
    logic [LineWordBits+PageBitWidth-1:0] position;
  } snoop_read_t;

  logic [SnoopReads-1:0] read_busy_q;
  snoop_read_t read_slot_q[SnoopReads];
  logic [SnoopReadIdxWidth-1:0] read_free_slot;
  logic read_free;
  logic issue_valid_q;
  logic [LineAddrWidth-1:0] issue_line_q;
  logic [SnoopReadIdxWidth-1:0] issue_slot_q;
  logic issue_load;
  logic issue_fire;
  logic table_hold_q;
  logic table_updating;
  logic [SnoopPassWidth-1:0] table_passed_q;
  logic table_due;
  logic update_waiting;
  logic [UpdatePassWidth-1:0] update_passed_q;
  logic update_due;
  logic read_rsp;
  logic [SnoopReadIdxWidth-1:0] read_rsp_slot;
  snoop_read_t read_rsp_entry;
  logic read_rsp_device;

  always_comb begin
    read_free = 1'b0;
    read_free_slot = '0;
    for (int slot = int'(SnoopReads) - 1; slot >= 0; slot--) begin
      if (!read_busy_q[slot]) begin
        read_free = 1'b1;
        read_free_slot = SnoopReadIdxWidth'(slot);
      end
    end
  end

  // a snoop read waits while a read-modify-write of the table is under way, and goes to the port
  // ahead of the table unit unless the table unit's read is already waiting there
  assign table_updating = table_update_q && (table_state_q inside {TU_READ, TU_READ_WAIT, TU_WRITE,
                                                                   TU_WRITE_WAIT});
  assign issue_load = host_miss_valid && read_free && (!issue_valid_q || issue_fire) && !update_due
      && !table_updating && !table_take_snoop && !(table_take_command && command_table_update);

  // A walker's table update starts only with no snoop read in flight. Once the limit of snoop
  // reads has been loaded while it waits, no more are loaded until it starts, so the reads in
  // flight drain and a host that keeps checks missing cannot hold the update off.
  assign update_waiting = snoop_table_req || (command_table_req && command_table_update);
  assign update_due = update_waiting && (update_passed_q == UpdatePassWidth'(UpdatePassLimit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_passed_q <= '0;
    end else if (!update_waiting || table_take_snoop || table_take_command) begin
      update_passed_q <= '0;
    end else if (issue_load) begin
      update_passed_q <= update_passed_q + 1'b1;
    end
  end

  assign engine_present = issue_valid_q && !table_hold_q && !table_due;
  assign table_present = (table_state_q == TU_READ) && !engine_present;
  assign issue_fire = engine_present && mem_bias_rd_ready;
  assign host_miss_pop = issue_load;
  assign bias_mem_rd.index = engine_present ? MshrIdWidth'(SnoopReads + int'(issue_slot_q))
                                            : TableSlot;
  assign bias_mem_rd.line_addr = engine_present ? issue_line_q : table_line_addr;
  assign engine_empty = (read_busy_q == '0) && !issue_valid_q;

  // a table unit read passed by the limit of snoop reads is presented next
  logic table_reading;

  assign table_reading = (table_state_q == TU_READ);
  assign table_due = table_reading && (table_passed_q == SnoopPassWidth'(SnoopPassLimit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_passed_q <= '0;
    end else if (!table_reading) begin
      table_passed_q <= '0;
    end else if (issue_fire) begin
      table_passed_q <= table_passed_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      table_hold_q  <= 1'b0;
      read_busy_q   <= '0;
    end else begin
      if (issue_load) begin
        issue_valid_q <= 1'b1;
      end else if (issue_fire) begin
        issue_valid_q <= 1'b0;
      end
      table_hold_q <= table_present && !mem_bias_rd_ready;
      if (read_rsp) begin
        read_busy_q[read_rsp_slot] <= 1'b0;
      end
      if (issue_load) begin
        read_busy_q[read_free_slot] <= 1'b1;
      end
    end
  end

  // the table line and the page's bit in it are found as the read is loaded, so the base
  // registers reach no device memory port in the same cycle
  always_ff @(posedge clk) begin
    if (issue_load) begin
      issue_line_q <= ctrl_bias_table_base[AddrWidth-1:LineOffsetWidth]
          + LineAddrWidth'(word_of(host_miss_head.page) [TableWordWidth-1:LineWordBits]);
      issue_slot_q <= read_free_slot;
      read_slot_q[read_free_slot].lookup <= host_miss_head;
      read_slot_q[read_free_slot].position <= {
        word_of(host_miss_head.page) [LineWordBits-1:0], bit_of(host_miss_head.page)
      };
    end
  end

  // a bad read answers host bias, as for the table unit
  assign read_rsp = mem_bias_rd_valid && (mem_bias_rd.index >= MshrIdWidth'(SnoopReads));
  assign read_rsp_slot = SnoopReadIdxWidth'(mem_bias_rd.index - MshrIdWidth'(SnoopReads));
  assign read_rsp_entry = read_slot_q[read_rsp_slot];
  assign read_rsp_device = !mem_bias_rd.poison && !mem_bias_rd.error
      && mem_bias_rd.data[read_rsp_entry.position];
  assign table_rsp = mem_bias_rd_valid && !read_rsp;

  // answers queue in arrival order; the head's page is compared with the pending pages and the
  // command page one cycle ahead, with a page recorded in that cycle bypassed in
  snoop_answer_t answer_in;
  logic [$clog2(SnoopReads + 1)-1:0] unused_answer_count;
  logic unused_answer_room;
  logic [PageAddrWidth-1:0] answer_page_q;
  logic answer_checked;
  logic answer_taken_q;

  assign answer_in.lookup = read_rsp_entry.lookup;
  assign answer_in.device = read_rsp_device;

  ntw_fifo #(
      .T(snoop_answer_t),
      .Depth(SnoopReads)
  ) u_answer_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_rsp),
      .push_ready(unused_answer_room),
      .push_data(answer_in),
      .pop_valid(answer_valid),
      .pop_ready(answer_take),
      .pop_data(answer_head_entry),
      .count(unused_answer_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_pending_q <= 1'b1;
      answer_command_q <= 1'b0;
    end else begin
      answer_pending_q <= snoop_pending(answer_head_entry.lookup.page)
          || (record_valid && (record_page == answer_head_entry.lookup.page));
      answer_command_q <= (answer_head_entry.lookup.page == command_next_page);
    end
  end

  always_ff @(posedge clk) begin
    answer_page_q <= answer_head_entry.lookup.page;
  end

  assign answer_checked = (answer_page_q == answer_head_entry.lookup.page);
  assign answer_take = answer_valid && answer_checked && !host_hit_valid && !answer_taken_q;
  assign answer_device = answer_head_entry.device || answer_pending_q
      || (answer_command_q && command_device);

  // the head after a taken answer is new, and waits a cycle for its compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_taken_q <= 1'b0;
    end else begin
      answer_taken_q <= answer_take;
    end
  end

  // flip walkers
  ntw_bias_walker #(
      .Cfg(Cfg)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .bias_bank_op_valid(bias_bank_op_valid),
      .bank_bias_op_ready(bank_bias_op_ready),
      .bias_bank_op(bias_bank_op),
      .bank_bias_op_done_valid(bank_bias_op_done_valid),
      .bank_bias_op_done_owned(bank_bias_op_done_owned),
      .bank_bias_op_done_acquire(bank_bias_op_done_acquire),
      .bank_bias_lost(bank_bias_flip_lost),
      .tracker_walker_record_valid(record_valid),
      .tracker_walker_record_page(record_page),
      .walker_tracker_pending_free(pending_free),
      .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
      .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
      .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
      .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
      .bias_ctrl_busy(bias_ctrl_busy),
      .bias_ctrl_done(bias_ctrl_done),
      .bias_ctrl_aborted(bias_ctrl_aborted),
      .tracker_walker_snoop_checked(snoop_checked),
      .host_walker_page_busy(host_bias_page_busy),
      .walker_command_flipping(command_flipping),
      .walker_command_page(command_page),
      .walker_command_to_device(command_to_device),
      .walker_command_device(command_device),
      .walker_command_protect(command_protect),
      .walker_command_frozen(command_frozen),
      .walker_command_committed(command_committed),
      .walker_pending_valid(pending_valid),
      .walker_pending_page(pending_page),
      .walker_table_command_req(command_table_req),
      .walker_table_command_update(command_table_update),
      .walker_table_snoop_req(snoop_table_req),
      .walker_snoop_page(snoop_page),
      .table_walker_command_done(table_done_command),
      .table_walker_snoop_done(table_done_snoop),
      .table_walker_result_bit(table_result_bit)
  );

  // the flip page reaches the banks through a register
  logic flip_protect_q;
  logic flip_frozen_q;
  logic flip_committed_q;
  logic [PageAddrWidth-1:0] flip_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_protect_q <= 1'b0;
      flip_frozen_q  <= 1'b0;
      flip_committed_q <= 1'b0;
    end else begin
      flip_protect_q <= command_protect;
      flip_frozen_q  <= command_frozen;
      flip_committed_q <= command_committed;
    end
  end

  always_ff @(posedge clk) begin
    flip_page_q <= command_page;
  end

  assign bias_bank_flip_protect = flip_protect_q;
  assign bias_bank_flip_frozen = flip_frozen_q;
  assign bias_bank_flip_committed = flip_committed_q;
  assign bias_bank_flip_page = flip_page_q;
  assign bias_host_hold_page = command_page;
  assign bias_host_record_free = pending_free;

  assign bias_ctrl_event_flip = bias_ctrl_done || table_done_snoop;
  assign bias_ctrl_event_flip_abort = bias_ctrl_aborted;

  // fields this unit has no use for: line offsets of the base registers, the
  // table slot and write errors (logged by the device memory port)
  logic unused_inputs;

  assign unused_inputs = ^{ctrl_bias_table_base[LineOffsetWidth-1:0], host_miss_count, unused_host_room,
      ctrl_bias_devmem_base[PageOffsetWidth-LineOffsetWidth-1:0], mem_bias_rd.index, mem_bias_wr_rsp};

endmodule
