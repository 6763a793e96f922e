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

  typedef struct packed {
    family_e family;
    logic two_lane;
    logic konst_hi;
    logic konst_lo;
    logic [Width-1:0] a;
    logic [Width-1:0] b;
  } word_map_t;

  word_map_t map_fields;
  logic is_signed;
  logic [Width-1:0] add_result;
  logic [Width-1:0] bool_result;
  logic [Width-1:0] clamp_result;

  assign map_fields = word_map_t'(map);
  assign is_signed  = (map_fields.family == FAM_SCLAMP);

  // add and constant
  ntw_map_add #(
      .Width(Width)
  ) u_add (
      .value(value),
      .addend(map_fields.a),
      .two_lane(map_fields.two_lane),
      .konst_hi(map_fields.konst_hi),
      .konst_lo(map_fields.konst_lo),
      .result(add_result)
  );

  // boolean
  assign bool_result = (value & map_fields.a) ^ map_fields.b;

  // clamp
  ntw_map_clamp #(
      .Width(Width)
  ) u_clamp (
      .value(value),
      .low(map_fields.a),
      .high(map_fields.b),
      .is_signed(is_signed),
      .two_lane(map_fields.two_lane),
      .result(clamp_result)
  );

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
