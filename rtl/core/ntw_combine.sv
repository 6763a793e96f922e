module ntw_combine
  import ntw_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned Inputs = 8,
    localparam int unsigned MapBits = 2 * Width + 6,
    localparam int unsigned SegmentWidth = (Inputs > 1) ? $clog2(Inputs) : 1,
    localparam int unsigned CountWidth = $clog2(Inputs + 1)
) (
    input logic clk,
    input logic rst_n,

    // s1 group, members in port order
    input logic s1_group_valid,
    input logic [Inputs-1:0] s1_member_valid,
    input opcode_e [Inputs-1:0] s1_op,
    input logic [Inputs-1:0] s1_size64,
    input logic [Inputs-1:0] s1_half,
    input logic [Inputs-1:0][Width-1:0] s1_operand,

    // s1 segment summary for chain and slot decisions
    output logic [CountWidth-1:0] s1_segment_count,
    output family_e s1_lead_family,
    output logic s1_lead_two_lane,
    output logic s1_lead_flexible,
    output logic s1_lead_narrow,

    // s4 carry-in: identity on a hit, the word map on a chained miss
    input logic [MapBits-1:0] s4_carry_in_map,

    // s5 per member and per segment
    output logic s5_valid,
    output logic [Inputs-1:0] s5_member_valid,
    output logic [Inputs-1:0][MapBits-1:0] s5_prefix_map,
    output logic [Inputs-1:0][SegmentWidth-1:0] s5_member_segment,
    output logic [Inputs-1:0] s5_segment_valid,
    output logic [Inputs-1:0][MapBits-1:0] s5_segment_map,
    output family_e [Inputs-1:0] s5_segment_family,
    output logic [Inputs-1:0] s5_segment_two_lane,
    output logic [Inputs-1:0] s5_segment_flexible,
    output logic [CountWidth-1:0] s5_segment_count
);

  localparam int unsigned Levels = 3;

  typedef struct packed {
    family_e family;
    logic two_lane;
    logic konst_hi;
    logic konst_lo;
    logic [Width-1:0] a;
    logic [Width-1:0] b;
  } word_map_t;

  typedef struct packed {
    logic strict;
    segment_key_t key;
    logic boundary;
  } forward_t;

  typedef struct packed {
    logic valid;
    logic boundary;
    logic last;
    logic [SegmentWidth-1:0] segment;
  } member_info_t;

  typedef struct packed {
    segment_key_t key;
    logic flexible;
  } segment_info_t;

  typedef struct packed {
    member_info_t [Inputs-1:0] member;
    segment_info_t [Inputs-1:0] segment;
    logic [CountWidth-1:0] count;
  } group_info_t;

  localparam word_map_t IdentityMap = '0;

  // three levels reach eight members; lanes need an even word
  if ((Inputs > (1 << Levels)) || (Inputs < 1) || (Width < 4) || ((Width % 2) != 0)) begin : g_bad_size
    $error("ntw_combine supports 1 to 8 inputs and an even width of at least 4");
  end

  // loads and constants compose as boolean maps
  function automatic word_map_t compose_constants(input word_map_t first_map,
                                                  input word_map_t second_map);
    word_map_t composed;
    composed = second_map;
    if (second_map.family == FAM_NONE) begin
      composed = first_map;
    end else if (first_map.family != FAM_NONE) begin
      composed.a = first_map.a & second_map.a;
      composed.b = (first_map.b & second_map.a) ^ second_map.b;
    end
    return composed;
  endfunction

  // s1 member maps
  logic [Inputs-1:0] member_valid_s1;
  logic [Inputs-1:0][MapBits-1:0] native_map_s1;
  family_e [Inputs-1:0] native_family_s1;
  logic [Inputs-1:0] native_two_lane_s1;
  logic [Inputs-1:0] flexible_s1;
  logic [Inputs-1:0] narrow_s1;

  assign member_valid_s1 = s1_member_valid & {Inputs{s1_group_valid}};

  for (genvar i = 0; i < Inputs; i++) begin : g_member
    ntw_map_from_op #(
        .Width(Width)
    ) u_from_op (
        .op(s1_op[i]),
        .size64(s1_size64[i]),
        .half(s1_half[i]),
        .operand(s1_operand[i]),
        .map(native_map_s1[i]),
        .key_family(native_family_s1[i]),
        .key_two_lane(native_two_lane_s1[i]),
        .flexible(flexible_s1[i]),
        .narrow_constant(narrow_s1[i])
    );
  end

  // s1 member roles; an invalid member acts as a load
  logic [Inputs-1:0] strict_s1;
  logic [Inputs-1:0] narrow_valid_s1;
  logic [Inputs-1:0] constant_valid_s1;
  segment_key_t [Inputs-1:0] strict_key_s1;
  word_map_t [Inputs-1:0] member_map_s1;

  for (genvar i = 0; i < Inputs; i++) begin : g_role
    assign strict_s1[i] = member_valid_s1[i] && !flexible_s1[i];
    assign narrow_valid_s1[i] = member_valid_s1[i] && narrow_s1[i];
    assign constant_valid_s1[i] = member_valid_s1[i] && flexible_s1[i]
        && (native_family_s1[i] == FAM_BOOL);
    assign strict_key_s1[i] = strict_s1[i] ?
        '{family: native_family_s1[i], two_lane: native_two_lane_s1[i]} :
        '{family: FAM_NONE, two_lane: 1'b0};
    assign member_map_s1[i] = member_valid_s1[i] ? word_map_t'(native_map_s1[i]) : IdentityMap;
  end

  // s1 segment boundaries and the nearest strict member through each member
  logic [Inputs-1:0] boundary_s1;
  segment_scan_t [Inputs-1:0] through_s1;
  logic [CountWidth-1:0] segment_count_s1;

  ntw_map_segments #(
      .Inputs(Inputs)
  ) u_segments (
      .member_valid(member_valid_s1),
      .member_op(s1_op),
      .member_size64(s1_size64),
      .member_boundary(boundary_s1),
      .member_through(through_s1),
      .segment_count(segment_count_s1)
  );

  // s1 segment key of each member for rebasing
  //
  // a member outside the segment of the strict member before it is in a segment with no
  // strict member yet, which the next strict member joins unless it starts a segment.
  segment_key_t [Inputs-1:0] rebase_key_s1;

  always_comb begin
    forward_t [Inputs-1:0] suffix;
    forward_t [Inputs-1:0] next;
    forward_t after;
    for (int unsigned i = 0; i < Inputs; i++) begin
      suffix[i] = '{strict: strict_s1[i], key: strict_key_s1[i], boundary: boundary_s1[i]};
    end
    for (int unsigned span = 1; span < Inputs; span = span * 2) begin
      next = suffix;
      for (int unsigned i = 0; i + span < Inputs; i++) begin
        next[i] = suffix[i].strict ? suffix[i] : suffix[i+span];
      end
      suffix = next;
    end
    for (int unsigned i = 0; i < Inputs; i++) begin
      after = (i + 1 < Inputs) ? suffix[(i+1)%Inputs] : '0;
      if (through_s1[i].strict && !(segment_word_mode(through_s1[i].key) && through_s1[i].narrow)) begin
        rebase_key_s1[i] = through_s1[i].key;
      end else if (after.strict && !after.boundary) begin
        rebase_key_s1[i] = after.key;
      end else begin
        rebase_key_s1[i] = '{family: FAM_NONE, two_lane: 1'b0};
      end
    end
  end

  // s1 segment numbers by a prefix count of boundaries
  logic [Inputs-1:0][SegmentWidth-1:0] segment_s1;

  always_comb begin
    logic [Inputs-1:0][SegmentWidth-1:0] count;
    logic [Inputs-1:0][SegmentWidth-1:0] next;
    for (int unsigned i = 0; i < Inputs; i++) begin
      count[i] = SegmentWidth'(boundary_s1[i]);
    end
    for (int unsigned span = 1; span < Inputs; span = span * 2) begin
      next = count;
      for (int unsigned i = span; i < Inputs; i++) begin
        next[i] = count[i] + count[i-span];
      end
      count = next;
    end
    segment_s1 = count;
  end

  // s1 segment keys and counts
  group_info_t info_s1;
  logic lead_narrow_s1;

  always_comb begin
    logic [Inputs-1:0] found;
    logic [Inputs-1:0] has_constant;
    segment_key_t key;
    info_s1 = '0;
    for (int unsigned i = 0; i < Inputs; i++) begin
      info_s1.member[i].valid = member_valid_s1[i];
      info_s1.member[i].boundary = boundary_s1[i];
      info_s1.member[i].segment = segment_s1[i];
      info_s1.member[i].last = (i == Inputs - 1) || boundary_s1[(i+1)%Inputs];
    end
    info_s1.count = segment_count_s1;

    found = '0;
    has_constant = '0;
    lead_narrow_s1 = 1'b0;
    for (int unsigned s = 0; s < Inputs; s++) begin
      key = '0;
      for (int unsigned i = 0; i < Inputs; i++) begin
        if (segment_s1[i] == SegmentWidth'(s)) begin
          if (strict_s1[i]) begin
            found[s] = 1'b1;
            key = key | strict_key_s1[i];
          end
          if (constant_valid_s1[i]) begin
            has_constant[s] = 1'b1;
          end
          if (narrow_valid_s1[i] && (s == 0)) begin
            lead_narrow_s1 = 1'b1;
          end
        end
      end
      info_s1.segment[s].flexible = !found[s];
      if (found[s]) begin
        info_s1.segment[s].key = key;
      end else begin
        info_s1.segment[s].key = '{family: has_constant[s] ? FAM_BOOL : FAM_NONE, two_lane: 1'b0};
      end
    end
  end

  assign s1_segment_count = info_s1.count;
  assign s1_lead_family   = info_s1.segment[0].key.family;
  assign s1_lead_two_lane = info_s1.segment[0].key.two_lane;
  assign s1_lead_flexible = info_s1.segment[0].flexible;
  assign s1_lead_narrow   = lead_narrow_s1;

  // level l of the prefix runs in stage l; level 1 is built from the members directly
  word_map_t [Levels:2][Inputs-1:0] level_map;
  logic [Levels:2][Inputs-1:0] level_flag;
  word_map_t [Levels:1][Inputs-1:0] level_result;
  logic [Levels:1][Inputs-1:0] level_result_flag;
  logic [Levels:1] level_valid;
  group_info_t [Levels:1] level_info;

  assign level_valid[1] = s1_group_valid;
  assign level_info[1]  = info_s1;

  // s1 first level
  //
  // a pair with no boundary between them shares a segment, so a strict member gives its
  // partner's key and the pair composes before the scan is done. two constants compose as
  // boolean maps and are rebased afterwards, which gives the same map because a narrow
  // constant never joins a word-mode segment.
  for (genvar i = 0; i < Inputs; i++) begin : g_first
    if ((i % 2) == 0) begin : g_left
      logic [MapBits-1:0] rebased;

      ntw_map_rebase #(
          .Width(Width)
      ) u_rebase (
          .map(member_map_s1[i]),
          .key(rebase_key_s1[i]),
          .rebased(rebased)
      );

      assign level_result[1][i] = strict_s1[i] ? member_map_s1[i] : word_map_t'(rebased);
      assign level_result_flag[1][i] = boundary_s1[i];
    end else begin : g_right
      localparam int unsigned Left = i - 1;
      word_map_t local_left;
      word_map_t local_right;
      logic [MapBits-1:0] composed;
      word_map_t constants;
      word_map_t flexible_base;
      word_map_t flexible_result;
      logic use_composed;

      logic [MapBits-1:0] left_rebased;
      logic [MapBits-1:0] right_rebased;
      logic [MapBits-1:0] flexible_rebased;

      ntw_map_rebase #(
          .Width(Width)
      ) u_left_rebase (
          .map(member_map_s1[Left]),
          .key(strict_key_s1[i]),
          .rebased(left_rebased)
      );

      ntw_map_rebase #(
          .Width(Width)
      ) u_right_rebase (
          .map(member_map_s1[i]),
          .key(strict_key_s1[Left]),
          .rebased(right_rebased)
      );

      assign local_left = strict_s1[Left] ? member_map_s1[Left] : word_map_t'(left_rebased);
      assign local_right = strict_s1[i] ? member_map_s1[i] : word_map_t'(right_rebased);

      ntw_map_compose #(
          .Width(Width)
      ) u_compose (
          .first_map(local_left),
          .second_map(local_right),
          .composed_map(composed)
      );

      assign constants = compose_constants(member_map_s1[Left], member_map_s1[i]);
      assign flexible_base = boundary_s1[i] ? member_map_s1[i] : constants;

      ntw_map_rebase #(
          .Width(Width)
      ) u_flexible_rebase (
          .map(flexible_base),
          .key(rebase_key_s1[i]),
          .rebased(flexible_rebased)
      );

      assign flexible_result = word_map_t'(flexible_rebased);
      assign use_composed = !boundary_s1[i] && (strict_s1[Left] || strict_s1[i]);

      always_comb begin
        if (use_composed) begin
          level_result[1][i] = word_map_t'(composed);
        end else if (strict_s1[i]) begin
          level_result[1][i] = member_map_s1[i];
        end else begin
          level_result[1][i] = flexible_result;
        end
      end

      assign level_result_flag[1][i] = boundary_s1[i] || boundary_s1[Left];
    end
  end

  // segmented ladner-fischer network, one composition per node per level
  for (genvar l = 2; l <= Levels; l++) begin : g_level
    localparam int unsigned Span = 1 << (l - 1);
    for (genvar i = 0; i < Inputs; i++) begin : g_node
      if ((i & Span) != 0) begin : g_compose
        localparam int unsigned Left = ((i / Span) * Span) - 1;
        logic [MapBits-1:0] composed;

        ntw_map_compose #(
            .Width(Width)
        ) u_compose (
            .first_map(level_map[l][Left]),
            .second_map(level_map[l][i]),
            .composed_map(composed)
        );

        assign level_result[l][i] = level_flag[l][i] ? level_map[l][i] : word_map_t'(composed);
        assign level_result_flag[l][i] = level_flag[l][i] || level_flag[l][Left];
      end else begin : g_pass
        assign level_result[l][i] = level_map[l][i];
        assign level_result_flag[l][i] = level_flag[l][i];
      end
    end
  end

  // the last level's segment flags have no reader
  logic unused_last_flags;
  assign unused_last_flags = ^level_result_flag[Levels];

  // s2 and s3 registers
  for (genvar l = 2; l <= Levels; l++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_valid[l] <= 1'b0;
      end else begin
        level_valid[l] <= level_valid[l-1];
      end
    end

    always_ff @(posedge clk) begin
      if (level_valid[l-1]) begin
        level_map[l]  <= level_result[l-1];
        level_flag[l] <= level_result_flag[l-1];
        level_info[l] <= level_info[l-1];
      end
    end
  end

  // s3 exclusive prefixes and segment maps
  word_map_t [Inputs-1:0] exclusive_s3;
  word_map_t [Inputs-1:0] segment_map_s3;

  always_comb begin
    for (int unsigned i = 0; i < Inputs; i++) begin
      if ((i == 0) || level_info[Levels].member[i].boundary) begin
        exclusive_s3[i] = IdentityMap;
      end else begin
        exclusive_s3[i] = level_result[Levels][(i+Inputs-1)%Inputs];
      end
    end
    for (int unsigned s = 0; s < Inputs; s++) begin
      segment_map_s3[s] = IdentityMap;
      for (int unsigned i = 0; i < Inputs; i++) begin
        if (level_info[Levels].member[i].last &&
            (level_info[Levels].member[i].segment == SegmentWidth'(s))) begin
          segment_map_s3[s] = segment_map_s3[s] | level_result[Levels][i];
        end
      end
    end
  end

  // s4 registers
  logic valid_s4;
  group_info_t info_s4;
  word_map_t [Inputs-1:0] exclusive_s4;
  word_map_t [Inputs-1:0] segment_map_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= level_valid[Levels];
    end
  end

  always_ff @(posedge clk) begin
    if (level_valid[Levels]) begin
      info_s4 <= level_info[Levels];
      exclusive_s4 <= exclusive_s3;
      segment_map_s4 <= segment_map_s3;
    end
  end

  // s4 carry-in in front of the lead segment
  word_map_t carry_s4;
  segment_key_t carry_key_s4;
  logic adopt_s4;
  word_map_t [Inputs-1:0] lead_prefix_s4;
  word_map_t [Inputs-1:0] prefix_s4;
  word_map_t lead_segment_map_s4;
  logic [MapBits-1:0] lead_segment_composed_s4;

  assign carry_s4 = word_map_t'(s4_carry_in_map);
  assign carry_key_s4 = '{family: carry_s4.family, two_lane: carry_s4.two_lane};

  // a lead segment of loads and constants takes the carry-in's family
  assign adopt_s4 = info_s4.segment[0].flexible && (carry_s4.family != FAM_NONE);

  for (genvar i = 0; i < Inputs; i++) begin : g_carry
    logic [MapBits-1:0] composed;

    logic [MapBits-1:0] rebased;

    ntw_map_rebase #(
        .Width(Width)
    ) u_rebase (
        .map(exclusive_s4[i]),
        .key(carry_key_s4),
        .rebased(rebased)
    );

    assign lead_prefix_s4[i] = adopt_s4 ? word_map_t'(rebased) : exclusive_s4[i];

    ntw_map_compose #(
        .Width(Width)
    ) u_compose (
        .first_map(carry_s4),
        .second_map(lead_prefix_s4[i]),
        .composed_map(composed)
    );

    assign prefix_s4[i] = (info_s4.member[i].segment == '0) ? word_map_t'(composed)
                                                              : exclusive_s4[i];
  end

  logic [MapBits-1:0] lead_segment_rebased_s4;

  ntw_map_rebase #(
      .Width(Width)
  ) u_lead_rebase (
      .map(segment_map_s4[0]),
      .key(carry_key_s4),
      .rebased(lead_segment_rebased_s4)
  );

  assign lead_segment_map_s4 = adopt_s4 ? word_map_t'(lead_segment_rebased_s4) : segment_map_s4[0];

  ntw_map_compose #(
      .Width(Width)
  ) u_lead_compose (
      .first_map(carry_s4),
      .second_map(lead_segment_map_s4),
      .composed_map(lead_segment_composed_s4)
  );

  // s5 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      s5_segment_count <= info_s4.count;
      for (int unsigned i = 0; i < Inputs; i++) begin
        s5_member_valid[i] <= info_s4.member[i].valid;
        s5_member_segment[i] <= info_s4.member[i].segment;
        s5_prefix_map[i] <= prefix_s4[i];
        s5_segment_valid[i] <= (CountWidth'(i) < info_s4.count);
        s5_segment_map[i] <= (i == 0) ? lead_segment_composed_s4 : segment_map_s4[i];
        s5_segment_family[i] <= info_s4.segment[i].key.family;
        s5_segment_two_lane[i] <= info_s4.segment[i].key.two_lane;
        s5_segment_flexible[i] <= info_s4.segment[i].flexible;
      end
      if (adopt_s4) begin
        s5_segment_family[0]   <= carry_key_s4.family;
        s5_segment_two_lane[0] <= carry_key_s4.two_lane;
        s5_segment_flexible[0] <= 1'b0;
      end
    end
  end

endmodule
