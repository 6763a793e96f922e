module ntw_map_rebase
  import ntw_pkg::*;
#(
    parameter  int unsigned Width   = 64,
    localparam int unsigned MapBits = 2 * Width + 6
) (
    input  logic    [MapBits-1:0] map,
    input  segment_key_t          key,
    output logic    [MapBits-1:0] rebased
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

  // A constant travels as a boolean map whose lanes are each all-constant or all-kept, so the
  // top bit of each lane of a tells the two apart. Other maps pass unchanged.
  word_map_t constant_map;
  word_map_t result;
  logic constant_lo;
  logic constant_hi;
  logic is_signed;
  logic [Half-1:0] low_lo;
  logic [Half-1:0] high_lo;
  logic [Width-Half-1:0] low_hi;
  logic [Width-Half-1:0] high_hi;

  assign constant_map = word_map_t'(map);
  assign constant_lo = !constant_map.a[Half-1];
  assign constant_hi = !constant_map.a[Width-1];
  assign is_signed = (key.family == FAM_SCLAMP);

  // clamp bounds that keep a lane
  assign low_lo = (is_signed && key.two_lane) ? {1'b1, {(Half - 1) {1'b0}}} : '0;
  assign high_lo = (is_signed && key.two_lane) ? {1'b0, {(Half - 1) {1'b1}}} : '1;
  assign low_hi = is_signed ? {1'b1, {(Width - Half - 1) {1'b0}}} : '0;
  assign high_hi = is_signed ? {1'b0, {(Width - Half - 1) {1'b1}}} : '1;

  always_comb begin
    result = constant_map;
    if (constant_map.family == FAM_BOOL) begin
      unique case (key.family)
        FAM_ADD: begin
          result.family = FAM_ADD;
          result.two_lane = key.two_lane;
          result.konst_hi = constant_hi;
          result.konst_lo = constant_lo;
          result.a[Half-1:0] = constant_lo ? constant_map.b[Half-1:0] : '0;
          result.a[Width-1:Half] = constant_hi ? constant_map.b[Width-1:Half] : '0;
          result.b = '0;
        end
        FAM_SCLAMP, FAM_UCLAMP: begin
          result.family = key.family;
          result.two_lane = key.two_lane;
          result.konst_hi = 1'b0;
          result.konst_lo = 1'b0;
          result.a[Half-1:0] = constant_lo ? constant_map.b[Half-1:0] : low_lo;
          result.a[Width-1:Half] = constant_hi ? constant_map.b[Width-1:Half] : low_hi;
          result.b[Half-1:0] = constant_lo ? constant_map.b[Half-1:0] : high_lo;
          result.b[Width-1:Half] = constant_hi ? constant_map.b[Width-1:Half] : high_hi;
        end
        default: ;
      endcase
    end
  end

  assign rebased = result;

endmodule
