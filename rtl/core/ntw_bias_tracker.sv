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
    output logic [Cfg.num_banks-1:0] bias_bank_snoop_valid,
    input logic [Cfg.num_banks-1:0] bank_bias_snoop_ready,
    output snoop_flush_t [Cfg.num_banks-1:0] bias_bank_snoop,
    input logic [Cfg.num_banks-1:0] bank_bias_snoop_done_valid,
    input logic [Cfg.num_banks-1:0][SnoopIdWidth-1:0] bank_bias_snoop_done_id,
    input logic [Cfg.num_banks-1:0] bank_bias_snoop_written_valid,
    input logic [Cfg.num_banks-1:0][SnoopIdWidth-1:0] bank_bias_snoop_written_id,

    // host agent: snoop bias lookups and snoop-started flips
    input logic host_bias_req_valid,
    output logic bias_host_req_ready,
    input logic [PageAddrWidth-1:0] host_bias_req_page,
    output logic bias_host_rsp_valid,
    output logic bias_host_rsp_device,
    input logic host_bias_flip_valid,
    output logic bias_host_flip_ready,
    input logic [PageAddrWidth-1:0] host_bias_flip_page,
    input logic [LineAddrWidth-1:0] host_bias_flip_line,
    input logic [SnoopIdWidth-1:0] host_bias_flip_id,
    output logic [2**SnoopIdWidth-1:0] bias_host_flush_done,
    output logic [PageAddrWidth-1:0] bias_host_walk_page,
    input logic host_bias_walk_busy,
    output logic [PageAddrWidth-1:0] bias_host_hold_page,
    input logic host_bias_page_busy,
    input logic host_bias_snoop_done_valid,
    input logic [LineAddrWidth-1:0] host_bias_snoop_done_line,

    // flip commands from control
    input logic ctrl_bias_cmd_valid,
    output logic bias_ctrl_cmd_ready,
    input logic [PageAddrWidth-1:0] ctrl_bias_cmd_page,
    input logic ctrl_bias_cmd_to_device,
    output logic bias_ctrl_busy,
    output logic bias_ctrl_done,
    output logic bias_ctrl_event_flip,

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
  localparam int unsigned LineWordBits = $clog2(DataWidth / TableWordBits);
  localparam logic [MshrIdWidth-1:0] TableSlot = '0;
  localparam int unsigned MissDepth = 4;
  localparam int unsigned RecentWords = 4;
  localparam int unsigned RecentIdxWidth = $clog2(RecentWords);
  localparam int unsigned MissCountWidth = $clog2(MissDepth + 1);
  localparam int unsigned PendingPages = 2 ** SnoopIdWidth;

  typedef struct packed {
    logic [EntryTagWidth-1:0] tag;
    logic [TableWordBits-1:0] word;
  } bias_entry_t;

  typedef struct packed {
    logic [RequesterWidth-1:0] requester;
    logic [MshrIdWidth-1:0] index;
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
  logic snoop_flipping;
  logic [PageAddrWidth-1:0] command_page;
  logic [PageAddrWidth-1:0] snoop_page;
  logic command_to_device;
  logic command_hold;
  logic command_updating;
  logic command_lookup_hold;
  logic command_probing;
  logic [PendingPages-1:0] pending_valid;
  logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page;
  logic rst_n_active_q;

  // pages under snoop-started flips; the compare is registered wherever a lookup can wait
  function automatic logic snoop_pending(input logic [PageAddrWidth-1:0] page);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < PendingPages; slot++) begin
      hit |= pending_valid[slot] && (pending_page[slot] == page);
    end
    return hit;
  endfunction

  // a page flipping to device bias is host bias for misses until its completion step, because
  // the acquire of a line waits for the line's mshr and that mshr must not wait for the flip
  function automatic logic page_flipping(input logic [PageAddrWidth-1:0] page);
    return command_flipping && (page == command_page)
        && (!command_to_device || command_lookup_hold);
  endfunction

  // a page flipping to device bias stays host bias for snoops until its completion step, and
  // a page flipping to host bias is held only while its table word is probed
  function automatic logic host_page_held(input logic [PageAddrWidth-1:0] page);
    return command_flipping && (page == command_page)
        && (command_to_device ? command_hold : command_probing);
  endfunction

  // snoops are sent the device-bias way once every line of a page flipping to device bias is
  // in a device state, for the rest of a flip to host bias, and for a page under a
  // snoop-started flip
  function automatic logic host_page_forced(input logic [PageAddrWidth-1:0] page);
    return (command_flipping && (page == command_page)
            && (command_to_device ? command_updating : !command_probing))
        || snoop_pending(page);
  endfunction

  // ----- table unit, declared ahead of the lookup pipeline -----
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
    TU_OWN_HOST,
    TU_OWN_COMMAND,
    TU_OWN_SNOOP
  } table_owner_e;

  table_state_e table_state_q;
  table_owner_e table_owner_q;
  logic table_update_q;
  logic table_new_bit_q;
  logic [CopyWidth-1:0] table_copy_q;
  lookup_t table_lookup_q;
  logic [DataWidth-1:0] table_line_q;
  logic table_bad_q;
  logic table_poison_q;

  logic [TableWordWidth-1:0] table_word_idx;
  logic [TableWordBits-1:0] table_word;
  logic table_install;
  logic table_drop;
  logic [EntryIdxWidth-1:0] table_entry_idx;
  bias_entry_t table_entry;

  assign table_word_idx = word_of(table_lookup_q.page);
  assign table_word = table_line_q[table_word_idx[LineWordBits-1:0]*TableWordBits+:TableWordBits];
  assign table_entry_idx = table_word_idx[EntryIdxWidth-1:0];
  assign table_entry.tag = table_word_idx[TableWordWidth-1:EntryIdxWidth];
  assign table_entry.word = table_word;
  assign table_install = (table_state_q == TU_FINISH) && !table_bad_q;
  assign table_drop = (table_state_q == TU_FINISH) && table_bad_q && table_update_q;

  // ----- lookup pipeline, one copy per group of banks -----
  logic [Entries-1:0] entry_valid_q;
  logic [Copies-1:0] miss_pop;
  logic [Copies-1:0] miss_pending;
  logic [Copies-1:0] fill_ready;
  logic host_miss_push;
  lookup_t lookup_b_host;
  logic host_miss_valid_q;
  lookup_t host_miss_q;
  lookup_t miss_head[Copies];
  logic [Banks-1:0] hit_rsp_valid;
  bias_rsp_t hit_rsp[Banks];
  logic host_hit_valid;
  logic host_hit_device;
  logic [Banks-1:0] lookup_ready;
  logic host_lookup_ready;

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
    logic unused_miss_room;
    logic accept_a;
    lookup_t lookup_a;
    logic [EntryIdxWidth-1:0] entry_idx_a;
    logic valid_b_q;
    logic forced_b_q;
    lookup_t lookup_b_q;
    logic [EntryTagWidth-1:0] tag_b_q;
    logic [PageBitWidth-1:0] bit_b_q;
    logic entry_valid_b_q;
    bias_entry_t entry_b;
    logic [EntryTagWidth-1:0] tag_b;
    logic hit_b;
    logic miss_b;
    logic device_b;

    // requesters of this copy, the host agent on copy 0 only
    always_comb begin
      for (int unsigned member = 0; member < GroupBanks; member++) begin
        candidate[member].requester = RequesterWidth'(member);
        candidate[member].index = bank_bias_req[copy*GroupBanks+member].index;
        candidate[member].page = bank_bias_req[copy*GroupBanks+member].page;
        request[member] = bank_bias_req_valid[copy*GroupBanks+member]
            && bank_checked[copy*GroupBanks+member]
            && !page_flipping(bank_bias_req[copy*GroupBanks+member].page);
      end
      candidate[HostRequester].requester = RequesterWidth'(HostRequester);
      candidate[HostRequester].index = '0;
      candidate[HostRequester].page = host_bias_req_page;
      request[HostRequester] = (copy == 0) && host_bias_req_valid &&
          !host_page_held(host_bias_req_page);
    end

    // hits go on under misses; a lookup enters while the miss queue has room for
    // it and for the one ahead of it, and never in the install cycle, so the
    // answer of a fill in the next cycle meets no hit of the same copy
    assign accept_a = rst_n_active_q && (miss_count < MissCountWidth'(MissDepth - 1))
        && (table_state_q != TU_FINISH) && (request != '0);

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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_b_q <= 1'b0;
        forced_b_q <= 1'b0;
        entry_valid_b_q <= 1'b0;
      end else begin
        valid_b_q <= accept_a;
        if (accept_a) begin
          entry_valid_b_q <= entry_valid_q[entry_idx_a];
          forced_b_q <= (winner == RequesterWidth'(HostRequester)) && host_page_forced(
              host_bias_req_page
          );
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

    // tag compare and answer, from the table coordinates registered in stage
    // a, so the window base does not reach the answer ports
    assign tag_b = tag_b_q;
    assign hit_b = valid_b_q && (forced_b_q || (entry_valid_b_q && (entry_b.tag == tag_b)));
    assign miss_b = valid_b_q && !hit_b;
    assign device_b = forced_b_q || entry_b.word[bit_b_q];

    always_comb begin
      for (int unsigned member = 0; member < GroupBanks; member++) begin
        hit_rsp_valid[copy*GroupBanks+member] = hit_b
            && (lookup_b_q.requester == RequesterWidth'(member));
        hit_rsp[copy*GroupBanks+member].index = lookup_b_q.index;
        hit_rsp[copy*GroupBanks+member].device_bias = device_b;
      end
    end

    if (copy == 0) begin : g_host_hit
      assign host_hit_valid  = hit_b && (lookup_b_q.requester == RequesterWidth'(HostRequester));
      assign host_hit_device = device_b;
    end

    // misses wait for the table unit; the host's one open lookup has its own
    // slot, fetched first, so a snooped page's bias never queues behind bank misses
    logic host_miss_b;

    assign host_miss_b = miss_b && (lookup_b_q.requester == RequesterWidth'(HostRequester));

    if (copy == 0) begin : g_host_miss
      assign host_miss_push = host_miss_b;
      assign lookup_b_host  = lookup_b_q;
    end

    ntw_fifo #(
        .T(lookup_t),
        .Depth(MissDepth)
    ) u_miss_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(miss_b && !host_miss_b),
        .push_ready(unused_miss_room),
        .push_data(lookup_b_q),
        .pop_valid(miss_pending[copy]),
        .pop_ready(miss_pop[copy]),
        .pop_data(miss_head[copy]),
        .count(miss_count)
    );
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

  always_comb begin
    recent_slot = recent_next_q;
    for (int unsigned slot = 0; slot < RecentWords; slot++) begin
      recent_same[slot] = recent_valid_q[slot] && (recent_word_q[slot] == table_word_idx);
      if (recent_same[slot]) begin
        recent_slot = RecentIdxWidth'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
      recent_next_q  <= '0;
    end else if (table_install) begin
      recent_valid_q[recent_slot] <= 1'b1;
      if (recent_same == '0) begin
        recent_next_q <= recent_next_q + 1'b1;
      end
    end else if (table_drop) begin
      recent_valid_q <= recent_valid_q & ~recent_same;
    end
  end

  always_ff @(posedge clk) begin
    if (table_install) begin
      recent_word_q[recent_slot] <= table_word_idx;
      recent_bits_q[recent_slot] <= table_word;
    end
  end

  // ----- table unit: fills, probes and read-modify-write updates, one at a time -----
  logic command_table_req;
  logic command_table_update;
  logic snoop_table_req;
  logic table_take_snoop;
  logic table_take_command;
  logic table_take_fill;
  logic table_take_host;
  logic fill_answer;
  logic host_fill_ready;
  logic [Copies-1:0] fill_grant;
  logic [CopyWidth-1:0] fill_copy;
  logic table_done_command;
  logic table_done_snoop;
  logic table_result_bit;
  logic [PageAddrWidth-1:0] table_request_page;
  logic [LineAddrWidth-1:0] table_line_addr;
  logic [PageAddrWidth-1:0] take_page;
  logic [LineAddrWidth-1:0] table_line_addr_q;
  logic [Copies-1:0] fill_recent;
  logic [TableWordBits-1:0] fill_recent_bits[Copies];
  logic take_recent;
  logic [TableWordBits-1:0] take_recent_bits;

  // a miss to a flipping page is fetched only after the flip, because a walker
  // that passed over its waiting lookup would not see a line filled with the old bias
  logic [Copies-1:0][PageAddrWidth-1:0] miss_page_q;
  logic [Copies-1:0] miss_pending_page_q;
  logic table_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_pending_page_q <= '1;
      table_pending_q <= 1'b1;
    end else begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        miss_pending_page_q[copy] <= snoop_pending(miss_head[copy].page);
      end
      table_pending_q <= snoop_pending(table_lookup_q.page);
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

  // a waiting miss whose word was installed since it missed
  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      fill_recent[copy] = 1'b0;
      fill_recent_bits[copy] = '0;
      for (int unsigned slot = 0; slot < RecentWords; slot++) begin
        if (recent_valid_q[slot] && (recent_word_q[slot] == word_of(miss_head[copy].page))) begin
          fill_recent[copy] = 1'b1;
          fill_recent_bits[copy] = recent_bits_q[slot];
        end
      end
    end
  end

  assign host_fill_ready = host_miss_valid_q && !host_page_held(host_miss_q.page);
  assign table_take_host = (table_state_q == TU_IDLE) && host_fill_ready;
  assign table_take_snoop = (table_state_q == TU_IDLE) && !host_fill_ready && snoop_table_req;
  assign table_take_command = (table_state_q == TU_IDLE) && !host_fill_ready && !snoop_table_req
      && command_table_req;
  assign table_take_fill = (table_state_q == TU_IDLE) && !host_fill_ready && !snoop_table_req
      && !command_table_req && (fill_ready != '0);

  // a fetch that a flip of its page overtook is dropped and made again after
  // the flip, so a lookup passed over by the walker never gets the old bias
  logic fill_page_open;

  always_comb begin
    if (table_owner_q == TU_OWN_HOST) begin
      fill_page_open = !host_page_held(table_lookup_q.page);
    end else begin
      fill_page_open = !page_flipping(table_lookup_q.page) && !table_pending_q;
    end
  end

  assign fill_answer = (table_state_q == TU_ANSWER) && fill_page_open;

  // host lookup slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_miss_valid_q <= 1'b0;
    end else if (host_miss_push) begin
      host_miss_valid_q <= 1'b1;
    end else if (fill_answer && (table_owner_q == TU_OWN_HOST)) begin
      host_miss_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (host_miss_push) begin
      host_miss_q <= lookup_b_host;
    end
  end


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

  // the table line is found when a request is taken, so the base registers
  // reach no device memory port in the same cycle
  always_comb begin
    if (table_take_snoop || table_take_command) begin
      take_page = table_request_page;
    end else if (table_take_host) begin
      take_page = host_miss_q.page;
    end else begin
      take_page = miss_head[fill_copy].page;
    end
  end

  always_ff @(posedge clk) begin
    if (table_state_q == TU_IDLE) begin
      table_line_addr_q <= ctrl_bias_table_base[AddrWidth-1:LineOffsetWidth]
          + LineAddrWidth'(word_of(take_page) [TableWordWidth-1:LineWordBits]);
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
      case (table_state_q)
        TU_IDLE: begin
          if (table_take_host) begin
            table_state_q  <= TU_READ;
            table_owner_q  <= TU_OWN_HOST;
            table_update_q <= 1'b0;
          end else if (table_take_snoop) begin
            table_state_q   <= TU_READ;
            table_owner_q   <= TU_OWN_SNOOP;
            table_update_q  <= 1'b1;
            table_new_bit_q <= 1'b0;
          end else if (table_take_command) begin
            table_state_q   <= TU_READ;
            table_owner_q   <= TU_OWN_COMMAND;
            table_update_q  <= command_table_update;
            table_new_bit_q <= command_to_device;
          end else if (take_recent) begin
            table_state_q  <= TU_FINISH;
            table_owner_q  <= TU_OWN_FILL;
            table_update_q <= 1'b0;
            table_copy_q   <= fill_copy;
            table_bad_q    <= 1'b0;
          end else if (table_take_fill) begin
            table_state_q  <= TU_READ;
            table_owner_q  <= TU_OWN_FILL;
            table_update_q <= 1'b0;
            table_copy_q   <= fill_copy;
          end
        end
        TU_READ: begin
          if (mem_bias_rd_ready) begin
            table_state_q <= TU_READ_WAIT;
          end
        end
        TU_READ_WAIT: begin
          if (mem_bias_rd_valid) begin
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

  // request page and table line; the flipped bit is replaced as the line arrives
  always_ff @(posedge clk) begin
    if (table_take_snoop || table_take_command) begin
      table_lookup_q.requester <= '0;
      table_lookup_q.index <= '0;
      table_lookup_q.page <= table_request_page;
    end else if (table_take_fill) begin
      table_lookup_q <= miss_head[fill_copy];
    end else if (table_take_host) begin
      table_lookup_q <= host_miss_q;
    end
    if (take_recent) begin
      table_line_q[word_of(miss_head[fill_copy].page) [LineWordBits-1:0]*
                   TableWordBits+:TableWordBits] <= take_recent_bits;
    end
    if ((table_state_q == TU_READ_WAIT) && mem_bias_rd_valid) begin
      table_line_q <= mem_bias_rd.data;
      if (table_update_q) begin
        table_line_q[{
          table_word_idx[LineWordBits-1:0], bit_of(table_lookup_q.page)
        }] <= table_new_bit_q;
      end
    end
  end

  assign bias_mem_rd_valid = (table_state_q == TU_READ);
  assign bias_mem_rd.index = TableSlot;
  assign bias_mem_rd.line_addr = table_line_addr;
  assign bias_mem_wr_valid = (table_state_q == TU_WRITE);
  assign bias_mem_wr.index = TableSlot;
  assign bias_mem_wr.line_addr = table_line_addr;
  assign bias_mem_wr.data = table_line_q;
  assign bias_mem_wr.poison = table_poison_q;

  // results; a bad table read answers host bias and is not cached
  logic table_result_q;

  always_ff @(posedge clk) begin
    if (table_state_q == TU_FINISH) begin
      table_result_q <= !table_bad_q && table_word[bit_of(table_lookup_q.page)];
    end
  end

  assign table_result_bit   = table_result_q;
  assign table_done_command = (table_state_q == TU_ANSWER) && (table_owner_q == TU_OWN_COMMAND);
  assign table_done_snoop   = (table_state_q == TU_ANSWER) && (table_owner_q == TU_OWN_SNOOP);

  always_comb begin
    miss_pop = '0;
    if (fill_answer && (table_owner_q == TU_OWN_FILL)) begin
      miss_pop[table_copy_q] = 1'b1;
    end
  end

  // lookup answers: hits from the copies, missed lookups from the table unit
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bias_bank_rsp_valid[bank] = hit_rsp_valid[bank];
      bias_bank_rsp[bank] = hit_rsp[bank];
      if (fill_answer && (table_owner_q == TU_OWN_FILL)
          && (int'(table_copy_q) * GroupBanks + int'(table_lookup_q.requester) == int'(bank))) begin
        bias_bank_rsp_valid[bank] = 1'b1;
        bias_bank_rsp[bank].index = table_lookup_q.index;
        bias_bank_rsp[bank].device_bias = table_result_bit;
      end
    end
    bias_host_rsp_valid  = host_hit_valid;
    bias_host_rsp_device = host_hit_device;
    if (fill_answer && (table_owner_q == TU_OWN_HOST)) begin
      bias_host_rsp_valid  = 1'b1;
      bias_host_rsp_device = table_result_bit;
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
      .bias_bank_snoop_valid(bias_bank_snoop_valid),
      .bank_bias_snoop_ready(bank_bias_snoop_ready),
      .bias_bank_snoop(bias_bank_snoop),
      .bank_bias_snoop_done_valid(bank_bias_snoop_done_valid),
      .bank_bias_snoop_done_id(bank_bias_snoop_done_id),
      .bank_bias_snoop_written_valid(bank_bias_snoop_written_valid),
      .bank_bias_snoop_written_id(bank_bias_snoop_written_id),
      .host_bias_flip_valid(host_bias_flip_valid),
      .bias_host_flip_ready(bias_host_flip_ready),
      .host_bias_flip_page(host_bias_flip_page),
      .host_bias_flip_line(host_bias_flip_line),
      .host_bias_flip_id(host_bias_flip_id),
      .bias_host_flush_done(bias_host_flush_done),
      .bias_host_walk_page(bias_host_walk_page),
      .host_bias_walk_busy(host_bias_walk_busy),
      .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
      .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
      .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
      .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
      .bias_ctrl_busy(bias_ctrl_busy),
      .bias_ctrl_done(bias_ctrl_done),
      .walker_command_flipping(command_flipping),
      .walker_command_page(command_page),
      .walker_command_to_device(command_to_device),
      .walker_snoop_flipping(snoop_flipping),
      .walker_snoop_page(snoop_page),
      .walker_pending_valid(pending_valid),
      .walker_pending_page(pending_page),
      .walker_command_probing(command_probing),
      .walker_table_command_req(command_table_req),
      .walker_table_command_update(command_table_update),
      .walker_table_snoop_req(snoop_table_req),
      .table_walker_command_done(table_done_command),
      .table_walker_snoop_done(table_done_snoop),
      .table_walker_result_bit(table_result_bit),
      .walker_command_hold(command_hold),
      .walker_command_updating(command_updating),
      .walker_command_lookup_hold(command_lookup_hold),
      .host_walker_page_busy(host_bias_page_busy),
      .host_walker_snoop_done_valid(host_bias_snoop_done_valid),
      .host_walker_snoop_done_line(host_bias_snoop_done_line)
  );

  assign bias_host_hold_page  = command_page;

  assign bias_ctrl_event_flip = bias_ctrl_done || table_done_snoop;

  // fields this unit has no use for: line offsets of the base registers, the
  // table slot and write errors (logged by the device memory port)
  logic unused_inputs;

  assign unused_inputs = ^{snoop_flipping, ctrl_bias_table_base[LineOffsetWidth-1:0],
      ctrl_bias_devmem_base[PageOffsetWidth-LineOffsetWidth-1:0], mem_bias_rd.index, mem_bias_wr_rsp};

endmodule
