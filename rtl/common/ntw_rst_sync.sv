module ntw_rst_sync #(
  parameter int unsigned Stages = 2
) (
  input logic clk,
  input logic rst_n,
  output logic rst_n_sync
);

  logic [Stages-1:0] sync_q;

  // asynchronous assertion, synchronous release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[Stages-1];

endmodule
