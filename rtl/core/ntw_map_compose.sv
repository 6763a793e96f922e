module ntw_map_compose
  import ntw_pkg::*;
#(
    parameter  int unsigned Width   = 64,
    localparam int unsigned MapBits = 2 * Width + 6
) (
    input  logic [MapBits-1:0] first_map,
    input  logic [MapBits-1:0] second_map,
    output logic [MapBits-1:0] composed_map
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

  function automatic logic [Width-1:0] lane_clamp(
      input logic [Width-1:0] value, input logic [Width-1:0] low, input logic [Width-1:0] high,
      input logic is_signed, input logic two_lane);
    logic [1:0] below;
    logic [1:0] above;
    logic [Width-1:0] clamped;
    below = lane_less(value, low, is_signed, two_lane);
    above = lane_less(high, value, is_signed, two_lane);
    clamped[Half-1:0] = below[0] ? low[Half-1:0] : (above[0] ? high[Half-1:0] : value[Half-1:0]);
    clamped[Width-1:Half] = below[1] ? low[Width-1:Half]
                          : (above[1] ? high[Width-1:Half] : value[Width-1:Half]);
    return clamped;
  endfunction

  word_map_t first_fields;
  word_map_t second_fields;
  word_map_t add_map;
  word_map_t bool_map;
  word_map_t clamp_map;
  word_map_t composed_fields;
  logic [Width-1:0] sum;
  logic is_signed;

  assign first_fields = word_map_t'(first_map);
  assign second_fields = word_map_t'(second_map);
  assign is_signed = (second_fields.family == FAM_SCLAMP);

  // add: a later constant wins, an earlier one absorbs the later addend
  assign sum = lane_add(first_fields.a, second_fields.a, second_fields.two_lane);

  always_comb begin
    add_map = second_fields;
    add_map.konst_lo = first_fields.konst_lo || second_fields.konst_lo;
    add_map.konst_hi = first_fields.konst_hi || second_fields.konst_hi;
    add_map.a[Half-1:0] = second_fields.konst_lo ? second_fields.a[Half-1:0] : sum[Half-1:0];
    add_map.a[Width-1:Half] = second_fields.konst_hi ? second_fields.a[Width-1:Half]
                                                     : sum[Width-1:Half];
  end

  // boolean
  always_comb begin
    bool_map   = second_fields;
    bool_map.a = first_fields.a & second_fields.a;
    bool_map.b = (first_fields.b & second_fields.a) ^ second_fields.b;
  end

  // clamp: both earlier bounds pass through the later clamp
  always_comb begin
    clamp_map = second_fields;
    clamp_map.a = lane_clamp(first_fields.a, second_fields.a, second_fields.b, is_signed,
                             second_fields.two_lane);
    clamp_map.b = lane_clamp(first_fields.b, second_fields.a, second_fields.b, is_signed,
                             second_fields.two_lane);
  end

  // identity on either side gives the other map
  always_comb begin
    if (second_fields.family == FAM_NONE) begin
      composed_fields = first_fields;
    end else if (first_fields.family == FAM_NONE) begin
      composed_fields = second_fields;
    end else begin
      unique case (second_fields.family)
        FAM_ADD: composed_fields = add_map;
        FAM_BOOL: composed_fields = bool_map;
        FAM_SCLAMP, FAM_UCLAMP: composed_fields = clamp_map;
        default: composed_fields = second_fields;
      endcase
    end
  end

  assign composed_map = composed_fields;

endmodule
