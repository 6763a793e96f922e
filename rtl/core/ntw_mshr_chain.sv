module ntw_mshr_chain
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned MapBits = 2 * WordWidth + 6,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned Entries = Cfg.cbuf_entries,
    localparam int unsigned PoolEntries = Cfg.cbuf_entries,
    localparam int unsigned MshrIndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned EntryCountWidth = $clog2(Entries + 1),
    localparam int unsigned PoolWidth = (PoolEntries > 1) ? $clog2(PoolEntries) : 1,
    localparam int unsigned PoolCountWidth = $clog2(PoolEntries + 1),
    localparam int unsigned PortWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam int unsigned SegmentCountWidth = $clog2(Ports + 1)
) (
    input logic clk,
    input logic rst_n,

    // s1 candidate and its segment summary
    input logic pipe_chain_candidate_s1,
    input logic [Ports-1:0] pipe_chain_ports_s1,
    input logic [WordIdxWidth-1:0] pipe_chain_word_s1,
    input logic [MshrIndexWidth-1:0] mshr_chain_match_index_s1,
    input logic [SegmentCountWidth-1:0] combine_chain_segment_count_s1,
    input family_e combine_chain_lead_family_s1,
    input logic combine_chain_lead_two_lane_s1,
    input logic combine_chain_lead_flexible_s1,
    input logic combine_chain_lead_narrow_s1,

    // s2 room and key checks, and the decision taken on them
    output logic chain_decide_join_ok_s2,
    output logic chain_decide_fresh_ok_s2,
    input logic decide_chain_s2,
    input logic [MshrIndexWidth-1:0] decide_chain_mshr_s2,
    input member_t [Ports-1:0] decide_chain_members_s2,
    input logic decide_chain_alloc_s2,
    input logic [MshrIndexWidth-1:0] decide_chain_alloc_index_s2,
    input logic decide_chain_fill_s2,
    input logic [MshrIndexWidth-1:0] decide_chain_fill_index_s2,

    // s4 carry-in and s5 append
    output logic [MapBits-1:0] chain_combine_carry_s4,
    input logic [Ports-1:0][MapBits-1:0] combine_chain_prefix_map_s5,
    input logic [MapBits-1:0] combine_chain_segment_map_s5,

    // fill pass at s5, its words written at s6
    input logic [DataWidth-1:0] data_chain_base_s5,
    input logic [WordsPerLine-1:0] data_chain_base_poison_s5,
    output logic [WordsPerLine-1:0] chain_data_write_mask_s6,
    output logic [DataWidth-1:0] chain_data_write_s6,
    output logic [WordsPerLine-1:0] chain_data_write_poison_s6,
    output logic chain_ctrl_valid_s5,
    output logic [5:0] chain_ctrl_length_s5,

    // replies to the response lanes
    output logic [Ports-1:0] chain_reply_valid,
    input logic [Ports-1:0] reply_chain_ready,
    output lane_rsp_t [Ports-1:0] chain_reply_rsp,

    // mshr freeing waits for its chain's fill
    output logic [Mshrs-1:0] chain_mshr_busy,
    output logic [Mshrs-1:0] chain_mshr_mapped,
    output logic [EntryCountWidth-1:0] chain_free_count,
    output logic [PoolCountWidth-1:0] chain_pool_free_count
);

  // a flexible key comes from loads and constants only, and narrow marks a 32-bit constant
  typedef struct packed {
    family_e family;
    logic two_lane;
    logic flexible;
    logic narrow;
  } chain_key_t;

  typedef struct packed {
    logic based;
    logic base_poison;
    logic [MshrIndexWidth-1:0] mshr;
    logic [PortWidth-1:0] port;
    logic [ReqTagWidth-1:0] tag;
    logic size64;
    logic half;
    logic [WordIdxWidth-1:0] word;
  } entry_info_t;

  typedef struct packed {
    logic valid;
    logic fresh;
    logic rebase;
    chain_key_t key;
    logic [PoolWidth-1:0] slot;
    logic [Ports-1:0] ports;
    logic [Ports-1:0][EntryWidth-1:0] entry;
  } append_t;

  typedef struct packed {
    logic valid;
    logic [PoolWidth-1:0] slot;
    logic [Ports-1:0] ports;
    logic [Ports-1:0][EntryWidth-1:0] entry;
  } write_t;

  typedef struct packed {
    logic valid;
    logic poison;
    logic [ReqTagWidth-1:0] tag;
    logic size64;
    logic half;
    logic [WordIdxWidth-1:0] word;
    logic [MapBits-1:0] prefix;
    logic [WordWidth-1:0] base;
  } drain_t;

  // buffer, pool and word table state
  logic [Entries-1:0] entry_valid_q;
  entry_info_t [Entries-1:0] entry_q;
  logic [Entries-1:0][MapBits-1:0] entry_prefix_q;
  logic [Entries-1:0][WordWidth-1:0] entry_base_q;
  logic [PoolEntries-1:0] pool_valid_q;
  logic [PoolEntries-1:0][MapBits-1:0] pool_map_q;
  logic [Mshrs-1:0][WordsPerLine-1:0] table_valid_q;
  logic [Mshrs-1:0][WordsPerLine-1:0][PoolWidth-1:0] table_slot_q;
  chain_key_t [Mshrs-1:0][WordsPerLine-1:0] table_key_q;

  logic [Entries-1:0] entry_based;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_based
    assign entry_based[entry] = entry_q[entry].based;
  end

  assign chain_free_count = EntryCountWidth'($countones(~entry_valid_q));
  assign chain_pool_free_count = PoolCountWidth'($countones(~pool_valid_q));

  // s1: entries for each member and a pool slot
  logic [Entries-1:0] assigned_s2_q;
  logic [PoolWidth-1:0] pool_slot_s2_q;
  logic [Entries-1:0] entry_free_s1;
  logic [PoolEntries-1:0] pool_free_s1;
  logic [Ports-1:0][EntryWidth-1:0] member_entry_s1;
  logic [Entries-1:0] assigned_s1;
  logic [Ports-1:0] member_placed_s1;
  logic [PoolWidth-1:0] pool_slot_s1;
  logic pool_room_s1;
  chain_key_t lead_key_s1;
  logic single_segment_s1;
  logic entry_room_s1;

  assign entry_free_s1 = ~entry_valid_q & ~assigned_s2_q;

  // a member takes the free entry whose rank among free entries equals its rank among members
  always_comb begin
    logic [EntryCountWidth-1:0] free_rank;
    logic [SegmentCountWidth-1:0] member_rank;
    member_entry_s1 = '0;
    member_placed_s1 = '0;
    assigned_s1 = '0;
    member_rank = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      free_rank = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (pipe_chain_ports_s1[port] && entry_free_s1[entry]
            && (32'(free_rank) == 32'(member_rank))) begin
          member_entry_s1[port] = EntryWidth'(entry);
          member_placed_s1[port] = 1'b1;
          assigned_s1[entry] = 1'b1;
        end
        free_rank = free_rank + EntryCountWidth'(entry_free_s1[entry]);
      end
      member_rank = member_rank + SegmentCountWidth'(pipe_chain_ports_s1[port]);
    end
  end

  assign entry_room_s1 = ((pipe_chain_ports_s1 & ~member_placed_s1) == '0);

  always_comb begin
    pool_free_s1 = ~pool_valid_q;
    pool_free_s1[pool_slot_s2_q] = 1'b0;
    pool_slot_s1 = '0;
    for (int slot = int'(PoolEntries) - 1; slot >= 0; slot--) begin
      if (pool_free_s1[slot]) begin
        pool_slot_s1 = PoolWidth'(slot);
      end
    end
  end

  assign pool_room_s1 = (pool_free_s1 != '0);

  assign lead_key_s1 = '{
          family: combine_chain_lead_family_s1,
          two_lane: combine_chain_lead_two_lane_s1,
          flexible: combine_chain_lead_flexible_s1,
          narrow: combine_chain_lead_narrow_s1
      };
  assign single_segment_s1 = (combine_chain_segment_count_s1 == SegmentCountWidth'(1));

  logic candidate_s2_q;
  logic room_s2_q;
  logic pool_room_s2_q;
  logic [MshrIndexWidth-1:0] mshr_s2_q;
  logic [WordIdxWidth-1:0] word_s2_q;
  chain_key_t lead_key_s2_q;
  logic [Ports-1:0] ports_s2_q;
  logic [Ports-1:0][EntryWidth-1:0] member_entry_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s2_q <= 1'b0;
      chain_decide_fresh_ok_s2 <= 1'b0;
      assigned_s2_q <= '0;
      pool_slot_s2_q <= '0;
    end else begin
      candidate_s2_q <= pipe_chain_candidate_s1;
      chain_decide_fresh_ok_s2 <= pipe_chain_candidate_s1 && single_segment_s1 && entry_room_s1
          && pool_room_s1;
      assigned_s2_q <= pipe_chain_candidate_s1 ? assigned_s1 : '0;
      pool_slot_s2_q <= pool_slot_s1;
    end
  end

  always_ff @(posedge clk) begin
    room_s2_q <= single_segment_s1 && entry_room_s1;
    pool_room_s2_q <= pool_room_s1;
    mshr_s2_q <= mshr_chain_match_index_s1;
    word_s2_q <= pipe_chain_word_s1;
    lead_key_s2_q <= lead_key_s1;
    ports_s2_q <= pipe_chain_ports_s1;
    member_entry_s2_q <= member_entry_s1;
  end

  // s2: the word's map and the key check
  //
  // The table is read here rather than at s1, so that the join check does not wait for the
  // allocation and decision of the op ahead, which are late in s2 behind the tag read. That
  // op has written the table by now, so the read needs no bypass.
  logic table_hit_s2;
  chain_key_t table_key_s2;
  logic [PoolWidth-1:0] table_slot_s2;
  segment_key_t table_segment_key_s2;
  segment_key_t lead_segment_key_s2;
  logic table_word_mode_s2;
  logic lead_word_mode_s2;
  logic key_ok_s2;
  logic rebase_s2;
  chain_key_t new_key_s2;
  logic map_hit_s2;
  chain_key_t key_s2;

  assign table_hit_s2 = table_valid_q[mshr_s2_q][word_s2_q];
  assign table_key_s2 = table_key_q[mshr_s2_q][word_s2_q];
  assign table_slot_s2 = table_slot_q[mshr_s2_q][word_s2_q];

  // 64-bit add and clamp keys, which take no 32-bit constant
  assign table_segment_key_s2 = '{family: table_key_s2.family, two_lane: table_key_s2.two_lane};
  assign lead_segment_key_s2 = '{family: lead_key_s2_q.family, two_lane: lead_key_s2_q.two_lane};
  assign table_word_mode_s2 = segment_word_mode(table_segment_key_s2);
  assign lead_word_mode_s2 = segment_word_mode(lead_segment_key_s2);

  // a word map of loads only is the identity and takes any key
  always_comb begin
    key_ok_s2  = 1'b1;
    rebase_s2  = 1'b0;
    new_key_s2 = table_key_s2;
    if (!table_hit_s2 || (table_key_s2.family == FAM_NONE)) begin
      new_key_s2 = lead_key_s2_q;
    end else if (lead_key_s2_q.flexible) begin
      key_ok_s2 = !(lead_key_s2_q.narrow && table_word_mode_s2);
      new_key_s2.narrow = table_key_s2.narrow || lead_key_s2_q.narrow;
    end else if (table_key_s2.flexible) begin
      key_ok_s2  = !(table_key_s2.narrow && lead_word_mode_s2);
      rebase_s2  = 1'b1;
      new_key_s2 = lead_key_s2_q;
    end else begin
      key_ok_s2 = (lead_key_s2_q.family == table_key_s2.family)
          && (lead_key_s2_q.two_lane == table_key_s2.two_lane);
    end
  end

  assign chain_decide_join_ok_s2 = candidate_s2_q && room_s2_q && key_ok_s2
      && (table_hit_s2 || pool_room_s2_q);

  // entries and the word map taken; a fresh mshr joins with no map yet
  append_t append_s2;

  // with no mshr at s1 the table row read belongs to another line
  assign map_hit_s2 = table_hit_s2 && !decide_chain_alloc_s2;
  assign key_s2 = map_hit_s2 ? new_key_s2 : lead_key_s2_q;

  always_comb begin
    append_s2 = '0;
    append_s2.valid = decide_chain_s2;
    append_s2.fresh = !map_hit_s2;
    append_s2.rebase = map_hit_s2 && rebase_s2;
    append_s2.key = key_s2;
    append_s2.slot = map_hit_s2 ? table_slot_s2 : pool_slot_s2_q;
    append_s2.ports = ports_s2_q;
    append_s2.entry = member_entry_s2_q;
  end

  // s3 to s5
  append_t append_s3_q;
  append_t append_s4_q;
  write_t append_s5_q;
  logic fill_s3_q;
  logic fill_s4_q;
  logic fill_s5_q;
  logic [MshrIndexWidth-1:0] fill_index_s3_q;
  logic [MshrIndexWidth-1:0] fill_index_s4_q;
  logic [MshrIndexWidth-1:0] fill_index_s5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_s3_q <= '0;
      append_s4_q <= '0;
      append_s5_q <= '0;
      fill_s3_q <= 1'b0;
      fill_s4_q <= 1'b0;
      fill_s5_q <= 1'b0;
    end else begin
      append_s3_q <= append_s2;
      append_s4_q <= append_s3_q;
      append_s5_q <= '{
          valid: append_s4_q.valid,
          slot: append_s4_q.slot,
          ports: append_s4_q.ports,
          entry: append_s4_q.entry
      };
      fill_s3_q <= decide_chain_fill_s2;
      fill_s4_q <= fill_s3_q;
      fill_s5_q <= fill_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    fill_index_s3_q <= decide_chain_fill_index_s2;
    fill_index_s4_q <= fill_index_s3_q;
    fill_index_s5_q <= fill_index_s4_q;
  end

  // s4 carry-in, with the map the op ahead of it writes at s5 bypassed in
  map_t carry_s4;
  logic [MapBits-1:0] carry_rebased_s4;

  // a word map of constants takes the family of the first strict group, as a segment does
  ntw_map_rebase #(
      .Width(WordWidth)
  ) u_carry_rebase (
      .map(carry_s4),
      .key('{family: append_s4_q.key.family, two_lane: append_s4_q.key.two_lane}),
      .rebased(carry_rebased_s4)
  );

  always_comb begin
    carry_s4 = '0;
    if (append_s4_q.valid && !append_s4_q.fresh) begin
      if (append_s5_q.valid && (append_s5_q.slot == append_s4_q.slot)) begin
        carry_s4 = map_t'(combine_chain_segment_map_s5);
      end else begin
        carry_s4 = map_t'(pool_map_q[append_s4_q.slot]);
      end
    end
  end

  assign chain_combine_carry_s4 = append_s4_q.rebase ? carry_rebased_s4 : carry_s4;

  // s5 fill pass: every chained word gets its composed map, a constant map clears poison
  logic [WordsPerLine-1:0] fill_words_s5;
  logic [DataWidth-1:0] fill_data_s5;
  logic [WordsPerLine-1:0] fill_poison_s5;
  logic [Entries-1:0] fill_entries_s5;

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_fill_word
    map_t map;
    logic [WordWidth-1:0] result;
    logic constant;

    assign map = map_t'(pool_map_q[table_slot_q[fill_index_s5_q][word]]);
    assign fill_words_s5[word] = fill_s5_q && table_valid_q[fill_index_s5_q][word];

    ntw_map_apply #(
        .Width(WordWidth)
    ) u_apply (
        .map(map),
        .value(data_chain_base_s5[word*WordWidth+:WordWidth]),
        .result(result)
    );

    assign fill_data_s5[word*WordWidth+:WordWidth] = result;
    ntw_map_constant #(
        .Width(WordWidth)
    ) u_constant (
        .map(map),
        .constant(constant)
    );

    assign fill_poison_s5[word] = data_chain_base_poison_s5[word] && !constant;
  end

  // fill pass words to the data unit's s6 write
  //
  // The base word comes from the data unit's s5 forwarding, so applying the map and returning
  // the word to the s5 write would cross the bank twice in one cycle. The words are registered
  // here and merged into the same line write a cycle later, before the array or any forward
  // sees it.
  logic [WordsPerLine-1:0] write_mask_s6_q;
  logic [DataWidth-1:0] write_data_s6_q;
  logic [WordsPerLine-1:0] write_poison_s6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mask_s6_q <= '0;
    end else begin
      write_mask_s6_q <= fill_words_s5;
    end
  end

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_write_word
    always_ff @(posedge clk) begin
      if (fill_words_s5[word]) begin
        write_data_s6_q[word*WordWidth+:WordWidth] <= fill_data_s5[word*WordWidth+:WordWidth];
        write_poison_s6_q[word] <= fill_poison_s5[word];
      end
    end
  end

  assign chain_data_write_mask_s6 = write_mask_s6_q;
  assign chain_data_write_s6 = write_data_s6_q;
  assign chain_data_write_poison_s6 = write_poison_s6_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_fill_entry
    assign fill_entries_s5[entry] = fill_s5_q && entry_valid_q[entry]
        && !entry_based[entry] && (entry_q[entry].mshr == fill_index_s5_q);
  end

  assign chain_ctrl_valid_s5 = (fill_entries_s5 != '0);
  assign chain_ctrl_length_s5 = 6'($countones(fill_entries_s5));

  // drain: one entry per port into its reply register, then to the lane
  drain_t [Ports-1:0] drain_q;
  logic [Ports-1:0] drain_push;
  logic [Ports-1:0] drain_take;
  logic [Ports-1:0][EntryWidth-1:0] drain_entry;
  logic [Entries-1:0] drained;

  always_comb begin
    drain_take = '0;
    drain_entry = '0;
    drained = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int entry = int'(Entries) - 1; entry >= 0; entry--) begin
        if (entry_valid_q[entry] && entry_based[entry]
            && (32'(entry_q[entry].port) == port)) begin
          drain_take[port]  = !drain_q[port].valid || drain_push[port];
          drain_entry[port] = EntryWidth'(entry);
        end
      end
      if (drain_take[port]) begin
        drained[drain_entry[port]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (drain_take[port]) begin
          drain_q[port].valid <= 1'b1;
          drain_q[port].poison <= entry_q[drain_entry[port]].base_poison;
          drain_q[port].tag <= entry_q[drain_entry[port]].tag;
          drain_q[port].size64 <= entry_q[drain_entry[port]].size64;
          drain_q[port].half <= entry_q[drain_entry[port]].half;
          drain_q[port].word <= entry_q[drain_entry[port]].word;
          drain_q[port].prefix <= entry_prefix_q[drain_entry[port]];
          drain_q[port].base <= entry_base_q[drain_entry[port]];
        end else if (drain_push[port]) begin
          drain_q[port].valid <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_reply
    logic [WordWidth-1:0] reply;

    ntw_map_apply #(
        .Width(WordWidth)
    ) u_apply (
        .map(drain_q[port].prefix),
        .value(drain_q[port].base),
        .result(reply)
    );

    assign drain_push[port] = drain_q[port].valid && reply_chain_ready[port];
    assign chain_reply_valid[port] = drain_q[port].valid;

    always_comb begin
      chain_reply_rsp[port] = '0;
      chain_reply_rsp[port].tag = drain_q[port].tag;
      chain_reply_rsp[port].status = drain_q[port].poison ? ST_POISON : ST_OK;
      if (drain_q[port].size64) begin
        chain_reply_rsp[port].data[drain_q[port].word*WordWidth+:WordWidth] = reply;
      end else if (drain_q[port].half) begin
        chain_reply_rsp[port].data[drain_q[port].word*WordWidth+WordWidth/2+:WordWidth/2] =
            reply[WordWidth-1:WordWidth/2];
      end else begin
        chain_reply_rsp[port].data[drain_q[port].word*WordWidth+:WordWidth/2] =
            reply[WordWidth/2-1:0];
      end
    end
  end

  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : g_mapped
    assign chain_mshr_mapped[mshr] = (table_valid_q[mshr] != '0);
  end

  // An mshr stays only while its chain waits for the fill. A based entry carries its own
  // prefix and filled word, so it keeps its reply for as long as the port holds without the
  // mshr, and a reused mshr index never bases it again.
  always_comb begin
    chain_mshr_busy = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (entry_valid_q[entry] && !entry_based[entry]) begin
        chain_mshr_busy[entry_q[entry].mshr] = 1'b1;
      end
    end
  end

  // buffer entries: taken at s2, prefix written at s5, based at the fill, freed by the drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~drained) | (decide_chain_s2 ? assigned_s2_q : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (decide_chain_s2 && ports_s2_q[port]) begin
          entry_q[member_entry_s2_q[port]].based <= 1'b0;
          entry_q[member_entry_s2_q[port]].base_poison <= 1'b0;
          entry_q[member_entry_s2_q[port]].mshr <= decide_chain_mshr_s2;
          entry_q[member_entry_s2_q[port]].port <= PortWidth'(port);
          entry_q[member_entry_s2_q[port]].tag <= decide_chain_members_s2[port].tag;
          entry_q[member_entry_s2_q[port]].size64 <= decide_chain_members_s2[port].size64;
          entry_q[member_entry_s2_q[port]].half <= decide_chain_members_s2[port].half;
          entry_q[member_entry_s2_q[port]].word <= word_s2_q;
        end
      end
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (fill_entries_s5[entry]) begin
          entry_q[entry].based <= 1'b1;
          entry_q[entry].base_poison <= data_chain_base_poison_s5[entry_q[entry].word];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (append_s5_q.valid && append_s5_q.ports[port]) begin
        entry_prefix_q[append_s5_q.entry[port]] <= combine_chain_prefix_map_s5[port];
      end
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (fill_entries_s5[entry]) begin
        entry_base_q[entry] <= data_chain_base_s5[entry_q[entry].word*WordWidth+:WordWidth];
      end
    end
  end

  // word maps: slot taken at s2, map written at s5, freed by the fill pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_valid_q <= '0;
      table_valid_q <= '0;
      table_slot_q <= '0;
      table_key_q <= '0;
    end else begin
      if (fill_s5_q) begin
        table_valid_q[fill_index_s5_q] <= '0;
        for (int unsigned word = 0; word < WordsPerLine; word++) begin
          if (table_valid_q[fill_index_s5_q][word]) begin
            pool_valid_q[table_slot_q[fill_index_s5_q][word]] <= 1'b0;
          end
        end
      end
      if (decide_chain_alloc_s2) begin
        table_valid_q[decide_chain_alloc_index_s2] <= '0;
      end
      if (decide_chain_s2) begin
        table_valid_q[decide_chain_mshr_s2][word_s2_q] <= 1'b1;
        table_key_q[decide_chain_mshr_s2][word_s2_q] <= key_s2;
        table_slot_q[decide_chain_mshr_s2][word_s2_q] <= append_s2.slot;
        if (append_s2.fresh) begin
          pool_valid_q[pool_slot_s2_q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (append_s5_q.valid) begin
      pool_map_q[append_s5_q.slot] <= combine_chain_segment_map_s5;
    end
  end

endmodule
