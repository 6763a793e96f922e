// testbench encoding of single operations as maps in a chosen family, written apart from the rtl
package combine_encode_pkg;
  import ntw_pkg::*;
  import combine_model_pkg::*;

  localparam int unsigned MaxMapBits = 2 * 64 + 6;

  typedef struct {
    family_e family;
    bit two_lane;
    bit konst_hi;
    bit konst_lo;
    logic [63:0] a;
    logic [63:0] b;
  } tb_map_t;

  function automatic logic [MaxMapBits-1:0] pack_map(input int unsigned width, input tb_map_t m);
    logic [MaxMapBits-1:0] bits;
    bits = MaxMapBits'(m.family);
    bits = (bits << 1) | MaxMapBits'(m.two_lane);
    bits = (bits << 1) | MaxMapBits'(m.konst_hi);
    bits = (bits << 1) | MaxMapBits'(m.konst_lo);
    bits = (bits << width) | MaxMapBits'(m.a & width_mask(width));
    bits = (bits << width) | MaxMapBits'(m.b & width_mask(width));
    return bits;
  endfunction

  function automatic tb_map_t identity_map();
    tb_map_t m;
    m.family = FAM_NONE;
    m.two_lane = 0;
    m.konst_hi = 0;
    m.konst_lo = 0;
    m.a = '0;
    m.b = '0;
    return m;
  endfunction

  function automatic family_e family_of(input op_class_e key);
    case (key)
      CLASS_ADD_WORD, CLASS_ADD_LANES: return FAM_ADD;
      CLASS_BOOL, CLASS_CONST_WORD, CLASS_CONST_HALF: return FAM_BOOL;
      CLASS_SCLAMP_WORD, CLASS_SCLAMP_LANES: return FAM_SCLAMP;
      CLASS_UCLAMP_WORD, CLASS_UCLAMP_LANES: return FAM_UCLAMP;
      default: return FAM_NONE;
    endcase
  endfunction

  function automatic bit lanes_of(input op_class_e key);
    return key inside {CLASS_ADD_LANES, CLASS_SCLAMP_LANES, CLASS_UCLAMP_LANES};
  endfunction

  // one lane's clamp bounds for an operation, as (low, high)
  function automatic void lane_bounds(input opcode_e op, input int unsigned bits,
                                      input logic [63:0] v, output logic [63:0] low,
                                      output logic [63:0] high);
    logic [63:0] smin;
    logic [63:0] smax;
    smin = 64'd1 << (bits - 1);
    smax = smin - 1;
    low  = (op inside {OP_SMIN, OP_SMAX}) ? smin : '0;
    high = (op inside {OP_SMIN, OP_SMAX}) ? smax : width_mask(bits);
    case (op)
      OP_SMIN, OP_UMIN: high = v;
      OP_SMAX, OP_UMAX: low = v;
      OP_STORE, OP_SWAP: begin
        low  = v;
        high = v;
      end
      default: ;
    endcase
  endfunction

  // the operation as a map of the segment family named by key
  function automatic tb_map_t encode(input int unsigned width, input opcode_e op,
                                     input logic size64, input logic half,
                                     input logic [63:0] operand, input op_class_e key);
    tb_map_t m;
    int unsigned half_bits;
    int unsigned shift;
    logic [63:0] own;
    logic [63:0] v;
    logic [63:0] low;
    logic [63:0] high;
    logic [63:0] other_low;
    logic [63:0] other_high;
    m = identity_map();
    if (op == OP_LOAD) return m;
    half_bits = width / 2;
    shift = half ? half_bits : 0;
    own = size64 ? width_mask(width) : (width_mask(half_bits) << shift);
    v = operand & own;
    m.family = family_of(key);
    m.two_lane = lanes_of(key);
    case (m.family)
      FAM_ADD: begin
        m.a = v;
        if (op inside {OP_STORE, OP_SWAP}) begin
          if (size64 || !half) m.konst_lo = 1;
          if (size64 || half) m.konst_hi = 1;
        end
      end
      FAM_BOOL: begin
        case (op)
          OP_AND: m.a = v | ~own;
          OP_OR: begin
            m.a = ~v;
            m.b = v;
          end
          OP_XOR: begin
            m.a = '1;
            m.b = v;
          end
          default: begin
            m.a = ~own;
            m.b = v;
          end
        endcase
      end
      default: begin
        if (size64) begin
          lane_bounds(op, width, v, low, high);
          m.a = low;
          m.b = high;
        end else begin
          lane_bounds(op, half_bits, v >> shift, low, high);
          if (m.family == FAM_SCLAMP) begin
            other_low  = 64'd1 << (half_bits - 1);
            other_high = other_low - 1;
          end else begin
            other_low  = '0;
            other_high = width_mask(half_bits);
          end
          m.a = half ? ((low << half_bits) | other_low) : ((other_low << half_bits) | low);
          m.b = half ? ((high << half_bits) | other_high) : ((other_high << half_bits) | high);
        end
      end
    endcase
    m.a &= width_mask(width);
    m.b &= width_mask(width);
    return m;
  endfunction

  // lane views: in word mode one lane spans the word
  function automatic int unsigned lane_count(input tb_map_t m);
    return m.two_lane ? 2 : 1;
  endfunction

  function automatic logic [63:0] lane_get(input int unsigned width, input tb_map_t m,
                                           input logic [63:0] word, input int unsigned lane);
    int unsigned bits;
    bits = m.two_lane ? width / 2 : width;
    return (word >> (lane * bits)) & width_mask(bits);
  endfunction

  function automatic logic [63:0] lane_put(input int unsigned width, input tb_map_t m,
                                           input logic [63:0] word, input int unsigned lane,
                                           input logic [63:0] lane_value);
    int unsigned bits;
    bits = m.two_lane ? width / 2 : width;
    word &= ~(width_mask(bits) << (lane * bits));
    word |= (lane_value & width_mask(bits)) << (lane * bits);
    return word & width_mask(width);
  endfunction

  function automatic bit lane_less(input tb_map_t m, input int unsigned bits,
                                   input logic [63:0] left, input logic [63:0] right);
    if (m.family == FAM_SCLAMP) return sign_extend(left, bits) < sign_extend(right, bits);
    return left < right;
  endfunction

  // map applied to a word, from the map's definition
  function automatic logic [63:0] tb_apply(input int unsigned width, input tb_map_t m,
                                           input logic [63:0] word);
    logic [63:0] result;
    int unsigned bits;
    result = word & width_mask(width);
    bits   = m.two_lane ? width / 2 : width;
    case (m.family)
      FAM_NONE: ;
      FAM_BOOL: result = ((word & m.a) ^ m.b) & width_mask(width);
      FAM_ADD: begin
        for (int unsigned lane = 0; lane < lane_count(m); lane++) begin
          bit konst;
          logic [63:0] x;
          logic [63:0] a;
          konst = (m.two_lane && lane == 1) ? m.konst_hi : m.konst_lo;
          x = lane_get(width, m, word, lane);
          a = lane_get(width, m, m.a, lane);
          result = lane_put(width, m, result, lane, konst ? a : x + a);
        end
      end
      FAM_SCLAMP, FAM_UCLAMP: begin
        for (int unsigned lane = 0; lane < lane_count(m); lane++) begin
          logic [63:0] x;
          logic [63:0] low;
          logic [63:0] high;
          x = lane_get(width, m, word, lane);
          low = lane_get(width, m, m.a, lane);
          high = lane_get(width, m, m.b, lane);
          if (lane_less(m, bits, x, low)) x = low;
          if (lane_less(m, bits, high, x)) x = high;
          result = lane_put(width, m, result, lane, x);
        end
      end
      default:  $display("tb_apply: family %0d is not defined", m.family);
    endcase
    return result;
  endfunction

  // second after first, both of one family and lane mode
  function automatic tb_map_t tb_compose(input int unsigned width, input tb_map_t first,
                                         input tb_map_t second);
    tb_map_t m;
    if (second.family == FAM_NONE) return first;
    if (first.family == FAM_NONE) return second;
    m = second;
    case (second.family)
      FAM_BOOL: begin
        m.a = first.a & second.a;
        m.b = (first.b & second.a) ^ second.b;
      end
      FAM_ADD: begin
        m.konst_lo = first.konst_lo | second.konst_lo;
        m.konst_hi = first.konst_hi | second.konst_hi;
        for (int unsigned lane = 0; lane < lane_count(m); lane++) begin
          bit konst;
          konst = (m.two_lane && lane == 1) ? second.konst_hi : second.konst_lo;
          if (!konst) begin
            m.a = lane_put(
                width,
                m,
                m.a,
                lane,
                lane_get(
                    width, m, first.a, lane
                ) + lane_get(
                    width, m, second.a, lane)
            );
          end
        end
      end
      default: begin
        m.a = tb_apply(width, second, first.a);
        m.b = tb_apply(width, second, first.b);
      end
    endcase
    return m;
  endfunction

endpackage
