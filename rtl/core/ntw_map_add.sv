module ntw_map_add #(
    parameter int unsigned Width = 64
) (
    input logic [Width-1:0] value,
    input logic [Width-1:0] addend,
    input logic two_lane,
    input logic konst_hi,
    input logic konst_lo,
    output logic [Width-1:0] result
);

  localparam int unsigned Half = Width / 2;

  logic [Half:0] sum_lo;
  logic [Width-Half-1:0] sum_hi;

  // one adder, carry cut between the lanes in two-lane mode
  assign sum_lo = {1'b0, value[Half-1:0]} + {1'b0, addend[Half-1:0]};
  assign sum_hi = value[Width-1:Half] + addend[Width-1:Half] + {{(Width - Half - 1) {1'b0}},
                                                                sum_lo[Half] && !two_lane};

  // a constant lane takes the addend itself
  assign result[Half-1:0] = konst_lo ? addend[Half-1:0] : sum_lo[Half-1:0];
  assign result[Width-1:Half] = konst_hi ? addend[Width-1:Half] : sum_hi;

endmodule
