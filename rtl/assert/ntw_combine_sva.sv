module ntw_combine_sva
  import ntw_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned Inputs = 8,
    // the start word comes from start_value when set, else from a free-running lfsr
    parameter bit FreeStart = 1'b0,
    localparam int unsigned MapBits = 2 * Width + 6,
    localparam int unsigned SegmentWidth = (Inputs > 1) ? $clog2(Inputs) : 1,
    localparam int unsigned CountWidth = $clog2(Inputs + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Width-1:0] start_value,
    input logic s1_group_valid,
    input logic [Inputs-1:0] s1_member_valid,
    input opcode_e [Inputs-1:0] s1_op,
    input logic [Inputs-1:0] s1_size64,
    input logic [Inputs-1:0] s1_half,
    input logic [Inputs-1:0][Width-1:0] s1_operand,
    input logic [CountWidth-1:0] s1_segment_count,
    input family_e s1_lead_family,
    input logic s1_lead_two_lane,
    input logic s1_lead_flexible,
    input logic s1_lead_narrow,
    input logic [MapBits-1:0] s4_carry_in_map,
    input logic s5_valid,
    input logic [Inputs-1:0] s5_member_valid,
    input logic [Inputs-1:0][MapBits-1:0] s5_prefix_map,
    input logic [Inputs-1:0][SegmentWidth-1:0] s5_member_segment,
    input logic [Inputs-1:0] s5_segment_valid,
    input logic [Inputs-1:0][MapBits-1:0] s5_segment_map,
    input family_e [Inputs-1:0] s5_segment_family,
    input logic [Inputs-1:0] s5_segment_two_lane,
    input logic [Inputs-1:0] s5_segment_flexible,
    input logic [CountWidth-1:0] s5_segment_count
);

  localparam int unsigned Half = Width / 2;
  localparam int unsigned Latency = 4;

  typedef struct packed {
    family_e family;
    logic two_lane;
    logic konst_hi;
    logic konst_lo;
    logic [Width-1:0] a;
    logic [Width-1:0] b;
  } word_map_t;

  typedef struct packed {
    logic group_valid;
    logic [Inputs-1:0] member_valid;
    opcode_e [Inputs-1:0] op;
    logic [Inputs-1:0] size64;
    logic [Inputs-1:0] half;
    logic [Inputs-1:0][Width-1:0] operand;
    logic [Inputs-1:0][SegmentWidth-1:0] segment;
    logic [CountWidth-1:0] count;
    logic [Inputs-1:0] segment_fixed;
    family_e [Inputs-1:0] segment_family;
    logic [Inputs-1:0] segment_two_lane;
    logic lead_narrow;
  } group_t;

  // reference operations, applied straight to the word
  function automatic logic [Width-1:0] op_word(input opcode_e op, input logic [Width-1:0] x,
                                               input logic [Width-1:0] v);
    unique case (op)
      OP_STORE, OP_SWAP: return v;
      OP_ADD: return x + v;
      OP_AND: return x & v;
      OP_OR: return x | v;
      OP_XOR: return x ^ v;
      OP_SMIN: return ($signed(x) < $signed(v)) ? x : v;
      OP_SMAX: return ($signed(x) > $signed(v)) ? x : v;
      OP_UMIN: return (x < v) ? x : v;
      OP_UMAX: return (x > v) ? x : v;
      default: return x;
    endcase
  endfunction

  function automatic logic [Half-1:0] op_lane(input opcode_e op, input logic [Half-1:0] x,
                                              input logic [Half-1:0] v);
    unique case (op)
      OP_STORE, OP_SWAP: return v;
      OP_ADD: return x + v;
      OP_AND: return x & v;
      OP_OR: return x | v;
      OP_XOR: return x ^ v;
      OP_SMIN: return ($signed(x) < $signed(v)) ? x : v;
      OP_SMAX: return ($signed(x) > $signed(v)) ? x : v;
      OP_UMIN: return (x < v) ? x : v;
      OP_UMAX: return (x > v) ? x : v;
      default: return x;
    endcase
  endfunction

  function automatic logic [Width-1:0] serial_op(input opcode_e op, input logic size64,
                                                 input logic half, input logic [Width-1:0] v,
                                                 input logic [Width-1:0] x);
    if (size64) begin
      return op_word(op, x, v);
    end else if (half) begin
      return {op_lane(op, x[Width-1:Half], v[Width-1:Half]), x[Half-1:0]};
    end else begin
      return {x[Width-1:Half], op_lane(op, x[Half-1:0], v[Half-1:0])};
    end
  endfunction

  // reference map semantics
  function automatic logic [Half-1:0] clamp_lane(input logic is_signed, input logic [Half-1:0] x,
                                                 input logic [Half-1:0] low,
                                                 input logic [Half-1:0] high);
    logic [Half-1:0] y;
    y = x;
    if (is_signed ? ($signed(y) < $signed(low)) : (y < low)) y = low;
    if (is_signed ? ($signed(y) > $signed(high)) : (y > high)) y = high;
    return y;
  endfunction

  function automatic logic [Width-1:0] clamp_word(input logic is_signed, input logic [Width-1:0] x,
                                                  input logic [Width-1:0] low,
                                                  input logic [Width-1:0] high);
    logic [Width-1:0] y;
    y = x;
    if (is_signed ? ($signed(y) < $signed(low)) : (y < low)) y = low;
    if (is_signed ? ($signed(y) > $signed(high)) : (y > high)) y = high;
    return y;
  endfunction

  function automatic logic [Width-1:0] map_value(input word_map_t m, input logic [Width-1:0] x);
    logic is_signed;
    is_signed = (m.family == FAM_SCLAMP);
    unique case (m.family)
      FAM_ADD: begin
        if (!m.two_lane) return m.konst_lo ? m.a : x + m.a;
        return {
          m.konst_hi ? m.a[Width-1:Half] : x[Width-1:Half] + m.a[Width-1:Half],
          m.konst_lo ? m.a[Half-1:0] : x[Half-1:0] + m.a[Half-1:0]
        };
      end
      FAM_BOOL: return (x & m.a) ^ m.b;
      FAM_SCLAMP, FAM_UCLAMP: begin
        if (!m.two_lane) return clamp_word(is_signed, x, m.a, m.b);
        return {
          clamp_lane(is_signed, x[Width-1:Half], m.a[Width-1:Half], m.b[Width-1:Half]),
          clamp_lane(is_signed, x[Half-1:0], m.a[Half-1:0], m.b[Half-1:0])
        };
      end
      default:  return x;
    endcase
  endfunction

  function automatic logic word_mode(input family_e family, input logic two_lane);
    return (family inside {FAM_ADD, FAM_SCLAMP, FAM_UCLAMP}) && !two_lane;
  endfunction

  function automatic family_e family_of(input opcode_e op);
    unique case (op)
      OP_ADD: return FAM_ADD;
      OP_AND, OP_OR, OP_XOR: return FAM_BOOL;
      OP_SMIN, OP_SMAX: return FAM_SCLAMP;
      OP_UMIN, OP_UMAX: return FAM_UCLAMP;
      default: return FAM_NONE;
    endcase
  endfunction

  // reference segmentation of the group at s1
  group_t group_s1;

  always_comb begin
    logic open;
    logic fixed;
    logic narrow_open;
    family_e key_family;
    logic key_two_lane;
    logic [SegmentWidth-1:0] segment;
    logic [Inputs-1:0] found;
    family_e family;
    logic two_lane;
    logic narrow;
    logic start;
    group_s1 = '0;
    group_s1.group_valid = s1_group_valid;
    group_s1.member_valid = s1_member_valid & {Inputs{s1_group_valid}};
    group_s1.op = s1_op;
    group_s1.size64 = s1_size64;
    group_s1.half = s1_half;
    group_s1.operand = s1_operand;
    open = 1'b0;
    fixed = 1'b0;
    narrow_open = 1'b0;
    key_family = FAM_NONE;
    key_two_lane = 1'b0;
    segment = '0;
    for (int unsigned i = 0; i < Inputs; i++) begin
      family = family_of(s1_op[i]);
      two_lane = !s1_size64[i] && (family != FAM_BOOL);
      narrow = (s1_op[i] inside {OP_STORE, OP_SWAP}) && !s1_size64[i];
      start = 1'b0;
      if (group_s1.member_valid[i]) begin
        if (family != FAM_NONE) begin
          start = fixed ? ((family != key_family) || (two_lane != key_two_lane))
                        : (narrow_open && word_mode(family, two_lane));
        end else if (narrow) begin
          start = fixed && word_mode(key_family, key_two_lane);
        end
        if (open && start) begin
          segment = segment + 1'b1;
          fixed = 1'b0;
          narrow_open = 1'b0;
        end
        if (family != FAM_NONE) begin
          fixed = 1'b1;
          key_family = family;
          key_two_lane = two_lane;
        end
        if (narrow) begin
          narrow_open = 1'b1;
        end
        open = 1'b1;
      end
      group_s1.segment[i] = segment;
    end
    group_s1.count = open ? CountWidth'(segment) + 1'b1 : '0;

    // each segment is keyed by its first member that is not a load or a constant
    found = '0;
    for (int unsigned s = 0; s < Inputs; s++) begin
      for (int unsigned i = 0; i < Inputs; i++) begin
        family   = family_of(s1_op[i]);
        two_lane = !s1_size64[i] && (family != FAM_BOOL);
        narrow   = (s1_op[i] inside {OP_STORE, OP_SWAP}) && !s1_size64[i];
        if (group_s1.member_valid[i] && (group_s1.segment[i] == SegmentWidth'(s))) begin
          if ((family != FAM_NONE) && !found[s]) begin
            found[s] = 1'b1;
            group_s1.segment_fixed[s] = 1'b1;
            group_s1.segment_family[s] = family;
            group_s1.segment_two_lane[s] = two_lane;
          end
          if (narrow && (s == 0)) begin
            group_s1.lead_narrow = 1'b1;
          end
        end
      end
    end
  end

  // reference pipeline, s2 to s5
  group_t [Latency+1:2] group_q;
  logic [Latency+1:2] valid_q;
  word_map_t carry_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency:2], s1_group_valid};
    end
  end

  always_ff @(posedge clk) begin
    group_q[2] <= group_s1;
    for (int unsigned stage = 3; stage <= Latency + 1; stage++) begin
      group_q[stage] <= group_q[stage-1];
    end
    carry_s5 <= word_map_t'(s4_carry_in_map);
  end

  // start word
  logic [Width-1:0] lfsr_q;
  logic [Width-1:0] start_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= {{(Width - 1) {1'b0}}, 1'b1};
    end else begin
      lfsr_q <= {lfsr_q[Width-2:0], lfsr_q[Width-1] ^ lfsr_q[Width-2] ^ lfsr_q[0]};
    end
  end

  assign start_s5 = FreeStart ? start_value : lfsr_q;

  // serial application at s5: carry-in first, then members in port order
  group_t group_s5;
  logic [Inputs-1:0][Width-1:0] old_s5;
  logic [Width-1:0] final_s5;
  logic [Inputs-1:0][Width-1:0] segment_start_s5;
  logic [Inputs-1:0][Width-1:0] segment_end_s5;
  logic [Inputs-1:0] prefix_ok_s5;
  logic [Inputs-1:0] segment_ok_s5;
  logic [Inputs-1:0] member_ok_s5;
  logic [Inputs-1:0] family_ok_s5;
  logic count_ok_s5;

  assign group_s5 = group_q[Latency+1];

  always_comb begin
    logic [Width-1:0] value;
    logic [Inputs-1:0][Width-1:0] after;
    logic [Inputs-1:0] seen;
    value = map_value(carry_s5, start_s5);
    for (int unsigned i = 0; i < Inputs; i++) begin
      old_s5[i] = value;
      if (group_s5.member_valid[i]) begin
        value = serial_op(group_s5.op[i], group_s5.size64[i], group_s5.half[i], group_s5.operand[i],
                          value);
      end
      after[i] = value;
    end
    final_s5 = value;

    // segment 0 starts before the carry-in, the others at their first member
    seen = '0;
    segment_start_s5 = '0;
    segment_end_s5 = '0;
    for (int unsigned s = 0; s < Inputs; s++) begin
      for (int unsigned i = 0; i < Inputs; i++) begin
        if (group_s5.member_valid[i] && (s5_member_segment[i] == SegmentWidth'(s))) begin
          if (!seen[s]) begin
            segment_start_s5[s] = (s == 0) ? start_s5 : old_s5[i];
          end
          seen[s] = 1'b1;
          segment_end_s5[s] = after[i];
        end
      end
    end
  end

  always_comb begin
    family_e family;
    logic two_lane;
    logic keyed;
    word_map_t prefix;
    word_map_t segment_map;
    count_ok_s5 = (s5_segment_count == group_s5.count);
    for (int unsigned i = 0; i < Inputs; i++) begin
      prefix = word_map_t'(s5_prefix_map[i]);
      prefix_ok_s5[i] = !group_s5.member_valid[i] ||
          (map_value(prefix, segment_start_s5[s5_member_segment[i]]) == old_s5[i]);
      member_ok_s5[i] = (s5_member_valid[i] == group_s5.member_valid[i]) &&
          (!group_s5.member_valid[i] || (s5_member_segment[i] == group_s5.segment[i]));
    end
    for (int unsigned s = 0; s < Inputs; s++) begin
      segment_map = word_map_t'(s5_segment_map[s]);
      keyed = group_s5.segment_fixed[s];
      family = group_s5.segment_family[s];
      two_lane = group_s5.segment_two_lane[s];
      if (s == 0 && !keyed && carry_s5.family != FAM_NONE) begin
        keyed = 1'b1;
        family = carry_s5.family;
        two_lane = carry_s5.two_lane;
      end
      segment_ok_s5[s] = (s5_segment_valid[s] == (CountWidth'(s) < group_s5.count)) &&
          ((CountWidth'(s) >= group_s5.count) ||
           (map_value(segment_map, segment_start_s5[s]) == segment_end_s5[s]));
      family_ok_s5[s] = (CountWidth'(s) >= group_s5.count) ||
          ((s5_segment_flexible[s] == !keyed) &&
           (!keyed || ((s5_segment_family[s] == family) &&
                       ((family == FAM_BOOL) || (s5_segment_two_lane[s] == two_lane)))) &&
           (!keyed || (segment_map.family == FAM_NONE) || ((segment_map.family == family) &&
                       ((family == FAM_BOOL) || (segment_map.two_lane == two_lane)))));
    end
  end

  // inputs the bank must keep: combinable members and a carry-in of the lead segment's key
  logic members_ok_s1;
  logic carry_ok_s4;

  always_comb begin
    word_map_t carry;
    logic compatible;
    logic well_formed;
    members_ok_s1 = 1'b1;
    for (int unsigned i = 0; i < Inputs; i++) begin
      if (s1_group_valid && s1_member_valid[i] && !is_combinable(s1_op[i])) begin
        members_ok_s1 = 1'b0;
      end
    end
    carry = word_map_t'(s4_carry_in_map);
    unique case (carry.family)
      FAM_NONE, FAM_BOOL: well_formed = 1'b1;
      FAM_ADD: well_formed = carry.two_lane || (carry.konst_hi == carry.konst_lo);
      FAM_SCLAMP, FAM_UCLAMP: begin
        well_formed = clamp_word(carry.family == FAM_SCLAMP, carry.a, carry.a, carry.b) == carry.a;
        if (carry.two_lane) begin
          well_formed = (clamp_lane(
            carry.family == FAM_SCLAMP, carry.a[Half-1:0], carry.a[Half-1:0], carry.b[Half-1:0]
          ) == carry.a[Half-1:0]) && (clamp_lane(
            carry.family == FAM_SCLAMP,
            carry.a[Width-1:Half],
            carry.a[Width-1:Half],
            carry.b[Width-1:Half]
          ) == carry.a[Width-1:Half]);
        end
      end
      default: well_formed = 1'b0;
    endcase
    if (carry.family == FAM_NONE) begin
      compatible = 1'b1;
    end else if (group_q[Latency].segment_fixed[0]) begin
      compatible = (carry.family == group_q[Latency].segment_family[0]) &&
          ((carry.family == FAM_BOOL) || (carry.two_lane == group_q[Latency].segment_two_lane[0]));
    end else begin
      compatible = !(group_q[Latency].lead_narrow && word_mode(carry.family, carry.two_lane));
    end
    carry_ok_s4 = !valid_q[Latency] || (well_formed && compatible);
  end

  // s1 summary against the reference
  logic summary_ok_s1;

  assign summary_ok_s1 = !s1_group_valid || ((s1_segment_count == group_s1.count) &&
      ((group_s1.count == '0) ||
       ((s1_lead_flexible == !group_s1.segment_fixed[0]) &&
        (s1_lead_narrow == group_s1.lead_narrow) &&
        (!group_s1.segment_fixed[0] || ((s1_lead_family == group_s1.segment_family[0]) &&
                                        ((s1_lead_family == FAM_BOOL) ||
                                         (s1_lead_two_lane == group_s1.segment_two_lane[0])))))));

  logic unused_s5;
  assign unused_s5 = ^{final_s5, group_s5.group_valid, group_s5.lead_narrow};

`ifdef FORMAL
  // immediate forms for the proof; yosys takes no implication or sequence here
  always_comb begin
    if (rst_n) begin
      assume (members_ok_s1);
      assume (carry_ok_s4);
      assert (s5_valid == valid_q[Latency+1]);
      assert (summary_ok_s1);
      if (s5_valid) begin
        assert (count_ok_s5);
        assert (&member_ok_s5);
        assert (&prefix_ok_s5);
        assert (&segment_ok_s5);
        assert (&family_ok_s5);
      end
    end
  end
`else
  // In the top-level bench the first clock edge can come before the reset synchronizer has
  // cleared, with every flop at its random start value, so the checks wait until reset has been
  // seen at an edge.
  logic reset_seen_q;
  logic checking;

  initial begin
    reset_seen_q = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checking);

  // handshake: every group leaves s5 once, four cycles after s1
  assert_group_arrives :
  assert property (s1_group_valid |-> ##Latency s5_valid);
  assert_no_extra_group :
  assert property (s5_valid |-> valid_q[Latency+1]);

  assert_members_combinable :
  assume property (members_ok_s1);
  assert_carry_in_keyed :
  assume property (carry_ok_s4);
  assert_s1_summary :
  assert property (summary_ok_s1);

  // serial equivalence and per-port order
  assert_segment_count :
  assert property (s5_valid |-> count_ok_s5);
  assert_member_segments :
  assert property (s5_valid |-> &member_ok_s5);
  assert_prefix_serial :
  assert property (s5_valid |-> &prefix_ok_s5);
  assert_segment_serial :
  assert property (s5_valid |-> &segment_ok_s5);
  assert_segment_family :
  assert property (s5_valid |-> &family_ok_s5);

  cover_multi_segment :
  cover property (s5_valid && (s5_segment_count > 2));
  cover_back_to_back :
  cover property (s5_valid ##1 s5_valid);
`endif

endmodule

`ifndef FORMAL
bind ntw_combine ntw_combine_sva #(
    .Width (Width),
    .Inputs(Inputs)
) u_combine_sva (
    .clk(clk),
    .rst_n(rst_n),
    .start_value('0),
    .s1_group_valid(s1_group_valid),
    .s1_member_valid(s1_member_valid),
    .s1_op(s1_op),
    .s1_size64(s1_size64),
    .s1_half(s1_half),
    .s1_operand(s1_operand),
    .s1_segment_count(s1_segment_count),
    .s1_lead_family(s1_lead_family),
    .s1_lead_two_lane(s1_lead_two_lane),
    .s1_lead_flexible(s1_lead_flexible),
    .s1_lead_narrow(s1_lead_narrow),
    .s4_carry_in_map(s4_carry_in_map),
    .s5_valid(s5_valid),
    .s5_member_valid(s5_member_valid),
    .s5_prefix_map(s5_prefix_map),
    .s5_member_segment(s5_member_segment),
    .s5_segment_valid(s5_segment_valid),
    .s5_segment_map(s5_segment_map),
    .s5_segment_family(s5_segment_family),
    .s5_segment_two_lane(s5_segment_two_lane),
    .s5_segment_flexible(s5_segment_flexible),
    .s5_segment_count(s5_segment_count)
);
`endif
