module ntw_bias_tracker
  import ntw_pkg::*;
  import ntw_bias_pkg::*;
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
    output logic bias_bank_flip_abort,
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
    input logic [SnoopIdWidth:0] host_bias_record_claim,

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
  localparam int unsigned RequesterWidth = $clog2(GroupBanks + 1);
  localparam int unsigned Entries = Cfg.bias_entries;
  localparam int unsigned EntryIdxWidth = $clog2(Cfg.bias_entries);
  localparam int unsigned EntryTagWidth = TableWordWidth - EntryIdxWidth;
  localparam int unsigned IndexWidth = (SnoopIdWidth > MshrIdWidth) ? SnoopIdWidth : MshrIdWidth;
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

  // window bases as the units use them
  logic [LineAddrWidth-1:0] ctrl_bias_table_line;
  logic [PageAddrWidth-1:0] ctrl_bias_devmem_page;

  assign ctrl_bias_table_line = ctrl_bias_table_base[AddrWidth-1:LineOffsetWidth];
  assign ctrl_bias_devmem_page =
      ctrl_bias_devmem_base[LineAddrWidth-1:PageOffsetWidth-LineOffsetWidth];

  // pages in flight, from the walker
  logic command_flipping;
  logic [PageAddrWidth-1:0] command_page;
  logic command_to_device;
  logic command_device;
  logic command_protect;
  logic command_frozen;
  logic command_abort_drain;
  logic command_committed;
  logic [PageAddrWidth-1:0] snoop_page;
  logic [PendingPages-1:0] pending_valid;
  logic [PendingPages-1:0][PageAddrWidth-1:0] pending_page;
  logic [PendingCountWidth-1:0] pending_free;
  logic record_valid;
  logic [PageAddrWidth-1:0] record_page;
  logic snoop_checked;
  logic [PageAddrWidth-1:0] command_next_page;

  // page the command holds in the next cycle, so a check compared with it in one stage meets a
  // command started in that stage
  assign command_next_page = (ctrl_bias_cmd_valid && bias_ctrl_cmd_ready) ? ctrl_bias_cmd_page
                                                                           : command_page;

  // table unit requests from the walker
  logic command_table_req;
  logic command_table_update;
  logic snoop_table_req;
  logic table_done_command;
  logic table_done_snoop;
  logic table_result_bit;
  logic table_read_failed;
  logic table_held;

  // table unit state seen by the lookups and the snoop table reads
  logic table_finish;
  logic table_install;
  logic [EntryIdxWidth-1:0] table_entry_idx;
  bias_entry_t table_entry;
  logic [Entries-1:0] entry_valid;
  logic table_take_snoop;
  logic table_take_command;
  logic table_reading;
  logic table_updating;
  logic table_repeat;
  logic [LineAddrWidth-1:0] table_line_addr;
  logic engine_empty;
  logic table_present;
  logic table_rsp;
  logic table_waiting;
  logic table_loaded;
  logic [OwedLines-1:0] owed_valid;
  logic [OwedLines-1:0][LineKeyWidth-1:0] owed_key;
  logic [OwedLines-1:0][LinePages-1:0] owed_mask;
  logic [OwedLines-1:0] owed_due;
  logic miss_record_valid;
  logic [PageAddrWidth-1:0] miss_record_page;
  logic miss_record_taken;
  logic miss_place_wait;

  // bank misses and fills
  logic [Copies-1:0] miss_pending;
  logic [Copies-1:0] miss_pop;
  lookup_t [Copies-1:0] miss_head;
  logic [Banks-1:0] fill_valid;
  bias_rsp_t fill_rsp;

  // host checks: stage b answers and misses, counted from acceptance to answer
  logic host_request;
  logic host_lookup_ready;
  logic host_hit_valid;
  logic host_hit_device;
  logic host_hit_record;
  logic host_hit_command;
  logic [SnoopIdWidth-1:0] host_hit_id;
  logic [PageAddrWidth-1:0] host_hit_page;
  logic host_miss_push;
  lookup_t host_miss_data;
  logic [HostCountWidth-1:0] host_open_q;
  logic host_answer;
  logic host_room;

  // snoop table read answers
  logic answer_valid;
  logic answer_take;
  logic answer_device;
  logic [SnoopIdWidth-1:0] answer_id;
  logic [PageAddrWidth-1:0] answer_page;
  logic answer_pending;
  logic answer_command;
  logic answer_unknown;

  // a host check is taken only while the pending-page list has room for every open check, so a
  // device-bias answer is always recorded; the host agent holds snoops off the channel to keep
  // this true for every check it presents
  assign host_room = (PendingCountWidth'(host_open_q) < pending_free)
      && (host_open_q < HostCountWidth'(HostDepth));
  assign host_request = host_bias_req_valid && host_room && !answer_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q <= '0;
    end else begin
      host_open_q <= host_open_q + HostCountWidth'(host_lookup_ready)
          - HostCountWidth'(host_answer);
    end
  end

  // lookup pipeline, one copy per group of banks, the host agent on copy 0 only
  logic [Banks-1:0] hit_rsp_valid;
  bias_rsp_t [Banks-1:0] hit_rsp;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    logic copy_host_ready;
    logic copy_host_hit_valid;
    logic copy_host_hit_device;
    logic copy_host_hit_record;
    logic copy_host_hit_command;
    logic [SnoopIdWidth-1:0] copy_host_hit_id;
    logic [PageAddrWidth-1:0] copy_host_hit_page;
    logic copy_host_miss_push;
    lookup_t copy_host_miss_data;

    ntw_bias_lookup #(
        .Cfg(Cfg),
        .lookup_t(lookup_t),
        .entry_t(bias_entry_t)
    ) u_lookup (
        .clk(clk),
        .rst_n(rst_n),
        .ctrl_bias_devmem_page(ctrl_bias_devmem_page),
        .bank_lookup_req_valid(bank_bias_req_valid[copy*GroupBanks+:GroupBanks]),
        .lookup_bank_req_ready(bias_bank_req_ready[copy*GroupBanks+:GroupBanks]),
        .bank_lookup_req(bank_bias_req[copy*GroupBanks+:GroupBanks]),
        .lookup_bank_hit_valid(hit_rsp_valid[copy*GroupBanks+:GroupBanks]),
        .lookup_bank_hit(hit_rsp[copy*GroupBanks+:GroupBanks]),
        .host_lookup_req_valid((copy == 0) && host_request),
        .lookup_host_req_ready(copy_host_ready),
        .host_lookup_req_page(host_bias_req_page),
        .host_lookup_req_id(host_bias_req_id),
        .lookup_host_hit_valid(copy_host_hit_valid),
        .lookup_host_hit_device(copy_host_hit_device),
        .lookup_host_hit_record(copy_host_hit_record),
        .lookup_host_hit_command(copy_host_hit_command),
        .lookup_host_hit_id(copy_host_hit_id),
        .lookup_host_hit_page(copy_host_hit_page),
        .lookup_reads_miss_valid(copy_host_miss_push),
        .lookup_reads_miss(copy_host_miss_data),
        .lookup_table_miss_valid(miss_pending[copy]),
        .table_lookup_miss_pop(miss_pop[copy]),
        .lookup_table_miss(miss_head[copy]),
        .table_lookup_finish(table_finish),
        .table_lookup_install(table_install),
        .table_lookup_entry_idx(table_entry_idx),
        .table_lookup_entry(table_entry),
        .table_lookup_entry_valid(entry_valid),
        .walker_command_flipping(command_flipping),
        .walker_command_to_device(command_to_device),
        .walker_command_device(command_device),
        .walker_command_page(command_page),
        .tracker_lookup_command_next_page(command_next_page),
        .walker_pending_valid(pending_valid),
        .walker_pending_page(pending_page),
        .tracker_lookup_record_valid(record_valid),
        .tracker_lookup_record_page(record_page)
    );

    if (copy == 0) begin : g_host
      assign host_lookup_ready = copy_host_ready;
      assign host_hit_valid = copy_host_hit_valid;
      assign host_hit_device = copy_host_hit_device;
      assign host_hit_record = copy_host_hit_record;
      assign host_hit_command = copy_host_hit_command;
      assign host_hit_id = copy_host_hit_id;
      assign host_hit_page = copy_host_hit_page;
      assign host_miss_push = copy_host_miss_push;
      assign host_miss_data = copy_host_miss_data;
    end else begin : g_bank_only
      // the host request of this copy is tied off, so these stay idle
      logic unused_host;

      assign unused_host = ^{copy_host_ready, copy_host_hit_valid, copy_host_hit_device,
          copy_host_hit_record, copy_host_hit_command, copy_host_hit_id, copy_host_hit_page,
          copy_host_miss_push, copy_host_miss_data};
    end
  end

  assign bias_host_req_ready = host_lookup_ready;

  // table unit: fills, probes and read-modify-write updates, one at a time
  ntw_bias_table #(
      .Cfg(Cfg),
      .lookup_t(lookup_t),
      .entry_t(bias_entry_t)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_bias_table_line(ctrl_bias_table_line),
      .ctrl_bias_devmem_page(ctrl_bias_devmem_page),
      .lookup_table_miss_valid(miss_pending),
      .table_lookup_miss_pop(miss_pop),
      .lookup_table_miss(miss_head),
      .table_bank_fill_valid(fill_valid),
      .table_bank_fill(fill_rsp),
      .table_lookup_finish(table_finish),
      .table_lookup_install(table_install),
      .table_lookup_entry_idx(table_entry_idx),
      .table_lookup_entry(table_entry),
      .table_lookup_entry_valid(entry_valid),
      .walker_table_command_req(command_table_req),
      .walker_table_command_update(command_table_update),
      .walker_table_snoop_req(snoop_table_req),
      .walker_snoop_page(snoop_page),
      .table_walker_command_done(table_done_command),
      .table_walker_snoop_done(table_done_snoop),
      .table_walker_result_bit(table_result_bit),
      .table_walker_read_failed(table_read_failed),
      .table_walker_held(table_held),
      .walker_command_flipping(command_flipping),
      .walker_command_to_device(command_to_device),
      .walker_command_device(command_device),
      .walker_command_page(command_page),
      .walker_pending_valid(pending_valid),
      .walker_pending_page(pending_page),
      .tracker_table_record_valid(record_valid),
      .tracker_table_record_page(record_page),
      .table_tracker_record_valid(miss_record_valid),
      .table_tracker_record_page(miss_record_page),
      .tracker_table_record_taken(miss_record_taken),
      .table_tracker_place_wait(miss_place_wait),
      .table_reads_owed_valid(owed_valid),
      .table_reads_owed_key(owed_key),
      .table_reads_owed_mask(owed_mask),
      .reads_table_owed_due(owed_due),
      .reads_table_empty(engine_empty),
      .reads_table_present(table_present),
      .reads_table_rsp(table_rsp),
      .reads_table_waiting(table_waiting),
      .reads_table_loaded(table_loaded),
      .table_reads_take_snoop(table_take_snoop),
      .table_reads_take_command(table_take_command),
      .table_reads_reading(table_reading),
      .table_reads_updating(table_updating),
      .table_reads_repeat(table_repeat),
      .table_reads_line_addr(table_line_addr),
      .mem_bias_rd_ready(mem_bias_rd_ready),
      .mem_bias_rd(mem_bias_rd),
      .bias_mem_wr_valid(bias_mem_wr_valid),
      .mem_bias_wr_ready(mem_bias_wr_ready),
      .bias_mem_wr(bias_mem_wr),
      .mem_bias_wr_rsp_valid(mem_bias_wr_rsp_valid),
      .mem_bias_wr_error(mem_bias_wr_rsp.error)
  );

  // snoop table reads, several in flight, sharing the read port with the table unit
  ntw_bias_snoop_reads #(
      .lookup_t(lookup_t)
  ) u_snoop_reads (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_bias_table_line(ctrl_bias_table_line),
      .ctrl_bias_devmem_page(ctrl_bias_devmem_page),
      .lookup_reads_miss_valid(host_miss_push),
      .lookup_reads_miss(host_miss_data),
      .lookup_reads_hit_valid(host_hit_valid),
      .table_reads_take_snoop(table_take_snoop),
      .table_reads_take_command(table_take_command),
      .table_reads_reading(table_reading),
      .table_reads_updating(table_updating),
      .table_reads_repeat(table_repeat),
      .table_reads_line_addr(table_line_addr),
      .reads_table_empty(engine_empty),
      .reads_table_present(table_present),
      .reads_table_rsp(table_rsp),
      .reads_table_waiting(table_waiting),
      .reads_table_loaded(table_loaded),
      .table_reads_owed_valid(owed_valid),
      .table_reads_owed_key(owed_key),
      .table_reads_owed_mask(owed_mask),
      .reads_table_owed_due(owed_due),
      .walker_table_command_req(command_table_req),
      .walker_table_command_update(command_table_update),
      .walker_table_snoop_req(snoop_table_req),
      .walker_command_device(command_device),
      .tracker_reads_command_next_page(command_next_page),
      .walker_pending_valid(pending_valid),
      .walker_pending_page(pending_page),
      .tracker_reads_record_valid(record_valid),
      .tracker_reads_record_page(record_page),
      .reads_tracker_answer_queued(answer_valid),
      .reads_tracker_answer_valid(answer_take),
      .reads_tracker_answer_device(answer_device),
      .reads_tracker_answer_id(answer_id),
      .reads_tracker_answer_page(answer_page),
      .reads_tracker_answer_pending(answer_pending),
      .reads_tracker_answer_command(answer_command),
      .reads_tracker_answer_unknown(answer_unknown),
      .bias_mem_rd_valid(bias_mem_rd_valid),
      .mem_bias_rd_ready(mem_bias_rd_ready),
      .bias_mem_rd(bias_mem_rd),
      .mem_bias_rd_valid(mem_bias_rd_valid),
      .mem_bias_rd(mem_bias_rd)
  );

  // lookup answers: hits from the copies, bank misses from the table unit and snoop misses
  // from their own reads
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bias_bank_rsp_valid[bank] = hit_rsp_valid[bank];
      bias_bank_rsp[bank] = hit_rsp[bank];
      if (fill_valid[bank]) begin
        bias_bank_rsp_valid[bank] = 1'b1;
        bias_bank_rsp[bank] = fill_rsp;
      end
    end
    bias_host_rsp_valid = host_hit_valid || answer_take;
    bias_host_rsp_device = host_hit_valid ? host_hit_device : answer_device;
    bias_host_rsp_id = host_hit_valid ? host_hit_id : answer_id;
  end

  assign host_answer = bias_host_rsp_valid;

  // A device-bias answer records its page for a flip to host bias, once, unless a command is
  // flipping the page to host bias, from its probe on; a host-bias answer for the page of a
  // flip to device bias aborts that flip. A check whose table read failed answers host bias and
  // records its page in the same way, because the page may be device bias.
  logic command_to_host;
  logic check_record;

  assign command_to_host = command_flipping && !command_to_device;

  always_comb begin
    check_record  = 1'b0;
    record_page   = host_hit_page;
    snoop_checked = 1'b0;
    if (host_hit_valid) begin
      check_record  = host_hit_record && !(host_hit_command && command_to_host);
      snoop_checked = host_hit_command;
    end else if (answer_take) begin
      check_record  = (answer_device || answer_unknown) && !answer_pending
          && !(answer_command && command_to_host);
      record_page   = answer_page;
      snoop_checked = answer_command;
    end
    if (!check_record) begin
      record_page = miss_record_page;
    end
  end

  // A bank miss whose table read failed records its page in a place that no snoop can claim: the
  // host agent's claims stay below the free places, counting a transfer in this cycle unless a
  // place is already held back for the miss.
  logic [PendingCountWidth:0] claim_room;

  assign claim_room = (PendingCountWidth + 1)'(host_bias_record_claim)
      + (PendingCountWidth + 1)'(!miss_place_wait);
  assign miss_record_taken = miss_record_valid && !check_record
      && ((PendingCountWidth + 1)'(pending_free) > claim_room);
  assign record_valid = check_record || miss_record_taken;

  // A bank miss whose table read failed on the page of a flip to device bias aborts the flip as a
  // snoop check does. Its MSHR waits for the page's walk, which waits for the flip, and the
  // flip's acquisition of the line waits for the MSHR.
  logic miss_checked;
  logic page_checked;

  assign miss_checked = miss_record_valid && (miss_record_page == command_page);
  assign page_checked = snoop_checked || miss_checked;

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
      .tracker_walker_snoop_checked(page_checked),
      .host_walker_page_busy(host_bias_page_busy),
      .walker_command_flipping(command_flipping),
      .walker_command_page(command_page),
      .walker_command_to_device(command_to_device),
      .walker_command_device(command_device),
      .walker_command_protect(command_protect),
      .walker_command_frozen(command_frozen),
      .walker_command_committed(command_committed),
      .walker_command_abort_drain(command_abort_drain),
      .walker_pending_valid(pending_valid),
      .walker_pending_page(pending_page),
      .walker_table_command_req(command_table_req),
      .walker_table_command_update(command_table_update),
      .walker_table_snoop_req(snoop_table_req),
      .walker_snoop_page(snoop_page),
      .table_walker_command_done(table_done_command),
      .table_walker_snoop_done(table_done_snoop),
      .table_walker_result_bit(table_result_bit),
      .table_walker_read_failed(table_read_failed),
      .table_walker_held(table_held)
  );

  // the flip page reaches the banks through a register
  logic flip_protect_q;
  logic flip_frozen_q;
  logic flip_committed_q;
  logic flip_abort_q;
  logic [PageAddrWidth-1:0] flip_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_protect_q <= 1'b0;
      flip_frozen_q <= 1'b0;
      flip_committed_q <= 1'b0;
      flip_abort_q <= 1'b0;
    end else begin
      flip_protect_q <= command_protect;
      flip_frozen_q <= command_frozen;
      flip_committed_q <= command_committed;
      flip_abort_q <= command_abort_drain;
    end
  end

  always_ff @(posedge clk) begin
    flip_page_q <= command_page;
  end

  assign bias_bank_flip_protect = flip_protect_q;
  assign bias_bank_flip_frozen = flip_frozen_q;
  assign bias_bank_flip_committed = flip_committed_q;
  assign bias_bank_flip_abort = flip_abort_q;
  assign bias_bank_flip_page = flip_page_q;
  assign bias_host_hold_page = command_page;
  // a place held back for a bank miss is taken from the snoops
  assign bias_host_record_free = (miss_place_wait && (pending_free != '0))
      ? (pending_free - 1'b1) : pending_free;

  assign bias_ctrl_event_flip = bias_ctrl_done || (table_done_snoop && !table_held);
  assign bias_ctrl_event_flip_abort = bias_ctrl_aborted;

  // fields this unit has no use for: line offsets of the base registers and the write index
  logic unused_inputs;

  assign unused_inputs = ^{ctrl_bias_table_base[LineOffsetWidth-1:0], mem_bias_wr_rsp.index,
      ctrl_bias_devmem_base[PageOffsetWidth-LineOffsetWidth-1:0]};

endmodule
