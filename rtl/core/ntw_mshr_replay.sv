module ntw_mshr_replay
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Entries = Cfg.replay_entries,
    localparam int unsigned Lists = Cfg.num_mshrs,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned ListWidth = (Lists > 1) ? $clog2(Lists) : 1,
    localparam int unsigned CountWidth = $clog2(Entries + 1),
    localparam int unsigned PortWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam int unsigned Slots = Entries + Lists,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned ExtraWidth = $clog2(ReadsPerPort),
    localparam int unsigned Extras = ReadsPerPort - 1
) (
    input logic clk,
    input logic rst_n,

    // park at s2
    input logic decide_replay_append_s2,
    input logic [ListWidth-1:0] decide_replay_append_list_s2,
    input bank_entry_t decide_replay_append_entry_s2,
    input logic [Ports-1:0] decide_replay_append_ports_s2,
    input logic decide_replay_append_fadd_s2,
    output logic [CountWidth-1:0] replay_free_count,

    // head leaves at s2
    input logic decide_replay_pop_s2,
    input logic [ListWidth-1:0] decide_replay_pop_list_s2,

    // head read at s0, entry at s1
    input logic issue_replay_read_s0,
    input logic [ListWidth-1:0] issue_replay_read_list_s0,
    output bank_entry_t replay_pipe_entry_s1,

    // per-list status
    output logic [Lists-1:0] replay_list_nonempty,
    output logic [Lists-1:0][Ports-1:0] replay_list_head_ports,
    output logic [Lists-1:0] replay_list_head_fadd,
    output logic [Lists-1:0][CountWidth-1:0] replay_list_count,

    // replies kept until their lanes have room: a popped entry keeps its slot, and each list
    // has one more slot for the reads of its fill pass
    input logic [Ports-1:0] decide_replay_pop_late_s2,
    input logic decide_store_fill_s2,
    input logic [ListWidth-1:0] decide_store_fill_list_s2,
    input logic [Ports-1:0] decide_store_fill_late_s2,
    input logic [Ports-1:0][ExtraWidth-1:0] decide_store_fill_extra_s2,
    output logic [SlotWidth-1:0] store_slot_s2,
    output logic [Lists-1:0] store_fill_busy,
    output logic [Lists-1:0][Ports-1:0] store_fill_ports,

    // tags of the reads a fill pass answers after each port's first, written as they merge
    input logic decide_store_read_s2,
    input logic [ListWidth-1:0] decide_store_read_list_s2,
    input logic [Ports-1:0] decide_store_read_ports_s2,
    input logic [Ports-1:0][ExtraWidth-1:0] decide_store_read_place_s2,
    input logic [ReqTagWidth-1:0] decide_store_read_tag_s2,

    // s7 replies of those ports
    input logic [Ports-1:0] pipe_store_ports_s7,
    input logic [SlotWidth-1:0] pipe_store_slot_s7,
    input logic pipe_store_line_s7,
    input logic [WordIdxWidth-1:0] pipe_store_word_s7,
    input lane_rsp_t [Ports-1:0] pipe_store_rsp_s7,

    // stored replies to the lanes
    output logic [Ports-1:0] store_reply_valid,
    input logic [Ports-1:0] reply_store_ready,
    output lane_rsp_t store_reply_rsp,
    output logic store_reply_line,
    output logic [Ports-1:0] store_reply_pending
);

  localparam int unsigned BodyWidth = $bits(bank_entry_t);

  logic [Entries-1:0] used_q;
  logic [Entries-1:0][EntryWidth-1:0] next_q;
  logic [Entries-1:0][Ports-1:0] ports_q;
  logic [Entries-1:0] fadd_q;
  logic [Lists-1:0][EntryWidth-1:0] head_q;
  logic [Lists-1:0][EntryWidth-1:0] tail_q;
  logic [Lists-1:0][CountWidth-1:0] count_q;

  // free entry
  logic [Entries-1:0] free_mask;
  logic [EntryWidth-1:0] free_index;

  logic [Slots-1:0] slot_busy;

  assign free_mask = ~used_q & ~slot_busy[Entries-1:0];

  always_comb begin
    free_index = '0;
    for (int entry = int'(Entries) - 1; entry >= 0; entry--) begin
      if (free_mask[entry]) begin
        free_index = EntryWidth'(entry);
      end
    end
  end

  assign replay_free_count = CountWidth'($countones(free_mask));

  // list pointers
  logic [EntryWidth-1:0] pop_entry;

  assign pop_entry = head_q[decide_replay_pop_list_s2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      for (int list = 0; list < int'(Lists); list++) begin
        count_q[list] <= '0;
      end
    end else begin
      if (decide_replay_append_s2) begin
        used_q[free_index] <= 1'b1;
        count_q[decide_replay_append_list_s2] <= count_q[decide_replay_append_list_s2] + 1'b1;
      end
      if (decide_replay_pop_s2) begin
        used_q[pop_entry] <= 1'b0;
        count_q[decide_replay_pop_list_s2] <= count_q[decide_replay_pop_list_s2] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_replay_append_s2) begin
      ports_q[free_index] <= decide_replay_append_ports_s2;
      fadd_q[free_index] <= decide_replay_append_fadd_s2;
      tail_q[decide_replay_append_list_s2] <= free_index;
      if (count_q[decide_replay_append_list_s2] == '0) begin
        head_q[decide_replay_append_list_s2] <= free_index;
      end else begin
        next_q[tail_q[decide_replay_append_list_s2]] <= free_index;
      end
    end
    if (decide_replay_pop_s2) begin
      head_q[decide_replay_pop_list_s2] <= next_q[pop_entry];
    end
  end

  for (genvar list = 0; list < Lists; list++) begin : g_status
    assign replay_list_nonempty[list] = (count_q[list] != '0);
    assign replay_list_head_ports[list] = ports_q[head_q[list]];
    assign replay_list_head_fadd[list] = fadd_q[head_q[list]];
    assign replay_list_count[list] = count_q[list];
  end

  // entry bodies
  logic [BodyWidth-1:0] body_read_data;

  ntw_ram_1r1w #(
      .Width(BodyWidth),
      .Depth(Entries)
  ) u_body (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(issue_replay_read_s0),
      .read_addr(head_q[issue_replay_read_list_s0]),
      .read_data(body_read_data),
      .write_enable(decide_replay_append_s2),
      .write_addr(free_index),
      .write_mask(1'b1),
      .write_data(decide_replay_append_entry_s2)
  );

  assign replay_pipe_entry_s1 = bank_entry_t'(body_read_data);

  // Reply store. A slot is claimed at s2 with the ports it will answer and written from s7, one
  // segment at a time for a group, so a port is drained only once its reply has been written.
  // A line reply (a read, or the reads of a fill pass) keeps the line, and any other reply keeps
  // its word in the port's own word of the slot. A fill slot also answers each port's extra
  // reads, whose tags sit in the list's row of the read tags.
  typedef struct packed {
    logic [ReqTagWidth-1:0] tag;
    status_e status;
  } store_tags_t;

  localparam int unsigned TagsWidth = $bits(store_tags_t);

  logic [Slots-1:0][Ports-1:0] first_q;
  logic [Slots-1:0][Ports-1:0] extra_pending;
  logic [Lists-1:0][Ports-1:0][ExtraWidth-1:0] extra_count_q;
  logic [Lists-1:0][Ports-1:0][ExtraWidth-1:0] extra_next_q;
  logic [Slots-1:0][Ports-1:0] written_q;
  logic [Slots-1:0] line_q;
  logic [Slots-1:0][WordIdxWidth-1:0] word_q;
  logic claim_s2;
  logic [Ports-1:0] claim_first_s2;
  // read only by the assertion module
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ports-1:0] claim_extra_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar slot = 0; slot < Slots; slot++) begin : g_extra_pending
    for (genvar port = 0; port < Ports; port++) begin : g_port
      if (slot >= Entries) begin : g_fill
        assign extra_pending[slot][port] =
            (extra_next_q[slot-Entries][port] != extra_count_q[slot-Entries][port]);
      end else begin : g_replay
        assign extra_pending[slot][port] = 1'b0;
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_busy
    assign slot_busy[slot] = (first_q[slot] != '0) || (extra_pending[slot] != '0);
  end

  for (genvar list = 0; list < Lists; list++) begin : g_fill_busy
    assign store_fill_busy[list] = slot_busy[Entries+list];
    assign store_fill_ports[list] = first_q[Entries+list] | extra_pending[Entries+list];
  end

  assign claim_s2 = (decide_replay_pop_s2 && (decide_replay_pop_late_s2 != '0))
      || decide_store_fill_s2;
  assign claim_first_s2 = decide_store_fill_s2 ? decide_store_fill_late_s2
                                               : decide_replay_pop_late_s2;
  for (genvar port = 0; port < Ports; port++) begin : g_claim_extra
    assign claim_extra_s2[port] = decide_store_fill_s2 && (decide_store_fill_extra_s2[port] != '0);
  end
  assign store_slot_s2 = decide_store_fill_s2 ? SlotWidth'(Entries + decide_store_fill_list_s2)
                                              : SlotWidth'(pop_entry);

  // s7 to s8: the replies are packed into the slot's layout, then written
  logic store_write_s8_q;
  logic [Ports-1:0] store_ports_s8_q;
  logic [SlotWidth-1:0] store_slot_s8_q;
  logic store_line_s8_q;
  logic [WordIdxWidth-1:0] store_word_s8_q;
  logic store_write_s7;
  logic [DataWidth-1:0] store_data_s7;
  logic [Ports-1:0][TagsWidth-1:0] store_tags_s7;
  logic [Ports-1:0] store_first_port_s7;

  assign store_first_port_s7 = pipe_store_ports_s7 & (~pipe_store_ports_s7 + 1'b1);

  always_comb begin
    store_data_s7 = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      store_tags_s7[port] = {pipe_store_rsp_s7[port].tag, pipe_store_rsp_s7[port].status};
      if (pipe_store_line_s7) begin
        if (store_first_port_s7[port]) begin
          store_data_s7 = pipe_store_rsp_s7[port].data;
        end
      end else begin
        store_data_s7[port*WordWidth+:WordWidth] =
            pipe_store_rsp_s7[port].data[pipe_store_word_s7*WordWidth+:WordWidth];
      end
    end
  end

  assign store_write_s7 = (pipe_store_ports_s7 != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_write_s8_q <= 1'b0;
    end else begin
      store_write_s8_q <= store_write_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (store_write_s7) begin
      store_ports_s8_q <= pipe_store_ports_s7;
      store_slot_s8_q  <= pipe_store_slot_s7;
      store_line_s8_q  <= pipe_store_line_s7;
      store_word_s8_q  <= pipe_store_word_s7;
    end
  end

  logic [WordsPerLine-1:0] store_data_mask_s7;

  always_comb begin
    store_data_mask_s7 = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      store_data_mask_s7[port] = pipe_store_ports_s7[port];
    end
    if (pipe_store_line_s7) begin
      store_data_mask_s7 = '1;
    end
  end

  // drain: one reply per cycle, a port's first reply ahead of its extra reads, and those in
  // the order they merged
  logic [Slots-1:0] drain_ready;
  logic [Slots-1:0] drain_grant;
  logic drain_s0;
  logic [SlotWidth-1:0] drain_slot_s0;
  logic [Ports-1:0] drain_candidates_s0;
  logic [PortWidth-1:0] drain_port_s0;
  logic drain_extra_s0;
  logic drain_fill_s0;
  logic [ListWidth-1:0] drain_list_s0;
  logic drain_valid_s1_q;
  logic [SlotWidth-1:0] drain_slot_s1_q;
  logic [PortWidth-1:0] drain_port_s1_q;
  logic drain_extra_s1_q;
  logic [ListWidth-1:0] drain_list_s1_q;
  logic drain_push_s1;
  logic [DataWidth-1:0] drain_data_s1;
  logic [Ports-1:0][TagsWidth-1:0] drain_tags_s1;
  store_tags_t drain_port_tags_s1;
  logic [Ports-1:0][Extras-1:0][ReqTagWidth-1:0] drain_reads_s1;
  logic [ReqTagWidth-1:0] drain_extra_tag_s1;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_drain_ready
    assign drain_ready[slot] = (((first_q[slot] | extra_pending[slot]) & written_q[slot]
                                 & reply_store_ready) != '0);
  end

  ntw_rr_arb #(
      .Width(Slots)
  ) u_drain_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(drain_ready),
      .advance(drain_s0),
      .grant(drain_grant)
  );

  // one offer in flight keeps its port from being picked twice
  assign drain_s0 = (drain_ready != '0) && !drain_valid_s1_q;

  assign drain_slot_s0 = SlotWidth'(onehot_index(OnehotWidth'(drain_grant)));

  assign drain_candidates_s0 = (first_q[drain_slot_s0] | extra_pending[drain_slot_s0])
      & written_q[drain_slot_s0] & reply_store_ready;

  always_comb begin
    drain_port_s0 = '0;
    for (int port = int'(Ports) - 1; port >= 0; port--) begin
      if (drain_candidates_s0[port]) begin
        drain_port_s0 = PortWidth'(port);
      end
    end
  end

  assign drain_extra_s0 = !first_q[drain_slot_s0][drain_port_s0];
  assign drain_fill_s0  = (drain_slot_s0 >= SlotWidth'(Entries));
  assign drain_list_s0  = ListWidth'(drain_slot_s0 - SlotWidth'(Entries));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_s1_q <= 1'b0;
    end else begin
      drain_valid_s1_q <= drain_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_s0) begin
      drain_slot_s1_q  <= drain_slot_s0;
      drain_port_s1_q  <= drain_port_s0;
      drain_extra_s1_q <= drain_extra_s0;
      drain_list_s1_q  <= drain_list_s0;
    end
  end

  // the store's write inputs are registered in the wrappers, one copy per macro column, and
  // reach the macros at s8
  ntw_ram_1r1w #(
      .Width         (DataWidth),
      .Depth         (Slots),
      .Granule       (WordWidth),
      .WriteInputRegs(1'b1)
  ) u_store_data (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(drain_s0),
      .read_addr(drain_slot_s0),
      .read_data(drain_data_s1),
      .write_enable(store_write_s7),
      .write_addr(pipe_store_slot_s7),
      .write_mask(store_data_mask_s7),
      .write_data(store_data_s7)
  );

  ntw_ram_1r1w #(
      .Width         (Ports * TagsWidth),
      .Depth         (Slots),
      .Granule       (TagsWidth),
      .WriteInputRegs(1'b1)
  ) u_store_tags (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(drain_s0),
      .read_addr(drain_slot_s0),
      .read_data(drain_tags_s1),
      .write_enable(store_write_s7),
      .write_addr(pipe_store_slot_s7),
      .write_mask(pipe_store_ports_s7),
      .write_data(store_tags_s7)
  );

  // read tags, one row per list and one place per extra read of each port
  logic [Ports-1:0][Extras-1:0] store_read_mask_s2;

  always_comb begin
    store_read_mask_s2 = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned place = 0; place < Extras; place++) begin
        store_read_mask_s2[port][place] = decide_store_read_ports_s2[port]
            && (decide_store_read_place_s2[port] == ExtraWidth'(place));
      end
    end
  end

  ntw_ram_1r1w #(
      .Width  (Ports * Extras * ReqTagWidth),
      .Depth  (Lists),
      .Granule(ReqTagWidth)
  ) u_store_reads (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(drain_s0 && drain_fill_s0),
      .read_addr(drain_list_s0),
      .read_data(drain_reads_s1),
      .write_enable(decide_store_read_s2),
      .write_addr(decide_store_read_list_s2),
      .write_mask(store_read_mask_s2),
      .write_data({(Ports * Extras) {decide_store_read_tag_s2}})
  );

  // the next extra read of a port only moves on when its offer is taken
  assign drain_extra_tag_s1 =
      drain_reads_s1[drain_port_s1_q][extra_next_q[drain_list_s1_q][drain_port_s1_q]];

  // The offer lasts one cycle. One that finds its lane taken by an s7 push is dropped and
  // picked again.
  assign drain_port_tags_s1 = store_tags_t'(drain_tags_s1[drain_port_s1_q]);

  always_comb begin
    store_reply_valid = '0;
    store_reply_valid[drain_port_s1_q] = drain_valid_s1_q;
    store_reply_rsp = '0;
    store_reply_rsp.tag = drain_extra_s1_q ? drain_extra_tag_s1 : drain_port_tags_s1.tag;
    store_reply_rsp.status = drain_port_tags_s1.status;
    if (line_q[drain_slot_s1_q]) begin
      store_reply_rsp.data = drain_data_s1;
    end else begin
      store_reply_rsp.data[word_q[drain_slot_s1_q]*WordWidth+:WordWidth] =
          drain_data_s1[drain_port_s1_q*WordWidth+:WordWidth];
    end
  end

  assign drain_push_s1 = drain_valid_s1_q && reply_store_ready[drain_port_s1_q];
  assign store_reply_line = line_q[drain_slot_s1_q];

  // written replies per port, whether or not their lane has room
  always_comb begin
    store_reply_pending = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      store_reply_pending |= (first_q[slot] | extra_pending[slot]) & written_q[slot];
    end
  end

  // slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      extra_count_q <= '0;
      extra_next_q <= '0;
      written_q <= '0;
      line_q <= '0;
      word_q <= '0;
    end else begin
      if (claim_s2) begin
        first_q[store_slot_s2]   <= claim_first_s2;
        written_q[store_slot_s2] <= '0;
      end
      if (decide_store_fill_s2) begin
        extra_count_q[decide_store_fill_list_s2] <= decide_store_fill_extra_s2;
        extra_next_q[decide_store_fill_list_s2]  <= '0;
      end
      if (store_write_s8_q) begin
        written_q[store_slot_s8_q] <= written_q[store_slot_s8_q] | store_ports_s8_q;
        line_q[store_slot_s8_q] <= store_line_s8_q;
        word_q[store_slot_s8_q] <= store_word_s8_q;
      end
      if (drain_push_s1) begin
        if (drain_extra_s1_q) begin
          extra_next_q[drain_list_s1_q][drain_port_s1_q] <=
              extra_next_q[drain_list_s1_q][drain_port_s1_q] + 1'b1;
        end else begin
          first_q[drain_slot_s1_q][drain_port_s1_q] <= 1'b0;
        end
      end
    end
  end

endmodule
