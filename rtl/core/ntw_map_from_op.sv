module ntw_map_from_op
  import ntw_pkg::*;
#(
    parameter  int unsigned Width   = 64,
    localparam int unsigned MapBits = 2 * Width + 6
) (
    input opcode_e op,
    input logic size64,
    input logic half,
    // a 32-bit operand sits in its own half of the word
    input logic [Width-1:0] operand,
    output logic [MapBits-1:0] map,
    output family_e key_family,
    output logic key_two_lane,
    output logic flexible,
    output logic narrow_constant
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

  word_map_t map_fields;
  logic [Width-1:0] lane_mask;
  logic [Width-1:0] narrow_value;
  logic [Width-1:0] value;
  logic [Width-1:0] keep_mask;
  logic [Width-1:0] signed_low;
  logic [Width-1:0] signed_high;
  logic [Width-1:0] unsigned_high;

  // operand and the bits it owns
  assign lane_mask = half ? {{(Width - Half) {1'b1}}, {Half{1'b0}}}
                          : {{(Width - Half) {1'b0}}, {Half{1'b1}}};
  assign narrow_value = operand & lane_mask;
  assign value = size64 ? operand : narrow_value;
  assign keep_mask = size64 ? '0 : ~lane_mask;

  // full-range clamp bounds; a 32-bit clamp leaves the other lane at full range
  assign signed_low = size64 ? {1'b1, {(Width - 1) {1'b0}}} : {2{1'b1, {(Half - 1) {1'b0}}}};
  assign signed_high = ~signed_low;
  assign unsigned_high = '1;

  always_comb begin
    map_fields = '0;
    map_fields.family = FAM_NONE;
    map_fields.two_lane = !size64;
    flexible = 1'b0;
    narrow_constant = 1'b0;
    unique case (op)
      OP_ADD: begin
        map_fields.family = FAM_ADD;
        map_fields.a = value;
      end

      // boolean maps are keyed as one lane at either size
      OP_AND: begin
        map_fields.family = FAM_BOOL;
        map_fields.two_lane = 1'b0;
        map_fields.a = value | keep_mask;
      end
      OP_OR: begin
        map_fields.family = FAM_BOOL;
        map_fields.two_lane = 1'b0;
        map_fields.a = ~value;
        map_fields.b = value;
      end
      OP_XOR: begin
        map_fields.family = FAM_BOOL;
        map_fields.two_lane = 1'b0;
        map_fields.a = '1;
        map_fields.b = value;
      end

      OP_SMIN: begin
        map_fields.family = FAM_SCLAMP;
        map_fields.a = signed_low;
        map_fields.b = value | (signed_high & keep_mask);
      end
      OP_SMAX: begin
        map_fields.family = FAM_SCLAMP;
        map_fields.a = value | (signed_low & keep_mask);
        map_fields.b = signed_high;
      end
      OP_UMIN: begin
        map_fields.family = FAM_UCLAMP;
        map_fields.b = value | keep_mask;
      end
      OP_UMAX: begin
        map_fields.family = FAM_UCLAMP;
        map_fields.a = value;
        map_fields.b = unsigned_high;
      end

      // constants are carried as boolean maps until their segment is known
      OP_STORE, OP_SWAP: begin
        map_fields.family = FAM_BOOL;
        map_fields.two_lane = 1'b0;
        map_fields.a = keep_mask;
        map_fields.b = value;
        flexible = 1'b1;
        narrow_constant = !size64;
      end

      default: begin
        map_fields.two_lane = 1'b0;
        flexible = 1'b1;
      end
    endcase
  end

  assign map = map_fields;
  assign key_family = map_fields.family;
  assign key_two_lane = map_fields.two_lane;

endmodule
