module ntw_bank_reply
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    // a slot is held from s0 until the port takes the response, about nine cycles, so ten
    // slots let a port be answered every cycle
    parameter int unsigned LaneDepth = 10,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned SlotWidth = $clog2(LaneDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // slots taken at s0 and handed back at s2
    input  logic [Ports-1:0] issue_reply_reserve_s0,
    input  logic [Ports-1:0] decide_reply_release_s2,
    output logic [Ports-1:0] reply_issue_available,

    // reserved responses from s7
    input logic [Ports-1:0] pipe_reply_valid_s7,
    input lane_rsp_t [Ports-1:0] pipe_reply_rsp_s7,

    // late reads of the mshr file, then chain replies, take a free slot in a cycle without an
    // s7 push
    input logic [Ports-1:0] mshr_reply_late_valid,
    output logic [Ports-1:0] reply_mshr_late_ready,
    input lane_rsp_t mshr_reply_late_rsp,
    input logic [Ports-1:0] chain_reply_valid,
    output logic [Ports-1:0] reply_chain_ready,
    input lane_rsp_t [Ports-1:0] chain_reply_rsp,

    // lanes
    output logic [Ports-1:0] bank_port_rsp_valid,
    input logic [Ports-1:0] port_bank_rsp_ready,
    output lane_rsp_t [Ports-1:0] bank_port_rsp
);

  logic [Ports-1:0][SlotWidth-1:0] reserved_q;
  logic [Ports-1:0][SlotWidth-1:0] occupied;
  logic [Ports-1:0] lane_room;
  logic [Ports-1:0] late_push;
  logic [Ports-1:0] chain_push;
  // read only by the bound checker, since reservations keep a lane from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ports-1:0] lane_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar port = 0; port < Ports; port++) begin : g_lane
    assign reply_issue_available[port] = (32'(reserved_q[port]) + 32'(occupied[port])) < LaneDepth;

    // one slot is kept back for a reservation made at s0 in the same cycle
    assign lane_room[port] = !pipe_reply_valid_s7[port]
        && ((32'(reserved_q[port]) + 32'(occupied[port]) + 1) < LaneDepth);
    assign reply_mshr_late_ready[port] = lane_room[port];
    assign late_push[port] = mshr_reply_late_valid[port] && lane_room[port];
    assign reply_chain_ready[port] = lane_room[port] && !mshr_reply_late_valid[port];
    assign chain_push[port] = chain_reply_valid[port] && reply_chain_ready[port];

    // a reservation ends either at s2 or when its response is pushed at s7
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserved_q[port] <= '0;
      end else if (issue_reply_reserve_s0[port] || decide_reply_release_s2[port]
                   || pipe_reply_valid_s7[port]) begin
        reserved_q[port] <= reserved_q[port] + SlotWidth'(issue_reply_reserve_s0[port])
            - SlotWidth'(decide_reply_release_s2[port]) - SlotWidth'(pipe_reply_valid_s7[port]);
      end
    end

    ntw_fifo #(
        .T(lane_rsp_t),
        .Depth(LaneDepth)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(pipe_reply_valid_s7[port] || late_push[port] || chain_push[port]),
        .push_ready(lane_push_ready[port]),
        .push_data(pipe_reply_valid_s7[port] ? pipe_reply_rsp_s7[port]
                   : (late_push[port] ? mshr_reply_late_rsp : chain_reply_rsp[port])),
        .pop_valid(bank_port_rsp_valid[port]),
        .pop_ready(port_bank_rsp_ready[port]),
        .pop_data(bank_port_rsp[port]),
        .count(occupied[port])
    );
  end

endmodule
