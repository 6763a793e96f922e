module ntw_atomic_alu
  import ntw_pkg::*;
#(
  parameter int unsigned Width = 64,
  parameter int unsigned Inputs = 8,
  parameter int unsigned KeyWidth = SetIdxWidth + WayIdxWidth + WordIdxWidth,
  localparam int unsigned MapBits = 2 * Width + 6
) (
  input logic clk,
  input logic rst_n,

  // s5 apply
  input logic s5_valid,
  input alu_kind_e s5_kind,
  input logic [KeyWidth-1:0] s5_word_key,
  input logic [Width-1:0] s5_word,
  input logic s5_poison,
  input logic [MapBits-1:0] s5_map,
  input logic [Width-1:0] s5_cas_compare,
  input logic [Width-1:0] s5_cas_swap,
  input logic s5_size64,
  input logic s5_half,
  input logic [31:0] s5_fadd_operand,

  // s6 word result
  output logic s6_valid,
  output logic [Width-1:0] s6_start_value,
  output logic [Width-1:0] s6_result,
  output logic s6_poison,
  output logic s6_result_poison,
  output logic s6_write,

  // s6 reply appliers, registered into s7
  input logic [Inputs-1:0] s6_member_valid,
  input logic [Inputs-1:0][MapBits-1:0] s6_prefix_map,
  output logic [Inputs-1:0] s7_reply_valid,
  output logic [Inputs-1:0][Width-1:0] s7_reply,
  output logic s7_poison,

  // fp32 add in flight and its result
  output logic [FaddLatency-1:0] fadd_busy,
  output logic [FaddLatency-1:0][KeyWidth-1:0] fadd_busy_key,
  output logic fadd_done_valid,
  output logic [KeyWidth-1:0] fadd_done_key,
  output logic [Width-1:0] fadd_done_word,
  output logic fadd_done_poison
);

endmodule
