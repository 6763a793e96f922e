// proof stand-in for ntw_data_array: the read timing of the real array with zero data, no
// check-bit errors and a write buffer that never fills, so the data path adds no state
module ntw_data_array
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned WbDepth = 8,
    parameter int unsigned WbHoldMargin = 6
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic s1_op_valid,
    input logic [SetIdxWidth-1:0] s1_set,
    input logic s2_op_valid,
    input logic s2_rd_valid,
    input logic [SetIdxWidth-1:0] s2_rd_set,
    input logic [WayIdxWidth-1:0] s2_rd_way,

    output logic s4_rd_valid,
    output logic [DataWidth-1:0] s4_rd_data,
    output logic [WordsPerLine-1:0] s4_rd_ce,
    output logic [WordsPerLine-1:0] s4_rd_ue,
    output logic [WordsPerLine-1:0][EccWidth-1:0] s4_rd_syndrome,
    output logic [WordsPerLine-1:0] s4_rd_poison,

    input logic wr_valid,
    input logic [SetIdxWidth-1:0] wr_set,
    input logic [WayIdxWidth-1:0] wr_way,
    input logic [WordsPerLine-1:0] wr_word_mask,
    input logic [DataWidth-1:0] wr_data,
    input logic [WordsPerLine-1:0] wr_poison,
    output logic wb_almost_full
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic s3_valid_q;
  logic s4_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_rd_valid;
      s4_valid_q <= s3_valid_q;
    end
  end

  assign s4_rd_valid = s4_valid_q;
  assign s4_rd_data = '0;
  assign s4_rd_ce = '0;
  assign s4_rd_ue = '0;
  assign s4_rd_syndrome = '0;
  assign s4_rd_poison = '0;
  assign wb_almost_full = 1'b0;

endmodule
