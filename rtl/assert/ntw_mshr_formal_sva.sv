module ntw_mshr_formal_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned IndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned ReplayCountWidth = $clog2(Cfg.replay_entries + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Mshrs-1:0] valid,
    input logic [Mshrs-1:0][LineAddrWidth-1:0] entry_line,
    input logic [Mshrs-1:0][ReplayCountWidth-1:0] list_count,
    input logic [Mshrs-1:0] chain_mshr_busy,
    input logic issue_mshr_fill_take_s0,
    input logic [IndexWidth-1:0] mshr_issue_fill_index,
    input logic decide_mshr_fill_done_s2,
    input logic [IndexWidth-1:0] decide_mshr_fill_index_s2,
    input logic issue_mshr_replay_take_s0,
    input logic [IndexWidth-1:0] mshr_issue_replay_index,
    input logic decide_mshr_replay_done_s2,
    input logic decide_mshr_replay_rearm_s2,
    input logic [IndexWidth-1:0] decide_mshr_replay_index_s2,
    input logic decide_mshr_snoop_park_s2,
    input logic [IndexWidth-1:0] decide_mshr_snoop_index_s2,
    input logic issue_mshr_snoop_take_s0,
    input logic [IndexWidth-1:0] mshr_issue_snoop_index
);

  // a snoop held in an mshr is taken at s0 within SnoopBound cycles, not counting the cycles in
  // which s0 takes the snoop of another mshr first. At the formal configuration a held snoop
  // waits at most 43 counted cycles: the device memory read (8), the fill pass (6), the four
  // replays ahead of it (7 each) and one cycle at s0.
`ifdef FORMAL
  localparam int unsigned SnoopBound = 44;
  localparam int unsigned AgeWidth = 6;
`else
  // In simulation the bound is the build's whole snoop bound from the interface specification,
  // of which the held wait is a part. It assumes that device memory answers within 64 cycles
  // and that the host holds host_snp_rsp_ready high.
  localparam int unsigned SnoopBound = (Cfg == CfgSmall) ? 3126 : 3118;
  localparam int unsigned AgeWidth = 16;

  if ((Cfg != CfgSmall) && (Cfg != CfgLarge)) begin : g_no_bound
    $error("ntw_mshr_formal_sva: no snoop bound for this configuration");
  end
`endif

  // fill and replay passes between s0 and s2
  logic [Mshrs-1:0] fill_flight_q;
  logic [Mshrs-1:0] replay_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_flight_q   <= '0;
      replay_flight_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Mshrs; slot++) begin
        if (decide_mshr_fill_done_s2 && (decide_mshr_fill_index_s2 == IndexWidth'(slot))) begin
          fill_flight_q[slot] <= 1'b0;
        end else if (issue_mshr_fill_take_s0 && (mshr_issue_fill_index == IndexWidth'(slot))) begin
          fill_flight_q[slot] <= 1'b1;
        end
        if ((decide_mshr_replay_done_s2 || decide_mshr_replay_rearm_s2) &&
            (decide_mshr_replay_index_s2 == IndexWidth'(slot))) begin
          replay_flight_q[slot] <= 1'b0;
        end else if (issue_mshr_replay_take_s0 && (mshr_issue_replay_index == IndexWidth'(slot))) begin
          replay_flight_q[slot] <= 1'b1;
        end
      end
    end
  end

  // snoops held, and for how long
  logic [Mshrs-1:0] snoop_held_q;
  logic [Mshrs-1:0][AgeWidth-1:0] snoop_age_q;
  logic [Mshrs-1:0] snoop_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_held_q <= '0;
      snoop_age_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Mshrs; slot++) begin
        if (issue_mshr_snoop_take_s0 && (mshr_issue_snoop_index == IndexWidth'(slot))) begin
          snoop_held_q[slot] <= 1'b0;
        end else if (decide_mshr_snoop_park_s2
                     && (decide_mshr_snoop_index_s2 == IndexWidth'(slot))) begin
          snoop_held_q[slot] <= 1'b1;
        end
        if (!snoop_held_q[slot]) begin
          snoop_age_q[slot] <= '0;
        end else if ((snoop_age_q[slot] != '1) && !(issue_mshr_snoop_take_s0
                     && (mshr_issue_snoop_index != IndexWidth'(slot)))) begin
          snoop_age_q[slot] <= snoop_age_q[slot] + 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_snoop_late
    assign snoop_late[slot] = snoop_age_q[slot] >= AgeWidth'(SnoopBound);
  end

  logic one_per_line;
  logic [Mshrs-1:0] held_ok;

  always_comb begin
    one_per_line = 1'b1;
    for (int unsigned first = 0; first < Mshrs; first++) begin
      for (int unsigned second = first + 1; second < Mshrs; second++) begin
        if (valid[first] && valid[second] && (entry_line[first] == entry_line[second])) begin
          one_per_line = 1'b0;
        end
      end
    end
    for (int unsigned slot = 0; slot < Mshrs; slot++) begin
      held_ok[slot] = valid[slot] || ((list_count[slot] == '0) && !fill_flight_q[slot]
          && !replay_flight_q[slot] && !chain_mshr_busy[slot]);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (one_per_line);
      assert (&held_ok);
      assert (snoop_late == '0);
    end
  end
`else
  // The first clock edge can come before the reset synchronizer has cleared, with every flop at
  // its random start value, so the checks wait until reset has been seen at an edge.
  logic reset_seen_q;
  logic checking;

  initial begin
    reset_seen_q = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checking);

  // at most one mshr per line
  assert_one_per_line :
  assert property (one_per_line);

  // no mshr is free while requests are parked on it, a pass for it is in flight or a reply
  // of its chain is buffered
  assert_free_when_idle :
  assert property (&held_ok);

  // a snoop held in an mshr is taken
  assert_snoop_taken :
  assert property (snoop_late == '0);
`endif

endmodule

`ifndef FORMAL
bind ntw_mshr ntw_mshr_formal_sva #(
    .Cfg(Cfg)
) u_mshr_formal_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .entry_line(entry_line),
    .list_count(list_count),
    .chain_mshr_busy(chain_mshr_busy),
    .issue_mshr_fill_take_s0(issue_mshr_fill_take_s0),
    .mshr_issue_fill_index(mshr_issue_fill_index),
    .decide_mshr_fill_done_s2(decide_mshr_fill_done_s2),
    .decide_mshr_fill_index_s2(decide_mshr_fill_index_s2),
    .issue_mshr_replay_take_s0(issue_mshr_replay_take_s0),
    .mshr_issue_replay_index(mshr_issue_replay_index),
    .decide_mshr_replay_done_s2(decide_mshr_replay_done_s2),
    .decide_mshr_replay_rearm_s2(decide_mshr_replay_rearm_s2),
    .decide_mshr_replay_index_s2(decide_mshr_replay_index_s2),
    .decide_mshr_snoop_park_s2(decide_mshr_snoop_park_s2),
    .decide_mshr_snoop_index_s2(decide_mshr_snoop_index_s2),
    .issue_mshr_snoop_take_s0(issue_mshr_snoop_take_s0),
    .mshr_issue_snoop_index(mshr_issue_snoop_index)
);
`endif
