module ntw_fp32_add_sva (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid,
    input logic [31:0] out_sum
);

  localparam int unsigned Latency = 3;

  // fixed latency, no loss
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Latency out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##Latency !out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  // every nan leaves as the default nan
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && (out_sum[30:23] == 8'hff) && (out_sum[22:0] != '0)) |-> (out_sum == 32'h7fc00000));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_sum));

endmodule

bind ntw_fp32_add ntw_fp32_add_sva u_fp32_add_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid),
    .out_sum(out_sum)
);
