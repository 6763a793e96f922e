module ntw_bank_reply
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    // a slot is held from s0 until the port takes the response, about nine cycles, so ten
    // slots let a port be answered every cycle
    parameter int unsigned LaneDepth = 10,
    // ten line slots carry one read per cycle, and six more keep that rate while one port holds
    // its full share
    parameter int unsigned LineSlots = 16,
    parameter int unsigned LineShare = 6,
    // cycles a stored or chain reply waits before its port's reservations stop for it
    parameter int unsigned DrainWait = 16,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned SlotWidth = $clog2(LaneDepth + 1),
    localparam int unsigned LineIndexWidth = $clog2(LineSlots),
    localparam int unsigned ReplyStage = 7,
    localparam int unsigned LineCountWidth = $clog2(LineSlots + ReplyStage + 1),
    localparam int unsigned WaitWidth = $clog2(DrainWait + 1)
) (
    input logic clk,
    input logic rst_n,

    // slots taken at s0 and handed back at s2
    input logic [Ports-1:0] issue_reply_reserve_s0,
    input logic issue_reply_line_s0,
    input logic [Ports-1:0] decide_reply_release_s2,
    output logic [Ports-1:0] reply_issue_available,
    output logic [Ports-1:0] reply_issue_line_available,

    // reserved responses from s7
    input logic [Ports-1:0] pipe_reply_valid_s7,
    input lane_rsp_t [Ports-1:0] pipe_reply_rsp_s7,

    // stored replies of the mshr file, then chain replies, take a free entry in a cycle without
    // an s7 push
    input logic [Ports-1:0] mshr_reply_late_valid,
    output logic [Ports-1:0] reply_mshr_late_ready,
    input lane_rsp_t mshr_reply_late_rsp,
    input logic mshr_reply_late_line,
    input logic [Ports-1:0] mshr_reply_late_pending,
    input logic [Ports-1:0] chain_reply_valid,
    output logic [Ports-1:0] reply_chain_ready,
    input lane_rsp_t [Ports-1:0] chain_reply_rsp,

    // lanes
    output logic [Ports-1:0] bank_port_rsp_valid,
    input logic [Ports-1:0] port_bank_rsp_ready,
    output lane_rsp_t [Ports-1:0] bank_port_rsp
);

  localparam int unsigned ReleaseStage = 2;

  typedef struct packed {
    logic [ReqTagWidth-1:0] tag;
    status_e status;
    logic on_line;
    logic [LineIndexWidth-1:0] line;
    logic [WordIdxWidth-1:0] position;
    logic [WordWidth-1:0] word;
  } reply_entry_t;

  typedef struct packed {
    logic valid;
    logic [Ports-1:0] ports;
  } line_claim_t;

  // A word reply has at most one nonzero word, so the OR of its words and the OR of their
  // positions carry it whole.
  function automatic reply_entry_t pack_word(input lane_rsp_t rsp);
    reply_entry_t entry;
    entry = '0;
    entry.tag = rsp.tag;
    entry.status = rsp.status;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      entry.word = entry.word | rsp.data[word*WordWidth+:WordWidth];
      if (rsp.data[word*WordWidth+:WordWidth] != '0) begin
        entry.position = entry.position | WordIdxWidth'(word);
      end
    end
    return entry;
  endfunction

  function automatic logic [DataWidth-1:0] place_word(input logic [WordWidth-1:0] word_value,
                                                      input logic [WordIdxWidth-1:0] position);
    logic [DataWidth-1:0] data;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      data[word*WordWidth+:WordWidth] = (position == WordIdxWidth'(word)) ? word_value : '0;
    end
    return data;
  endfunction

  // word lanes
  logic [Ports-1:0][SlotWidth-1:0] reserved_q;
  logic [Ports-1:0][SlotWidth-1:0] occupied;
  logic [Ports-1:0] lane_room;
  logic [Ports-1:0] late_push;
  logic [Ports-1:0] chain_push;
  logic [Ports-1:0] lane_push;
  lane_rsp_t [Ports-1:0] lane_push_rsp;
  reply_entry_t [Ports-1:0] lane_push_entry;
  logic [Ports-1:0] lane_push_on_line;
  reply_entry_t [Ports-1:0] lane_head;
  logic [Ports-1:0] lane_head_on_line;
  logic [Ports-1:0][LineIndexWidth-1:0] lane_head_line;
  logic [Ports-1:0] lane_pop;
  // read only by the bound checker, since reservations keep a lane from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ports-1:0] lane_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // line slots
  line_claim_t [ReplyStage-1:0] line_claim_q;
  line_claim_t [ReplyStage-1:0] line_claim_next;
  logic [LineSlots-1:0][Ports-1:0] line_ports_q;
  logic [LineSlots-1:0][Ports-1:0] line_ports_next;
  logic [LineSlots-1:0][DataWidth-1:0] line_data_q;
  logic [LineSlots-1:0] line_busy;
  logic [LineIndexWidth-1:0] line_free_index;
  logic line_write_s7;
  logic line_write_late;
  logic line_write;
  logic [DataWidth-1:0] line_write_data;
  logic [Ports-1:0] line_write_ports;
  logic [LineCountWidth-1:0] line_prior_q;
  logic [LineCountWidth-1:0] line_prior_next;
  logic [Ports-1:0][LineCountWidth-1:0] port_prior_q;
  logic [Ports-1:0][LineCountWidth-1:0] port_prior_next;
  logic [LineCountWidth-1:0] line_count;
  logic [Ports-1:0][LineCountWidth-1:0] port_line;
  logic line_late_room;

  // drain priority
  logic [Ports-1:0][WaitWidth-1:0] drain_wait_q;
  logic [Ports-1:0][WaitWidth-1:0] drain_wait_next;
  logic [Ports-1:0] drain_waiting;
  logic [Ports-1:0] port_held_q;
  logic [Ports-1:0] drain_urgent;
  logic store_urgent;
  logic line_keep;

  // reservations
  for (genvar port = 0; port < Ports; port++) begin : g_available
    assign reply_issue_available[port] = !drain_urgent[port]
        && ((32'(reserved_q[port]) + 32'(occupied[port])) < LaneDepth);
    assign reply_issue_line_available[port] = !store_urgent && (32'(line_count) < LineSlots)
        && (32'(port_line[port]) < LineShare);
  end

  // A port answered at s7 every cycle would keep its stored and chain replies out for good. Once
  // one has waited DrainWait cycles, the port takes no reservation, and for a stored reply no
  // operation claims a line slot, until the reply is pushed. The count and the priority pause
  // while the port refuses a response, because a held port would otherwise stop every line
  // read of the bank.
  for (genvar port = 0; port < Ports; port++) begin : g_drain_wait
    assign drain_waiting[port] = (mshr_reply_late_pending[port] || chain_reply_valid[port])
        && !late_push[port] && !chain_push[port];
    always_comb begin
      if (!drain_waiting[port]) begin
        drain_wait_next[port] = '0;
      end else if (port_held_q[port] || (32'(drain_wait_q[port]) == DrainWait)) begin
        drain_wait_next[port] = drain_wait_q[port];
      end else begin
        drain_wait_next[port] = drain_wait_q[port] + 1'b1;
      end
    end
    assign drain_urgent[port] = (32'(drain_wait_q[port]) == DrainWait) && !port_held_q[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_wait_q[port] <= '0;
        port_held_q[port]  <= 1'b0;
      end else begin
        if (drain_wait_next[port] != drain_wait_q[port]) begin
          drain_wait_q[port] <= drain_wait_next[port];
        end
        port_held_q[port] <= bank_port_rsp_valid[port] && !port_bank_rsp_ready[port];
      end
    end
  end

  assign store_urgent = ((drain_urgent & mshr_reply_late_pending) != '0);

  // Stored lines take a line slot in a cycle without an s7 line, and one slot of the pool and of
  // the port's share is kept back for a claim made at s0 in the same cycle unless claims are
  // stopped. Stored words need no line slot.
  assign line_write_s7 = line_claim_q[ReplyStage-1].valid;
  assign line_keep = !store_urgent;
  assign line_late_room = !line_write_s7 && ((32'(line_count) + 32'(line_keep)) < LineSlots);

  for (genvar port = 0; port < Ports; port++) begin : g_lane
    assign lane_room[port] = !pipe_reply_valid_s7[port]
        && ((32'(reserved_q[port]) + 32'(occupied[port]) + 1) < LaneDepth);
    assign reply_mshr_late_ready[port] = lane_room[port] && (!mshr_reply_late_line
        || (line_late_room && ((32'(port_line[port]) + 32'(line_keep)) < LineShare)));
    assign late_push[port] = mshr_reply_late_valid[port] && reply_mshr_late_ready[port];
    assign reply_chain_ready[port] = lane_room[port] && !mshr_reply_late_valid[port];
    assign chain_push[port] = chain_reply_valid[port] && reply_chain_ready[port];
    assign lane_push[port] = pipe_reply_valid_s7[port] || late_push[port] || chain_push[port];
    assign lane_push_on_line[port] = pipe_reply_valid_s7[port] ? line_write_s7
        : (late_push[port] && mshr_reply_late_line);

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

    // lane entry
    always_comb begin
      if (pipe_reply_valid_s7[port]) begin
        lane_push_rsp[port] = pipe_reply_rsp_s7[port];
      end else if (late_push[port]) begin
        lane_push_rsp[port] = mshr_reply_late_rsp;
      end else begin
        lane_push_rsp[port] = chain_reply_rsp[port];
      end
      lane_push_entry[port] = pack_word(lane_push_rsp[port]);
      lane_push_entry[port].on_line = lane_push_on_line[port];
      lane_push_entry[port].line = line_free_index;
    end

    ntw_fifo #(
        .T(reply_entry_t),
        .Depth(LaneDepth)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(lane_push[port]),
        .push_ready(lane_push_ready[port]),
        .push_data(lane_push_entry[port]),
        .pop_valid(bank_port_rsp_valid[port]),
        .pop_ready(port_bank_rsp_ready[port]),
        .pop_data(lane_head[port]),
        .count(occupied[port])
    );

    assign lane_pop[port] = bank_port_rsp_valid[port] && port_bank_rsp_ready[port];
    assign lane_head_on_line[port] = lane_head[port].on_line;
    assign lane_head_line[port] = lane_head[port].line;

    // response
    always_comb begin
      bank_port_rsp[port].tag = lane_head[port].tag;
      bank_port_rsp[port].status = lane_head[port].status;
      bank_port_rsp[port].data = lane_head_on_line[port]
          ? line_data_q[lane_head_line[port]]
          : place_word(lane_head[port].word, lane_head[port].position);
    end
  end

  // line claims from s0 to s7, with the ports released at s2 dropped
  always_comb begin
    line_claim_next[0].valid = issue_reply_line_s0 && (issue_reply_reserve_s0 != '0);
    line_claim_next[0].ports = line_claim_next[0].valid ? issue_reply_reserve_s0 : '0;
    for (int unsigned stage = 1; stage < ReplyStage; stage++) begin
      line_claim_next[stage] = line_claim_q[stage-1];
    end
    line_claim_next[ReleaseStage].ports =
        line_claim_q[ReleaseStage-1].ports & ~decide_reply_release_s2;
    line_claim_next[ReleaseStage].valid = line_claim_q[ReleaseStage-1].valid
        && (line_claim_next[ReleaseStage].ports != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_claim_q <= '0;
    end else begin
      line_claim_q <= line_claim_next;
    end
  end

  // free slot and write
  always_comb begin
    line_free_index = '0;
    for (int slot = LineSlots - 1; slot >= 0; slot--) begin
      line_busy[slot] = (line_ports_q[slot] != '0);
      if (!line_busy[slot]) begin
        line_free_index = LineIndexWidth'(slot);
      end
    end
  end

  // the s7 ports of a line operation all carry the same line, so the lowest one is taken
  always_comb begin
    line_write_data = mshr_reply_late_rsp.data;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (line_claim_q[ReplyStage-1].ports[port]) begin
        line_write_data = pipe_reply_rsp_s7[port].data;
      end
    end
  end

  assign line_write_late = (late_push != '0) && mshr_reply_late_line;
  assign line_write = line_write_s7 || line_write_late;
  assign line_write_ports = line_write_s7 ? pipe_reply_valid_s7 : late_push;

  for (genvar slot = 0; slot < LineSlots; slot++) begin : g_line
    always_ff @(posedge clk) begin
      if (line_write && (line_free_index == LineIndexWidth'(slot))) begin
        line_data_q[slot] <= line_write_data;
      end
    end

    // a slot is free once every port it answers has taken its response
    always_comb begin
      line_ports_next[slot] = line_ports_q[slot];
      for (int unsigned port = 0; port < Ports; port++) begin
        if (lane_pop[port] && lane_head_on_line[port]
            && (lane_head_line[port] == LineIndexWidth'(slot))) begin
          line_ports_next[slot][port] = 1'b0;
        end
      end
      if (line_write && (line_free_index == LineIndexWidth'(slot))) begin
        line_ports_next[slot] = line_write_ports;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_ports_q[slot] <= '0;
      end else if (line_ports_next[slot] != line_ports_q[slot]) begin
        line_ports_q[slot] <= line_ports_next[slot];
      end
    end
  end

  // slots claimed or held, in the pool and per port
  //
  // The registered counts leave out the claim made at s0, which comes late from the issue
  // stage. It is added back from line_claim_q[0] in the next cycle, so the reservation rule
  // sees exactly the slots claimed or held.
  always_comb begin
    line_prior_next = '0;
    port_prior_next = '0;
    for (int unsigned stage = 1; stage < ReplyStage; stage++) begin
      line_prior_next = line_prior_next + LineCountWidth'(line_claim_next[stage].valid);
      for (int unsigned port = 0; port < Ports; port++) begin
        port_prior_next[port] = port_prior_next[port]
            + LineCountWidth'(line_claim_next[stage].ports[port]);
      end
    end
    for (int unsigned slot = 0; slot < LineSlots; slot++) begin
      line_prior_next = line_prior_next + LineCountWidth'(line_ports_next[slot] != '0);
      for (int unsigned port = 0; port < Ports; port++) begin
        port_prior_next[port] = port_prior_next[port]
            + LineCountWidth'(line_ports_next[slot][port]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_prior_q <= '0;
      port_prior_q <= '0;
    end else begin
      line_prior_q <= line_prior_next;
      port_prior_q <= port_prior_next;
    end
  end

  // newest claim added back
  assign line_count = line_prior_q + LineCountWidth'(line_claim_q[0].valid);
  for (genvar port = 0; port < Ports; port++) begin : g_port_line
    assign port_line[port] = port_prior_q[port] + LineCountWidth'(line_claim_q[0].ports[port]);
  end

endmodule
