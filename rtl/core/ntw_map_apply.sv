module ntw_map_apply
  import ntw_pkg::*;
#(
    parameter  int unsigned Width   = 64,
    localparam int unsigned MapBits = 2 * Width + 6
) (
    input  logic [MapBits-1:0] map,
    input  logic [  Width-1:0] value,
    output logic [  Width-1:0] result
);

  localparam int unsigned Half = Width / 2;

  typedef struct packed {
    family_e family;
    logic two_lane;
    logic konst_hi;
    logic konst_lo;
    logic [Width-1:0] a;
    logic [Width-1:0] b;
  } word_map_t;

  // one adder, carry cut between the lanes in two-lane mode
  function automatic logic [Width-1:0] lane_add(
      input logic [Width-1:0] left, input logic [Width-1:0] right, input logic two_lane);
    logic [Half:0] sum_lo;
    logic [Width-Half-1:0] sum_hi;
    sum_lo = {1'b0, left[Half-1:0]} + {1'b0, right[Half-1:0]};
    sum_hi = left[Width-1:Half] + right[Width-1:Half] + {{(Width - Half - 1) {1'b0}},
                                                         sum_lo[Half] && !two_lane};
    return {sum_hi, sum_lo[Half-1:0]};
  endfunction

  // less-than per lane; in word mode both bits carry the word result
  function automatic logic [1:0] lane_less(input logic [Width-1:0] left,
                                           input logic [Width-1:0] right, input logic is_signed,
                                           input logic two_lane);
    logic less_hi;
    logic equal_hi;
    logic less_lo;
    logic less_word;
    less_hi = is_signed ? ($signed(left[Width-1:Half]) < $signed(right[Width-1:Half])) :
        (left[Width-1:Half] < right[Width-1:Half]);
    equal_hi = (left[Width-1:Half] == right[Width-1:Half]);
    less_lo = (is_signed && two_lane) ?
        ($signed(left[Half-1:0]) < $signed(right[Half-1:0])) : (left[Half-1:0] < right[Half-1:0]);
    less_word = less_hi || (equal_hi && less_lo);
    return two_lane ? {less_hi, less_lo} : {2{less_word}};
  endfunction

  word_map_t map_fields;
  logic is_signed;
  logic [Width-1:0] sum;
  logic [Width-1:0] add_result;
  logic [Width-1:0] bool_result;
  logic [1:0] below;
  logic [1:0] above;
  logic [Width-1:0] clamp_result;

  assign map_fields = word_map_t'(map);
  assign is_signed = (map_fields.family == FAM_SCLAMP);

  // add and constant
  assign sum = lane_add(value, map_fields.a, map_fields.two_lane);
  assign add_result[Half-1:0] = map_fields.konst_lo ? map_fields.a[Half-1:0] : sum[Half-1:0];
  assign add_result[Width-1:Half] = map_fields.konst_hi ? map_fields.a[Width-1:Half]
                                                        : sum[Width-1:Half];

  // boolean
  assign bool_result = (value & map_fields.a) ^ map_fields.b;

  // clamp; a <= b, so at most one bound applies
  assign below = lane_less(value, map_fields.a, is_signed, map_fields.two_lane);
  assign above = lane_less(map_fields.b, value, is_signed, map_fields.two_lane);
  assign clamp_result[Half-1:0] = below[0] ? map_fields.a[Half-1:0]
                                           : (above[0] ? map_fields.b[Half-1:0] : value[Half-1:0]);
  assign clamp_result[Width-1:Half] = below[1] ? map_fields.a[Width-1:Half]
                                    : (above[1] ? map_fields.b[Width-1:Half]
                                                : value[Width-1:Half]);

  // family select
  always_comb begin
    unique case (map_fields.family)
      FAM_ADD: result = add_result;
      FAM_BOOL: result = bool_result;
      FAM_SCLAMP, FAM_UCLAMP: result = clamp_result;
      default: result = value;
    endcase
  end

endmodule
