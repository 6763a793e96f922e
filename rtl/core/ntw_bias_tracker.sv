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
    output logic bias_host_flip_done,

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
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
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
  localparam int unsigned LineIdxWidth = $clog2(LinesPerPage);
  localparam int unsigned OpDepth = 4;
  localparam int unsigned OpCountWidth = $clog2(OpDepth + 1);
  localparam int unsigned OutstandingWidth = $clog2(Banks * OpDepth + 1);
  localparam logic [MshrIdWidth-1:0] TableSlot = '0;
  localparam int unsigned BackoffWidth = 6;

  typedef struct packed {
    logic [EntryTagWidth-1:0] tag;
    logic [TableWordBits-1:0] word;
  } bias_entry_t;

  typedef struct packed {
    logic [RequesterWidth-1:0] requester;
    logic [MshrIdWidth-1:0] index;
    logic [PageAddrWidth-1:0] page;
  } lookup_t;

  typedef enum logic {
    CTX_COMMAND = 1'b0,
    CTX_SNOOP   = 1'b1
  } context_e;

  typedef struct packed {
    context_e owner;
    logic [LineIdxWidth-1:0] line;
    logic notify;
  } op_tag_t;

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

  function automatic logic [LineAddrWidth-1:0] line_of_page(input logic [PageAddrWidth-1:0] page,
                                                            input logic [LineIdxWidth-1:0] line);
    return {page, line};
  endfunction

  // ----- flip contexts state, declared ahead of the lookup pipeline -----
  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_PROBE,
    CMD_INVALIDATE,
    CMD_ACQUIRE,
    CMD_TO_DEVICE,
    CMD_DRAIN,
    CMD_BACKOFF,
    CMD_UPDATE,
    CMD_DONE
  } command_state_e;

  typedef enum logic [2:0] {
    SNP_IDLE,
    SNP_FIRST,
    SNP_WALK,
    SNP_DRAIN,
    SNP_UPDATE
  } snoop_state_e;

  command_state_e command_state_q;
  logic [PageAddrWidth-1:0] command_page_q;
  logic command_to_device_q;
  snoop_state_e snoop_state_q;
  logic [PageAddrWidth-1:0] snoop_page_q;

  logic command_flipping;
  logic snoop_flipping;
  logic rst_n_active_q;
  line_op_e command_phase_done_q;
  logic [BackoffWidth-1:0] command_backoff_q;

  assign command_flipping = (command_state_q != CMD_IDLE);
  assign snoop_flipping   = (snoop_state_q != SNP_IDLE);

  function automatic logic page_flipping(input logic [PageAddrWidth-1:0] page);
    return (command_flipping && (page == command_page_q))
        || (snoop_flipping && (page == snoop_page_q));
  endfunction

  // ----- table unit, declared ahead of the lookup pipeline -----
  typedef enum logic [2:0] {
    TU_IDLE,
    TU_READ,
    TU_READ_WAIT,
    TU_WRITE,
    TU_WRITE_WAIT,
    TU_FINISH
  } table_state_e;

  typedef enum logic [1:0] {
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
  lookup_t miss_head[Copies];
  logic [Banks-1:0] hit_rsp_valid;
  bias_rsp_t hit_rsp[Banks];
  logic host_hit_valid;
  logic host_hit_device;
  logic [Banks-1:0] lookup_ready;
  logic host_lookup_ready;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    logic [Requesters-1:0] request;
    lookup_t candidate[Requesters];
    logic [Requesters-1:0] grant;
    logic [RequesterWidth-1:0] winner;
    logic [1:0] miss_count;
    logic unused_miss_room;
    logic accept_a;
    lookup_t lookup_a;
    logic [EntryIdxWidth-1:0] entry_idx_a;
    logic valid_b_q;
    lookup_t lookup_b_q;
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
        request[member] = bank_bias_req_valid[copy*GroupBanks+member] &&
            !page_flipping(bank_bias_req[copy*GroupBanks+member].page);
      end
      candidate[HostRequester].requester = RequesterWidth'(HostRequester);
      candidate[HostRequester].index = '0;
      candidate[HostRequester].page = host_bias_req_page;
      request[HostRequester] = (copy == 0) && host_bias_req_valid &&
          !page_flipping(host_bias_req_page);
    end

    // a lookup enters only while no miss waits, so both slots cover the two in flight
    assign accept_a = rst_n_active_q && (miss_count == '0) && (request != '0);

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
        entry_valid_b_q <= 1'b0;
      end else begin
        valid_b_q <= accept_a;
        if (accept_a) begin
          entry_valid_b_q <= entry_valid_q[entry_idx_a];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (accept_a) begin
        lookup_b_q <= lookup_a;
      end
    end

    // tag compare and answer
    assign tag_b = word_of(lookup_b_q.page) [TableWordWidth-1:EntryIdxWidth];
    assign hit_b = valid_b_q && entry_valid_b_q && (entry_b.tag == tag_b);
    assign miss_b = valid_b_q && !hit_b;
    assign device_b = entry_b.word[bit_of(lookup_b_q.page)];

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

    // misses wait for the table unit
    ntw_fifo #(
        .T(lookup_t),
        .Depth(2)
    ) u_miss_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(miss_b),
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

  // ----- table unit: fills, probes and read-modify-write updates, one at a time -----
  logic command_table_req;
  logic command_table_update;
  logic snoop_table_req;
  logic table_take_snoop;
  logic table_take_command;
  logic table_take_fill;
  logic [Copies-1:0] fill_grant;
  logic [CopyWidth-1:0] fill_copy;
  logic table_done_command;
  logic table_done_snoop;
  logic table_result_bit;
  logic [PageAddrWidth-1:0] table_request_page;
  logic [LineAddrWidth-1:0] table_line_addr;

  assign table_take_snoop = (table_state_q == TU_IDLE) && snoop_table_req;
  assign table_take_command = (table_state_q == TU_IDLE) && !snoop_table_req && command_table_req;
  assign table_take_fill = (table_state_q == TU_IDLE) && !snoop_table_req && !command_table_req
      && (miss_pending != '0);

  if (Copies > 1) begin : g_fill_arb
    ntw_rr_arb #(
        .Width(Copies)
    ) u_fill_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(miss_pending),
        .advance(table_take_fill),
        .grant(fill_grant)
    );
  end else begin : g_fill_single
    assign fill_grant = miss_pending;
  end

  always_comb begin
    fill_copy = '0;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      if (fill_grant[copy]) begin
        fill_copy |= CopyWidth'(copy);
      end
    end
    table_request_page = table_take_snoop ? snoop_page_q : command_page_q;
  end

  assign table_line_addr = ctrl_bias_table_base[AddrWidth-1:LineOffsetWidth]
      + LineAddrWidth'(table_word_idx[TableWordWidth-1:LineWordBits]);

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
          if (table_take_snoop) begin
            table_state_q   <= TU_READ;
            table_owner_q   <= TU_OWN_SNOOP;
            table_update_q  <= 1'b1;
            table_new_bit_q <= 1'b0;
          end else if (table_take_command) begin
            table_state_q   <= TU_READ;
            table_owner_q   <= TU_OWN_COMMAND;
            table_update_q  <= command_table_update;
            table_new_bit_q <= command_to_device_q;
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
  assign table_result_bit = !table_bad_q && table_word[bit_of(table_lookup_q.page)];
  assign table_done_command = (table_state_q == TU_FINISH) && (table_owner_q == TU_OWN_COMMAND);
  assign table_done_snoop = (table_state_q == TU_FINISH) && (table_owner_q == TU_OWN_SNOOP);

  always_comb begin
    miss_pop = '0;
    if ((table_state_q == TU_FINISH) && (table_owner_q == TU_OWN_FILL)) begin
      miss_pop[table_copy_q] = 1'b1;
    end
  end

  // lookup answers: hits from the copies, missed lookups from the table unit
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bias_bank_rsp_valid[bank] = hit_rsp_valid[bank];
      bias_bank_rsp[bank] = hit_rsp[bank];
      if ((table_state_q == TU_FINISH) && (table_owner_q == TU_OWN_FILL)
          && (int'(table_copy_q) * GroupBanks + int'(table_lookup_q.requester) == int'(bank))
          && (table_lookup_q.requester != RequesterWidth'(HostRequester))) begin
        bias_bank_rsp_valid[bank] = 1'b1;
        bias_bank_rsp[bank].index = table_lookup_q.index;
        bias_bank_rsp[bank].device_bias = table_result_bit;
      end
    end
    bias_host_rsp_valid  = host_hit_valid;
    bias_host_rsp_device = host_hit_device;
    if ((table_state_q == TU_FINISH) && (table_owner_q == TU_OWN_FILL)
        && (table_lookup_q.requester == RequesterWidth'(HostRequester))) begin
      bias_host_rsp_valid  = 1'b1;
      bias_host_rsp_device = table_result_bit;
    end
  end

  // ----- per-bank operation registers and the tags of operations in flight -----
  logic [Banks-1:0] op_valid_q;
  line_op_t op_q[Banks];
  logic [Banks-1:0] op_fire;
  logic [Banks-1:0] op_room;
  logic [Banks-1:0] op_load_snoop;
  logic [Banks-1:0] op_load_command;
  op_tag_t op_tag_in[Banks];
  op_tag_t op_tag_out[Banks];
  logic [Banks-1:0] op_tag_push_ready;
  logic [Banks-1:0] op_tag_pending;
  logic [OpCountWidth-1:0] op_tag_count[Banks];

  logic snoop_op_want;
  line_op_t snoop_op;
  logic [BankIdWidth-1:0] snoop_op_bank;
  op_tag_t snoop_op_tag;
  logic snoop_op_taken;
  logic command_op_want;
  line_op_t command_op;
  logic [BankIdWidth-1:0] command_op_bank;
  op_tag_t command_op_tag;
  logic command_op_taken;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      op_fire[bank] = op_valid_q[bank] && bank_bias_op_ready[bank];
      op_room[bank] = (!op_valid_q[bank] || op_fire[bank]) && op_tag_push_ready[bank];
      op_load_snoop[bank] = snoop_op_want && (snoop_op_bank == BankIdWidth'(bank)) && op_room[bank];
      // the last tag slot of each bank is kept for the snoop context
      op_load_command[bank] = command_op_want && (command_op_bank == BankIdWidth'(bank))
          && op_room[bank] && !op_load_snoop[bank]
          && (op_tag_count[bank] < OpCountWidth'(OpDepth - 1));
      op_tag_in[bank] = op_load_snoop[bank] ? snoop_op_tag : command_op_tag;
    end
    snoop_op_taken   = (op_load_snoop != '0);
    command_op_taken = (op_load_command != '0);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_op
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_valid_q[bank] <= 1'b0;
      end else begin
        if (op_load_snoop[bank] || op_load_command[bank]) begin
          op_valid_q[bank] <= 1'b1;
        end else if (op_fire[bank]) begin
          op_valid_q[bank] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (op_load_snoop[bank]) begin
        op_q[bank] <= snoop_op;
      end else if (op_load_command[bank]) begin
        op_q[bank] <= command_op;
      end
    end

    ntw_fifo #(
        .T(op_tag_t),
        .Depth(OpDepth)
    ) u_op_tags (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(op_load_snoop[bank] || op_load_command[bank]),
        .push_ready(op_tag_push_ready[bank]),
        .push_data(op_tag_in[bank]),
        .pop_valid(op_tag_pending[bank]),
        .pop_ready(bank_bias_op_done_valid[bank]),
        .pop_data(op_tag_out[bank]),
        .count(op_tag_count[bank])
    );

    assign bias_bank_op_valid[bank] = op_valid_q[bank];
    assign bias_bank_op[bank] = op_q[bank];
  end

  // operations completed this cycle, per context
  logic [OutstandingWidth-1:0] command_done_count;
  logic [OutstandingWidth-1:0] snoop_done_count;
  logic [LinesPerPage-1:0] command_owned_set;
  logic [LinesPerPage-1:0] command_owned_clear;
  logic snoop_notify_done;

  always_comb begin
    command_done_count = '0;
    snoop_done_count = '0;
    command_owned_set = '0;
    command_owned_clear = '0;
    snoop_notify_done = 1'b0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bank_bias_op_done_valid[bank] && op_tag_pending[bank]) begin
        if (op_tag_out[bank].owner == CTX_SNOOP) begin
          snoop_done_count = snoop_done_count + 1'b1;
          snoop_notify_done |= op_tag_out[bank].notify;
        end else begin
          command_done_count = command_done_count + 1'b1;
          if (bank_bias_op_done_owned[bank]) begin
            command_owned_set[op_tag_out[bank].line] = 1'b1;
          end else begin
            command_owned_clear[op_tag_out[bank].line] = 1'b1;
          end
        end
      end
    end
  end

  // ----- command context: one page at a time, either direction -----
  logic [LineIdxWidth:0] command_line_q;
  logic [LinesPerPage-1:0] command_owned_q;
  logic [OutstandingWidth-1:0] command_outstanding_q;
  logic command_line_skip;
  logic command_walk_end;
  logic command_issue;
  line_op_e command_phase_op;

  always_comb begin
    case (command_state_q)
      CMD_ACQUIRE: command_phase_op = LOP_ACQUIRE;
      CMD_TO_DEVICE: command_phase_op = LOP_TO_DEVICE;
      default: command_phase_op = LOP_INVALIDATE;
    endcase
  end

  // owned lines are not acquired again
  assign command_line_skip = (command_state_q == CMD_ACQUIRE)
      && command_owned_q[command_line_q[LineIdxWidth-1:0]];
  assign command_walk_end = command_line_q[LineIdxWidth];
  assign command_issue = (command_state_q inside {CMD_INVALIDATE, CMD_ACQUIRE, CMD_TO_DEVICE})
      && !command_walk_end;
  // a snoop-started flip suspends the command walk until it is done
  assign command_op_want = command_issue && !command_line_skip && !snoop_flipping;
  assign command_op.op = command_phase_op;
  assign command_op.line_addr = line_of_page(command_page_q, command_line_q[LineIdxWidth-1:0]);
  assign command_op_bank = bank_of(command_op.line_addr, BankBits);
  assign command_op_tag = '{
          owner: CTX_COMMAND,
          line: command_line_q[LineIdxWidth-1:0],
          notify: 1'b0
      };

  assign command_table_req = (command_state_q == CMD_PROBE) || (command_state_q == CMD_UPDATE);
  assign command_table_update = (command_state_q == CMD_UPDATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_state_q <= CMD_IDLE;
      command_page_q <= '0;
      command_to_device_q <= 1'b0;
      command_line_q <= '0;
      command_owned_q <= '0;
      command_outstanding_q <= '0;
    end else begin
      command_outstanding_q <= command_outstanding_q + OutstandingWidth'(command_op_taken)
          - command_done_count;
      command_owned_q <= (command_owned_q | command_owned_set) & ~command_owned_clear;

      if (command_issue && (command_line_skip || command_op_taken)) begin
        command_line_q <= command_line_q + 1'b1;
      end

      case (command_state_q)
        CMD_IDLE: begin
          if (ctrl_bias_cmd_valid && rst_n_active_q) begin
            command_state_q <= CMD_PROBE;
            command_page_q <= ctrl_bias_cmd_page;
            command_to_device_q <= ctrl_bias_cmd_to_device;
          end
        end
        CMD_PROBE: begin
          if (table_done_command) begin
            command_line_q  <= '0;
            command_owned_q <= '0;
            if (table_result_bit == command_to_device_q) begin
              command_state_q <= CMD_DONE;
            end else begin
              command_state_q <= command_to_device_q ? CMD_ACQUIRE : CMD_INVALIDATE;
            end
          end
        end
        CMD_INVALIDATE, CMD_ACQUIRE, CMD_TO_DEVICE: begin
          if (command_walk_end) begin
            command_state_q <= CMD_DRAIN;
          end
        end
        CMD_DRAIN: begin
          if (command_outstanding_q == '0) begin
            command_line_q <= '0;
            if (!command_to_device_q) begin
              command_state_q <= CMD_UPDATE;
            end else if (command_phase_done_q == LOP_ACQUIRE) begin
              command_state_q <= CMD_TO_DEVICE;
            end else if (command_owned_q == '1) begin
              command_state_q <= CMD_UPDATE;
            end else begin
              command_state_q <= CMD_BACKOFF;
            end
          end
        end
        CMD_BACKOFF: begin
          if (command_backoff_q == '1) begin
            command_state_q <= CMD_ACQUIRE;
          end
        end
        CMD_UPDATE: begin
          if (table_done_command) begin
            command_state_q <= CMD_DONE;
          end
        end
        default: begin
          command_state_q <= CMD_IDLE;
        end
      endcase
    end
  end

  // lines lost to snoops are acquired again after a pause, which leaves the
  // bank pipelines to other work while grants are on their way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_backoff_q <= '0;
    end else if (command_state_q == CMD_BACKOFF) begin
      command_backoff_q <= command_backoff_q + 1'b1;
    end else begin
      command_backoff_q <= '0;
    end
  end

  // the walk that the drain closes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_phase_done_q <= LOP_INVALIDATE;
    end else if (command_issue) begin
      command_phase_done_q <= command_phase_op;
    end
  end

  assign bias_ctrl_cmd_ready = (command_state_q == CMD_IDLE) && rst_n_active_q;
  assign bias_ctrl_busy = command_flipping;
  assign bias_ctrl_done = (command_state_q == CMD_DONE);

  // ----- snoop context: device to host only, the snooped line first -----
  logic [LineIdxWidth-1:0] snoop_first_q;
  logic [LineIdxWidth:0] snoop_line_q;
  logic [OutstandingWidth-1:0] snoop_outstanding_q;
  logic snoop_extra_q;
  logic [LineIdxWidth-1:0] snoop_extra_line_q;
  logic snoop_first_sent_q;
  logic snoop_accept;
  logic snoop_accept_extra;
  logic snoop_walk_skip;
  logic snoop_walk_want;
  logic snoop_walk_end;
  logic snoop_first_want;

  assign snoop_accept = (snoop_state_q == SNP_IDLE) && !snoop_extra_q && host_bias_flip_valid
      && rst_n_active_q;

  // a second snoop to the page in flight has its line flushed next
  assign snoop_accept_extra = (snoop_state_q inside {SNP_WALK, SNP_DRAIN, SNP_UPDATE})
      && host_bias_flip_valid && (host_bias_flip_page == snoop_page_q) && !snoop_extra_q;
  assign bias_host_flip_ready = snoop_accept || snoop_accept_extra;

  assign snoop_first_want = (snoop_state_q == SNP_FIRST) && !snoop_first_sent_q;
  assign snoop_walk_end = snoop_line_q[LineIdxWidth];
  assign snoop_walk_skip = (snoop_state_q == SNP_WALK) && !snoop_walk_end && !snoop_extra_q
      && (snoop_line_q[LineIdxWidth-1:0] == snoop_first_q);
  assign snoop_walk_want = (snoop_state_q == SNP_WALK) && !snoop_walk_end && !snoop_walk_skip;
  assign snoop_op_want = snoop_first_want || snoop_extra_q || snoop_walk_want;

  always_comb begin
    snoop_op.op = LOP_INVALIDATE;
    snoop_op_tag.owner = CTX_SNOOP;
    if (snoop_first_want) begin
      snoop_op.line_addr  = line_of_page(snoop_page_q, snoop_first_q);
      snoop_op_tag.line   = snoop_first_q;
      snoop_op_tag.notify = 1'b1;
    end else if (snoop_extra_q) begin
      snoop_op.line_addr  = line_of_page(snoop_page_q, snoop_extra_line_q);
      snoop_op_tag.line   = snoop_extra_line_q;
      snoop_op_tag.notify = 1'b1;
    end else begin
      snoop_op.line_addr  = line_of_page(snoop_page_q, snoop_line_q[LineIdxWidth-1:0]);
      snoop_op_tag.line   = snoop_line_q[LineIdxWidth-1:0];
      snoop_op_tag.notify = 1'b0;
    end
  end

  assign snoop_op_bank   = bank_of(snoop_op.line_addr, BankBits);
  assign snoop_table_req = (snoop_state_q == SNP_UPDATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_state_q <= SNP_IDLE;
      snoop_page_q <= '0;
      snoop_first_q <= '0;
      snoop_line_q <= '0;
      snoop_outstanding_q <= '0;
      snoop_extra_q <= 1'b0;
      snoop_extra_line_q <= '0;
      snoop_first_sent_q <= 1'b0;
    end else begin
      snoop_outstanding_q <= snoop_outstanding_q + OutstandingWidth'(snoop_op_taken)
          - snoop_done_count;

      if (snoop_accept_extra) begin
        snoop_extra_q <= 1'b1;
        snoop_extra_line_q <= host_bias_flip_line[LineIdxWidth-1:0];
      end else if (snoop_extra_q && snoop_op_taken) begin
        snoop_extra_q <= 1'b0;
      end

      if ((snoop_walk_want && !snoop_extra_q && snoop_op_taken) || snoop_walk_skip) begin
        snoop_line_q <= snoop_line_q + 1'b1;
      end

      case (snoop_state_q)
        SNP_IDLE: begin
          if (snoop_accept) begin
            snoop_state_q <= SNP_FIRST;
            snoop_page_q <= host_bias_flip_page;
            snoop_first_q <= host_bias_flip_line[LineIdxWidth-1:0];
            snoop_first_sent_q <= 1'b0;
            snoop_line_q <= '0;
          end
        end
        SNP_FIRST: begin
          if (snoop_first_want && snoop_op_taken) begin
            snoop_first_sent_q <= 1'b1;
          end
          if (snoop_notify_done) begin
            snoop_state_q <= SNP_WALK;
          end
        end
        SNP_WALK: begin
          if (snoop_walk_end && !snoop_extra_q) begin
            snoop_state_q <= SNP_DRAIN;
          end
        end
        SNP_DRAIN: begin
          if ((snoop_outstanding_q == '0) && !snoop_extra_q) begin
            snoop_state_q <= SNP_UPDATE;
          end
        end
        SNP_UPDATE: begin
          if (table_done_snoop) begin
            snoop_state_q <= SNP_IDLE;
          end
        end
        default: begin
          snoop_state_q <= SNP_IDLE;
        end
      endcase
    end
  end

  assign bias_host_flip_done = snoop_notify_done;

  // fields this unit has no use for: line offsets of the base registers, the
  // page part of the snooped line, the table slot and write errors (logged by
  // the device memory port)
  logic unused_inputs;

  assign unused_inputs = ^{ctrl_bias_table_base[LineOffsetWidth-1:0],
      ctrl_bias_devmem_base[PageOffsetWidth-LineOffsetWidth-1:0],
      host_bias_flip_line[LineAddrWidth-1:LineIdxWidth], mem_bias_rd.index, mem_bias_wr_rsp};
  assign bias_ctrl_event_flip = (command_state_q == CMD_DONE) || table_done_snoop;

endmodule
