module ntw_bank_reply_sva
  import ntw_pkg::*;
#(
    parameter int unsigned Ports = 8,
    parameter int unsigned LaneDepth = 4,
    parameter int unsigned LineSlots = 16,
    parameter int unsigned LineShare = 6,
    parameter int unsigned ReplyStage = 7,
    localparam int unsigned SlotWidth = $clog2(LaneDepth + 1),
    localparam int unsigned LineIndexWidth = $clog2(LineSlots),
    localparam int unsigned LineCountWidth = $clog2(LineSlots + ReplyStage + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Ports-1:0] reserve,
    input logic reserve_line,
    input logic [Ports-1:0] available,
    input logic [Ports-1:0] line_available,
    input logic late_line,
    input logic [Ports-1:0] drain_urgent,
    input logic [Ports-1:0] release_s2,
    input logic [Ports-1:0] push_s7,
    input logic [Ports-1:0] push_ready,
    input logic [Ports-1:0] late_push,
    input logic [Ports-1:0] chain_push,
    input logic [Ports-1:0][SlotWidth-1:0] reserved_q,
    input logic [Ports-1:0][SlotWidth-1:0] occupied,
    input logic [Ports-1:0] lane_push,
    input logic [Ports-1:0] push_on_line,
    input lane_rsp_t [Ports-1:0] push_rsp,
    input logic [Ports-1:0] lane_pop,
    input logic [Ports-1:0] head_on_line,
    input logic [Ports-1:0][LineIndexWidth-1:0] head_line,
    input logic line_write_s7,
    input logic [Ports-1:0] claim_ports_s7,
    input logic line_write,
    input logic [LineIndexWidth-1:0] free_index,
    input logic [LineSlots-1:0][Ports-1:0] line_ports_q,
    // each stage packed as its valid bit above its ports
    input logic [ReplyStage-1:0][Ports:0] claim_q,
    input logic [LineCountWidth-1:0] line_count,
    input logic [Ports-1:0][LineCountWidth-1:0] port_line
);

  function automatic int unsigned nonzero_words(input logic [DataWidth-1:0] data);
    int unsigned count;
    count = 0;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      count += int'(data[word*WordWidth+:WordWidth] != '0);
    end
    return count;
  endfunction

  int unsigned push_words[Ports];
  int unsigned line_recount;
  int unsigned port_recount[Ports];

  // slots claimed in flight or held, recounted from the claim stages and the slots
  always_comb begin
    line_recount = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      port_recount[port] = 0;
    end
    for (int unsigned stage = 0; stage < ReplyStage; stage++) begin
      line_recount += int'(claim_q[stage][Ports]);
      for (int unsigned port = 0; port < Ports; port++) begin
        port_recount[port] += int'(claim_q[stage][port]);
      end
    end
    for (int unsigned slot = 0; slot < LineSlots; slot++) begin
      line_recount += int'(line_ports_q[slot] != '0);
      for (int unsigned port = 0; port < Ports; port++) begin
        port_recount[port] += int'(line_ports_q[slot][port]);
      end
    end
  end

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
    assert property (@(posedge clk) disable iff (!rst_n)
      late_push[port] |-> (push_on_line[port] == late_line));

    // a word entry keeps one word of the reply, so the reply must have no other
    assign push_words[port] = nonzero_words(push_rsp[port].data);
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_push[port] && !push_on_line[port] |-> push_words[port] <= 1);

    // line slots: a port's share, and a reference for every line entry in its lane
    assert property (@(posedge clk) disable iff (!rst_n) 32'(port_line[port]) <= LineShare);
    assert property (@(posedge clk) disable iff (!rst_n) 32'(port_line[port]) == port_recount[port]);
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_pop[port] && head_on_line[port] |-> line_ports_q[head_line[port]][port]);

    cover property (@(posedge clk) disable iff (!rst_n) 32'(occupied[port]) == LaneDepth);
    cover property (@(posedge clk) disable iff (!rst_n) 32'(port_line[port]) == LineShare);
  end

  // reservations only where the lane has room, and none for a port whose drain waits too long
  assert property (@(posedge clk) disable iff (!rst_n) (reserve & ~available) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (reserve & drain_urgent) == '0);
  cover property (@(posedge clk) disable iff (!rst_n) drain_urgent != '0);

  // line pool
  assert property (@(posedge clk) disable iff (!rst_n) 32'(line_count) <= LineSlots);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(line_count) == line_recount);
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve_line |-> (reserve != '0) && ((reserve & ~line_available) == '0));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(late_push));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(line_write_s7 && (late_push != '0) && late_line));
  assert property (@(posedge clk) disable iff (!rst_n) line_write_s7 |-> push_s7 == claim_ports_s7);
  assert property (@(posedge clk) disable iff (!rst_n)
    line_write |-> line_ports_q[free_index] == '0);

  cover property (@(posedge clk) disable iff (!rst_n) 32'(line_count) == LineSlots);
  cover property (@(posedge clk) disable iff (!rst_n) line_write_s7 && !$onehot(push_s7));
  cover property (@(posedge clk) disable iff (!rst_n) late_push != '0);

endmodule

bind ntw_bank_reply ntw_bank_reply_sva #(
    .Ports(Ports),
    .LaneDepth(LaneDepth),
    .LineSlots(LineSlots),
    .LineShare(LineShare),
    .ReplyStage(ReplyStage)
) u_reply_sva (
    .clk(clk),
    .rst_n(rst_n),
    .reserve(issue_reply_reserve_s0),
    .reserve_line(issue_reply_line_s0),
    .available(reply_issue_available),
    .line_available(reply_issue_line_available),
    .late_line(mshr_reply_late_line),
    .drain_urgent(drain_urgent),
    .release_s2(decide_reply_release_s2),
    .push_s7(pipe_reply_valid_s7),
    .push_ready(lane_push_ready),
    .late_push(late_push),
    .chain_push(chain_push),
    .reserved_q(reserved_q),
    .occupied(occupied),
    .lane_push(lane_push),
    .push_on_line(lane_push_on_line),
    .push_rsp(lane_push_rsp),
    .lane_pop(lane_pop),
    .head_on_line(lane_head_on_line),
    .head_line(lane_head_line),
    .line_write_s7(line_write_s7),
    .claim_ports_s7(line_claim_q[ReplyStage-1].ports),
    .line_write(line_write),
    .free_index(line_free_index),
    .line_ports_q(line_ports_q),
    .claim_q(line_claim_q),
    .line_count(line_count),
    .port_line(port_line)
);
