module ntw_map_clamp #(
    parameter int unsigned Width = 64
) (
    input logic [Width-1:0] value,
    input logic [Width-1:0] low,
    input logic [Width-1:0] high,
    input logic is_signed,
    input logic two_lane,
    output logic [Width-1:0] result
);

  localparam int unsigned Half = Width / 2;

  // less-than per lane; in word mode both bits carry the word result
  function automatic logic [1:0] lane_less(input logic [Width-1:0] left,
                                           input logic [Width-1:0] right,
                                           input logic signed_compare, input logic split_lanes);
    logic less_hi;
    logic equal_hi;
    logic less_lo;
    logic less_word;
    less_hi = signed_compare ? ($signed(left[Width-1:Half]) < $signed(right[Width-1:Half])) :
        (left[Width-1:Half] < right[Width-1:Half]);
    equal_hi = (left[Width-1:Half] == right[Width-1:Half]);
    less_lo = (signed_compare && split_lanes) ?
        ($signed(left[Half-1:0]) < $signed(right[Half-1:0])) : (left[Half-1:0] < right[Half-1:0]);
    less_word = less_hi || (equal_hi && less_lo);
    return split_lanes ? {less_hi, less_lo} : {2{less_word}};
  endfunction

  logic [1:0] below;
  logic [1:0] above;

  // low <= high, so at most one bound applies
  assign below = lane_less(value, low, is_signed, two_lane);
  assign above = lane_less(high, value, is_signed, two_lane);
  assign result[Half-1:0] = below[0] ? low[Half-1:0]
                                     : (above[0] ? high[Half-1:0] : value[Half-1:0]);
  assign result[Width-1:Half] = below[1] ? low[Width-1:Half]
                              : (above[1] ? high[Width-1:Half] : value[Width-1:Half]);

endmodule
