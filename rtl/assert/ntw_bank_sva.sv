module ntw_bank_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned WindowDepth = 4,
    localparam int unsigned WindowCountWidth = $clog2(WindowDepth + 1),
    localparam int unsigned SegmentCountWidth = $clog2(Cfg.num_ports + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic router_bank_valid,
    input logic bank_router_pop,
    input logic req_s2,
    input logic from_replay_s2,
    input logic do_hit_s2,
    input logic do_park_s2,
    input logic do_chain_s2,
    input logic do_merge_s2,
    input logic do_alloc_s2,
    input logic do_rearm_s2,
    input logic cancel_s2,
    input logic mshr_live_s2,
    input logic do_evict_alloc_s2,
    input logic walk_evict_alloc_s2,
    input logic evict_walk_line_s2,
    input logic [$clog2(Cfg.evict_entries + 1)-1:0] evict_free_count,
    input logic do_snoop_defer_s2,
    input logic defer_push_ready,
    input logic snoop_push_s7,
    input logic snoop_rsp_push_ready,
    input logic [WindowCountWidth-1:0] window_count_q,
    input logic [WindowCountWidth-1:0] window_issued_q,
    input logic combine_valid_s1,
    input logic queue_op_s1,
    input logic [SegmentCountWidth-1:0] combine_segment_count_s1,
    input logic [SegmentCountWidth-1:0] follow_slots_q,
    input logic bank_host_req_valid,
    input logic host_bank_req_ready,
    input host_req_t bank_host_req,
    input logic bank_host_wb_valid,
    input logic host_bank_wb_ready,
    input host_wb_t bank_host_wb,
    input logic evict_snoop_taken_s2,
    input logic [EvictIdWidth-1:0] evict_snoop_taken_entry_s2,
    input logic bank_host_snp_rsp_valid,
    input logic host_bank_snp_rsp_ready,
    input host_snp_rsp_t bank_host_snp_rsp,
    input logic do_snoop_answer_s2,
    input logic do_snoop_from_evict_s2,
    input logic hit_s2,
    input logic hit_converted_s2,
    input logic tag_wr_valid_s2,
    input line_state_e tag_wr_state_s2
);

  // the queue head is popped only when presented
  assert property (@(posedge clk) disable iff (!rst_n) bank_router_pop |-> router_bank_valid);

  // every request at s2 ends in exactly one way: done, parked, chained, merged into a fill,
  // re-armed or sent again
  assert property (@(posedge clk) disable iff (!rst_n) req_s2 && !from_replay_s2 |-> $onehot(
      {do_hit_s2, do_park_s2, do_chain_s2, do_merge_s2, cancel_s2}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) req_s2 && from_replay_s2 |-> $onehot(
      {do_hit_s2, do_rearm_s2}
  ));

  // a line with an mshr never gets a second one
  assert property (@(posedge clk) disable iff (!rst_n) do_alloc_s2 |-> !mshr_live_s2);

  // the replay list of a park or merge is picked by the match alone
  assert property (@(posedge clk) disable iff (!rst_n)
    do_park_s2 || do_merge_s2 |-> (do_alloc_s2 == !mshr_live_s2));

  // eviction entries, deferred snoops and snoop responses never overflow
  assert property (@(posedge clk) disable iff (!rst_n)
    do_evict_alloc_s2 |-> (evict_free_count != '0));

  // a new eviction entry's line is picked by the pass kind
  assert property (@(posedge clk) disable iff (!rst_n) walk_evict_alloc_s2 |-> evict_walk_line_s2);
  assert property (@(posedge clk) disable iff (!rst_n) do_evict_alloc_s2 |-> !evict_walk_line_s2);
  assert property (@(posedge clk) disable iff (!rst_n) do_snoop_defer_s2 |-> defer_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) snoop_push_s7 |-> snoop_rsp_push_ready);

  // issue window bounds
  assert property (@(posedge clk) disable iff (!rst_n)
    (window_count_q <= WindowCountWidth'(WindowDepth)) && (window_issued_q <= window_count_q));

  // the alu cycles reserved at issue cover every segment the combining unit finds, and a
  // queue entry reserves exactly those
  assert property (@(posedge clk) disable iff (!rst_n)
    combine_valid_s1 && (combine_segment_count_s1 > 1)
        |-> (32'(follow_slots_q) + 1 >= 32'(combine_segment_count_s1)));
  assert property (@(posedge clk) disable iff (!rst_n)
    combine_valid_s1 && queue_op_s1 && (combine_segment_count_s1 > 1)
        |-> (32'(follow_slots_q) + 1 == 32'(combine_segment_count_s1)));
  assert property (@(posedge clk) disable iff (!rst_n)
    combine_valid_s1 && queue_op_s1 && (combine_segment_count_s1 <= 1) |-> (follow_slots_q == '0));
  cover property (@(posedge clk) disable iff (!rst_n)
    combine_valid_s1 && (combine_segment_count_s1 == SegmentCountWidth'(Cfg.num_ports)));

  // outputs hold until taken
  logic wb_withdrawn_s2;

  assert property (@(posedge clk) disable iff (!rst_n)
    bank_host_req_valid && !host_bank_req_ready |=> bank_host_req_valid
        && $stable(
      bank_host_req
  ));
  // a writeback whose entry a snoop takes is withdrawn, since it has not reached the host link
  assign wb_withdrawn_s2 = evict_snoop_taken_s2
      && (evict_snoop_taken_entry_s2 == EvictIdWidth'(bank_host_wb.id.index));
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_host_wb_valid && !host_bank_wb_ready && !wb_withdrawn_s2 |=> bank_host_wb_valid
        && $stable(
      bank_host_wb
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_host_wb_valid && !host_bank_wb_ready && wb_withdrawn_s2 |=> !bank_host_wb_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_host_snp_rsp_valid && !host_bank_snp_rsp_ready |=> bank_host_snp_rsp_valid
        && $stable(
      bank_host_snp_rsp
  ));

  // a snoop to an unconverted line of a committed flip page drops it, as for DC and DD
  assert property (@(posedge clk) disable iff (!rst_n)
    do_snoop_answer_s2 && !do_snoop_from_evict_s2 && hit_s2 && hit_converted_s2
        |-> tag_wr_valid_s2 && (tag_wr_state_s2 == LS_I));

  cover property (@(posedge clk) disable iff (!rst_n) cancel_s2);
  cover property (@(posedge clk) disable iff (!rst_n)
    do_snoop_answer_s2 && hit_s2 && hit_converted_s2);
  cover property (@(posedge clk) disable iff (!rst_n) do_snoop_defer_s2);
  cover property (@(posedge clk) disable iff (!rst_n) do_evict_alloc_s2);

endmodule

bind ntw_bank ntw_bank_sva #(
    .Cfg(Cfg),
    .WindowDepth(WindowDepth)
) u_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .router_bank_valid(router_bank_valid),
    .bank_router_pop(bank_router_pop),
    .req_s2(req_s2),
    .from_replay_s2(op_s2_q.from_replay),
    .do_hit_s2(do_hit_s2),
    .do_park_s2(do_park_s2),
    .do_chain_s2(do_chain_s2),
    .do_merge_s2(do_merge_s2),
    .do_alloc_s2(do_alloc_s2),
    .do_rearm_s2(do_rearm_s2),
    .cancel_s2(cancel_s2),
    .mshr_live_s2(mshr_live_s2),
    .do_evict_alloc_s2(do_evict_alloc_s2),
    .walk_evict_alloc_s2(walk_evict_s2 || walk_flush_s2),
    .evict_walk_line_s2(evict_walk_line_s2),
    .evict_free_count(evict_free_count),
    .do_snoop_defer_s2(do_snoop_defer_s2),
    .defer_push_ready(defer_push_ready),
    .snoop_push_s7(snoop_push_s7),
    .snoop_rsp_push_ready(snoop_rsp_push_ready),
    .window_count_q(window_count_q),
    .window_issued_q(window_issued_q),
    .combine_valid_s1(combine_valid_s1),
    .queue_op_s1(op_s1_q.from_queue),
    .combine_segment_count_s1(combine_segment_count_s1),
    .follow_slots_q(follow_slots_q),
    .bank_host_req_valid(bank_host_req_valid),
    .host_bank_req_ready(host_bank_req_ready),
    .bank_host_req(bank_host_req),
    .bank_host_wb_valid(bank_host_wb_valid),
    .host_bank_wb_ready(host_bank_wb_ready),
    .bank_host_wb(bank_host_wb),
    .evict_snoop_taken_s2(do_snoop_from_evict_s2 && evict_match_dirty_s2_q),
    .evict_snoop_taken_entry_s2(evict_match_entry_s2_q),
    .bank_host_snp_rsp_valid(bank_host_snp_rsp_valid),
    .host_bank_snp_rsp_ready(host_bank_snp_rsp_ready),
    .bank_host_snp_rsp(bank_host_snp_rsp),
    .do_snoop_answer_s2(do_snoop_answer_s2),
    .do_snoop_from_evict_s2(do_snoop_from_evict_s2),
    .hit_s2(hit_s2),
    .hit_converted_s2(hit_converted_s2),
    .tag_wr_valid_s2(tag_wr_valid_s2),
    .tag_wr_state_s2(tag_wr_state_s2)
);
