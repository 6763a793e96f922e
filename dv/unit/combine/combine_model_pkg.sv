// serial reference: applies each operation to the word directly, never through a map
package combine_model_pkg;
  import ntw_pkg::*;

  function automatic logic [63:0] width_mask(input int unsigned bits);
    return (bits >= 64) ? '1 : ((64'd1 << bits) - 64'd1);
  endfunction

  function automatic longint sign_extend(input logic [63:0] value, input int unsigned bits);
    logic [63:0] extended;
    extended = value & width_mask(bits);
    if (bits < 64 && extended[bits-1]) begin
      extended = extended | ~width_mask(bits);
    end
    return longint'(extended);
  endfunction

  function automatic logic [63:0] apply_op(input int unsigned width, input opcode_e op,
                                           input logic size64, input logic half,
                                           input logic [63:0] operand, input logic [63:0] old);
    int unsigned lane_bits;
    int unsigned shift;
    logic [63:0] lane_mask;
    logic [63:0] x;
    logic [63:0] v;
    logic [63:0] r;
    lane_bits = size64 ? width : width / 2;
    shift = (size64 || !half) ? 0 : width / 2;
    lane_mask = width_mask(lane_bits);
    x = (old >> shift) & lane_mask;
    v = (operand >> shift) & lane_mask;
    case (op)
      OP_LOAD: r = x;
      OP_STORE, OP_SWAP: r = v;
      OP_ADD: r = x + v;
      OP_AND: r = x & v;
      OP_OR: r = x | v;
      OP_XOR: r = x ^ v;
      OP_UMIN: r = (x < v) ? x : v;
      OP_UMAX: r = (x > v) ? x : v;
      OP_SMIN: r = (sign_extend(x, lane_bits) < sign_extend(v, lane_bits)) ? x : v;
      OP_SMAX: r = (sign_extend(x, lane_bits) > sign_extend(v, lane_bits)) ? x : v;
      default: begin
        $display("model: operation %s cannot be combined", op.name());
        r = x;
      end
    endcase
    r = r & lane_mask;
    return ((old & ~(lane_mask << shift)) | (r << shift)) & width_mask(width);
  endfunction

  // combining class of an operation, as the architecture's segment rules name it
  typedef enum int {
    CLASS_LOAD,
    CLASS_CONST_WORD,
    CLASS_CONST_HALF,
    CLASS_ADD_WORD,
    CLASS_ADD_LANES,
    CLASS_BOOL,
    CLASS_SCLAMP_WORD,
    CLASS_SCLAMP_LANES,
    CLASS_UCLAMP_WORD,
    CLASS_UCLAMP_LANES
  } op_class_e;

  function automatic op_class_e class_of(input opcode_e op, input logic size64);
    case (op)
      OP_STORE, OP_SWAP: return size64 ? CLASS_CONST_WORD : CLASS_CONST_HALF;
      OP_ADD: return size64 ? CLASS_ADD_WORD : CLASS_ADD_LANES;
      OP_AND, OP_OR, OP_XOR: return CLASS_BOOL;
      OP_SMIN, OP_SMAX: return size64 ? CLASS_SCLAMP_WORD : CLASS_SCLAMP_LANES;
      OP_UMIN, OP_UMAX: return size64 ? CLASS_UCLAMP_WORD : CLASS_UCLAMP_LANES;
      default: return CLASS_LOAD;
    endcase
  endfunction

  function automatic bit is_flexible(input op_class_e op_class);
    return op_class inside {CLASS_LOAD, CLASS_CONST_WORD, CLASS_CONST_HALF};
  endfunction

  function automatic bit is_word_mode(input op_class_e op_class);
    return op_class inside {CLASS_ADD_WORD, CLASS_SCLAMP_WORD, CLASS_UCLAMP_WORD};
  endfunction

  // segment boundaries by the rules, scanning members in port order
  function automatic void split_segments(input int unsigned count, input bit member_valid[],
                                         input op_class_e member_class[], output int segment[],
                                         output int unsigned segment_count);
    bit open;
    bit fixed;
    bit has_half;
    op_class_e key;
    open = 0;
    fixed = 0;
    has_half = 0;
    key = CLASS_LOAD;
    segment_count = 0;
    segment = new[count];
    for (int unsigned i = 0; i < count; i++) begin
      bit start;
      segment[i] = (segment_count == 0) ? 0 : int'(segment_count) - 1;
      if (!member_valid[i]) continue;
      start = !open;
      if (open && !is_flexible(member_class[i])) begin
        if (fixed && key != member_class[i]) start = 1;
        if (!fixed && has_half && is_word_mode(member_class[i])) start = 1;
      end
      if (open && member_class[i] == CLASS_CONST_HALF && fixed && is_word_mode(key)) start = 1;
      if (start) begin
        segment_count++;
        open = 1;
        fixed = 0;
        has_half = 0;
      end
      if (!is_flexible(member_class[i])) begin
        fixed = 1;
        key   = member_class[i];
      end
      if (member_class[i] == CLASS_CONST_HALF) has_half = 1;
      segment[i] = int'(segment_count) - 1;
    end
  endfunction

endpackage
