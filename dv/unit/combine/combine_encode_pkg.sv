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

endpackage
