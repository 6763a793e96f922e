module ntw_bank_reply_sva #(
    parameter int unsigned Ports = 8,
    parameter int unsigned LaneDepth = 4,
    localparam int unsigned SlotWidth = $clog2(LaneDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Ports-1:0] reserve,
    input logic [Ports-1:0] release_s2,
    input logic [Ports-1:0] push_s7,
    input logic [Ports-1:0] push_ready,
    input logic [Ports-1:0] late_push,
    input logic [Ports-1:0] chain_push,
    input logic [Ports-1:0][SlotWidth-1:0] reserved_q,
    input logic [Ports-1:0][SlotWidth-1:0] occupied
);

  for (genvar port = 0; port < Ports; port++) begin : g_lane
    // reservations never go negative and always cover the lane
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(reserved_q[port]) + 32'(occupied[port])) <= LaneDepth);
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(reserved_q[port]) + 32'(reserve[port]))
          >= (32'(release_s2[port]) + 32'(push_s7[port])));
    assert property (@(posedge clk) disable iff (!rst_n) push_s7[port] |-> push_ready[port]);
    assert property (@(posedge clk) disable iff (!rst_n) chain_push[port] |-> push_ready[port]);
    assert property (@(posedge clk) disable iff (!rst_n) !(chain_push[port] && push_s7[port]));
    assert property (@(posedge clk) disable iff (!rst_n) late_push[port] |-> push_ready[port]);
    assert property (@(posedge clk) disable iff (!rst_n)
      late_push[port] |-> !push_s7[port] && !chain_push[port]);

    cover property (@(posedge clk) disable iff (!rst_n) 32'(occupied[port]) == LaneDepth);
  end

endmodule

bind ntw_bank_reply ntw_bank_reply_sva #(
    .Ports(Ports),
    .LaneDepth(LaneDepth)
) u_reply_sva (
    .clk(clk),
    .rst_n(rst_n),
    .reserve(issue_reply_reserve_s0),
    .release_s2(decide_reply_release_s2),
    .push_s7(pipe_reply_valid_s7),
    .push_ready(lane_push_ready),
    .late_push(late_push),
    .chain_push(chain_push),
    .reserved_q(reserved_q),
    .occupied(occupied)
);
