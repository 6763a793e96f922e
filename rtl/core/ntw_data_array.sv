module ntw_data_array
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  parameter int unsigned WbDepth = 8,
  parameter int unsigned WbHoldMargin = 6
) (
  input logic clk,
  input logic rst_n,

  // s2 read request
  input logic s2_rd_valid,
  input logic [SetIdxWidth-1:0] s2_rd_set,
  input logic [WayIdxWidth-1:0] s2_rd_way,

  // s4 read data
  output logic s4_rd_valid,
  output logic [DataWidth-1:0] s4_rd_data,
  output logic [WordsPerLine-1:0] s4_rd_ce,
  output logic [WordsPerLine-1:0] s4_rd_ue,
  output logic [WordsPerLine-1:0][EccWidth-1:0] s4_rd_syndrome,
  output logic [WordsPerLine-1:0] s4_rd_poison,

  // write, full 64-bit words only
  input logic wr_valid,
  input logic [SetIdxWidth-1:0] wr_set,
  input logic [WayIdxWidth-1:0] wr_way,
  input logic [WordsPerLine-1:0] wr_word_mask,
  input logic [DataWidth-1:0] wr_data,
  input logic [WordsPerLine-1:0] wr_poison,
  output logic wb_almost_full
);

endmodule
