module ntw_tag_pipe
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned TagCheckWidth = secded_hamming_bits(LineTagWidth + StateWidth) + 1
) (
  input logic clk,
  input logic rst_n,
  output logic sweep_done,

  // s1 lookup
  input logic s1_valid,
  input logic [SetIdxWidth-1:0] s1_set,
  input logic [LineTagWidth-1:0] s1_tag,

  // s2 result
  output logic s2_valid,
  output line_state_e [Cfg.num_ways-1:0] s2_way_state,
  output logic [Cfg.num_ways-1:0][LineTagWidth-1:0] s2_way_tag,
  output logic [Cfg.num_ways-1:0] s2_way_ce,
  output logic [Cfg.num_ways-1:0] s2_way_ue,
  output logic [Cfg.num_ways-1:0][TagCheckWidth-1:0] s2_way_syndrome,
  output logic s2_hit,
  output logic [WayIdxWidth-1:0] s2_hit_way,
  output line_state_e s2_hit_state,

  // s2 victim
  input logic [Cfg.num_ways-1:0] s2_pending_ways,
  output logic s2_victim_valid,
  output logic [WayIdxWidth-1:0] s2_victim_way,
  output logic [LineTagWidth-1:0] s2_victim_tag,
  output line_state_e s2_victim_state,

  // s2 replacement update, for the set in s2
  input logic s2_touch_valid,
  input logic [WayIdxWidth-1:0] s2_touch_way,

  // state write
  input logic wr_valid,
  input logic [SetIdxWidth-1:0] wr_set,
  input logic [WayIdxWidth-1:0] wr_way,
  input logic [LineTagWidth-1:0] wr_tag,
  input line_state_e wr_state
);

endmodule
