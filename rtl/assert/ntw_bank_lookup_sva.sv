module ntw_bank_lookup_sva
  import ntw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic late_valid_s2,
    input logic [WayIdxWidth-1:0] late_way_s2,
    input logic [WayIdxWidth-1:0] hit_way_s2,
    input logic [WayIdxWidth-1:0] victim_way_s2,
    input logic [WayIdxWidth-1:0] walk_way_s2,
    input logic [WayIdxWidth-1:0] fill_way_s2,
    input logic do_evict_alloc_s2,
    input logic walk_evict_s2,
    input logic fill_way_used_s2,
    input logic req_s2,
    input logic hit_s2,
    input logic evict_live_s2,
    input logic do_alloc_s2,
    input logic do_upgrade_s2,
    input logic do_hold_s2,
    input logic do_park_s2,
    input logic acquire_match_s2,
    input logic tag_wr_valid_s2,
    input logic [WayIdxWidth-1:0] tag_wr_way_s2,
    input logic [LineAddrWidth-1:0] line_s2,
    input logic unsettled_s2,
    input logic mark_shared_hit_s2
);

  // the way each s3 work item takes, by the s2 decision
  logic [WayIdxWidth-1:0] decided_way_s2;

  always_comb begin
    decided_way_s2 = hit_way_s2;
    if (do_evict_alloc_s2) begin
      decided_way_s2 = victim_way_s2;
    end
    if (walk_evict_s2) begin
      decided_way_s2 = walk_way_s2;
    end
    if (fill_way_used_s2) begin
      decided_way_s2 = fill_way_s2;
    end
  end

  // the early way select agrees with the decision wherever there is work for s3
  assert property (@(posedge clk) disable iff (!rst_n)
    late_valid_s2 |-> (late_way_s2 == decided_way_s2));

  // a request that allocates over a victim never finds its line cached, so no second copy is
  // filled into another way
  assert property (@(posedge clk) disable iff (!rst_n)
    req_s2 && do_alloc_s2 && !do_upgrade_s2 && !do_hold_s2 |-> !hit_s2);

  // a hold parks on a cached line whose writeback is in the buffer and leaves its tag alone
  assert property (@(posedge clk) disable iff (!rst_n)
    do_hold_s2 |-> req_s2 && hit_s2 && evict_live_s2 && do_alloc_s2 && do_park_s2
        && !(tag_wr_valid_s2 && (tag_wr_way_s2 == hit_way_s2)));
  cover property (@(posedge clk) disable iff (!rst_n) do_hold_s2);

  // A request that parks, chains or is cancelled at s2 takes effect later, and a read behind it
  // must not take a marked mshr's S copy first. Its park or chain shows in the mshr from the
  // next cycle and its cancel takes the queue entries in s0 and s1, so two cycles cover it.
  logic [1:0] unsettled_q;
  logic [1:0][LineAddrWidth-1:0] unsettled_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsettled_q <= '0;
      unsettled_line_q <= '0;
    end else begin
      unsettled_q <= {unsettled_q[0], unsettled_s2};
      unsettled_line_q <= {unsettled_line_q[0], line_s2};
    end
  end

  for (genvar age = 0; age < 2; age++) begin : g_unsettled
    assert property (@(posedge clk) disable iff (!rst_n)
      mark_shared_hit_s2 |-> !(unsettled_q[age] && (unsettled_line_q[age] == line_s2)));
  end
  cover property (@(posedge clk) disable iff (!rst_n) mark_shared_hit_s2);

  // no request takes an mshr for the line of an acquisition still waiting for its own
  assert property (@(posedge clk) disable iff (!rst_n) req_s2 && acquire_match_s2 |-> !do_alloc_s2);
  cover property (@(posedge clk) disable iff (!rst_n) req_s2 && acquire_match_s2);

endmodule

bind ntw_bank_lookup ntw_bank_lookup_sva u_bank_lookup_sva (
    .clk(clk),
    .rst_n(rst_n),
    .late_valid_s2(late_s2.valid),
    .late_way_s2(late_s2.way),
    .hit_way_s2(hit_way_s2),
    .victim_way_s2(victim_way_s2),
    .walk_way_s2(walk_way_s2),
    .fill_way_s2(op_s2_q.fill_way),
    .do_evict_alloc_s2(do_evict_alloc_s2),
    .walk_evict_s2(walk_evict_s2 || walk_flush_s2),
    .fill_way_used_s2(do_fill_s2
        && (op_s2_q.fill_has_data || chain_mshr_mapped[op_s2_q.mshr] || (op_s2_q.ports != '0))),
    .req_s2(req_s2),
    .hit_s2(hit_s2),
    .evict_live_s2(evict_live_s2),
    .do_alloc_s2(do_alloc_s2),
    .do_upgrade_s2(do_upgrade_s2),
    .do_hold_s2(do_hold_s2),
    .do_park_s2(do_park_s2),
    .acquire_match_s2(acquire_match_s2_q),
    .tag_wr_valid_s2(tag_wr_valid_s2),
    .tag_wr_way_s2(tag_wr_way_s2),
    .line_s2(op_s2_q.entry.line_addr),
    .unsettled_s2(req_s2 && (do_park_s2 || do_chain_s2 || cancel_s2)),
    .mark_shared_hit_s2(req_s2 && !op_s2_q.from_replay && do_hit_s2 && mshr_live_s2
        && mshr_mark_shared[mshr_match_index_s2_q])
);
