module ntw_tag_pipe
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned TagWidth = line_tag_width(Cfg),
    localparam int unsigned TagCheckWidth = secded_hamming_bits(TagWidth + StateWidth) + 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic sweep_done,

    // set and way fields are sized for the largest build, so smaller builds leave upper bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    // s1 lookup
    input logic s1_valid,
    input logic [SetIdxWidth-1:0] s1_set,
    input logic [TagWidth-1:0] s1_tag,

    // s2 result
    output logic s2_valid,
    output line_state_e [Cfg.num_ways-1:0] s2_way_state,
    output logic [Cfg.num_ways-1:0][TagWidth-1:0] s2_way_tag,
    output logic [Cfg.num_ways-1:0] s2_way_ce,
    output logic [Cfg.num_ways-1:0] s2_way_ue,
    output logic [Cfg.num_ways-1:0][TagCheckWidth-1:0] s2_way_syndrome,
    output logic s2_hit,
    output logic [WayIdxWidth-1:0] s2_hit_way,
    output line_state_e s2_hit_state,

    // s2 error report, at most one way per lookup
    output logic s2_error_valid,
    output logic s2_error_uncorrectable,
    output logic [WayIdxWidth-1:0] s2_error_way,
    output logic [TagCheckWidth-1:0] s2_error_syndrome,

    // flip page, kept out of victim choice
    input logic flip_protect,
    input logic [PageAddrWidth-1:0] flip_page,
    output logic [Cfg.num_ways-1:0] s2_protect_ways,

    // s2 victim
    input logic [Cfg.num_ways-1:0] s2_pending_ways,
    output logic s2_victim_valid,
    output logic [WayIdxWidth-1:0] s2_victim_way,
    output logic [TagWidth-1:0] s2_victim_tag,
    output line_state_e s2_victim_state,

    // s2 replacement update, for the set in s2
    input logic s2_touch_valid,
    input logic [WayIdxWidth-1:0] s2_touch_way,

    // state write
    input logic wr_valid,
    input logic [SetIdxWidth-1:0] wr_set,
    input logic [WayIdxWidth-1:0] wr_way,
    input logic [TagWidth-1:0] wr_tag,
    input line_state_e wr_state
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Sets = Cfg.num_sets;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned EntryWidth = TagWidth + StateWidth;
  localparam int unsigned CodeWidth = EntryWidth + TagCheckWidth;
  localparam int unsigned RowWidth = Ways * CodeWidth;
  localparam int unsigned PlruWidth = (Ways > 1) ? Ways - 1 : 1;
  localparam int unsigned TreeNodes = 2 * Ways - 1;

  typedef struct packed {
    line_state_e state;
    logic [TagWidth-1:0] tag;
  } tag_entry_t;

  typedef struct packed {
    logic [TagCheckWidth-1:0] check;
    tag_entry_t entry;
  } tag_code_t;

  typedef logic [PlruWidth-1:0] plru_row_t;

  localparam int unsigned DistanceWidth = TagWidth + TagCheckWidth;
  localparam int unsigned DistanceLevels = $clog2(DistanceWidth);
  localparam int unsigned DistanceSpan = 1 << DistanceLevels;

  // at most one bit set, as a balanced tree of (none, at most one) pairs
  function automatic logic at_most_one(input logic [DistanceWidth-1:0] bits);
    logic [DistanceSpan-1:0] none;
    logic [DistanceSpan-1:0] single;
    none   = '1;
    single = '1;
    for (int unsigned bit_idx = 0; bit_idx < DistanceWidth; bit_idx++) begin
      none[bit_idx] = !bits[bit_idx];
    end
    for (int unsigned level = 0; level < DistanceLevels; level++) begin
      for (int unsigned node = 0; node < (DistanceSpan >> (level + 1)); node++) begin
        single[node] = (single[2*node] && none[2*node+1]) || (none[2*node] && single[2*node+1]);
        none[node]   = none[2*node] && none[2*node+1];
      end
    end
    return single[0];
  endfunction

  // corrected state of a stored word within distance one of the code word of tag (check bits
  // given, the stored state's share removed), or of a word that differs from it only by one state
  // bit; LS_I when neither holds
  function automatic logic [StateWidth-1:0] near_state(
      input tag_code_t stored, input logic [TagCheckWidth-1:0] stored_state_check,
      input logic [TagWidth-1:0] tag, input logic [TagCheckWidth-1:0] check,
      input logic [StateWidth-1:0][TagCheckWidth-1:0] bit_check);
    logic [TagWidth-1:0] tag_difference;
    logic [TagCheckWidth-1:0] check_difference;
    logic [StateWidth-1:0] state_flip;
    logic near;
    tag_difference = stored.entry.tag ^ tag;
    check_difference = stored.check ^ check ^ stored_state_check;
    for (int unsigned state_bit = 0; state_bit < StateWidth; state_bit++) begin
      state_flip[state_bit] = (tag_difference == '0) && (check_difference == bit_check[state_bit]);
    end
    near = at_most_one({tag_difference, check_difference}) || (state_flip != '0);
    return near ? (stored.entry.state ^ state_flip) : StateWidth'(LS_I);
  endfunction

  // one-hot heap walk: each node on the way's path points at the other half
  function automatic plru_row_t plru_touch(input plru_row_t row, input logic [WayWidth-1:0] way);
    plru_row_t   updated;
    int unsigned node;
    updated = row;
    node = 0;
    for (int unsigned level = 0; level < WayWidth; level++) begin
      updated[node] = !way[WayWidth-1-level];
      node = 2 * node + 1 + int'(way[WayWidth-1-level]);
    end
    return updated;
  endfunction

  // set and way fields that the configuration uses
  logic [SetWidth-1:0] s1_set_index;
  logic [SetWidth-1:0] wr_set_index;
  logic [WayWidth-1:0] wr_way_index;
  logic [WayWidth-1:0] touch_way_index;

  assign s1_set_index = s1_set[SetWidth-1:0];
  assign wr_set_index = wr_set[SetWidth-1:0];
  assign wr_way_index = wr_way[WayWidth-1:0];
  assign touch_way_index = s2_touch_way[WayWidth-1:0];

  // reset sweep
  logic sweep_active_q;
  logic sweep_done_q;
  logic [SetWidth-1:0] sweep_set_q;
  logic sweep_last;

  assign sweep_last = (sweep_set_q == SetWidth'(Sets - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_done_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (sweep_active_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_last) begin
        sweep_active_q <= 1'b0;
        sweep_done_q   <= 1'b1;
      end
    end
  end

  assign sweep_done = sweep_done_q;

  // write stage: the encoders sit behind a flop, off the bank's s2 path
  logic write_valid_q;
  logic [SetWidth-1:0] write_set_q;
  logic [WayWidth-1:0] write_way_q;
  tag_entry_t write_entry_q;
  tag_entry_t write_entry;
  logic [TagCheckWidth-1:0] write_check;
  tag_code_t write_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      write_set_q   <= wr_set_index;
      write_way_q   <= wr_way_index;
      write_entry_q <= '{state: wr_state, tag: wr_tag};
    end
  end

  // the sweep writes the all-zero code word, which is a valid invalid entry
  assign write_entry = sweep_active_q ? '{state: LS_I, tag: '0} : write_entry_q;

  ntw_secded_enc #(
      .Width(EntryWidth)
  ) u_write_enc (
      .data (write_entry),
      .check(write_check)
  );

  assign write_code = '{check: write_check, entry: write_entry};

  // scrub of the way reported at s2, written with the lookup's own state write
  logic scrub_fire_s2;
  tag_entry_t scrub_entry_s2;
  logic scrub_valid_q;
  logic [SetWidth-1:0] scrub_set_q;
  logic [WayWidth-1:0] scrub_way_q;
  tag_entry_t scrub_entry_q;
  logic [TagCheckWidth-1:0] scrub_check;
  tag_code_t scrub_code;

  ntw_secded_enc #(
      .Width(EntryWidth)
  ) u_scrub_enc (
      .data (scrub_entry_q),
      .check(scrub_check)
  );

  assign scrub_code = '{check: scrub_check, entry: scrub_entry_q};

  // tag ram inputs; the state write and the scrub share the set, and the state write wins a way
  logic ram_write_enable;
  logic [SetWidth-1:0] ram_write_addr;
  logic [Ways-1:0] ram_write_mask;
  logic [RowWidth-1:0] ram_write_row;

  assign ram_write_enable = sweep_active_q || write_valid_q || scrub_valid_q;

  always_comb begin
    ram_write_addr = scrub_set_q;
    if (sweep_active_q) begin
      ram_write_addr = sweep_set_q;
    end else if (write_valid_q) begin
      ram_write_addr = write_set_q;
    end
  end

  always_comb begin
    ram_write_mask = '0;
    for (int unsigned way_idx = 0; way_idx < Ways; way_idx++) begin
      ram_write_row[way_idx*CodeWidth+:CodeWidth] = scrub_code;
      if (sweep_active_q || (write_valid_q && (write_way_q == WayWidth'(way_idx)))) begin
        ram_write_row[way_idx*CodeWidth+:CodeWidth] = write_code;
      end
    end
    if (scrub_valid_q) begin
      ram_write_mask[scrub_way_q] = 1'b1;
    end
    if (write_valid_q) begin
      ram_write_mask[write_way_q] = 1'b1;
    end
    if (sweep_active_q) begin
      ram_write_mask = '1;
    end
  end

  // macro input stage
  //
  // The select above is registered once more in the tag ram's write input registers, so the
  // address, mask and data pins of the tag macros are driven by flops, a copy for each macro
  // column. A write reaches the macros a cycle later than the write stage, and the s1 bypass
  // covers this stage with the copies below.
  logic [SetWidth-1:0] macro_addr_q;
  logic macro_write_valid_q;
  logic macro_sweep_q;
  logic [WayWidth-1:0] macro_write_way_q;
  tag_entry_t macro_write_entry_q;
  logic macro_scrub_valid_q;
  logic [WayWidth-1:0] macro_scrub_way_q;
  tag_entry_t macro_scrub_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      macro_write_valid_q <= 1'b0;
      macro_sweep_q <= 1'b0;
      macro_scrub_valid_q <= 1'b0;
    end else begin
      macro_write_valid_q <= write_valid_q || sweep_active_q;
      macro_sweep_q <= sweep_active_q;
      macro_scrub_valid_q <= scrub_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write_enable) begin
      macro_addr_q <= ram_write_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_q || sweep_active_q) begin
      macro_write_way_q   <= write_way_q;
      macro_write_entry_q <= write_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_valid_q) begin
      macro_scrub_way_q   <= scrub_way_q;
      macro_scrub_entry_q <= scrub_entry_q;
    end
  end

  logic [RowWidth-1:0] ram_read_data;

  ntw_ram_1r1w #(
      .Width         (RowWidth),
      .Depth         (Sets),
      .Granule       (CodeWidth),
      .WriteInputRegs(1'b1)
  ) u_tag_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(s1_valid),
      .read_addr(s1_set_index),
      .read_data(ram_read_data),
      .write_enable(ram_write_enable),
      .write_addr(ram_write_addr),
      .write_mask(ram_write_mask),
      .write_data(ram_write_row)
  );

  // s1 bypass of writes the ram read misses, newest first: the incoming write, the write stage's
  // write and scrub, and the macro input stage's write and scrub
  localparam int unsigned BypassSources = 5;

  logic [BypassSources-1:0] bypass_valid;
  logic [BypassSources-1:0][SetWidth-1:0] bypass_set;
  logic [BypassSources-1:0][Ways-1:0] bypass_ways;
  tag_entry_t [BypassSources-1:0] bypass_entry;
  logic [BypassSources-1:0][Ways-1:0] s1_bypass;
  logic [BypassSources-1:0] s1_bypass_hit;
  logic [Ways-1:0] s1_bypass_taken;

  always_comb begin
    bypass_valid = {macro_scrub_valid_q, macro_write_valid_q, scrub_valid_q, write_valid_q,
                    wr_valid};
    bypass_set = {macro_addr_q, macro_addr_q, scrub_set_q, write_set_q, wr_set_index};
    bypass_entry = {macro_scrub_entry_q, macro_write_entry_q, scrub_entry_q, write_entry_q,
                    tag_entry_t'{state: wr_state, tag: wr_tag}};
    bypass_ways = '0;
    bypass_ways[0][wr_way_index] = 1'b1;
    bypass_ways[1][write_way_q] = 1'b1;
    bypass_ways[2][scrub_way_q] = 1'b1;
    bypass_ways[3][macro_write_way_q] = 1'b1;
    bypass_ways[4][macro_scrub_way_q] = 1'b1;
    if (macro_sweep_q) begin
      bypass_ways[3] = '1;
    end
  end

  always_comb begin
    s1_bypass_taken = '0;
    for (int unsigned source = 0; source < BypassSources; source++) begin
      s1_bypass[source] = '0;
      if (bypass_valid[source] && (bypass_set[source] == s1_set_index)) begin
        s1_bypass[source] = bypass_ways[source] & ~s1_bypass_taken;
      end
      s1_bypass_taken |= s1_bypass[source];
      s1_bypass_hit[source] = (bypass_entry[source].tag == s1_tag)
          && (bypass_entry[source].state != LS_I);
    end
  end

  // lookup code word with a zero state, so that s2 compares whole code words
  logic [TagCheckWidth-1:0] s1_lookup_check;

  ntw_secded_enc #(
      .Width(EntryWidth)
  ) u_lookup_enc (
      .data(tag_entry_t'{state: LS_I, tag: s1_tag}),
      .check(s1_lookup_check)
  );

  // flip page, registered with its code word
  //
  // The page and its protection are taken one cycle late, so a flip protects no way in its first
  // cycle and keeps its ways out of victim choice for one cycle after it ends. The tracker holds
  // the page from one cycle before protection until after it ends, so the registered page is the
  // live one whenever it is used.
  //
  // Below six bank and set bits together the low tag bits are line bits within the page, so a
  // page has several tags in a set. Those builds compare the decoded tag with the in-page bits
  // left out, instead of the code words.
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned SetBits = line_set_bits(Cfg);
  localparam int unsigned PageLineBits = PageOffsetWidth - LineOffsetWidth;
  localparam int unsigned PageSetLow = PageLineBits - BankBits;
  localparam int unsigned PageSetBits = (SetBits > PageSetLow) ? SetBits - PageSetLow : 0;
  localparam int unsigned PageTagShift = (SetBits + BankBits > PageLineBits)
      ? SetBits + BankBits - PageLineBits : 0;
  localparam int unsigned TagPageLow = (SetBits + BankBits < PageLineBits)
      ? PageLineBits - SetBits - BankBits : 0;
  localparam int unsigned FlipSetWidth = (PageSetBits > 0) ? PageSetBits : 1;

  function automatic logic flip_tag_match(input logic [TagWidth-1:0] tag,
                                          input logic [TagWidth-1:0] page_tag);
    return ((tag ^ page_tag) >> TagPageLow) == '0;
  endfunction

  logic flip_protect_q;
  logic [FlipSetWidth-1:0] flip_set_q;
  logic [TagWidth-1:0] flip_tag_q;
  logic [TagCheckWidth-1:0] flip_check_q;
  logic [TagWidth-1:0] flip_tag;
  logic [TagCheckWidth-1:0] flip_check;

  assign flip_tag = TagWidth'(flip_page >> PageTagShift) << TagPageLow;

  ntw_secded_enc #(
      .Width(EntryWidth)
  ) u_flip_enc (
      .data(tag_entry_t'{state: LS_I, tag: flip_tag}),
      .check(flip_check)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_protect_q <= 1'b0;
    end else begin
      flip_protect_q <= flip_protect;
    end
  end

  always_ff @(posedge clk) begin
    if (flip_protect) begin
      flip_set_q   <= flip_page[FlipSetWidth-1:0];
      flip_tag_q   <= flip_tag;
      flip_check_q <= flip_check;
    end
  end

  // replacement bits
  plru_row_t plru_q[Sets];
  logic touch_valid_q;
  logic [SetWidth-1:0] touch_set_q;
  logic [WayWidth-1:0] touch_way_q;
  plru_row_t touch_row_next;
  plru_row_t s1_plru_row;

  assign touch_row_next = plru_touch(plru_q[touch_set_q], touch_way_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned set_idx = 0; set_idx < Sets; set_idx++) begin
        plru_q[set_idx] <= '0;
      end
    end else if (touch_valid_q) begin
      plru_q[touch_set_q] <= touch_row_next;
    end
  end

  assign s1_plru_row = (touch_valid_q && (touch_set_q == s1_set_index)) ? touch_row_next
                                                                       : plru_q[s1_set_index];

  // s1 to s2
  logic s2_valid_q;
  logic [SetWidth-1:0] s2_set_q;
  logic [TagWidth-1:0] s2_tag_q;
  logic [BypassSources-1:0][Ways-1:0] s2_bypass_q;
  tag_entry_t [BypassSources-1:0] s2_bypass_entry_q;
  logic [BypassSources-1:0] s2_bypass_hit_q;
  logic [TagCheckWidth-1:0] s2_lookup_check_q;
  plru_row_t s2_plru_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_set_q <= s1_set_index;
      s2_tag_q <= s1_tag;
      s2_bypass_q <= s1_bypass;
      s2_bypass_entry_q <= bypass_entry;
      s2_bypass_hit_q <= s1_bypass_hit;
      s2_lookup_check_q <= s1_lookup_check;
      s2_plru_row_q <= s1_plru_row;
    end
  end

  // s2 decode and compare
  //
  // A way hits when its stored code word lies within distance one of the lookup's code word
  // (tag and check bits, with the stored state's share of the check bits removed), or differs
  // from it only by one state bit. This is the compare against the corrected entry, made without
  // the decoder in front of it, so the decoder runs beside the compare as before. A word within
  // distance one of a code word never decodes as uncorrectable, so the decoder's flag is left
  // out of the match.
  tag_code_t [Ways-1:0] s2_code;
  tag_entry_t [Ways-1:0] s2_corrected;
  tag_entry_t [Ways-1:0] s2_entry;
  logic [Ways-1:0][TagCheckWidth-1:0] s2_syndrome;
  logic [Ways-1:0] s2_ce;
  logic [Ways-1:0] s2_ue;
  logic [Ways-1:0] s2_bypass;
  logic [Ways-1:0] s2_way_hit;
  logic [Ways-1:0] s2_invalid;
  logic [Ways-1:0][StateWidth-1:0] s2_hit_state_bits;
  logic [Ways-1:0] s2_way_protect;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ways-1:0] s2_code_match;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_protect_set;

  if (PageSetBits > 0) begin : g_protect_set
    assign s2_protect_set = flip_protect_q
        && ((SetIdxWidth'(s2_set_q) >> PageSetLow) == SetIdxWidth'(flip_set_q));
  end else begin : g_protect_any_set
    assign s2_protect_set = flip_protect_q;
  end

  assign s2_code   = ram_read_data;

  always_comb begin
    s2_bypass = '0;
    for (int unsigned source = 0; source < BypassSources; source++) begin
      s2_bypass |= s2_bypass_q[source];
    end
  end

  // check bits of each single state bit; the code is linear, so a flipped state bit shows as
  // exactly these bits in a way's check difference
  logic [StateWidth-1:0][TagCheckWidth-1:0] state_bit_check;

  for (genvar state_bit = 0; state_bit < StateWidth; state_bit++) begin : g_state_bit_check
    ntw_secded_enc #(
        .Width(EntryWidth)
    ) u_state_bit_enc (
        .data(tag_entry_t'{state: line_state_e'(1 << state_bit), tag: '0}),
        .check(state_bit_check[state_bit])
    );
  end

  for (genvar way_idx = 0; way_idx < Ways; way_idx++) begin : g_way
    logic [StateWidth-1:0] fixed_state;
    logic code_match;
    logic flip_code_match;

    ntw_secded_dec #(
        .Width(EntryWidth)
    ) u_dec (
        .data(s2_code[way_idx].entry),
        .check(s2_code[way_idx].check),
        .data_corrected(s2_corrected[way_idx]),
        .syndrome(s2_syndrome[way_idx]),
        .error_correctable(s2_ce[way_idx]),
        .error_uncorrectable(s2_ue[way_idx])
    );

    logic [TagCheckWidth-1:0] state_check;

    // the stored state's share of the check bits
    ntw_secded_enc #(
        .Width(EntryWidth)
    ) u_state_enc (
        .data(tag_entry_t'{state: s2_code[way_idx].entry.state, tag: '0}),
        .check(state_check)
    );

    // the lookup's compare, and the same compare against the flip page's code word
    assign fixed_state = near_state(s2_code[way_idx], state_check, s2_tag_q, s2_lookup_check_q,
                                    state_bit_check);
    assign code_match = (fixed_state != LS_I);
    if (TagPageLow == 0) begin : g_flip_code
      assign flip_code_match = (near_state(
          s2_code[way_idx], state_check, flip_tag_q, flip_check_q, state_bit_check
      ) != LS_I);
    end else begin : g_flip_decoded
      assign flip_code_match = !s2_ue[way_idx] && (s2_corrected[way_idx].state != LS_I)
          && flip_tag_match(s2_corrected[way_idx].tag, flip_tag_q);
    end
    assign s2_code_match[way_idx] = code_match || flip_code_match;

    // at most one source holds a way, so the bypass is an and-or select
    logic bypass_hit;
    tag_entry_t bypass_entry_s2;

    always_comb begin
      bypass_hit = 1'b0;
      bypass_entry_s2 = '0;
      for (int unsigned source = 0; source < BypassSources; source++) begin
        if (s2_bypass_q[source][way_idx]) begin
          bypass_hit |= s2_bypass_hit_q[source];
          bypass_entry_s2 |= s2_bypass_entry_q[source];
        end
      end
    end

    always_comb begin
      s2_way_protect[way_idx] = s2_protect_set && flip_code_match;
      if (s2_bypass[way_idx]) begin
        s2_way_protect[way_idx] = s2_protect_set && (bypass_entry_s2.state != LS_I)
            && flip_tag_match(bypass_entry_s2.tag, flip_tag_q);
      end
    end

    always_comb begin
      if (s2_bypass[way_idx]) begin
        s2_way_hit[way_idx] = bypass_hit;
        s2_entry[way_idx] = bypass_entry_s2;
        s2_hit_state_bits[way_idx] = bypass_entry_s2.state;
      end else begin
        s2_way_hit[way_idx] = code_match;
        s2_entry[way_idx] = s2_corrected[way_idx];
        s2_hit_state_bits[way_idx] = fixed_state;
        if (s2_ue[way_idx]) begin
          s2_entry[way_idx].state = LS_I;
        end
      end
    end

    assign s2_way_state[way_idx] = s2_entry[way_idx].state;
    assign s2_way_tag[way_idx] = s2_entry[way_idx].tag;
    assign s2_way_ce[way_idx] = s2_valid_q && !s2_bypass[way_idx] && s2_ce[way_idx];
    assign s2_way_ue[way_idx] = s2_valid_q && !s2_bypass[way_idx] && s2_ue[way_idx];
    assign s2_way_syndrome[way_idx] = s2_bypass[way_idx] ? '0 : s2_syndrome[way_idx];
    assign s2_invalid[way_idx] = (s2_entry[way_idx].state == LS_I);
  end

  // hit
  logic [  WayWidth-1:0] hit_way_index;
  logic [StateWidth-1:0] hit_state_bits;

  always_comb begin
    hit_way_index  = '0;
    hit_state_bits = '0;
    for (int unsigned way_idx = 0; way_idx < Ways; way_idx++) begin
      if (s2_way_hit[way_idx]) begin
        hit_way_index |= WayWidth'(way_idx);
        hit_state_bits |= s2_hit_state_bits[way_idx];
      end
    end
  end

  assign s2_valid = s2_valid_q;
  assign s2_hit = s2_valid_q && (s2_way_hit != '0);
  assign s2_hit_way = WayIdxWidth'(hit_way_index);
  assign s2_hit_state = line_state_e'(hit_state_bits);

  // error report: the lowest flagged way, unless the scrub in the write stage already fixes it.
  // The lookup behind a scrubbed one read the ram before the scrub, so it sees the error again.
  logic [Ways-1:0] error_ways;
  logic [WayWidth-1:0] error_way_index;

  always_comb begin
    error_ways = s2_way_ce | s2_way_ue;
    if (scrub_valid_q && (scrub_set_q == s2_set_q)) begin
      error_ways[scrub_way_q] = 1'b0;
    end
    error_way_index = '0;
    for (int way_idx = int'(Ways) - 1; way_idx >= 0; way_idx--) begin
      if (error_ways[way_idx]) begin
        error_way_index = WayWidth'(way_idx);
      end
    end
  end

  assign s2_error_valid = (error_ways != '0);
  assign s2_error_uncorrectable = s2_ue[error_way_index];
  assign s2_error_way = WayIdxWidth'(error_way_index);
  assign s2_error_syndrome = s2_syndrome[error_way_index];

  // an uncorrectable way is rewritten invalid
  assign scrub_fire_s2 = s2_error_valid;
  assign scrub_entry_s2 = s2_ue[error_way_index] ? '{state: LS_I, tag: '0}
                                                 : s2_corrected[error_way_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_q <= 1'b0;
    end else begin
      scrub_valid_q <= scrub_fire_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_fire_s2) begin
      scrub_set_q   <= s2_set_q;
      scrub_way_q   <= s2_error_way[WayWidth-1:0];
      scrub_entry_q <= scrub_entry_s2;
    end
  end

  // victim: an invalid way first, else the tree walk, never a pending way
  logic [Ways-1:0] eligible;
  logic [Ways-1:0] invalid_eligible;
  logic [TreeNodes-1:0] subtree_eligible;
  logic [WayWidth-1:0] first_invalid_way;
  logic [WayWidth-1:0] plru_way;
  logic [WayWidth-1:0] victim_way_index;

  assign s2_protect_ways = s2_way_protect;
  assign eligible = ~(s2_pending_ways | s2_way_protect);
  assign invalid_eligible = s2_invalid & eligible;

  always_comb begin
    subtree_eligible = '0;
    for (int unsigned way_idx = 0; way_idx < Ways; way_idx++) begin
      subtree_eligible[Ways-1+way_idx] = eligible[way_idx];
    end
    for (int node = int'(Ways) - 2; node >= 0; node--) begin
      subtree_eligible[node] = subtree_eligible[2*node+1] || subtree_eligible[2*node+2];
    end
  end

  always_comb begin
    int unsigned node;
    logic go_right;
    node = 0;
    for (int unsigned level = 0; level < WayWidth; level++) begin
      go_right = subtree_eligible[2*node+2] && (s2_plru_row_q[node] || !subtree_eligible[2*node+1]);
      node = 2 * node + 1 + int'(go_right);
    end
    plru_way = WayWidth'(node - (Ways - 1));
  end

  always_comb begin
    first_invalid_way = '0;
    for (int way_idx = int'(Ways) - 1; way_idx >= 0; way_idx--) begin
      if (invalid_eligible[way_idx]) begin
        first_invalid_way = WayWidth'(way_idx);
      end
    end
  end

  assign victim_way_index = (invalid_eligible != '0) ? first_invalid_way : plru_way;
  assign s2_victim_valid = s2_valid_q && (eligible != '0);
  assign s2_victim_way = WayIdxWidth'(victim_way_index);
  assign s2_victim_tag = s2_entry[victim_way_index].tag;
  assign s2_victim_state = s2_entry[victim_way_index].state;

  // touch stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_valid_q <= 1'b0;
    end else begin
      touch_valid_q <= s2_touch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_touch_valid) begin
      touch_set_q <= s2_set_q;
      touch_way_q <= touch_way_index;
    end
  end

endmodule
