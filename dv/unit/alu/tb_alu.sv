// testbench helpers take int arguments and use only their low bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_alu;
  import ntw_pkg::*;

  localparam int unsigned Width = 64;
  localparam int unsigned Inputs = 8;
  localparam int unsigned KeyWidth = 15;
  localparam int unsigned MapBits = 2 * Width + 6;
  localparam int unsigned Keys = 128;
  localparam int unsigned MaxVectors = 8192;

  typedef logic [Width-1:0] word_t;
  typedef logic [KeyWidth-1:0] key_t;

  // op codes of the testbench's own direct model
  typedef enum int {
    T_LOAD,
    T_STORE,
    T_ADD,
    T_AND,
    T_OR,
    T_XOR,
    T_SMIN,
    T_SMAX,
    T_UMIN,
    T_UMAX
  } tb_op_e;

  typedef enum int {
    SEG_ADD64,
    SEG_ADD32,
    SEG_BOOL,
    SEG_SCLAMP64,
    SEG_SCLAMP32,
    SEG_UCLAMP64,
    SEG_UCLAMP32,
    SEG_LOAD
  } segment_e;

  typedef struct {
    tb_op_e op;
    bit size64;
    bit half;
    word_t value;
  } tb_member_t;

  typedef struct {
    bit valid;
    alu_kind_e kind;
    key_t key;
    word_t start;
    bit start_poison;
    word_t result;
    bit result_poison;
    bit [Inputs-1:0] member_valid;
    map_t [Inputs-1:0] prefix;
    word_t replies[Inputs];
  } expect_t;

  typedef struct {
    int due;
    key_t key;
    word_t word;
    bit poison;
  } fadd_expect_t;

  logic clk;
  logic rst_n;

  logic s5_valid;
  logic s5_continue;
  alu_kind_e s5_kind;
  key_t s5_word_key;
  word_t s5_word;
  logic s5_poison;
  logic [MapBits-1:0] s5_map;
  word_t s5_cas_compare;
  word_t s5_cas_swap;
  logic s5_size64;
  logic s5_half;
  logic [31:0] s5_fadd_operand;
  logic s6_valid;
  word_t s6_start_value;
  word_t s6_result;
  logic s6_poison;
  logic s6_result_poison;
  logic s6_write;
  logic [Inputs-1:0] s6_member_valid;
  logic [Inputs-1:0][MapBits-1:0] s6_prefix_map;
  logic [Inputs-1:0] s7_reply_valid;
  logic [Inputs-1:0][Width-1:0] s7_reply;
  logic s7_poison;
  logic [FaddLatency-1:0] fadd_busy;
  logic [FaddLatency-1:0][KeyWidth-1:0] fadd_busy_key;
  logic fadd_done_valid;
  key_t fadd_done_key;
  word_t fadd_done_word;
  logic fadd_done_poison;

  ntw_atomic_alu #(
      .Width(Width),
      .Inputs(Inputs),
      .KeyWidth(KeyWidth)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s5_valid(s5_valid),
      .s5_continue(s5_continue),
      .s5_kind(s5_kind),
      .s5_word_key(s5_word_key),
      .s5_word(s5_word),
      .s5_poison(s5_poison),
      .s5_map(s5_map),
      .s5_cas_compare(s5_cas_compare),
      .s5_cas_swap(s5_cas_swap),
      .s5_size64(s5_size64),
      .s5_half(s5_half),
      .s5_fadd_operand(s5_fadd_operand),
      .s6_valid(s6_valid),
      .s6_start_value(s6_start_value),
      .s6_result(s6_result),
      .s6_poison(s6_poison),
      .s6_result_poison(s6_result_poison),
      .s6_write(s6_write),
      .s6_member_valid(s6_member_valid),
      .s6_prefix_map(s6_prefix_map),
      .s7_reply_valid(s7_reply_valid),
      .s7_reply(s7_reply),
      .s7_poison(s7_poison),
      .fadd_busy(fadd_busy),
      .fadd_busy_key(fadd_busy_key),
      .fadd_done_valid(fadd_done_valid),
      .fadd_done_key(fadd_done_key),
      .fadd_done_word(fadd_done_word),
      .fadd_done_poison(fadd_done_poison)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reference state and bookkeeping
  word_t truth[Keys];
  bit truth_poison[Keys];
  int last_touch[Keys];
  int blocked_until[Keys];
  int cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned forwarded_ops;
  int unsigned poison_ops;
  int unsigned constant_poison_ops;
  // a later segment of a group follows a map on its word in the cycle before, and its start
  // value comes from the alu's own result, so the word and poison presented are noise
  int unsigned continued_ops;
  // the bank puts a cycle count in its keys, so a later segment there matches none of the
  // alu's forwards and only the continue input gives its start value
  int unsigned continued_fresh_key_ops;
  int previous_map_key;
  bit continue_next;
  int unsigned cas_hits;
  int unsigned cas_misses;
  int unsigned fadd_checked;
  expect_t at_s6;
  expect_t at_s7;
  fadd_expect_t fadd_queue[$];
  logic [31:0] vectors[3*MaxVectors+1];
  int vector_count;

  function automatic expect_t empty_expect();
    expect_t empty;
    empty.valid = 1'b0;
    empty.kind = ALU_MAP;
    empty.key = '0;
    empty.start = '0;
    empty.start_poison = 1'b0;
    empty.result = '0;
    empty.result_poison = 1'b0;
    empty.member_valid = '0;
    empty.prefix = '0;
    for (int idx = 0; idx < Inputs; idx++) empty.replies[idx] = '0;
    return empty;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // direct op application, lane by lane
  function automatic word_t lane_op(input tb_op_e op, input word_t x, input word_t v,
                                    input bit size64, input bit half);
    word_t result;
    logic [31:0] xl;
    logic [31:0] vl;
    logic [31:0] rl;
    if (size64) begin
      unique case (op)
        T_LOAD: result = x;
        T_STORE: result = v;
        T_ADD: result = x + v;
        T_AND: result = x & v;
        T_OR: result = x | v;
        T_XOR: result = x ^ v;
        T_SMIN: result = ($signed(x) < $signed(v)) ? x : v;
        T_SMAX: result = ($signed(x) > $signed(v)) ? x : v;
        T_UMIN: result = (x < v) ? x : v;
        T_UMAX: result = (x > v) ? x : v;
        default: result = x;
      endcase
      return result;
    end
    xl = half ? x[63:32] : x[31:0];
    vl = half ? v[63:32] : v[31:0];
    unique case (op)
      T_LOAD: rl = xl;
      T_STORE: rl = vl;
      T_ADD: rl = xl + vl;
      T_AND: rl = xl & vl;
      T_OR: rl = xl | vl;
      T_XOR: rl = xl ^ vl;
      T_SMIN: rl = ($signed(xl) < $signed(vl)) ? xl : vl;
      T_SMAX: rl = ($signed(xl) > $signed(vl)) ? xl : vl;
      T_UMIN: rl = (xl < vl) ? xl : vl;
      T_UMAX: rl = (xl > vl) ? xl : vl;
      default: rl = xl;
    endcase
    result = x;
    if (half) result[63:32] = rl;
    else result[31:0] = rl;
    return result;
  endfunction

  function automatic word_t apply_members(input tb_member_t members[$], input int count,
                                          input word_t x);
    word_t value = x;
    for (int idx = 0; idx < count; idx++) begin
      value = lane_op(members[idx].op, value, members[idx].value, members[idx].size64,
                      members[idx].half);
    end
    return value;
  endfunction

  // map encoding of one op in its segment's family
  function automatic map_t op_map(input segment_e segment, input tb_member_t member);
    map_t map;
    word_t lane_mask;
    word_t v;
    bit is_signed;
    word_t minimum;
    word_t maximum;
    lane_mask = member.size64 ? '1 : (member.half ? 64'hffffffff_00000000 : 64'h00000000_ffffffff);
    v = member.value & lane_mask;
    map = '0;
    unique case (segment)
      SEG_ADD64, SEG_ADD32: begin
        map.family   = FAM_ADD;
        map.two_lane = (segment == SEG_ADD32);
        if (member.op == T_STORE) begin
          map.konst_lo = lane_mask[0];
          map.konst_hi = lane_mask[63];
          map.a = v;
        end else if (member.op == T_ADD) begin
          map.a = v;
        end
      end
      SEG_BOOL: begin
        map.family = FAM_BOOL;
        map.a = '1;
        map.b = '0;
        unique case (member.op)
          T_AND: map.a = v | ~lane_mask;
          T_OR: begin
            map.a = ~v;
            map.b = v;
          end
          T_XOR: map.b = v;
          T_STORE: begin
            map.a = ~lane_mask;
            map.b = v;
          end
          default: begin
          end
        endcase
      end
      SEG_SCLAMP64, SEG_SCLAMP32, SEG_UCLAMP64, SEG_UCLAMP32: begin
        is_signed = (segment == SEG_SCLAMP64) || (segment == SEG_SCLAMP32);
        map.family = is_signed ? FAM_SCLAMP : FAM_UCLAMP;
        map.two_lane = (segment == SEG_SCLAMP32) || (segment == SEG_UCLAMP32);
        if (map.two_lane) begin
          minimum = is_signed ? 64'h80000000_80000000 : '0;
          maximum = is_signed ? 64'h7fffffff_7fffffff : '1;
        end else begin
          minimum = is_signed ? 64'h80000000_00000000 : '0;
          maximum = is_signed ? 64'h7fffffff_ffffffff : '1;
        end
        map.a = minimum;
        map.b = maximum;
        unique case (member.op)
          T_SMAX, T_UMAX: map.a = (minimum & ~lane_mask) | v;
          T_SMIN, T_UMIN: map.b = (maximum & ~lane_mask) | v;
          T_STORE: begin
            map.a = (minimum & ~lane_mask) | v;
            map.b = (maximum & ~lane_mask) | v;
          end
          default: begin
          end
        endcase
      end
      default: map = '0;
    endcase
    return map;
  endfunction

  // testbench composition: first then second
  function automatic logic [31:0] clamp32(input logic [31:0] x, input logic [31:0] lo,
                                          input logic [31:0] hi, input bit is_signed);
    logic [31:0] r = x;
    if (is_signed ? ($signed(r) < $signed(lo)) : (r < lo)) r = lo;
    if (is_signed ? ($signed(r) > $signed(hi)) : (r > hi)) r = hi;
    return r;
  endfunction

  function automatic word_t clamp64(input word_t x, input word_t lo, input word_t hi,
                                    input bit is_signed);
    word_t r = x;
    if (is_signed ? ($signed(r) < $signed(lo)) : (r < lo)) r = lo;
    if (is_signed ? ($signed(r) > $signed(hi)) : (r > hi)) r = hi;
    return r;
  endfunction

  function automatic map_t compose(input map_t first, input map_t second);
    map_t result;
    bit   is_signed;
    result = second;
    unique case (second.family)
      FAM_ADD: begin
        if (second.two_lane) begin
          result.konst_lo = first.konst_lo || second.konst_lo;
          result.konst_hi = first.konst_hi || second.konst_hi;
          result.a[31:0]  = second.konst_lo ? second.a[31:0] : first.a[31:0] + second.a[31:0];
          result.a[63:32] = second.konst_hi ? second.a[63:32] : first.a[63:32] + second.a[63:32];
        end else begin
          result.konst_lo = first.konst_lo || second.konst_lo;
          result.konst_hi = result.konst_lo;
          result.a = second.konst_lo ? second.a : first.a + second.a;
        end
      end
      FAM_BOOL: begin
        result.a = first.a & second.a;
        result.b = (first.b & second.a) ^ second.b;
      end
      FAM_SCLAMP, FAM_UCLAMP: begin
        is_signed = (second.family == FAM_SCLAMP);
        if (second.two_lane) begin
          result.a = {
            clamp32(first.a[63:32], second.a[63:32], second.b[63:32], is_signed),
            clamp32(first.a[31:0], second.a[31:0], second.b[31:0], is_signed)
          };
          result.b = {
            clamp32(first.b[63:32], second.a[63:32], second.b[63:32], is_signed),
            clamp32(first.b[31:0], second.a[31:0], second.b[31:0], is_signed)
          };
        end else begin
          result.a = clamp64(first.a, second.a, second.b, is_signed);
          result.b = clamp64(first.b, second.a, second.b, is_signed);
        end
      end
      default: result = first;
    endcase
    return result;
  endfunction

  // random members legal in a segment
  function automatic tb_member_t random_member(input segment_e segment);
    tb_member_t member;
    int pick;
    member.value = {$urandom, $urandom};
    if ($urandom_range(3) == 0) member.value = 64'($urandom_range(7)) - 64'd3;
    member.half = 1'($urandom);
    member.size64 = 1'b1;
    pick = $urandom_range(9);
    member.op = T_LOAD;
    unique case (segment)
      SEG_ADD64: member.op = (pick < 2) ? T_LOAD : (pick < 4) ? T_STORE : T_ADD;
      SEG_ADD32: begin
        member.size64 = (pick == 9);
        member.op = (pick < 2) ? T_LOAD : (pick < 4 || pick == 9) ? T_STORE : T_ADD;
      end
      SEG_BOOL: begin
        member.size64 = 1'($urandom);
        member.op = (pick < 1) ? T_LOAD : (pick < 3) ? T_STORE : (pick < 5) ? T_AND
                  : (pick < 7) ? T_OR : T_XOR;
      end
      SEG_SCLAMP64, SEG_SCLAMP32, SEG_UCLAMP64, SEG_UCLAMP32: begin
        bit is_signed = (segment == SEG_SCLAMP64) || (segment == SEG_SCLAMP32);
        bit two_lane = (segment == SEG_SCLAMP32) || (segment == SEG_UCLAMP32);
        member.size64 = !two_lane || (pick == 9);
        member.op = (pick < 2) ? T_LOAD : (pick < 3 || pick == 9) ? T_STORE
                  : (pick < 6) ? (is_signed ? T_SMIN : T_UMIN) : (is_signed ? T_SMAX : T_UMAX);
      end
      default:   member.op = T_LOAD;
    endcase
    return member;
  endfunction

  // constant means the same result from both extremes of the family's order
  function automatic bit members_constant(input segment_e segment, input tb_member_t members[$]);
    word_t low;
    word_t high;
    unique case (segment)
      SEG_SCLAMP64: begin
        low  = 64'h80000000_00000000;
        high = 64'h7fffffff_ffffffff;
      end
      SEG_SCLAMP32: begin
        low  = 64'h80000000_80000000;
        high = 64'h7fffffff_7fffffff;
      end
      SEG_LOAD: return 1'b0;
      default: begin
        low  = '0;
        high = '1;
      end
    endcase
    if (segment inside {SEG_ADD64, SEG_ADD32}) begin
      // add is constant per lane only after a store there
      high = 64'h00000001_00000001;
    end
    return apply_members(
        members, members.size(), low
    ) == apply_members(
        members, members.size(), high
    );
  endfunction

  // stale value unless the word was touched within the forwarding window
  function automatic word_t array_word(input int key);
    if (cycle - last_touch[key] <= 2) return {$urandom, $urandom};
    return truth[key];
  endfunction

  task automatic idle_inputs();
    s5_valid = 1'b0;
    s5_continue = 1'b0;
    s5_kind = ALU_MAP;
    s5_word_key = '0;
    s5_word = '0;
    s5_poison = 1'b0;
    s5_map = '0;
    s5_cas_compare = '0;
    s5_cas_swap = '0;
    s5_size64 = 1'b1;
    s5_half = 1'b0;
    s5_fadd_operand = '0;
  endtask

  task automatic drive_common(input int key, inout expect_t expected);
    bit stale;
    stale = (cycle - last_touch[key] <= 2);
    if (stale) forwarded_ops++;
    s5_valid = 1'b1;
    s5_word_key = key_t'(key);
    s5_word = array_word(key);
    s5_poison = stale ? 1'($urandom) : truth_poison[key];
    expected.valid = 1'b1;
    expected.key = key_t'(key);
    expected.start = truth[key];
    expected.start_poison = truth_poison[key];
    expected.member_valid = '0;
    expected.prefix = '0;
    for (int idx = 0; idx < Inputs; idx++) expected.replies[idx] = '0;
  endtask

  task automatic issue_segment(input int key, input segment_e segment, input int count,
                               output expect_t expected);
    tb_member_t members[$];
    map_t prefix;
    map_t composed;
    bit constant;
    for (int idx = 0; idx < count; idx++) members.push_back(random_member(segment));
    drive_common(key, expected);
    if (continue_next) begin
      s5_continue = 1'b1;
      s5_word = {$urandom, $urandom};
      s5_poison = 1'($urandom);
      continued_ops++;
      // the next op on the word waits until the forwards have passed and reads the array
      if ($urandom_range(1) != 0) begin
        s5_word_key = key_t'(key) | key_t'(1 << (KeyWidth - 1));
        blocked_until[key] = cycle + 3;
        continued_fresh_key_ops++;
      end
    end
    s5_kind = ALU_MAP;
    expected.kind = ALU_MAP;
    composed = op_map(segment, members[0]);
    prefix = op_map(segment, '{op: T_LOAD, size64: 1'b1, half: 1'b0, value: '0});
    for (int idx = 0; idx < count; idx++) begin
      expected.member_valid[idx] = 1'b1;
      expected.prefix[idx] = prefix;
      expected.replies[idx] = apply_members(members, idx, expected.start);
      prefix = compose(prefix, op_map(segment, members[idx]));
    end
    composed = prefix;
    s5_map   = composed;
    constant = members_constant(segment, members);
    if (!truth_poison[key]) begin
      expected.result = apply_members(members, count, expected.start);
      expected.result_poison = 1'b0;
    end else if (constant) begin
      expected.result = apply_members(members, count, expected.start);
      expected.result_poison = 1'b0;
      constant_poison_ops++;
    end else begin
      expected.result = expected.start;
      expected.result_poison = 1'b1;
    end
    if (truth_poison[key]) poison_ops++;
    truth[key] = expected.result;
    truth_poison[key] = expected.result_poison;
    last_touch[key] = cycle;
  endtask

  task automatic issue_cas(input int key, output expect_t expected);
    bit size64;
    bit half;
    bit hit;
    word_t lane_mask;
    word_t compare;
    word_t swap;
    drive_common(key, expected);
    size64 = 1'($urandom);
    half = 1'($urandom);
    lane_mask = size64 ? '1 : (half ? 64'hffffffff_00000000 : 64'h00000000_ffffffff);
    hit = 1'($urandom);
    compare = hit ? expected.start : expected.start ^ ((64'd1 << $urandom_range(63)) & lane_mask);
    compare = (compare & lane_mask) | ({$urandom, $urandom} & ~lane_mask);
    swap = {$urandom, $urandom};
    s5_kind = ALU_CAS;
    expected.kind = ALU_CAS;
    s5_size64 = size64;
    s5_half = half;
    s5_cas_compare = compare;
    s5_cas_swap = swap;
    s5_map = MapBits'({$urandom, $urandom, $urandom, $urandom, $urandom});
    expected.member_valid[0] = 1'b1;
    expected.replies[0] = expected.start;
    expected.result = expected.start;
    expected.result_poison = truth_poison[key];
    if (!truth_poison[key] && ((compare & lane_mask) == (expected.start & lane_mask))) begin
      expected.result = (expected.start & ~lane_mask) | (swap & lane_mask);
    end
    if (!truth_poison[key]) begin
      if ((compare & lane_mask) == (expected.start & lane_mask)) cas_hits++;
      else cas_misses++;
    end
    truth[key] = expected.result;
    last_touch[key] = cycle;
  endtask

  task automatic issue_fadd(input int key, input int vector, input bit half,
                            output expect_t expected);
    fadd_expect_t done;
    drive_common(key, expected);
    s5_kind = ALU_FADD;
    expected.kind = ALU_FADD;
    s5_half = half;
    s5_size64 = 1'b0;
    s5_fadd_operand = vectors[3*vector+2];
    s5_map = MapBits'({$urandom, $urandom, $urandom, $urandom, $urandom});
    expected.member_valid[0] = 1'b1;
    expected.replies[0] = expected.start;
    expected.result = expected.start;
    expected.result_poison = truth_poison[key];
    done.due = cycle + FaddLatency;
    done.key = key_t'(key);
    done.word = expected.start;
    done.poison = truth_poison[key];
    if (!truth_poison[key]) begin
      if (half) done.word[63:32] = vectors[3*vector+3];
      else done.word[31:0] = vectors[3*vector+3];
    end
    fadd_queue.push_back(done);
    truth[key] = done.word;
    blocked_until[key] = cycle + FaddLatency;
    last_touch[key] = cycle + int'(FaddLatency) - 1;
  endtask

  // outputs of earlier ops
  task automatic check_outputs();
    check(s6_valid == at_s6.valid, "s6_valid");
    if (at_s6.valid) begin
      check(s6_start_value == at_s6.start, $sformatf(
            "s6_start_value %h expected %h key %0d", s6_start_value, at_s6.start, at_s6.key));
      check(s6_poison == at_s6.start_poison, "s6_poison");
      check(s6_result_poison == at_s6.result_poison, "s6_result_poison");
      if (!at_s6.start_poison || !at_s6.result_poison) begin
        check(s6_result == at_s6.result, $sformatf(
              "s6_result %h expected %h kind %s", s6_result, at_s6.result, at_s6.kind.name()));
      end
      check(
          s6_write == ((at_s6.result != at_s6.start)
                         || (at_s6.start_poison && !at_s6.result_poison)),
          "s6_write");
    end
    check(s7_reply_valid == (at_s7.valid ? at_s7.member_valid : '0), "s7_reply_valid");
    if (at_s7.valid) begin
      check(s7_poison == at_s7.start_poison, "s7_poison");
      if (!at_s7.start_poison) begin
        for (int idx = 0; idx < Inputs; idx++) begin
          if (at_s7.member_valid[idx]) begin
            check(s7_reply[idx] == at_s7.replies[idx], $sformatf(
                  "reply %0d %h expected %h", idx, s7_reply[idx], at_s7.replies[idx]));
          end
        end
      end
    end
    for (int slot = 0; slot < int'(FaddLatency); slot++) begin
      bit expect_busy = 1'b0;
      foreach (fadd_queue[idx]) begin
        if (fadd_queue[idx].due == cycle + int'(FaddLatency) - 1 - slot) begin
          expect_busy = 1'b1;
          check(fadd_busy_key[slot] == fadd_queue[idx].key, "fadd_busy_key");
        end
      end
      check(fadd_busy[slot] == expect_busy, "fadd_busy");
    end
    if (fadd_queue.size() != 0 && fadd_queue[0].due == cycle) begin
      check(fadd_done_valid, "fadd_done_valid missing");
      check(fadd_done_key == fadd_queue[0].key, "fadd_done_key");
      check(fadd_done_poison == fadd_queue[0].poison, "fadd_done_poison");
      check(fadd_done_word == fadd_queue[0].word, $sformatf(
            "fadd word %h expected %h", fadd_done_word, fadd_queue[0].word));
      fadd_checked++;
      void'(fadd_queue.pop_front());
    end else begin
      check(!fadd_done_valid, "unexpected fadd_done_valid");
    end
  endtask

  // one cycle: check, move the expectations along, drive the next op
  task automatic step(input expect_t issued);
    for (int idx = 0; idx < Inputs; idx++) begin
      s6_member_valid[idx] = at_s6.valid && at_s6.member_valid[idx];
      s6_prefix_map[idx] = at_s6.valid ? at_s6.prefix[idx]
                                       : MapBits'({$urandom, $urandom, $urandom, $urandom, $urandom});
    end
    @(negedge clk);
    cycle++;
    at_s7 = at_s6;
    at_s6 = issued;
    check_outputs();
    idle_inputs();
  endtask

  function automatic int pick_key(input int span);
    int key;
    for (int tries = 0; tries < 16; tries++) begin
      key = $urandom_range(span - 1);
      if (blocked_until[key] <= cycle) return key;
    end
    return -1;
  endfunction

  task automatic random_phase(input int ops, input int span, input int poison_percent,
                              input bit with_cas, input bit with_fadd);
    expect_t expected;
    expect_t none;
    int key;
    int pick;
    none = empty_expect();
    previous_map_key = -1;
    for (int op_idx = 0; op_idx < ops; op_idx++) begin
      expected = none;
      key = pick_key(span);
      pick = $urandom_range(99);
      continue_next = 0;
      if (key < 0 || pick < 5) begin
        // idle cycle
        previous_map_key = -1;
      end else begin
        if (cycle - last_touch[key] > 2 && $urandom_range(99) < poison_percent) begin
          truth_poison[key] = 1'b1;
        end
        if (with_cas && pick < 20) begin
          issue_cas(key, expected);
        end else if (with_fadd && pick < 28) begin
          // a store places the vector's first operand, the add follows the next cycle
          int vector = $urandom_range(vector_count - 1);
          bit half = 1'($urandom);
          expect_t store;
          tb_member_t member;
          drive_common(key, store);
          s5_kind = ALU_MAP;
          member  = '{op: T_STORE, size64: 1'b1, half: 1'b0, value: {$urandom, $urandom}};
          if (half) member.value[63:32] = vectors[3*vector+1];
          else member.value[31:0] = vectors[3*vector+1];
          s5_map = op_map(SEG_ADD64, member);
          store.member_valid[0] = 1'b1;
          store.prefix[0] = op_map(SEG_ADD64, '{op: T_LOAD, size64: 1'b1, half: 1'b0, value: '0});
          store.replies[0] = store.start;
          store.result = member.value;
          store.result_poison = 1'b0;
          truth[key] = member.value;
          truth_poison[key] = 1'b0;
          last_touch[key] = cycle;
          step(store);
          issue_fadd(key, vector, half, expected);
        end else begin
          continue_next = (key == previous_map_key) && ($urandom_range(1) != 0);
          issue_segment(key, segment_e'($urandom_range(7)), 1 + $urandom_range(Inputs - 1),
                        expected);
          previous_map_key = key;
        end
        if (expected.kind != ALU_MAP) begin
          previous_map_key = -1;
        end
      end
      step(expected);
    end
  endtask

  task automatic fadd_phase();
    expect_t expected;
    for (int vector = 0; vector < vector_count; vector++) begin
      int key = 64 + (vector % 32);
      bit half = 1'($urandom);
      truth[key] = {$urandom, $urandom};
      if (half) truth[key][63:32] = vectors[3*vector+1];
      else truth[key][31:0] = vectors[3*vector+1];
      truth_poison[key] = ($urandom_range(49) == 0);
      issue_fadd(key, vector, half, expected);
      step(expected);
    end
  endtask

  task automatic drain();
    expect_t none;
    none = empty_expect();
    repeat (FaddLatency + 3) step(none);
  endtask

  initial begin
    string vector_file;
    checks = 0;
    errors = 0;
    cycle  = 0;
    at_s6  = empty_expect();
    at_s7  = empty_expect();
    for (int key = 0; key < Keys; key++) begin
      truth[key] = {$urandom, $urandom};
      truth_poison[key] = 1'b0;
      last_touch[key] = -10;
      blocked_until[key] = 0;
    end
    if (!$value$plusargs("vectors=%s", vector_file)) begin
      vector_file = "dv/tests/cases/fp32_add_vectors.txt";
    end
    for (int idx = 0; idx < 3 * MaxVectors + 1; idx++) vectors[idx] = 'x;
    $readmemh(vector_file, vectors);
    vector_count = int'(vectors[0]);
    if ($isunknown(
            vectors[0]
        ) || vector_count < 100 || vector_count > MaxVectors || $isunknown(
            vectors[3*vector_count]
        )) begin
      $display("ERROR cannot read %0d vectors from %s", vector_count, vector_file);
      vector_count = 0;
      errors++;
    end
    idle_inputs();
    s6_member_valid = '0;
    s6_prefix_map = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // hot word, then two words, then a wide spread with cas
    random_phase(3000, 1, 0, 1'b0, 1'b0);
    random_phase(3000, 2, 0, 1'b1, 1'b0);
    random_phase(6000, 16, 0, 1'b1, 1'b0);
    // poison, with words that take constant maps
    random_phase(6000, 4, 10, 1'b1, 1'b0);
    if (vector_count > 0) begin
      fadd_phase();
      random_phase(6000, 3, 3, 1'b1, 1'b1);
    end
    drain();

    $display("RESULT checks %0d forwarded %0d continued %0d (%0d with a fresh key) poisoned %0d",
             checks, forwarded_ops, continued_ops, continued_fresh_key_ops, poison_ops);
    $display("RESULT constant-over-poison %0d", constant_poison_ops);
    $display("RESULT cas hits %0d misses %0d fadd results %0d of %0d vectors", cas_hits,
             cas_misses, fadd_checked, vector_count);
    check(fadd_queue.size() == 0, "fadd results outstanding");
    if (errors == 0 && checks > 0 && fadd_checked >= vector_count && vector_count > 0
        && constant_poison_ops > 0 && cas_hits > 0 && cas_misses > 0 && forwarded_ops > 0
        && continued_ops > 0 && continued_fresh_key_ops > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
