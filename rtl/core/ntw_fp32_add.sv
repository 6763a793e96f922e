module ntw_fp32_add
  import ntw_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic [31:0] in_a,
  input logic [31:0] in_b,
  output logic out_valid,
  output logic [31:0] out_sum
);

endmodule
