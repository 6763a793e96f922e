module tb_combine
  import ntw_pkg::*;
  import combine_model_pkg::*;
  import combine_encode_pkg::*;
#(
    parameter int unsigned Width  = 64,
    parameter int unsigned Inputs = 8,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Groups = 20000
);

  localparam int unsigned MapBits = 2 * Width + 6;
  localparam int unsigned SegmentWidth = (Inputs > 1) ? $clog2(Inputs) : 1;
  localparam int unsigned CountWidth = $clog2(Inputs + 1);
  localparam int unsigned Latency = 4;
  localparam int unsigned CarryStage = 3;

  typedef struct {
    bit member_valid[Inputs];
    opcode_e op[Inputs];
    bit size64[Inputs];
    bit half[Inputs];
    logic [63:0] operand[Inputs];
    logic [63:0] start;
    tb_map_t carry;
    string pattern;
    int segment[Inputs];
    int unsigned count;
    op_class_e segment_class[Inputs];
    bit segment_fixed[Inputs];
    bit lead_narrow;
    logic [63:0] old_value[Inputs];
    logic [63:0] segment_start[Inputs];
    logic [63:0] segment_end[Inputs];
  } group_t;

  logic clk;
  logic rst_n;
  logic s1_group_valid;
  logic [Inputs-1:0] s1_member_valid;
  opcode_e [Inputs-1:0] s1_op;
  logic [Inputs-1:0] s1_size64;
  logic [Inputs-1:0] s1_half;
  logic [Inputs-1:0][Width-1:0] s1_operand;
  logic [CountWidth-1:0] s1_segment_count;
  family_e s1_lead_family;
  logic s1_lead_two_lane;
  logic s1_lead_flexible;
  logic s1_lead_narrow;
  logic [MapBits-1:0] s4_carry_in_map;
  logic s5_valid;
  logic [Inputs-1:0] s5_member_valid;
  logic [Inputs-1:0][MapBits-1:0] s5_prefix_map;
  logic [Inputs-1:0][SegmentWidth-1:0] s5_member_segment;
  logic [Inputs-1:0] s5_segment_valid;
  logic [Inputs-1:0][MapBits-1:0] s5_segment_map;
  family_e [Inputs-1:0] s5_segment_family;
  logic [Inputs-1:0] s5_segment_two_lane;
  logic [Inputs-1:0] s5_segment_flexible;
  logic [CountWidth-1:0] s5_segment_count;

  ntw_combine #(
      .Width (Width),
      .Inputs(Inputs)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned checks;
  int unsigned errors;
  int unsigned groups_sent;
  int unsigned groups_seen;
  int unsigned segment_histogram[Inputs+1];
  int unsigned adopted_carries;
  int unsigned chained_carries;
  group_t in_flight[int];

  const
  op_class_e
  FixedClasses[7] = '{
      CLASS_ADD_WORD,
      CLASS_ADD_LANES,
      CLASS_BOOL,
      CLASS_SCLAMP_WORD,
      CLASS_SCLAMP_LANES,
      CLASS_UCLAMP_WORD,
      CLASS_UCLAMP_LANES
  };

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) begin
        $display("error: %s got %h want %h", what, got, want);
      end
    end
  endtask

  function automatic bit coin();
    return $urandom_range(1) != 0;
  endfunction

  function automatic logic [63:0] random_word();
    return {32'($urandom()), 32'($urandom())} & width_mask(Width);
  endfunction

  // operands biased toward carries, sign bits and bound crossings
  function automatic logic [63:0] random_value();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return width_mask(Width);
      2: return 64'd1 << (Width - 1);
      3: return (64'd1 << (Width / 2 - 1)) | (64'd1 << (Width - 1));
      4: return width_mask(Width / 2);
      5: return width_mask(Width) - 64'($urandom_range(3));
      6: return 64'($urandom_range(3));
      default: return random_word();
    endcase
  endfunction

  function automatic opcode_e op_of_class(input op_class_e op_class);
    case (op_class)
      CLASS_LOAD: return OP_LOAD;
      CLASS_CONST_WORD, CLASS_CONST_HALF: return coin() ? OP_STORE : OP_SWAP;
      CLASS_ADD_WORD, CLASS_ADD_LANES: return OP_ADD;
      CLASS_BOOL: return opcode_e'($urandom_range(32'(OP_XOR), 32'(OP_AND)));
      CLASS_SCLAMP_WORD, CLASS_SCLAMP_LANES: return coin() ? OP_SMIN : OP_SMAX;
      default: return coin() ? OP_UMIN : OP_UMAX;
    endcase
  endfunction

  function automatic bit size_of_class(input op_class_e op_class);
    case (op_class)
      CLASS_BOOL: return coin();
      CLASS_LOAD: return coin();
      CLASS_CONST_HALF, CLASS_ADD_LANES, CLASS_SCLAMP_LANES, CLASS_UCLAMP_LANES: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // a member of a segment keyed by key: the key's own operation, a load or a constant
  function automatic op_class_e class_in_key(input op_class_e key);
    case ($urandom_range(
        5
    ))
      0: return CLASS_LOAD;
      1: return CLASS_CONST_WORD;
      2: return is_word_mode(key) ? CLASS_CONST_WORD : CLASS_CONST_HALF;
      default: return key;
    endcase
  endfunction

  task automatic set_member(ref group_t group, input int unsigned i, input op_class_e op_class);
    group.member_valid[i] = 1'b1;
    group.op[i] = op_of_class(op_class);
    group.size64[i] = size_of_class(op_class);
    group.half[i] = coin();
    group.operand[i] = random_value();
  endtask

  // ports for a directed sequence, in order, the others idle
  task automatic place(ref group_t group, input opcode_e ops[$], input bit sizes[$],
                       input bit halves[$], input logic [63:0] operands[$]);
    int unsigned skip;
    int unsigned port;
    skip = $urandom_range(Inputs - ops.size());
    port = 0;
    for (int unsigned n = 0; n < ops.size(); n++) begin
      while (skip > 0 && coin()) begin
        skip--;
        port++;
      end
      group.member_valid[port] = 1'b1;
      group.op[port] = ops[n];
      group.size64[port] = sizes[n];
      group.half[port] = halves[n];
      group.operand[port] = operands[n] & width_mask(Width);
      port++;
    end
  endtask

  task automatic directed(ref group_t group, input int unsigned which);
    logic [63:0] high;
    logic [63:0] low;
    logic [63:0] top;
    high = random_word() >> 2;
    low  = high + 1 + (64'($urandom()) & (width_mask(Width) >> 3));
    top  = width_mask(Width);
    case (which % 8)
      0: begin
        group.pattern = "add64 swap32-low add64";
        place(group, '{OP_ADD, OP_SWAP, OP_ADD}, '{1, 0, 1}, '{0, 0, 0}, '{1, 5, 1});
        group.start = width_mask(Width / 2) - 64'($urandom_range(1));
      end
      1: begin
        group.pattern = "umax then umin, crossed";
        place(group, '{OP_UMAX, OP_UMIN}, '{1, 1}, '{0, 0}, '{low, high});
      end
      2: begin
        group.pattern = "smax then smin, crossed";
        place(group, '{OP_SMAX, OP_SMIN, OP_LOAD}, '{1, 1, 1}, '{0, 0, 0}, '{low, high, 0});
      end
      3: begin
        group.pattern = "32-bit max then min, crossed, both halves";
        place(group, '{OP_UMAX, OP_UMIN, OP_SMAX, OP_SMIN}, '{0, 0, 0, 0}, '{0, 0, 1, 1},
              '{low, high, low << (Width / 2), high << (Width / 2)});
      end
      4: begin
        group.pattern = "64-bit add wraparound";
        for (int unsigned i = 0; i < Inputs; i++) begin
          group.member_valid[i] = 1'b1;
          group.op[i] = OP_ADD;
          group.size64[i] = 1'b1;
          group.half[i] = coin();
          group.operand[i] = top - 64'($urandom_range(2));
        end
        group.start = top - 64'($urandom_range(3));
      end
      5: begin
        group.pattern = "store32 then add64";
        place(group, '{OP_STORE, OP_ADD, OP_SWAP}, '{0, 1, 0}, '{1, 0, 0},
              '{random_word(), top, random_word()});
      end
      6: begin
        group.pattern = "add32 lanes with a 64-bit store inside";
        place(group, '{OP_ADD, OP_STORE, OP_ADD, OP_SWAP}, '{0, 1, 0, 0}, '{0, 0, 1, 1},
              '{top, random_word(), top, random_word()});
      end
      default: begin
        group.pattern = "add64 then two-lane add";
        place(group, '{OP_ADD, OP_ADD, OP_ADD}, '{1, 0, 1}, '{0, 1, 0}, '{top, top, 1});
      end
    endcase
  endtask

  // reference: segments by rule, serial old values and segment results
  task automatic expect_group(ref group_t group);
    op_class_e classes[];
    bit valids[];
    int segments[];
    classes = new[Inputs];
    valids  = new[Inputs];
    for (int unsigned i = 0; i < Inputs; i++) begin
      classes[i] = class_of(group.op[i], group.size64[i]);
      valids[i]  = group.member_valid[i];
    end
    split_segments(Inputs, valids, classes, segments, group.count);
    for (int unsigned s = 0; s < Inputs; s++) begin
      group.segment_fixed[s] = 1'b0;
      group.segment_class[s] = CLASS_LOAD;
    end
    group.lead_narrow = 1'b0;
    for (int unsigned i = 0; i < Inputs; i++) begin
      group.segment[i] = segments[i];
      if (!group.member_valid[i]) continue;
      if (!is_flexible(classes[i]) && !group.segment_fixed[segments[i]]) begin
        group.segment_fixed[segments[i]] = 1'b1;
        group.segment_class[segments[i]] = classes[i];
      end
      if (segments[i] == 0 && classes[i] == CLASS_CONST_HALF) group.lead_narrow = 1'b1;
    end
  endtask

  task automatic make_carry(ref group_t group, output logic [63:0] carried);
    op_class_e   key;
    int unsigned length;
    carried = group.start;
    group.carry = identity_map();
    if (group.count == 0 || $urandom_range(99) < 35) return;
    if (group.segment_fixed[0]) begin
      key = group.segment_class[0];
    end else begin
      do begin key = FixedClasses[$urandom_range(6)];
          end while (group.lead_narrow && is_word_mode(key));
    end
    length = $urandom_range(3, 1);
    for (int unsigned n = 0; n < length; n++) begin
      op_class_e op_class;
      opcode_e op;
      bit size64;
      bit half;
      logic [63:0] operand;
      op_class = class_in_key(key);
      op = op_of_class(op_class);
      size64 = (op_class == CLASS_LOAD) ? 1'b1 : size_of_class(op_class);
      if (key != CLASS_BOOL && !is_flexible(op_class)) size64 = !lanes_of(key);
      half = coin();
      operand = random_value();
      group.carry = tb_compose(Width, group.carry, encode(Width, op, size64, half, operand, key));
      carried = apply_op(Width, op, size64, half, operand, carried);
    end
  endtask

  task automatic make_group(ref group_t group, input int unsigned number);
    logic [63:0] value;
    op_class_e keys[2];
    for (int unsigned i = 0; i < Inputs; i++) begin
      group.member_valid[i] = 1'b0;
      group.op[i] = opcode_e'($urandom_range(15));
      group.size64[i] = coin();
      group.half[i] = coin();
      group.operand[i] = random_word();
    end
    group.start = random_value();
    keys[0] = FixedClasses[$urandom_range(6)];
    keys[1] = FixedClasses[$urandom_range(6)];
    case ($urandom_range(
        9
    ))
      0, 1: begin
        group.pattern = "random operations";
        for (int unsigned i = 0; i < Inputs; i++) begin
          if ($urandom_range(9) < 8) begin
            set_member(group, i, class_of(op_of_class(op_class_e'($urandom_range(9))), 1'b1));
            group.op[i] = opcode_e'($urandom_range(32'(OP_UMAX), 32'(OP_LOAD)));
            group.size64[i] = coin();
          end
        end
      end
      2, 3: begin
        group.pattern = "one key";
        for (int unsigned i = 0; i < Inputs; i++) begin
          if ($urandom_range(9) < 9) set_member(group, i, class_in_key(keys[0]));
        end
      end
      4, 5: begin
        group.pattern = "two keys";
        for (int unsigned i = 0; i < Inputs; i++) begin
          if ($urandom_range(9) < 9) set_member(group, i, class_in_key(keys[$urandom_range(1)]));
        end
      end
      6: begin
        group.pattern = "loads and constants";
        for (int unsigned i = 0; i < Inputs; i++) begin
          if (coin() || coin()) begin
            set_member(group, i, op_class_e'($urandom_range(32'(CLASS_CONST_HALF))));
          end
        end
      end
      7: begin
        group.pattern = "no members";
      end
      default: directed(group, number);
    endcase
    expect_group(group);

    make_carry(group, value);
    for (int unsigned i = 0; i < Inputs; i++) begin
      if (!group.member_valid[i]) continue;
      if (i == 0 || group.segment[i] != group.segment[i-1] || !seen_segment(group, i)) begin
        group.segment_start[group.segment[i]] = (group.segment[i] == 0) ? group.start : value;
      end
      group.old_value[i] = value;
      value = apply_op(Width, group.op[i], group.size64[i], group.half[i], group.operand[i], value);
      group.segment_end[group.segment[i]] = value;
    end
  endtask

  // true when no earlier valid member shares member i's segment
  function automatic bit seen_segment(input group_t group, input int unsigned i);
    for (int unsigned j = 0; j < i; j++) begin
      if (group.member_valid[j] && group.segment[j] == group.segment[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic tb_map_t unpack_map(input logic [MapBits-1:0] bits);
    tb_map_t m;
    m.b = 64'(bits[Width-1:0]);
    m.a = 64'(bits[2*Width-1:Width]);
    m.konst_lo = bits[2*Width];
    m.konst_hi = bits[2*Width+1];
    m.two_lane = bits[2*Width+2];
    m.family = family_e'(bits[2*Width+5:2*Width+3]);
    return m;
  endfunction

  task automatic drive(input bit valid, input group_t group);
    s1_group_valid = valid;
    for (int unsigned i = 0; i < Inputs; i++) begin
      s1_member_valid[i] = valid ? group.member_valid[i] : coin();
      s1_op[i] = group.op[i];
      s1_size64[i] = group.size64[i];
      s1_half[i] = group.half[i];
      s1_operand[i] = Width'(group.operand[i]);
    end
  endtask

  task automatic check_s1(input group_t group, input int unsigned number);
    string tag;
    tag = $sformatf("group %0d (%s) s1", number, group.pattern);
    check({tag, " segment count"}, 64'(s1_segment_count), 64'(group.count));
    if (group.count == 0) return;
    check({tag, " lead flexible"}, 64'(s1_lead_flexible), 64'(!group.segment_fixed[0]));
    check({tag, " lead narrow"}, 64'(s1_lead_narrow), 64'(group.lead_narrow));
    if (group.segment_fixed[0]) begin
      check({tag, " lead family"}, 64'(s1_lead_family), 64'(family_of(group.segment_class[0])));
      if (family_of(group.segment_class[0]) != FAM_BOOL) begin
        check({tag, " lead lanes"}, 64'(s1_lead_two_lane), 64'(lanes_of(group.segment_class[0])));
      end
    end
  endtask

  // a map the bank keeps for a keyed segment must stay in that family and lane mode
  task automatic check_family(input string what, input tb_map_t m, input family_e family,
                              input bit two_lane);
    checks++;
    if (m.family != FAM_NONE &&
        (m.family != family || (family != FAM_BOOL && m.two_lane != two_lane))) begin
      errors++;
      if (errors <= 20) begin
        $display("error: %s family %0d lanes %0d, segment family %0d lanes %0d", what, m.family,
                 m.two_lane, family, two_lane);
      end
    end
  endtask

  task automatic check_s5(input group_t group, input int unsigned number);
    string tag;
    family_e family;
    bit two_lane;
    bit keyed;
    tag = $sformatf("group %0d (%s)", number, group.pattern);
    check({tag, " segment count"}, 64'(s5_segment_count), 64'(group.count));
    segment_histogram[group.count]++;
    for (int unsigned s = 0; s < Inputs; s++) begin
      check($sformatf("%s segment %0d valid", tag, s), 64'(s5_segment_valid[s]),
            64'(s < group.count));
      if (s >= group.count) continue;
      keyed = group.segment_fixed[s];
      family = family_of(group.segment_class[s]);
      two_lane = lanes_of(group.segment_class[s]);
      if (s == 0 && !keyed && group.carry.family != FAM_NONE) begin
        keyed = 1'b1;
        family = group.carry.family;
        two_lane = group.carry.two_lane;
        adopted_carries++;
      end else if (s == 0 && group.carry.family != FAM_NONE) begin
        chained_carries++;
      end
      check($sformatf("%s segment %0d flexible", tag, s), 64'(s5_segment_flexible[s]), 64'(!keyed));
      if (keyed) begin
        check($sformatf("%s segment %0d family", tag, s), 64'(s5_segment_family[s]), 64'(family));
        if (family != FAM_BOOL) begin
          check($sformatf("%s segment %0d lanes", tag, s), 64'(s5_segment_two_lane[s]),
                64'(two_lane));
        end
        check_family($sformatf("%s segment %0d map", tag, s), unpack_map(s5_segment_map[s]), family,
                     two_lane);
        for (int unsigned i = 0; i < Inputs; i++) begin
          if (group.member_valid[i] && group.segment[i] == int'(s)) begin
            check_family($sformatf("%s member %0d prefix", tag, i), unpack_map(s5_prefix_map[i]),
                         family, two_lane);
          end
        end
      end
      check($sformatf("%s segment %0d result", tag, s), tb_apply(
            Width, unpack_map(s5_segment_map[s]), group.segment_start[s]), group.segment_end[s]);
    end
    for (int unsigned i = 0; i < Inputs; i++) begin
      check($sformatf("%s member %0d valid", tag, i), 64'(s5_member_valid[i]),
            64'(group.member_valid[i]));
      if (!group.member_valid[i]) continue;
      check($sformatf("%s member %0d %s segment", tag, i, group.op[i].name()),
            64'(s5_member_segment[i]), 64'(group.segment[i]));
      check($sformatf(
            "%s member %0d %s size64 %0d half %0d old value",
            tag,
            i,
            group.op[i].name(),
            group.size64[i],
            group.half[i]
            ), tb_apply(Width, unpack_map(s5_prefix_map[i]), group.segment_start[group.segment[i]]),
            group.old_value[i]);
    end
  endtask

  task automatic reset_for(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check("valid in reset", 64'(s5_valid), 64'(0));
    end
    rst_n = 1'b1;
  endtask

  initial begin
    group_t group;
    group_t idle;
    int unsigned cycle;
    int unsigned reset_at;
    int unsigned group_percent;
    checks = 0;
    errors = 0;
    groups_sent = 0;
    groups_seen = 0;
    adopted_carries = 0;
    chained_carries = 0;
    // chance of a group in a cycle, in percent; 100 gives back-to-back groups
    if (!$value$plusargs("group_percent=%d", group_percent)) group_percent = 100;
    void'($urandom(Seed));
    make_group(idle, 0);
    s4_carry_in_map = '0;
    drive(1'b0, idle);
    #1 rst_n = 1'b0;
    @(negedge clk);
    reset_for(2);
    cycle = 0;
    reset_at = Groups / 2;
    while (groups_sent < Groups || in_flight.num() != 0) begin
      @(negedge clk);
      cycle++;

      // s5 check, every group exactly once and in order
      if (s5_valid) begin
        if (!in_flight.exists(int'(cycle) - int'(Latency))) begin
          check("s5 valid with no group", 64'(1), 64'(0));
        end else begin
          check_s5(in_flight[int'(cycle)-int'(Latency)], cycle - Latency);
          in_flight.delete(int'(cycle) - int'(Latency));
          groups_seen++;
        end
      end else if (in_flight.exists(int'(cycle) - int'(Latency))) begin
        check($sformatf("group of cycle %0d lost", cycle - Latency), 64'(0), 64'(1));
        in_flight.delete(int'(cycle) - int'(Latency));
      end

      // s4 carry-in; junk when no group is there
      if (in_flight.exists(int'(cycle) - int'(CarryStage))) begin
        s4_carry_in_map = MapBits'(pack_map(Width, in_flight[int'(cycle)-int'(CarryStage)].carry));
      end else begin
        s4_carry_in_map = MapBits'({4{random_word()}});
      end

      // reset once in mid-traffic; groups in flight are dropped
      if (groups_sent == reset_at && cycle > 8) begin
        reset_at = Groups + 1;
        drive(1'b0, idle);
        reset_for(3);
        in_flight.delete();
        continue;
      end

      // s1 group
      if (groups_sent < Groups && $urandom_range(99) < group_percent) begin
        make_group(group, groups_sent);
        drive(1'b1, group);
        in_flight[cycle] = group;
        groups_sent++;
        #1;
        check_s1(group, groups_sent - 1);
      end else begin
        make_group(idle, 0);
        drive(1'b0, idle);
      end
    end
    repeat (Latency + 1) begin
      @(negedge clk);
      check("s5 valid after the last group", 64'(s5_valid), 64'(0));
    end

    $display("tb_combine width %0d inputs %0d, groups in %0d%% of cycles", Width, Inputs,
             group_percent);
    $display(
        "tb_combine width %0d inputs %0d: %0d groups sent, %0d checked, %0d checks, %0d errors",
        Width, Inputs, groups_sent, groups_seen, checks, errors);
    for (int unsigned n = 0; n <= Inputs; n++) begin
      $display("  groups with %0d segments: %0d", n, segment_histogram[n]);
    end
    $display("  lead segments taking the carry-in family: %0d, keyed carry-ins: %0d",
             adopted_carries, chained_carries);
    if (errors == 0 && checks > 0 && groups_seen > Groups / 3) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
