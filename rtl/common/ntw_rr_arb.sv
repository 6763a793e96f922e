module ntw_rr_arb #(
  parameter int unsigned Width = 4
) (
  input logic clk,
  input logic rst_n,
  input logic [Width-1:0] request,
  input logic advance,
  output logic [Width-1:0] grant
);

  logic [Width-1:0] mask_q;
  logic [Width-1:0] masked_request;
  logic [Width-1:0] masked_grant;
  logic [Width-1:0] plain_grant;

  assign masked_request = request & mask_q;

  // lowest set bit of each candidate vector
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request & (~request + 1'b1);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  // ports above the last winner go first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
