module ntw_map_constant
  import ntw_pkg::*;
#(
    parameter  int unsigned Width   = 64,
    localparam int unsigned MapBits = 2 * Width + 6
) (
    input  logic [MapBits-1:0] map,
    output logic               constant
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

  assign map_fields = word_map_t'(map);

  // the lane mode does not change whether a map is constant
  logic unused_two_lane;
  assign unused_two_lane = map_fields.two_lane;

  // a map that ignores the old value over the whole word
  always_comb begin
    unique case (map_fields.family)
      FAM_ADD: constant = map_fields.konst_hi && map_fields.konst_lo;
      FAM_BOOL: constant = (map_fields.a == '0);
      FAM_SCLAMP, FAM_UCLAMP: constant = (map_fields.a == map_fields.b);
      default: constant = 1'b0;
    endcase
  end

endmodule
