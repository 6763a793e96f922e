module ntw_rr_arb_hold #(
    parameter int unsigned Width = 4,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [Width-1:0] request,
    output logic valid,
    input logic ready,
    output logic [IndexWidth-1:0] index
);

  logic [Width-1:0] grant;
  logic [IndexWidth-1:0] grant_index;
  logic locked_q;
  logic [IndexWidth-1:0] locked_index_q;

  assign valid = (request != '0);

  ntw_rr_arb #(
      .Width(Width)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(valid && ready),
      .grant(grant)
  );

  always_comb begin
    grant_index = '0;
    for (int unsigned source = 0; source < Width; source++) begin
      if (grant[source]) begin
        grant_index |= IndexWidth'(source);
      end
    end
  end

  // a stalled winner stays on the channel until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      locked_index_q <= '0;
    end else begin
      locked_q <= valid && !ready;
      if (valid && !ready) begin
        locked_index_q <= index;
      end
    end
  end

  assign index = locked_q ? locked_index_q : grant_index;

endmodule
