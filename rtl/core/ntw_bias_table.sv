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
    output logic table_walker_held,
    input logic walker_command_flipping,
    input logic walker_command_to_device,
    input logic walker_command_device,
    input logic [PageAddrWidth-1:0] walker_command_page,
    input logic [PendingPages-1:0] walker_pending_valid,
    input logic [PendingPages-1:0][PageAddrWidth-1:0] walker_pending_page,
    input logic tracker_table_record_valid,
    input logic [PageAddrWidth-1:0] tracker_table_record_page,

    // a bank miss whose table read failed records its page for a walk
    output logic table_tracker_record_valid,
    output logic [PageAddrWidth-1:0] table_tracker_record_page,
    input logic tracker_table_record_taken,
    output logic table_tracker_place_wait,

    // pages owed host bias, by table line
    output logic [OwedLines-1:0] table_reads_owed_valid,
    output logic [OwedLines-1:0][LineKeyWidth-1:0] table_reads_owed_key,
    output logic [OwedLines-1:0][LinePages-1:0] table_reads_owed_mask,
    input logic [OwedLines-1:0] reads_table_owed_due,

    // read port, shared with the snoop table reads
    input logic reads_table_empty,
    input logic reads_table_present,
    input logic reads_table_rsp,
    input logic reads_table_waiting,
    input logic reads_table_loaded,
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
    input logic mem_bias_wr_rsp_valid,
    input logic mem_bias_wr_error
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
    TU_OWN_SNOOP,
    TU_OWN_OWED
  } table_owner_e;

  table_state_e table_state_q;
  table_owner_e table_owner_q;
  logic table_update_q;
  logic table_write_bit_q;
  logic table_write_bad_q;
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
  assign table_install = (table_state_q == TU_FINISH) && !table_bad_q
      && (table_owner_q != TU_OWN_OWED);
  assign table_drop = (table_state_q == TU_FINISH) && table_bad_q
      && (table_owner_q inside {TU_OWN_COMMAND, TU_OWN_SNOOP});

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

  // Pages owed host bias, by table line. A flip to host bias whose table line cannot be read or
  // written keeps its page here, and every read of the line answers the page as host bias until a
  // write of the line succeeds, because the line's own bit may still say device bias once it reads
  // again. A good read of such a line marks it due for a write of its owed bits.
  logic [OwedLines-1:0] owed_valid_q;
  logic [OwedLines-1:0] owed_due_q;
  logic [OwedLines-1:0][LineKeyWidth-1:0] owed_key_q;
  logic [OwedLines-1:0][LinePages-1:0] owed_mask_q;
  logic [LineKeyWidth-1:0] table_key;
  logic [LinePageBits-1:0] table_page_pos;
  logic [OwedLines-1:0] owed_match;
  logic [LinePages-1:0] owed_line_bits;
  logic [LineWords-1:0][TableWordBits-1:0] owed_line_mask;
  logic [TableWordBits-1:0] owed_word_mask;
  logic owed_hit;
  logic [OwedLines-1:0] owed_free;
  logic [OwedLines-1:0] owed_alloc;
  logic [OwedLines-1:0] owed_ready;
  logic [OwedLines-1:0] owed_pick;
  logic [OwedLines-1:0] owed_valid_next;
  logic [OwedLines-1:0] owed_due_set;
  logic [OwedLines-1:0] owed_due_clear;
  logic table_take_owed;
  logic table_promise;
  logic table_wrote;
  logic table_room;

  assign table_key = table_word_idx_q[TableWordWidth-1:LineWordBits];
  assign table_page_pos = {table_word_idx_q[LineWordBits-1:0], table_bit_q};

  always_comb begin
    owed_line_bits = '0;
    for (int unsigned entry = 0; entry < OwedLines; entry++) begin
      owed_match[entry] = owed_valid_q[entry] && (owed_key_q[entry] == table_key);
      if (owed_match[entry]) begin
        owed_line_bits |= owed_mask_q[entry];
      end
    end
    owed_line_mask = owed_line_bits;
    owed_word_mask = '0;
    for (int unsigned word = 0; word < LineWords; word++) begin
      owed_word_mask |= owed_line_mask[word] & {TableWordBits{table_word_select_q[word]}};
    end
  end

  assign owed_hit = owed_line_bits[table_page_pos];
  assign owed_free = ~owed_valid_q;
  assign owed_alloc = owed_free & (~owed_free + 1'b1);
  assign owed_ready = owed_valid_q & owed_due_q;
  assign owed_pick = owed_ready & (~owed_ready + 1'b1);

  // a failed read or write of a flip to host bias keeps the page owed; a write frees its line
  assign table_promise = (table_state_q == TU_FINISH) && (table_bad_q || table_write_bad_q)
      && table_write_bit_q && !table_new_bit_q;
  assign table_wrote = (table_state_q == TU_FINISH) && table_update_q && !table_bad_q
      && !table_write_bad_q;
  assign table_room = (owed_match != '0) || (owed_free != '0);

  always_comb begin
    owed_valid_next = owed_valid_q;
    if (table_wrote) begin
      owed_valid_next = owed_valid_q & ~owed_match;
    end else if (table_promise && (owed_match == '0)) begin
      owed_valid_next = owed_valid_q | owed_alloc;
    end
  end

  // a held flip makes every owed line due, so that lines which read again are written and free
  // their entries
  assign owed_due_set = reads_table_owed_due
      | (((table_state_q == TU_FINISH) && !table_bad_q && !table_update_q) ? owed_match : '0)
      | ((table_promise && !table_room) ? owed_valid_q : '0);
  assign owed_due_clear = table_take_owed ? owed_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_valid_q <= '0;
      owed_due_q   <= '0;
    end else begin
      if (table_wrote || table_promise) begin
        owed_valid_q <= owed_valid_next;
      end
      if ((owed_due_set != '0) || (owed_due_clear != '0) || table_wrote || table_promise) begin
        owed_due_q <= ((owed_due_q & ~owed_due_clear) | owed_due_set) & owed_valid_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < OwedLines; entry++) begin
      if (table_promise && (owed_match[entry] || ((owed_match == '0) && owed_alloc[entry]))) begin
        owed_mask_q[entry] <= (owed_match[entry] ? owed_mask_q[entry] : '0)
            | (LinePages'(1) << table_page_pos);
      end
      if (table_promise && (owed_match == '0) && owed_alloc[entry]) begin
        owed_key_q[entry] <= table_key;
      end
    end
  end

  assign table_reads_owed_valid = owed_valid_q;
  assign table_reads_owed_key = owed_key_q;
  assign table_reads_owed_mask = owed_mask_q;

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
  logic fill_unknown;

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

  // The walkers' table words first, then bank misses, then a write of owed bits. A
  // read-modify-write starts only with no snoop read in flight, so that no snoop read returns a
  // line from before a write of it. A write of owed bits starts only with no snoop check waiting,
  // and once it has ended the walkers' writes wait for one snoop read to be loaded, so that a
  // waiting snoop read meets it and at most one write of each flip context before its load.
  logic owed_gate_q;

  assign table_take_snoop = (table_state_q == TU_IDLE) && walker_table_snoop_req
      && reads_table_empty && !owed_gate_q;
  assign table_take_command = (table_state_q == TU_IDLE) && !walker_table_snoop_req
      && walker_table_command_req
      && (!walker_table_command_update || (reads_table_empty && !owed_gate_q));
  assign table_take_fill = (table_state_q == TU_IDLE) && !walker_table_snoop_req
      && !walker_table_command_req
      && (fill_ready != '0);
  assign table_take_owed = (table_state_q == TU_IDLE) && !walker_table_snoop_req
      && !walker_table_command_req && (fill_ready == '0) && (owed_ready != '0)
      && reads_table_empty && !reads_table_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_gate_q <= 1'b0;
    end else if ((table_state_q == TU_ANSWER) && (table_owner_q == TU_OWN_OWED)) begin
      owed_gate_q <= reads_table_waiting && !reads_table_loaded;
    end else if (!reads_table_waiting || reads_table_loaded) begin
      owed_gate_q <= 1'b0;
    end
  end

  // a bank fetch that a flip of its page overtook is dropped and made again after the flip, so
  // a lookup passed over by the walker never gets the old bias
  logic table_flipping;
  logic fill_page_open;

  assign table_flipping = page_flipping(
      walker_command_flipping, walker_command_to_device, walker_command_page, table_lookup_q.page
  );
  assign fill_page_open = (table_owner_q != TU_OWN_FILL) || (!table_flipping && !table_pending_q);
  assign fill_answer = (table_state_q == TU_ANSWER) && fill_page_open && !fill_unknown;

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
  logic [LineKeyWidth-1:0] owed_pick_key;

  always_comb begin
    owed_pick_key = '0;
    for (int unsigned entry = 0; entry < OwedLines; entry++) begin
      if (owed_pick[entry]) begin
        owed_pick_key |= owed_key_q[entry];
      end
    end
    if (table_take_snoop || table_take_command) begin
      take_page = table_request_page;
    end else begin
      take_page = lookup_table_miss[fill_copy].page;
    end
    take_word = word_of(take_page, ctrl_bias_devmem_page);
    if (!walker_table_snoop_req && !walker_table_command_req && (fill_ready == '0)) begin
      take_word = {owed_pick_key, LineWordBits'(0)};
    end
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
      table_write_bit_q <= 1'b0;
      table_write_bad_q <= 1'b0;
      table_new_bit_q <= 1'b0;
      table_copy_q <= '0;
      table_bad_q <= 1'b0;
      table_repeated_q <= 1'b0;
    end else begin
      unique case (table_state_q)
        TU_IDLE: begin
          if (table_take_snoop) begin
            table_state_q     <= TU_READ;
            table_owner_q     <= TU_OWN_SNOOP;
            table_update_q    <= 1'b1;
            table_write_bit_q <= 1'b1;
            table_write_bad_q <= 1'b0;
            table_new_bit_q   <= 1'b0;
            table_repeated_q  <= 1'b0;
          end else if (table_take_command) begin
            table_state_q     <= TU_READ;
            table_owner_q     <= TU_OWN_COMMAND;
            table_update_q    <= walker_table_command_update;
            table_write_bit_q <= walker_table_command_update;
            table_write_bad_q <= 1'b0;
            table_new_bit_q   <= walker_command_to_device;
            table_repeated_q  <= 1'b0;
          end else if (table_take_fill) begin
            table_state_q     <= take_recent ? TU_FINISH : TU_READ;
            table_owner_q     <= TU_OWN_FILL;
            table_update_q    <= 1'b0;
            table_write_bit_q <= 1'b0;
            table_write_bad_q <= 1'b0;
            table_copy_q      <= fill_copy;
            table_bad_q       <= 1'b0;
          end else if (table_take_owed) begin
            table_state_q     <= TU_READ;
            table_owner_q     <= TU_OWN_OWED;
            table_update_q    <= 1'b1;
            table_write_bit_q <= 1'b0;
            table_write_bad_q <= 1'b0;
            table_repeated_q  <= 1'b0;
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
            table_state_q     <= TU_FINISH;
            table_write_bad_q <= mem_bias_wr_error;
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
  // unit, and the snoop reads and fills behind it, for two reads only. A write of owed bits
  // reads once and is made again when the line next reads well.
  assign table_rsp_take  = (table_state_q == TU_READ_WAIT) && reads_table_rsp;
  assign table_rsp_bad   = mem_bias_rd.poison || mem_bias_rd.error;
  assign table_rsp_retry = table_rsp_take && mem_bias_rd.error
      && (table_owner_q inside {TU_OWN_COMMAND, TU_OWN_SNOOP}) && !table_repeated_q;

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

  // request page, table line and word; owed bits are cleared and the flipped bit is replaced as
  // the line arrives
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
      table_word_q <= table_rsp_word & ~owed_word_mask;
      if (table_write_bit_q) begin
        table_word_q[table_bit_q] <= table_new_bit_q;
      end
    end
    if (table_rsp_take) begin
      table_line_q <= mem_bias_rd.data & ~owed_line_mask;
      if (table_write_bit_q) begin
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

  // Results. A bad table read is not cached. It answers host bias for a page owed host bias, and
  // otherwise the bank miss records its page for a walk of its device-bias lines and is fetched
  // again after it, when the page is host bias in the table or owed.
  logic table_result_q;
  logic table_owed_q;
  logic table_held_q;
  logic table_device;

  always_ff @(posedge clk) begin
    if (table_state_q == TU_FINISH) begin
      table_result_q <= !table_bad_q && table_word[table_bit_q];
      table_owed_q   <= owed_hit;
      table_held_q   <= table_promise && !table_room;
    end
  end

  assign fill_unknown = (table_owner_q == TU_OWN_FILL) && table_bad_q && !table_owed_q;
  assign table_tracker_record_valid = (table_state_q == TU_ANSWER) && fill_page_open && fill_unknown;
  assign table_tracker_record_page = table_lookup_q.page;

  // a miss that found no place in the record holds one back from the snoops until it records its
  // page or is answered
  logic place_wait_q;
  logic [PageAddrWidth-1:0] place_wait_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_wait_q <= 1'b0;
    end else if (table_tracker_record_valid) begin
      place_wait_q <= !tracker_table_record_taken;
    end else if (fill_answer && (table_owner_q == TU_OWN_FILL)
                 && (table_lookup_q.page == place_wait_page_q)) begin
      place_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (table_tracker_record_valid) begin
      place_wait_page_q <= table_lookup_q.page;
    end
  end

  assign table_tracker_place_wait = place_wait_q;

  assign table_device = table_result_q || (table_command_q && walker_command_device);
  assign table_walker_result_bit = table_result_q;
  assign table_walker_command_done = (table_state_q == TU_ANSWER)
      && (table_owner_q == TU_OWN_COMMAND);
  assign table_walker_snoop_done = (table_state_q == TU_ANSWER) && (table_owner_q == TU_OWN_SNOOP);
  assign table_walker_read_failed = (table_state_q == TU_ANSWER)
      && (table_owner_q inside {TU_OWN_COMMAND, TU_OWN_SNOOP}) && table_bad_q;
  // a flip to host bias whose page found no owed entry is not ended and walks again
  assign table_walker_held = (table_state_q == TU_ANSWER) && table_held_q;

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
