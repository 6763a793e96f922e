module ntw_rst_sync #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Copies = 1
) (
    input logic clk,
    input logic rst_n,
    output logic [Copies-1:0] rst_n_sync
);

  localparam int unsigned FrontStages = Stages - 1;

  logic [FrontStages-1:0] sync_q;
  logic [Copies-1:0] copy_q;

  // asynchronous assertion, synchronous release
  //
  // The last stage has a flop per copy, so each unit's reset net starts at a
  // flop of its own and is timed like any other input of the unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
      copy_q <= '0;
    end else begin
      sync_q[0] <= 1'b1;
      for (int stage = 1; stage < FrontStages; stage++) begin
        sync_q[stage] <= sync_q[stage-1];
      end
      copy_q <= {Copies{sync_q[FrontStages-1]}};
    end
  end

  assign rst_n_sync = copy_q;

endmodule
