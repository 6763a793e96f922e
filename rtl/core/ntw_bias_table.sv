module ntw_bias_table
  import ntw_pkg::*;
  import ntw_bias_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter type lookup_t = logic,
    parameter type entry_t = logic,
    localparam int unsigned Banks = Cfg.num_banks,
    localparam int unsigned Copies = Cfg.bias_copies,
    localparam int unsigned CopyWidth = (Copies > 1) ? $clog2(Copies) : 1,
    localparam int unsigned Entries = Cfg.bias_entries,
    localparam int unsigned EntryIdxWidth = $clog2(Cfg.bias_entries)
) (
    input logic clk,
    input logic rst_n,
    input logic [LineAddrWidth-1:0] ctrl_bias_table_line,
    input logic [PageAddrWidth-1:0] ctrl_bias_devmem_page,

    // bank misses of every copy and their answers
    input logic [Copies-1:0] lookup_table_miss_valid,
    output logic [Copies-1:0] table_lookup_miss_pop,
    input lookup_t [Copies-1:0] lookup_table_miss,
    output logic [Banks-1:0] table_bank_fill_valid,
    output bias_rsp_t table_bank_fill,

    // cached table words
    output logic table_lookup_finish,
    output logic table_lookup_install,
    output logic [EntryIdxWidth-1:0] table_lookup_entry_idx,
    output entry_t table_lookup_entry,
    output logic [Entries-1:0] table_lookup_entry_valid,

    // walker table requests and flip state
    input logic walker_table_command_req,
    input logic walker_table_command_update,
    input logic walker_table_snoop_req,
    input logic [PageAddrWidth-1:0] walker_snoop_page,
    output logic table_walker_command_done,
    output logic table_walker_snoop_done,
    output logic table_walker_result_bit,
    output logic table_walker_read_failed,
    input logic walker_command_flipping,
    input logic walker_command_to_device,
    input logic walker_command_device,
    input logic [PageAddrWidth-1:0] walker_command_page,
    input logic [PendingPages-1:0] walker_pending_valid,
    input logic [PendingPages-1:0][PageAddrWidth-1:0] walker_pending_page,
    input logic tracker_table_record_valid,
    input logic [PageAddrWidth-1:0] tracker_table_record_page,

    // read port, shared with the snoop table reads
    input logic reads_table_empty,
    input logic reads_table_present,
    input logic reads_table_rsp,
    output logic table_reads_take_snoop,
    output logic table_reads_take_command,
    output logic table_reads_reading,
    output logic table_reads_updating,
    output logic table_reads_repeat,
    output logic [LineAddrWidth-1:0] table_reads_line_addr,
    input logic mem_bias_rd_ready,
    input mem_rd_rsp_t mem_bias_rd,

    // line write of a read-modify-write
    output logic bias_mem_wr_valid,
    input logic mem_bias_wr_ready,
    output mem_wr_req_t bias_mem_wr,
    input logic mem_bias_wr_rsp_valid
);

  localparam int unsigned GroupBanks = Cfg.num_banks / Cfg.bias_copies;
  localparam logic [MshrIdWidth-1:0] TableSlot = '0;
  localparam int unsigned RecentWords = 4;
  localparam int unsigned RecentIdxWidth = $clog2(RecentWords);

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
  logic table_repeated_q;
  logic table_rsp_take;
  logic table_rsp_bad;
  logic table_rsp_retry;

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
  entry_t table_entry;

  assign table_word_idx = table_word_idx_q;
  assign table_word = table_word_q;
  assign table_entry_idx = table_word_idx[EntryIdxWidth-1:0];
  assign table_entry.tag = table_word_idx[TableWordWidth-1:EntryIdxWidth];
  assign table_entry.word = table_word;
  assign table_install = (table_state_q == TU_FINISH) && !table_bad_q;
  assign table_drop = (table_state_q == TU_FINISH) && table_bad_q && (table_owner_q != TU_OWN_FILL);

  assign table_lookup_finish = (table_state_q == TU_FINISH);
  assign table_lookup_install = table_install;
  assign table_lookup_entry_idx = table_entry_idx;
  assign table_lookup_entry = table_entry;

  // valid bits of the cached table words, shared by every copy
  logic [Entries-1:0] entry_valid_q;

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

  assign table_lookup_entry_valid = entry_valid_q;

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

  // fills, probes and read-modify-write updates, one at a time
  logic table_take_snoop;
  logic table_take_command;
  logic table_take_fill;
  logic fill_answer;
  logic [Copies-1:0] fill_ready;
  logic [Copies-1:0] fill_grant;
  logic [CopyWidth-1:0] fill_copy;
  logic [PageAddrWidth-1:0] table_request_page;
  logic [LineAddrWidth-1:0] table_line_addr;
  logic [PageAddrWidth-1:0] take_page;
  logic [TableWordWidth-1:0] take_word;
  logic [LineAddrWidth-1:0] table_line_addr_q;
  logic [Copies-1:0][RecentWords-1:0] fill_recent_slot_q;
  logic [Copies-1:0] fill_recent;
  logic [TableWordBits-1:0] fill_recent_bits[Copies];
  logic [TableWordBits-1:0] take_recent_bits;

  // a bank miss to a flipping page is fetched only after the flip, because a walker that passed
  // over its waiting lookup would not see a line filled with the old bias
  logic [Copies-1:0] miss_valid_q;
  logic [Copies-1:0][PageAddrWidth-1:0] miss_page_q;
  logic [Copies-1:0] miss_pending_page_q;
  logic [Copies-1:0] miss_flipping;
  logic [Copies-1:0][TableWordWidth-1:0] miss_word;
  logic table_pending;
  logic table_pending_q;
  logic table_command_q;

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      miss_flipping[copy] = page_flipping(
        walker_command_flipping,
        walker_command_to_device,
        walker_command_page,
        lookup_table_miss[copy].page
      );
      miss_word[copy] = word_of(lookup_table_miss[copy].page, ctrl_bias_devmem_page);
    end
    table_pending = page_pending(walker_pending_valid, walker_pending_page, table_lookup_q.page) ||
        (tracker_table_record_valid && (tracker_table_record_page == table_lookup_q.page));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_pending_page_q <= '1;
      table_pending_q <= 1'b1;
      table_command_q <= 1'b0;
    end else begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        miss_pending_page_q[copy] <=
            page_pending(walker_pending_valid, walker_pending_page, lookup_table_miss[copy].page);
      end
      table_pending_q <= table_pending;
      table_command_q <= (table_lookup_q.page == walker_command_page);
    end
  end

  // the held head page counts only after a cycle of a valid head, so the compare never reads a
  // page register left unwritten since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_valid_q <= '0;
    end else begin
      miss_valid_q <= lookup_table_miss_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      if (lookup_table_miss_valid[copy]) begin
        miss_page_q[copy] <= lookup_table_miss[copy].page;
      end
    end
  end

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      fill_ready[copy] = lookup_table_miss_valid[copy] && miss_valid_q[copy]
          && !miss_flipping[copy] && !miss_pending_page_q[copy]
          && (miss_page_q[copy] == lookup_table_miss[copy].page);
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
              && (recent_word_q[slot] == miss_word[copy]);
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
  assign table_take_snoop = (table_state_q == TU_IDLE) && walker_table_snoop_req
      && reads_table_empty;
  assign table_take_command = (table_state_q == TU_IDLE) && !walker_table_snoop_req
      && walker_table_command_req && (!walker_table_command_update || reads_table_empty);
  assign table_take_fill = (table_state_q == TU_IDLE) && !walker_table_snoop_req
      && !walker_table_command_req
      && (fill_ready != '0);

  // a bank fetch that a flip of its page overtook is dropped and made again after the flip, so
  // a lookup passed over by the walker never gets the old bias
  logic table_flipping;
  logic fill_page_open;

  assign table_flipping = page_flipping(
      walker_command_flipping, walker_command_to_device, walker_command_page, table_lookup_q.page
  );
  assign fill_page_open = (table_owner_q != TU_OWN_FILL) || (!table_flipping && !table_pending_q);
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
    table_request_page = table_take_snoop ? walker_snoop_page : walker_command_page;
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
      take_page = lookup_table_miss[fill_copy].page;
    end
    take_word = word_of(take_page, ctrl_bias_devmem_page);
  end

  always_ff @(posedge clk) begin
    if (table_state_q == TU_IDLE) begin
      table_line_addr_q <= ctrl_bias_table_line
          + LineAddrWidth'(take_word[TableWordWidth-1:LineWordBits]);
      table_word_idx_q <= take_word;
      table_bit_q <= bit_of(take_page, ctrl_bias_devmem_page);
      table_word_select_q <= LineWords'(1) << take_word[LineWordBits-1:0];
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
      table_repeated_q <= 1'b0;
    end else begin
      unique case (table_state_q)
        TU_IDLE: begin
          if (table_take_snoop) begin
            table_state_q    <= TU_READ;
            table_owner_q    <= TU_OWN_SNOOP;
            table_update_q   <= 1'b1;
            table_new_bit_q  <= 1'b0;
            table_repeated_q <= 1'b0;
          end else if (table_take_command) begin
            table_state_q    <= TU_READ;
            table_owner_q    <= TU_OWN_COMMAND;
            table_update_q   <= walker_table_command_update;
            table_new_bit_q  <= walker_command_to_device;
            table_repeated_q <= 1'b0;
          end else if (table_take_fill) begin
            table_state_q  <= take_recent ? TU_FINISH : TU_READ;
            table_owner_q  <= TU_OWN_FILL;
            table_update_q <= 1'b0;
            table_copy_q   <= fill_copy;
            table_bad_q    <= 1'b0;
          end
        end
        TU_READ: begin
          if (mem_bias_rd_ready && reads_table_present) begin
            table_state_q <= TU_READ_WAIT;
          end
        end
        TU_READ_WAIT: begin
          if (table_rsp_retry) begin
            table_state_q    <= TU_READ;
            table_repeated_q <= 1'b1;
          end else if (reads_table_rsp) begin
            table_bad_q   <= table_rsp_bad;
            table_state_q <= (table_update_q && !table_rsp_bad) ? TU_WRITE : TU_FINISH;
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

  // A walker's read that returns an error is made once more, because the page's bias is needed
  // and an update must not write a line it has not read. A walker read that fails for good (a
  // second error, or user = 1) ends the request with nothing written, since the other pages'
  // bits of that line are not known, and drops the cached word so that later lookups take the
  // line's answer. With at most two reads per request, a line that keeps failing holds the table
  // unit, and the snoop reads and fills behind it, for two reads only.
  assign table_rsp_take  = (table_state_q == TU_READ_WAIT) && reads_table_rsp;
  assign table_rsp_bad   = mem_bias_rd.poison || mem_bias_rd.error;
  assign table_rsp_retry = table_rsp_take && mem_bias_rd.error && (table_owner_q != TU_OWN_FILL)
      && !table_repeated_q;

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
      table_lookup_q <= lookup_table_miss[fill_copy];
    end
    if (take_recent) begin
      table_word_q <= take_recent_bits;
    end else if (table_rsp_take) begin
      table_word_q <= table_rsp_word;
      if (table_update_q) begin
        table_word_q[table_bit_q] <= table_new_bit_q;
      end
    end
    if (table_rsp_take) begin
      table_line_q <= mem_bias_rd.data;
      if (table_update_q) begin
        table_line_q[table_word_idx_q[LineWordBits-1:0]][table_bit_q] <= table_new_bit_q;
      end
    end
  end

  assign bias_mem_wr_valid = (table_state_q == TU_WRITE);
  assign bias_mem_wr.index = TableSlot;
  assign bias_mem_wr.line_addr = table_line_addr;
  assign bias_mem_wr.data = table_line_q;
  assign bias_mem_wr.poison = 1'b0;

  // read port state for the snoop table reads
  assign table_reads_take_snoop = table_take_snoop;
  assign table_reads_take_command = table_take_command;
  assign table_reads_reading = (table_state_q == TU_READ);
  // an update holds the snoop loads to its answer, so that a waiting update of the other flip
  // context finds no snoop read in flight and starts in the next cycle
  assign table_reads_updating = table_update_q && (table_state_q inside {
      TU_READ, TU_READ_WAIT, TU_WRITE, TU_WRITE_WAIT, TU_FINISH, TU_ANSWER});
  assign table_reads_repeat = table_repeated_q;
  assign table_reads_line_addr = table_line_addr;

  // results; a bad table read answers host bias and is not cached
  logic table_result_q;
  logic table_device;

  always_ff @(posedge clk) begin
    if (table_state_q == TU_FINISH) begin
      table_result_q <= !table_bad_q && table_word[table_bit_q];
    end
  end

  assign table_device = table_result_q || (table_command_q && walker_command_device);
  assign table_walker_result_bit = table_result_q;
  assign table_walker_command_done = (table_state_q == TU_ANSWER)
      && (table_owner_q == TU_OWN_COMMAND);
  assign table_walker_snoop_done = (table_state_q == TU_ANSWER) && (table_owner_q == TU_OWN_SNOOP);
  assign table_walker_read_failed = (table_state_q == TU_ANSWER)
      && (table_owner_q != TU_OWN_FILL) && table_bad_q;

  always_comb begin
    table_lookup_miss_pop = '0;
    if (fill_answer && (table_owner_q == TU_OWN_FILL)) begin
      table_lookup_miss_pop[table_copy_q] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      table_bank_fill_valid[bank] = fill_answer && (table_owner_q == TU_OWN_FILL)
          && (int'(table_copy_q) * GroupBanks + int'(table_lookup_q.requester) == int'(bank));
    end
    table_bank_fill.index = table_lookup_q.index[MshrIdWidth-1:0];
    table_bank_fill.device_bias = table_device;
  end

  // read answers are steered here by the snoop table reads, which decode their index
  logic unused_inputs;

  assign unused_inputs = ^{mem_bias_rd.index};

endmodule
