module ntw_bias_snoop_reads
  import ntw_pkg::*;
  import ntw_bias_pkg::*;
#(
    parameter type lookup_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic [LineAddrWidth-1:0] ctrl_bias_table_line,
    input logic [PageAddrWidth-1:0] ctrl_bias_devmem_page,

    // snoop checks that missed in the lookup copy
    input logic lookup_reads_miss_valid,
    input lookup_t lookup_reads_miss,
    input logic lookup_reads_hit_valid,

    // table unit state and its share of the read port
    input logic table_reads_take_snoop,
    input logic table_reads_take_command,
    input logic table_reads_reading,
    input logic table_reads_updating,
    input logic table_reads_repeat,
    input logic [LineAddrWidth-1:0] table_reads_line_addr,
    output logic reads_table_empty,
    output logic reads_table_present,
    output logic reads_table_rsp,
    output logic reads_table_waiting,
    output logic reads_table_loaded,

    // pages owed host bias, by table line
    input logic [OwedLines-1:0] table_reads_owed_valid,
    input logic [OwedLines-1:0][LineKeyWidth-1:0] table_reads_owed_key,
    input logic [OwedLines-1:0][LinePages-1:0] table_reads_owed_mask,
    output logic [OwedLines-1:0] reads_table_owed_due,

    // walker table requests and flip state
    input logic walker_table_command_req,
    input logic walker_table_command_update,
    input logic walker_table_snoop_req,
    input logic walker_command_device,
    input logic [PageAddrWidth-1:0] tracker_reads_command_next_page,
    input logic [PendingPages-1:0] walker_pending_valid,
    input logic [PendingPages-1:0][PageAddrWidth-1:0] walker_pending_page,
    input logic tracker_reads_record_valid,
    input logic [PageAddrWidth-1:0] tracker_reads_record_page,

    // answers of the reads, in arrival order
    output logic reads_tracker_answer_queued,
    output logic reads_tracker_answer_valid,
    output logic reads_tracker_answer_device,
    output logic [SnoopIdWidth-1:0] reads_tracker_answer_id,
    output logic [PageAddrWidth-1:0] reads_tracker_answer_page,
    output logic reads_tracker_answer_pending,
    output logic reads_tracker_answer_command,
    output logic reads_tracker_answer_unknown,

    // bias table reads through manager 0
    output logic bias_mem_rd_valid,
    input logic mem_bias_rd_ready,
    output mem_rd_req_t bias_mem_rd,
    input logic mem_bias_rd_valid,
    input mem_rd_rsp_t mem_bias_rd
);

  localparam logic [MshrIdWidth-1:0] TableSlot = '0;
  localparam int unsigned SnoopReads = 16;
  localparam int unsigned SnoopReadIdxWidth = $clog2(SnoopReads);

  // every open snoop can have its check missed at once, so snoop misses never wait for room
  localparam int unsigned HostDepth = PendingPages;
  localparam int unsigned HostCountWidth = $clog2(HostDepth + 1);

  // snoop table reads that may pass a waiting table unit read before it goes first
  localparam int unsigned SnoopPassLimit = 64;
  localparam int unsigned SnoopPassWidth = $clog2(SnoopPassLimit + 1);

  // snoop table reads loaded while a walker's table update waits, before the loads stop for it
  localparam int unsigned UpdatePassLimit = 48;
  localparam int unsigned UpdatePassWidth = $clog2(UpdatePassLimit + 1);

  typedef struct packed {
    lookup_t lookup;
    logic [LineWordBits+PageBitWidth-1:0] position;
  } snoop_read_t;

  typedef struct packed {
    lookup_t lookup;
    logic device;
    logic failed;
  } snoop_answer_t;

  // snoop checks that missed, each fetched ahead of every bank miss
  logic host_miss_valid;
  logic host_miss_pop;
  lookup_t host_miss_head;
  logic [HostCountWidth-1:0] unused_host_count;
  logic unused_host_room;

  ntw_fifo #(
      .T(lookup_t),
      .Depth(HostDepth)
  ) u_host_miss_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(lookup_reads_miss_valid),
      .push_ready(unused_host_room),
      .push_data(lookup_reads_miss),
      .pop_valid(host_miss_valid),
      .pop_ready(host_miss_pop),
      .pop_data(host_miss_head),
      .count(unused_host_count)
  );

  // snoop table reads, several in flight, each answered from its own line
  logic [SnoopReads-1:0] read_busy_q;
  snoop_read_t read_slot_q[SnoopReads];
  logic [SnoopReadIdxWidth-1:0] read_free_slot;
  logic read_free;
  logic issue_valid_q;
  logic [LineAddrWidth-1:0] issue_line_q;
  logic [SnoopReadIdxWidth-1:0] issue_slot_q;
  logic issue_load;
  logic issue_fire;
  logic engine_present;
  logic table_present;
  logic table_hold_q;
  logic engine_hold_q;
  logic [SnoopPassWidth-1:0] table_passed_q;
  logic table_due;
  logic update_waiting;
  logic [UpdatePassWidth-1:0] update_passed_q;
  logic update_due;
  logic read_rsp;
  logic [SnoopReadIdxWidth-1:0] read_rsp_slot;
  snoop_read_t read_rsp_entry;
  logic read_rsp_device;
  logic [TableWordWidth-1:0] head_word;

  assign head_word = word_of(host_miss_head.page, ctrl_bias_devmem_page);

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
  assign issue_load = host_miss_valid && read_free && (!issue_valid_q || issue_fire) && !update_due
      && !table_reads_updating && !table_reads_take_snoop
      && !(table_reads_take_command && walker_table_command_update);

  // A walker's table update starts only with no snoop read in flight. Once the limit of snoop
  // reads has been loaded while it waits, no more are loaded until it starts, so the reads in
  // flight drain and a host that keeps checks missing cannot hold the update off.
  assign update_waiting = walker_table_snoop_req
      || (walker_table_command_req && walker_table_command_update);
  assign update_due = update_waiting && (update_passed_q == UpdatePassWidth'(UpdatePassLimit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_passed_q <= '0;
    end else if (!update_waiting || table_reads_take_snoop || table_reads_take_command) begin
      update_passed_q <= '0;
    end else if (issue_load) begin
      update_passed_q <= update_passed_q + 1'b1;
    end
  end

  // a snoop read already presented stays until it is taken, even once a table unit read is due
  assign engine_present = issue_valid_q && !table_hold_q && (!table_due || engine_hold_q);
  assign table_present = table_reads_reading && !engine_present;
  assign issue_fire = engine_present && mem_bias_rd_ready;
  assign host_miss_pop = issue_load;
  assign bias_mem_rd_valid = table_present || engine_present;
  assign bias_mem_rd.index = engine_present ? MshrIdWidth'(SnoopReads + int'(issue_slot_q))
                                            : TableSlot;
  assign bias_mem_rd.line_addr = engine_present ? issue_line_q : table_reads_line_addr;
  assign reads_table_empty = (read_busy_q == '0) && !issue_valid_q;
  assign reads_table_present = table_present;
  assign reads_table_waiting = host_miss_valid;
  assign reads_table_loaded = issue_load;

  // a table unit read passed by the limit of snoop reads, or the repeat of a walker read after an
  // error, is presented next
  assign table_due = table_reads_reading
      && ((table_passed_q == SnoopPassWidth'(SnoopPassLimit)) || table_reads_repeat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_passed_q <= '0;
    end else if (!table_reads_reading) begin
      table_passed_q <= '0;
    end else if (issue_fire) begin
      table_passed_q <= table_passed_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      table_hold_q  <= 1'b0;
      engine_hold_q <= 1'b0;
      read_busy_q   <= '0;
    end else begin
      if (issue_load) begin
        issue_valid_q <= 1'b1;
      end else if (issue_fire) begin
        issue_valid_q <= 1'b0;
      end
      table_hold_q <= table_present && !mem_bias_rd_ready;
      engine_hold_q <= engine_present && !mem_bias_rd_ready;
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
      issue_line_q <= ctrl_bias_table_line
          + LineAddrWidth'(head_word[TableWordWidth-1:LineWordBits]);
      issue_slot_q <= read_free_slot;
      read_slot_q[read_free_slot].lookup <= host_miss_head;
      read_slot_q[read_free_slot].position <= {
        head_word[LineWordBits-1:0], bit_of(host_miss_head.page, ctrl_bias_devmem_page)
      };
    end
  end

  // a bad read answers host bias, and records the page for a walk unless it is owed host bias
  assign read_rsp = mem_bias_rd_valid && (mem_bias_rd.index >= MshrIdWidth'(SnoopReads));
  assign read_rsp_slot = SnoopReadIdxWidth'(mem_bias_rd.index - MshrIdWidth'(SnoopReads));
  assign read_rsp_entry = read_slot_q[read_rsp_slot];
  assign read_rsp_device = !mem_bias_rd.poison && !mem_bias_rd.error
      && mem_bias_rd.data[read_rsp_entry.position];
  assign reads_table_rsp = mem_bias_rd_valid && !read_rsp;

  // answers queue in arrival order; the head's page is compared with the pending pages and the
  // command page one cycle ahead, with a page recorded in that cycle bypassed in
  snoop_answer_t answer_in;
  snoop_answer_t answer_head_entry;
  logic answer_valid;
  logic answer_take;
  logic answer_pending_q;
  logic answer_command_q;
  logic [$clog2(SnoopReads + 1)-1:0] unused_answer_count;
  logic unused_answer_room;
  logic [PageAddrWidth-1:0] answer_page_q;
  logic answer_checked;
  logic answer_taken_q;
  logic answer_pending;

  assign answer_in.lookup = read_rsp_entry.lookup;
  assign answer_in.device = read_rsp_device;
  assign answer_in.failed = mem_bias_rd.poison || mem_bias_rd.error;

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

  assign answer_pending = page_pending(
      walker_pending_valid, walker_pending_page, answer_head_entry.lookup.page
  ) || (tracker_reads_record_valid && (tracker_reads_record_page == answer_head_entry.lookup.page));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_pending_q <= 1'b1;
      answer_command_q <= 1'b0;
    end else begin
      answer_pending_q <= answer_pending;
      answer_command_q <= (answer_head_entry.lookup.page == tracker_reads_command_next_page);
    end
  end

  always_ff @(posedge clk) begin
    answer_page_q <= answer_head_entry.lookup.page;
  end

  // the head's page is looked up among the owed pages a cycle ahead too; a good read of an owed
  // line makes the line due for a write of its owed bits
  logic [LineKeyWidth-1:0] answer_key;
  logic [LinePageBits-1:0] answer_pos;
  logic [OwedLines-1:0] answer_line_match;
  logic answer_owed;
  logic [OwedLines-1:0] answer_line_match_q;
  logic answer_owed_q;

  assign answer_key = line_key_of(answer_head_entry.lookup.page, ctrl_bias_devmem_page);
  assign answer_pos = line_page_of(answer_head_entry.lookup.page, ctrl_bias_devmem_page);

  always_comb begin
    answer_owed = 1'b0;
    for (int unsigned entry = 0; entry < OwedLines; entry++) begin
      answer_line_match[entry] = table_reads_owed_valid[entry]
          && (table_reads_owed_key[entry] == answer_key);
      answer_owed |= answer_line_match[entry] && table_reads_owed_mask[entry][answer_pos];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_line_match_q <= '0;
      answer_owed_q <= 1'b0;
    end else begin
      answer_line_match_q <= answer_line_match;
      answer_owed_q <= answer_owed;
    end
  end

  assign reads_table_owed_due = (answer_take && !answer_head_entry.failed) ? answer_line_match_q : '0;

  assign answer_checked = (answer_page_q == answer_head_entry.lookup.page);
  assign answer_take = answer_valid && answer_checked && !lookup_reads_hit_valid && !answer_taken_q;

  // the head after a taken answer is new, and waits a cycle for its compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_taken_q <= 1'b0;
    end else begin
      answer_taken_q <= answer_take;
    end
  end

  assign reads_tracker_answer_queued = answer_valid;
  assign reads_tracker_answer_valid = answer_take;
  assign reads_tracker_answer_device = (answer_head_entry.device && !answer_owed_q)
      || answer_pending_q || (answer_command_q && walker_command_device);
  assign reads_tracker_answer_unknown = answer_head_entry.failed && !answer_owed_q;
  assign reads_tracker_answer_id = answer_head_entry.lookup.index[SnoopIdWidth-1:0];
  assign reads_tracker_answer_page = answer_head_entry.lookup.page;
  assign reads_tracker_answer_pending = answer_pending_q;
  assign reads_tracker_answer_command = answer_command_q;

endmodule
