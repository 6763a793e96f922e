module fakeram7_2048x39 (
  input logic clk,
  input logic ce_in,
  input logic we_in,
  input logic [10:0] addr_in,
  input logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  logic [38:0] memory_q[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
  end

  // a write leaves the output as it was
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory_q[addr_in];
    end
  end

endmodule
