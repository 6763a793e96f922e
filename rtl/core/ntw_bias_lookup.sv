module ntw_bias_lookup
  import ntw_pkg::*;
  import ntw_bias_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter type lookup_t = logic,
    parameter type entry_t = logic,
    localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.bias_copies,
    localparam int unsigned Entries = Cfg.bias_entries,
    localparam int unsigned EntryIdxWidth = $clog2(Cfg.bias_entries)
) (
    input logic clk,
    input logic rst_n,
    input logic [PageAddrWidth-1:0] ctrl_bias_devmem_page,

    // bank lookups of this copy
    input logic [GroupBanks-1:0] bank_lookup_req_valid,
    output logic [GroupBanks-1:0] lookup_bank_req_ready,
    input bias_req_t [GroupBanks-1:0] bank_lookup_req,
    output logic [GroupBanks-1:0] lookup_bank_hit_valid,
    output bias_rsp_t [GroupBanks-1:0] lookup_bank_hit,

    // snoop checks, tied off on every copy but the first
    input logic host_lookup_req_valid,
    output logic lookup_host_req_ready,
    input logic [PageAddrWidth-1:0] host_lookup_req_page,
    input logic [SnoopIdWidth-1:0] host_lookup_req_id,
    output logic lookup_host_hit_valid,
    output logic lookup_host_hit_device,
    output logic lookup_host_hit_record,
    output logic lookup_host_hit_command,
    output logic [SnoopIdWidth-1:0] lookup_host_hit_id,
    output logic [PageAddrWidth-1:0] lookup_host_hit_page,
    output logic lookup_reads_miss_valid,
    output lookup_t lookup_reads_miss,

    // bank misses, waiting for the table unit
    output logic lookup_table_miss_valid,
    input logic table_lookup_miss_pop,
    output lookup_t lookup_table_miss,

    // table words installed by the table unit
    input logic table_lookup_finish,
    input logic table_lookup_install,
    input logic [EntryIdxWidth-1:0] table_lookup_entry_idx,
    input entry_t table_lookup_entry,
    input logic [Entries-1:0] table_lookup_entry_valid,

    // flip state
    input logic walker_command_flipping,
    input logic walker_command_to_device,
    input logic walker_command_device,
    input logic [PageAddrWidth-1:0] walker_command_page,
    input logic [PageAddrWidth-1:0] tracker_lookup_command_next_page,
    input logic [PendingPages-1:0] walker_pending_valid,
    input logic [PendingPages-1:0][PageAddrWidth-1:0] walker_pending_page,
    input logic tracker_lookup_record_valid,
    input logic [PageAddrWidth-1:0] tracker_lookup_record_page
);

  localparam int unsigned Requesters = GroupBanks + 1;
  localparam int unsigned HostRequester = GroupBanks;
  localparam int unsigned RequesterWidth = $clog2(Requesters);
  localparam int unsigned EntryTagWidth = TableWordWidth - EntryIdxWidth;
  localparam int unsigned IndexWidth = (SnoopIdWidth > MshrIdWidth) ? SnoopIdWidth : MshrIdWidth;
  localparam int unsigned MissDepth = 4;
  localparam int unsigned MissCountWidth = $clog2(MissDepth + 1);

  // lookup ports open one cycle after reset
  logic rst_n_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_active_q <= 1'b0;
    end else begin
      rst_n_active_q <= 1'b1;
    end
  end

  // a bank lookup enters one cycle after its page was compared with the pending pages
  logic [GroupBanks-1:0][PageAddrWidth-1:0] bank_page_q;
  logic [GroupBanks-1:0] bank_pending_q;
  logic [GroupBanks-1:0] bank_checked;
  logic [GroupBanks-1:0] bank_flipping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pending_q <= '1;
    end else begin
      for (int unsigned member = 0; member < GroupBanks; member++) begin
        bank_pending_q[member] <=
            page_pending(walker_pending_valid, walker_pending_page, bank_lookup_req[member].page);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned member = 0; member < GroupBanks; member++) begin
      bank_page_q[member] <= bank_lookup_req[member].page;
    end
  end

  always_comb begin
    for (int unsigned member = 0; member < GroupBanks; member++) begin
      bank_checked[member] = !bank_pending_q[member]
          && (bank_page_q[member] == bank_lookup_req[member].page);
      bank_flipping[member] = page_flipping(
        walker_command_flipping,
        walker_command_to_device,
        walker_command_page,
        bank_page_q[member]
      );
    end
  end

  // stage a: arbitration and entry read
  logic [Requesters-1:0] request;
  lookup_t candidate[Requesters];
  logic [Requesters-1:0] grant;
  logic [RequesterWidth-1:0] winner;
  logic [MissCountWidth-1:0] miss_count;
  logic bank_room;
  logic miss_push;
  logic unused_miss_room;
  logic accept_a;
  logic host_a;
  lookup_t lookup_a;
  logic [EntryIdxWidth-1:0] entry_idx_a;
  logic pending_a;
  logic [Requesters-1:0][PageAddrWidth-1:0] window_a;
  logic [Requesters-1:0] command_a;
  logic [PageAddrWidth-1:0] window_page_a;

  // Bank lookups enter while the miss queue has room for them and for the one ahead of them.
  // A bank's page is taken from its register, which equals the request's page whenever the
  // request is checked, so the bank's own output delay does not add to the window offset and the
  // compares below.
  assign bank_room = (miss_count < MissCountWidth'(MissDepth - 1));

  always_comb begin
    for (int unsigned member = 0; member < GroupBanks; member++) begin
      candidate[member].requester = RequesterWidth'(member);
      candidate[member].index = IndexWidth'(bank_lookup_req[member].index);
      candidate[member].page = bank_page_q[member];
      request[member] = bank_lookup_req_valid[member] && bank_checked[member] && bank_room
          && !bank_flipping[member];
    end
    candidate[HostRequester].requester = RequesterWidth'(HostRequester);
    candidate[HostRequester].index = IndexWidth'(host_lookup_req_id);
    candidate[HostRequester].page = host_lookup_req_page;
    request[HostRequester] = host_lookup_req_valid;
    for (int unsigned member = 0; member < Requesters; member++) begin
      window_a[member] = window_page(candidate[member].page, ctrl_bias_devmem_page);
      command_a[member] = (candidate[member].page == tracker_lookup_command_next_page);
    end
  end

  // hits go on under misses, and nothing enters in the install cycle, so the answer of a
  // fill in the next cycle meets no hit of the same copy
  assign accept_a = rst_n_active_q && !table_lookup_finish && (request != '0);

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
    window_page_a = window_a[winner];
    entry_idx_a = window_page_a[PageBitWidth+:EntryIdxWidth];
    pending_a = page_pending(walker_pending_valid, walker_pending_page, host_lookup_req_page) ||
        (tracker_lookup_record_valid && (tracker_lookup_record_page == host_lookup_req_page));
    for (int unsigned member = 0; member < GroupBanks; member++) begin
      lookup_bank_req_ready[member] = accept_a && grant[member];
    end
  end

  assign lookup_host_req_ready = accept_a && grant[HostRequester];

  entry_t entry_b;

  ntw_ram_1r1w #(
      .Width($bits(entry_t)),
      .Depth(Entries)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(accept_a),
      .read_addr(entry_idx_a),
      .read_data(entry_b),
      .write_enable(table_lookup_install),
      .write_addr(table_lookup_entry_idx),
      .write_mask(1'b1),
      .write_data(table_lookup_entry)
  );

  // stage b: compare and answer
  logic valid_b_q;
  logic pending_b_q;
  logic command_b_q;
  lookup_t lookup_b_q;
  logic [EntryTagWidth-1:0] tag_b_q;
  logic [PageBitWidth-1:0] bit_b_q;
  logic entry_valid_b_q;
  logic host_b;
  logic forced_b;
  logic hit_b;
  logic miss_b;
  logic device_b;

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
        entry_valid_b_q <= table_lookup_entry_valid[entry_idx_a];
        pending_b_q <= host_a && pending_a;
        command_b_q <= command_a[winner];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_a) begin
      lookup_b_q <= lookup_a;
      tag_b_q <= window_page_a[PageAddrWidth-1:PageBitWidth+EntryIdxWidth];
      bit_b_q <= window_page_a[PageBitWidth-1:0];
    end
  end

  // tag compare and answer, from the table coordinates registered in stage a, so the window
  // base does not reach the answer ports; the command page's state is taken in this cycle
  assign host_b = (lookup_b_q.requester == RequesterWidth'(HostRequester));
  assign forced_b = pending_b_q || (command_b_q && walker_command_device);
  assign hit_b = valid_b_q && (forced_b || (entry_valid_b_q && (entry_b.tag == tag_b_q)));
  assign miss_b = valid_b_q && !hit_b;
  assign device_b = forced_b || entry_b.word[bit_b_q];

  always_comb begin
    for (int unsigned member = 0; member < GroupBanks; member++) begin
      lookup_bank_hit_valid[member] = hit_b && (lookup_b_q.requester == RequesterWidth'(member));
      lookup_bank_hit[member].index = lookup_b_q.index[MshrIdWidth-1:0];
      lookup_bank_hit[member].device_bias = device_b;
    end
  end

  assign lookup_host_hit_valid = hit_b && host_b;
  assign lookup_host_hit_device = device_b;
  assign lookup_host_hit_record = device_b && !pending_b_q;
  assign lookup_host_hit_command = command_b_q;
  assign lookup_host_hit_id = lookup_b_q.index[SnoopIdWidth-1:0];
  assign lookup_host_hit_page = lookup_b_q.page;
  assign lookup_reads_miss_valid = miss_b && host_b;
  assign lookup_reads_miss = lookup_b_q;

  // bank misses wait for the table unit here; snoop misses have a queue of their own
  assign miss_push = miss_b && !host_b;

  ntw_fifo #(
      .T(lookup_t),
      .Depth(MissDepth)
  ) u_miss_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(miss_push),
      .push_ready(unused_miss_room),
      .push_data(lookup_b_q),
      .pop_valid(lookup_table_miss_valid),
      .pop_ready(table_lookup_miss_pop),
      .pop_data(lookup_table_miss),
      .count(miss_count)
  );

endmodule
