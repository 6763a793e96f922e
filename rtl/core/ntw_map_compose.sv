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

  typedef struct packed {
    family_e family;
    logic two_lane;
    logic konst_hi;
    logic konst_lo;
    logic [Width-1:0] a;
    logic [Width-1:0] b;
  } word_map_t;

  word_map_t first_fields;
  word_map_t second_fields;
  word_map_t add_map;
  word_map_t bool_map;
  word_map_t clamp_map;
  word_map_t composed_fields;
  logic [Width-1:0] add_a;
  logic [Width-1:0] clamp_a;
  logic [Width-1:0] clamp_b;
  logic is_signed;

  assign first_fields = word_map_t'(first_map);
  assign second_fields = word_map_t'(second_map);
  assign is_signed = (second_fields.family == FAM_SCLAMP);

  // add: a later constant wins, an earlier one absorbs the later addend
  ntw_map_add #(
      .Width(Width)
  ) u_add (
      .value(first_fields.a),
      .addend(second_fields.a),
      .two_lane(second_fields.two_lane),
      .konst_hi(second_fields.konst_hi),
      .konst_lo(second_fields.konst_lo),
      .result(add_a)
  );

  always_comb begin
    add_map = second_fields;
    add_map.konst_lo = first_fields.konst_lo || second_fields.konst_lo;
    add_map.konst_hi = first_fields.konst_hi || second_fields.konst_hi;
    add_map.a = add_a;
  end

  // boolean
  always_comb begin
    bool_map   = second_fields;
    bool_map.a = first_fields.a & second_fields.a;
    bool_map.b = (first_fields.b & second_fields.a) ^ second_fields.b;
  end

  // clamp: both earlier bounds pass through the later clamp
  ntw_map_clamp #(
      .Width(Width)
  ) u_clamp_a (
      .value(first_fields.a),
      .low(second_fields.a),
      .high(second_fields.b),
      .is_signed(is_signed),
      .two_lane(second_fields.two_lane),
      .result(clamp_a)
  );

  ntw_map_clamp #(
      .Width(Width)
  ) u_clamp_b (
      .value(first_fields.b),
      .low(second_fields.a),
      .high(second_fields.b),
      .is_signed(is_signed),
      .two_lane(second_fields.two_lane),
      .result(clamp_b)
  );

  always_comb begin
    clamp_map   = second_fields;
    clamp_map.a = clamp_a;
    clamp_map.b = clamp_b;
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
