module ntw_bank
  import ntw_pkg::*;
  import ntw_bank_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk,
    input logic rst_n,
    input logic [BankIdWidth-1:0] top_bank_id,
    output logic bank_ctrl_sweep_done,

    // window registers
    input logic [LineAddrWidth-1:0] ctrl_bank_devmem_base,
    input logic [LineAddrWidth-1:0] ctrl_bank_devmem_limit,

    // input queue head
    input logic router_bank_valid,
    input bank_entry_t router_bank_entry,
    output logic bank_router_pop,

    // response lanes, one per port
    output logic [Cfg.num_ports-1:0] bank_port_rsp_valid,
    input logic [Cfg.num_ports-1:0] port_bank_rsp_ready,
    output lane_rsp_t [Cfg.num_ports-1:0] bank_port_rsp,

    // host agent
    output logic bank_host_req_valid,
    input logic host_bank_req_ready,
    output host_req_t bank_host_req,
    output logic bank_host_wb_valid,
    input logic host_bank_wb_ready,
    output host_wb_t bank_host_wb,
    input logic host_bank_rsp_valid,
    input host_rsp_t host_bank_rsp,
    input logic host_bank_ack_valid,
    input logic [EvictIdWidth-1:0] host_bank_ack_entry,
    input logic host_bank_snp_valid,
    output logic bank_host_snp_ready,
    input host_snp_t host_bank_snp,
    output logic bank_host_snp_rsp_valid,
    input logic host_bank_snp_rsp_ready,
    output host_snp_rsp_t bank_host_snp_rsp,

    // device memory
    output logic bank_mem_rd_valid,
    input logic mem_bank_rd_ready,
    output mem_rd_req_t bank_mem_rd,
    input logic mem_bank_rd_valid,
    input mem_rd_rsp_t mem_bank_rd,
    output logic bank_mem_wr_valid,
    input logic mem_bank_wr_ready,
    output mem_wr_req_t bank_mem_wr,
    input logic mem_bank_wr_rsp_valid,
    input mem_wr_rsp_t mem_bank_wr_rsp,

    // bias tracker
    output logic bank_bias_req_valid,
    input logic bias_bank_req_ready,
    output bias_req_t bank_bias_req,
    input logic bias_bank_rsp_valid,
    input bias_rsp_t bias_bank_rsp,
    input logic bias_bank_op_valid,
    output logic bank_bias_op_ready,
    input line_op_t bias_bank_op,
    output logic bank_bias_op_done_valid,
    output logic bank_bias_op_done_owned,
    output logic bank_bias_op_done_acquire,
    input logic bias_bank_flip_protect,
    input logic bias_bank_flip_frozen,
    input logic bias_bank_flip_committed,
    input logic bias_bank_flip_abort,
    input logic [PageAddrWidth-1:0] bias_bank_flip_page,
    output logic bank_bias_flip_lost,

    // maintenance, counters and errors
    input logic ctrl_bank_range_valid,
    output logic bank_ctrl_range_ready,
    input range_op_t ctrl_bank_range,
    output logic bank_ctrl_range_done,
    output bank_events_t bank_ctrl_events,
    output logic bank_ctrl_err_valid,
    output err_rec_t bank_ctrl_err,
    output logic bank_ctrl_tag_err_valid,
    output err_rec_t bank_ctrl_tag_err
);

  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Mshrs = Cfg.num_mshrs;
  localparam int unsigned MshrIndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1;
  localparam int unsigned MshrCountWidth = $clog2(Mshrs + 1);
  localparam int unsigned ReplayCountWidth = $clog2(Cfg.replay_entries + 1);
  localparam int unsigned EvictCountWidth = $clog2(Cfg.evict_entries + 1);
  localparam int unsigned TagWidth = line_tag_width(Cfg);
  localparam int unsigned SnoopSlots = 2;
  localparam int unsigned SnoopSlotWidth = $clog2(SnoopSlots + 1);
  localparam int unsigned WindowDepth = 4;
  localparam int unsigned WindowCountWidth = $clog2(WindowDepth + 1);
  localparam int unsigned DeferDepth = 4;
  localparam int unsigned DeferCountWidth = $clog2(DeferDepth + 1);
  localparam int unsigned MapBits = 2 * WordWidth + 6;
  localparam int unsigned SegmentWidth = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned SegmentCountWidth = $clog2(Ports + 1);
  localparam int unsigned KeyWidth = SetIdxWidth + WayIdxWidth + WordIdxWidth + 3;
  localparam int unsigned StoreSlotWidth = $clog2(Cfg.replay_entries + Mshrs);

  typedef struct packed {
    logic valid;
    op_kind_e kind;
    logic from_queue;
    logic from_replay;
    logic from_mshr;
    logic kill;
    logic [MshrIndexWidth-1:0] mshr;
    logic [Ports-1:0] ports;
    logic [Ports-1:0] late_ports;
    bank_entry_t entry;
    host_snp_t snoop;
    line_state_e fill_state;
    logic fill_has_data;
    logic [WayIdxWidth-1:0] fill_way;
    logic walk_range;
    line_op_e walk_op;
    logic [SetIdxWidth-1:0] walk_set;
    logic walk_room;
  } op_t;

  // work done after s2, on one way of one set
  typedef struct packed {
    logic valid;
    logic read;
    logic reply;
    logic write;
    logic fill;
    logic evict;
    logic snoop;
    logic error;
    logic atomic;
    logic cas;
    logic fadd;
    logic [SegmentWidth-1:0] segment;
    logic [SetIdxWidth-1:0] set;
    logic [WayIdxWidth-1:0] way;
    logic [WordIdxWidth-1:0] word;
    logic [Ports-1:0] ports;
    member_t [Ports-1:0] members;
    logic lead_size64;
    logic lead_half;
    logic [EvictIdWidth-1:0] evict_entry;
    host_snp_rsp_t snoop_rsp;
    logic [DataWidth-1:0] data;
    logic [ByteEnWidth-1:0] be;
    logic poison;
    logic poison_in;
  } late_t;

  // s0 select and issue window
  logic sweep_done;
  logic wb_almost_full;
  logic take_snoop_defer;
  logic take_snoop_mshr;
  logic take_fill;
  logic take_replay;
  logic take_walk;
  logic [Ports-1:0] reserve_ports_s0;
  logic window_wake;
  op_t op_s1_q;
  // the issue and decision views below are read only by the bound checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WindowCountWidth-1:0] window_count_q;
  logic [WindowCountWidth-1:0] window_issued_q;
  logic segment_hold;
  logic [SegmentCountWidth-1:0] follow_slots_q;
  logic window_hold_q;
  logic req_s2;
  logic do_snoop_answer_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // mshr file
  logic mshr_issue_snoop_valid;
  logic [MshrIndexWidth-1:0] mshr_issue_snoop_index;
  host_snp_t mshr_issue_snoop;
  logic mshr_issue_fill_valid;
  logic [MshrIndexWidth-1:0] mshr_issue_fill_index;
  logic [LineAddrWidth-1:0] mshr_issue_fill_line;
  logic [WayIdxWidth-1:0] mshr_issue_fill_way;
  line_state_e mshr_issue_fill_state;
  logic mshr_issue_fill_has_data;
  logic [Ports-1:0] mshr_issue_fill_ports;
  logic [Ports-1:0][ReqTagWidth-1:0] mshr_issue_fill_tags;
  logic [Mshrs-1:0] mshr_read_open;
  // the first reads are checked inside the mshr file, and a merge needs only the full ports
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Mshrs-1:0][Ports-1:0] mshr_read_ports;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Mshrs-1:0][Ports-1:0] mshr_read_full;
  logic [Mshrs-1:0] mshr_closed;
  logic [Ports-1:0] fill_room_ports;
  logic [Ports-1:0] replay_room_ports;
  logic replay_single;
  logic mshr_issue_replay_valid;
  logic [MshrIndexWidth-1:0] mshr_issue_replay_index;
  logic [Ports-1:0] mshr_issue_replay_ports;
  logic mshr_issue_replay_fadd;
  logic [MshrCountWidth-1:0] mshr_free_count;
  logic [MshrCountWidth-1:0] mshr_idle_count;
  logic [Ports-1:0][MshrCountWidth-1:0] mshr_read_share_count;
  logic alloc_reply_s2;
  logic [ReplayCountWidth-1:0] replay_free_count;
  logic [Mshrs-1:0] mshr_valid;
  logic [Mshrs-1:0] mshr_granted;
  logic [Mshrs-1:0] mshr_bias_pending;
  logic [Mshrs-1:0] mshr_device_bias;
  logic [MshrIndexWidth-1:0] mshr_alloc_index_s2;
  bank_entry_t replay_entry_s1;
  logic [DataWidth-1:0] fill_data_s1;
  logic fill_poison_s1;
  logic fill_poison_in_s1;
  logic mshr_match_s1;
  logic [MshrIndexWidth-1:0] mshr_match_index_s1;
  logic [Ways-1:0] pending_ways_s1;
  logic [Mshrs-1:0] mshr_chain_open;

  // mshr chains
  logic chain_candidate_s1;
  logic chain_join_ok_s2;
  logic chain_fresh_ok_s2;
  logic [MapBits-1:0] chain_carry_s4;
  logic [Mshrs-1:0] chain_mshr_busy;
  logic [Mshrs-1:0] chain_mshr_mapped;
  logic [DataWidth-1:0] chain_base_s5;
  logic [WordsPerLine-1:0] chain_base_poison_s5;
  logic [WordsPerLine-1:0] chain_write_mask_s6;
  logic [DataWidth-1:0] chain_write_s6;
  logic [WordsPerLine-1:0] chain_write_poison_s6;
  logic chain_events_valid_s5;
  logic [5:0] chain_events_length_s5;
  logic [Ports-1:0] chain_reply_valid;
  logic [Ports-1:0] chain_reply_ready;
  lane_rsp_t [Ports-1:0] chain_reply_rsp;
  logic [Ports-1:0] mshr_reply_late_valid;
  logic [Ports-1:0] reply_mshr_late_ready;
  lane_rsp_t mshr_reply_late_rsp;
  logic mshr_reply_late_line;
  logic [Ports-1:0] mshr_reply_late_pending;
  // the free counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Cfg.cbuf_entries+1)-1:0] chain_free_count;
  logic [$clog2(Cfg.cbuf_entries+1)-1:0] chain_pool_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // eviction buffer
  logic evict_match_s1;
  logic [EvictIdWidth-1:0] evict_match_entry_s1;
  line_class_e evict_match_class_s1;
  logic evict_match_data_valid_s1;
  logic [DataWidth-1:0] evict_match_data_s1;
  logic evict_match_poison_s1;
  logic evict_match_write_s1;
  logic evict_match_taken_s1;
  logic [EvictCountWidth-1:0] evict_free_count;
  logic [EvictIdWidth-1:0] evict_alloc_entry_s2;
  logic evict_release_valid;
  logic [EvictIdWidth-1:0] evict_release_entry;
  logic [Cfg.evict_entries-1:0] evict_release_mask;

  // walkers
  logic [Ways-1:0] protect_ways_s2;
  logic hit_converted_s2;
  logic walk_issue_valid;
  logic walk_issue_range;
  line_op_e walk_issue_op;
  logic [LineAddrWidth-1:0] walk_issue_line;
  logic [SetIdxWidth-1:0] walk_issue_set;
  logic walk_alloc_s2;
  logic walk_alloc_upgrade_s2;
  logic walk_mark_s2;
  logic issue_walk_room;
  logic [Mshrs-1:0] mshr_acquire_open;
  logic [Mshrs-1:0] mshr_acquire;
  logic [Mshrs-1:0] mshr_mark_shared;
  logic walk_mshr_unmark;
  logic [acquire_slots(Cfg.num_banks, Cfg.num_mshrs)-1:0] walk_acquire_block;
  logic [acquire_slots(Cfg.num_banks, Cfg.num_mshrs)-1:0][LineAddrWidth-1:0] walk_acquire_line;
  logic walk_evict_s2;
  logic walk_flush_s2;
  logic walk_tag_write_s2;
  line_state_e walk_tag_state_s2;
  logic [WayIdxWidth-1:0] walk_way_s2;
  logic [TagWidth-1:0] walk_tag_s2;
  line_state_e walk_state_s2;
  logic [LineAddrWidth-1:0] walk_line_s2;
  line_class_e walk_class_s2;

  // deferred snoops and snoop responses
  logic defer_pop_valid;
  logic defer_wait_q;
  deferred_snoop_t defer_head;
  logic [DeferCountWidth-1:0] defer_count;
  logic [SnoopSlotWidth-1:0] snoop_occupied;
  logic snoop_push_s7;
  host_snp_rsp_t snoop_rsp_s7;

  // s1 lookup
  logic [LineAddrWidth-1:0] line_s1;
  logic [SetIdxWidth-1:0] set_s1;
  logic [TagWidth-1:0] tag_s1;
  logic combine_valid_s1;
  logic [Ports-1:0] combine_member_s1;
  opcode_e [Ports-1:0] combine_op_s1;
  logic [Ports-1:0] combine_size64_s1;
  logic [Ports-1:0] combine_half_s1;
  logic [Ports-1:0][WordWidth-1:0] combine_operand_s1;

  // s2 tag result; the per-way views, the fifo readies and the release line are read only by
  // the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_s2_valid;
  line_state_e [Ways-1:0] way_state_s2;
  logic [Ways-1:0][TagWidth-1:0] way_tag_s2;
  logic [Ways-1:0][secded_hamming_bits(TagWidth+StateWidth):0] way_syndrome_s2;
  logic [Ways-1:0] way_ce_s2;
  logic [Ways-1:0] way_ue_s2;
  logic defer_push_ready;
  logic snoop_rsp_push_ready;
  logic [LineAddrWidth-1:0] evict_release_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_error_s2;
  logic tag_error_ue_s2;
  logic [WayIdxWidth-1:0] tag_error_way_s2;
  logic [secded_hamming_bits(TagWidth+StateWidth):0] tag_error_syndrome_s2;
  logic hit_s2;
  logic [WayIdxWidth-1:0] hit_way_s2;
  line_state_e hit_state_s2;
  logic victim_valid_s2;
  logic [WayIdxWidth-1:0] victim_way_s2;
  logic [TagWidth-1:0] victim_tag_s2;
  line_state_e victim_state_s2;

  // s2 registers and decision; the walker's set is read at s1 only
  /* verilator lint_off UNUSEDSIGNAL */
  op_t op_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SetIdxWidth-1:0] set_s2_q;
  logic [TagWidth-1:0] tag_s2_q;
  logic devmem_s2_q;
  logic [MshrIndexWidth-1:0] mshr_match_index_s2_q;
  logic [Ways-1:0] pending_ways_s2_q;
  logic [EvictIdWidth-1:0] evict_match_entry_s2_q;
  logic evict_match_dirty_s2_q;
  logic atomic_s2;
  logic fadd_s2;
  logic own_s2;
  logic mshr_live_s2;
  logic evict_live_s2;
  logic victim_dirty_s2;
  logic [LineAddrWidth-1:0] victim_line_s2;
  line_class_e victim_class_s2;
  logic queue_done_s2;
  logic cancel_s2;
  logic do_hit_s2;
  logic do_park_s2;
  logic do_chain_s2;
  logic do_merge_s2;
  logic do_alloc_s2;
  logic do_upgrade_s2;
  logic do_evict_wait_s2;
  logic do_hold_s2;
  logic do_rearm_s2;
  logic do_replay_done_s2;
  logic do_fill_s2;
  logic do_fill_upgrade_s2;
  logic do_snoop_park_s2;
  logic do_snoop_defer_s2;
  logic do_snoop_from_evict_s2;
  logic do_evict_alloc_s2;
  logic copy_lost_s2;
  logic tag_wr_valid_s2;
  logic [WayIdxWidth-1:0] tag_wr_way_s2;
  line_state_e tag_wr_state_s2;
  late_t late_s2;
  logic [Ports-1:0] reply_release_s2;
  logic snoop_release_s2;

  // data path
  logic s4_rd_valid;
  logic [DataWidth-1:0] s4_rd_data;
  logic [WordsPerLine-1:0] s4_rd_ce;
  logic [WordsPerLine-1:0] s4_rd_ue;
  logic [WordsPerLine-1:0][EccWidth-1:0] s4_rd_syndrome;
  logic [WordsPerLine-1:0] s4_rd_poison;
  line_write_t write_s6;
  logic displaced_write_valid;
  logic evict_data_valid_s6;
  logic [EvictIdWidth-1:0] evict_data_entry_s6;
  logic [DataWidth-1:0] evict_data_s6;
  logic evict_data_poison_s6;
  logic [Ports-1:0] reply_issue_available;
  logic [Ports-1:0] reply_issue_line_available;
  logic reserve_line_s0;
  logic [Ports-1:0] reply_valid_s7;
  lane_rsp_t [Ports-1:0] reply_rsp_s7;
  logic ecc_ce_s5;
  logic ecc_ue_s5;

  // s0 select: snoops, fills, replays, walkers, then queue entries
  ntw_bank_issue #(
      .Cfg(Cfg),
      .op_t(op_t),
      .WindowDepth(WindowDepth),
      .SnoopSlots(SnoopSlots)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .wb_almost_full(wb_almost_full),
      .displaced_write_valid(displaced_write_valid),
      .router_bank_valid(router_bank_valid),
      .router_bank_entry(router_bank_entry),
      .bank_router_pop(bank_router_pop),
      .host_bank_snp_valid(host_bank_snp_valid),
      .host_bank_snp(host_bank_snp),
      .bank_host_snp_ready(bank_host_snp_ready),
      .defer_pop_valid(defer_pop_valid && !defer_wait_q),
      .defer_head(defer_head),
      .defer_empty(defer_count == '0),
      .take_snoop_defer(take_snoop_defer),
      .mshr_issue_snoop_valid(mshr_issue_snoop_valid),
      .mshr_issue_snoop_index(mshr_issue_snoop_index),
      .mshr_issue_snoop(mshr_issue_snoop),
      .take_snoop_mshr(take_snoop_mshr),
      .mshr_issue_fill_valid(mshr_issue_fill_valid),
      .mshr_issue_fill_index(mshr_issue_fill_index),
      .mshr_issue_fill_line(mshr_issue_fill_line),
      .mshr_issue_fill_way(mshr_issue_fill_way),
      .mshr_issue_fill_state(mshr_issue_fill_state),
      .mshr_issue_fill_has_data(mshr_issue_fill_has_data),
      .mshr_issue_fill_ports(fill_room_ports),
      .mshr_issue_fill_tags(mshr_issue_fill_tags),
      .mshr_issue_fill_readers(mshr_issue_fill_ports),
      .take_fill(take_fill),
      .mshr_issue_replay_valid(mshr_issue_replay_valid),
      .mshr_issue_replay_index(mshr_issue_replay_index),
      .mshr_issue_replay_ports(replay_room_ports),
      .mshr_issue_replay_members(mshr_issue_replay_ports),
      .mshr_issue_replay_single(replay_single),
      .mshr_issue_replay_fadd(mshr_issue_replay_fadd),
      .replay_line_s1(replay_entry_s1.line_addr),
      .replay_word_s1(replay_entry_s1.word_idx),
      .take_replay(take_replay),
      .walk_issue_valid(walk_issue_valid),
      .walk_issue_range(walk_issue_range),
      .walk_issue_op(walk_issue_op),
      .walk_issue_line(walk_issue_line),
      .walk_issue_set(walk_issue_set),
      .take_walk(take_walk),
      .issue_walk_room(issue_walk_room),
      .mshr_free_count(mshr_free_count),
      .mshr_idle_count(mshr_idle_count),
      .mshr_read_share_count(mshr_read_share_count),
      .replay_free_count(replay_free_count),
      .reply_issue_available(reply_issue_available),
      .reply_issue_line_available(reply_issue_line_available),
      .reserve_ports_s0(reserve_ports_s0),
      .reserve_line_s0(reserve_line_s0),
      .snoop_occupied(snoop_occupied),
      .snoop_release_s2(snoop_release_s2),
      .snoop_push_s7(snoop_push_s7),
      .mshr_valid(mshr_valid),
      .evict_release_valid(evict_release_valid),
      .walk_acquire_block(walk_acquire_block),
      .queue_op_s2(op_s2_q.valid && op_s2_q.from_queue),
      .queue_done_s2(queue_done_s2),
      .cancel_s2(cancel_s2),
      .window_wake(window_wake),
      .window_count_q(window_count_q),
      .window_issued_q(window_issued_q),
      .window_hold_q(window_hold_q),
      .segment_hold(segment_hold),
      .follow_slots_q(follow_slots_q),
      .op_s1_q(op_s1_q)
  );

  // s1 and s2: address matches, tag result and the state decision
  ntw_bank_lookup #(
      .Cfg(Cfg),
      .op_t(op_t),
      .late_t(late_t)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id(top_bank_id),
      .ctrl_bank_devmem_base(ctrl_bank_devmem_base),
      .ctrl_bank_devmem_limit(ctrl_bank_devmem_limit),
      .op_s1_q(op_s1_q),
      .replay_entry_s1(replay_entry_s1),
      .fill_data_s1(fill_data_s1),
      .fill_poison_s1(fill_poison_s1),
      .fill_poison_in_s1(fill_poison_in_s1),
      .line_s1(line_s1),
      .set_s1(set_s1),
      .tag_s1(tag_s1),
      .combine_valid_s1(combine_valid_s1),
      .combine_member_s1(combine_member_s1),
      .combine_op_s1(combine_op_s1),
      .combine_size64_s1(combine_size64_s1),
      .combine_half_s1(combine_half_s1),
      .combine_operand_s1(combine_operand_s1),
      .pipe_chain_candidate_s1(chain_candidate_s1),
      .chain_decide_join_ok_s2(chain_join_ok_s2),
      .chain_decide_fresh_ok_s2(chain_fresh_ok_s2),
      .mshr_chain_open(mshr_chain_open),
      .chain_mshr_mapped(chain_mshr_mapped),
      .mshr_read_open(mshr_read_open),
      .mshr_read_full(mshr_read_full),
      .mshr_match_s1(mshr_match_s1),
      .mshr_match_index_s1(mshr_match_index_s1),
      .pending_ways_s1(pending_ways_s1),
      .evict_match_s1(evict_match_s1),
      .evict_match_entry_s1(evict_match_entry_s1),
      .evict_match_class_s1(evict_match_class_s1),
      .evict_match_data_valid_s1(evict_match_data_valid_s1),
      .evict_match_data_s1(evict_match_data_s1),
      .evict_match_poison_s1(evict_match_poison_s1),
      .evict_match_write_s1(evict_match_write_s1),
      .evict_match_taken_s1(evict_match_taken_s1),
      .mshr_valid(mshr_valid),
      .mshr_granted(mshr_granted),
      .mshr_closed(mshr_closed),
      .mshr_acquire(mshr_acquire),
      .mshr_mark_shared(mshr_mark_shared),
      .walk_acquire_block(walk_acquire_block),
      .walk_acquire_line(walk_acquire_line),
      .evict_release_mask(evict_release_mask),
      .evict_free_count(evict_free_count),
      .evict_alloc_entry_s2(evict_alloc_entry_s2),
      .hit_s2(hit_s2),
      .hit_way_s2(hit_way_s2),
      .hit_state_s2(hit_state_s2),
      .hit_converted_s2(hit_converted_s2),
      .victim_valid_s2(victim_valid_s2),
      .victim_way_s2(victim_way_s2),
      .victim_tag_s2(victim_tag_s2),
      .victim_state_s2(victim_state_s2),
      .walk_alloc_s2(walk_alloc_s2),
      .walk_alloc_upgrade_s2(walk_alloc_upgrade_s2),
      .walk_evict_s2(walk_evict_s2),
      .walk_flush_s2(walk_flush_s2),
      .walk_tag_write_s2(walk_tag_write_s2),
      .walk_tag_state_s2(walk_tag_state_s2),
      .walk_way_s2(walk_way_s2),
      .op_s2_q(op_s2_q),
      .set_s2_q(set_s2_q),
      .tag_s2_q(tag_s2_q),
      .devmem_s2_q(devmem_s2_q),
      .mshr_match_index_s2_q(mshr_match_index_s2_q),
      .pending_ways_s2_q(pending_ways_s2_q),
      .evict_match_entry_s2_q(evict_match_entry_s2_q),
      .evict_match_dirty_s2_q(evict_match_dirty_s2_q),
      .req_s2(req_s2),
      .atomic_s2(atomic_s2),
      .fadd_s2(fadd_s2),
      .own_s2(own_s2),
      .mshr_live_s2(mshr_live_s2),
      .evict_live_s2(evict_live_s2),
      .victim_dirty_s2(victim_dirty_s2),
      .victim_line_s2(victim_line_s2),
      .victim_class_s2(victim_class_s2),
      .queue_done_s2(queue_done_s2),
      .cancel_s2(cancel_s2),
      .do_hit_s2(do_hit_s2),
      .do_park_s2(do_park_s2),
      .do_chain_s2(do_chain_s2),
      .do_merge_s2(do_merge_s2),
      .do_alloc_s2(do_alloc_s2),
      .do_upgrade_s2(do_upgrade_s2),
      .do_evict_wait_s2(do_evict_wait_s2),
      .do_hold_s2(do_hold_s2),
      .do_rearm_s2(do_rearm_s2),
      .do_replay_done_s2(do_replay_done_s2),
      .do_fill_s2(do_fill_s2),
      .do_fill_upgrade_s2(do_fill_upgrade_s2),
      .do_snoop_park_s2(do_snoop_park_s2),
      .do_snoop_defer_s2(do_snoop_defer_s2),
      .do_snoop_answer_s2(do_snoop_answer_s2),
      .do_snoop_from_evict_s2(do_snoop_from_evict_s2),
      .do_evict_alloc_s2(do_evict_alloc_s2),
      .copy_lost_s2(copy_lost_s2),
      .tag_wr_valid_s2(tag_wr_valid_s2),
      .tag_wr_way_s2(tag_wr_way_s2),
      .tag_wr_state_s2(tag_wr_state_s2),
      .late_s2(late_s2),
      .reply_release_s2(reply_release_s2),
      .snoop_release_s2(snoop_release_s2)
  );

  // a hit on a line of the committed flip page, before the walk converts its tag
  always_comb begin
    hit_converted_s2 = 1'b0;
    for (int unsigned way = 0; way < Ways; way++) begin
      hit_converted_s2 |= bias_bank_flip_committed && protect_ways_s2[way]
          && (hit_way_s2 == WayIdxWidth'(way));
    end
  end

  // A line operation passes over an mshr waiting for its bias lookup. One held on an mshr that
  // is then re-armed into its lookup is woken, because that mshr stays valid until the flip
  // holding the lookup has ended and would otherwise never wake it.
  logic [Mshrs-1:0] mshr_bias_pending_q;
  logic walk_wake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_bias_pending_q <= '0;
    end else begin
      mshr_bias_pending_q <= mshr_bias_pending;
    end
  end

  assign walk_wake = window_wake || ((mshr_bias_pending & ~mshr_bias_pending_q) != '0);

  // walker passes
  ntw_bank_walker #(
      .Cfg(Cfg)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id(top_bank_id),
      .ctrl_bank_devmem_base(ctrl_bank_devmem_base),
      .ctrl_bank_devmem_limit(ctrl_bank_devmem_limit),
      .bias_bank_op_valid(bias_bank_op_valid),
      .bank_bias_op_ready(bank_bias_op_ready),
      .bias_bank_op(bias_bank_op),
      .bank_bias_op_done_valid(bank_bias_op_done_valid),
      .bank_bias_op_done_owned(bank_bias_op_done_owned),
      .bank_bias_op_done_acquire(bank_bias_op_done_acquire),
      .bias_bank_flip_protect(bias_bank_flip_protect),
      .bias_bank_flip_frozen(bias_bank_flip_frozen),
      .bias_bank_flip_abort(bias_bank_flip_abort),
      .bank_bias_flip_lost(bank_bias_flip_lost),
      .tag_walk_protect_ways_s2(protect_ways_s2),
      .ctrl_bank_range_valid(ctrl_bank_range_valid),
      .bank_ctrl_range_ready(bank_ctrl_range_ready),
      .ctrl_bank_range(ctrl_bank_range),
      .bank_ctrl_range_done(bank_ctrl_range_done),
      .walk_issue_valid(walk_issue_valid),
      .walk_issue_range(walk_issue_range),
      .walk_issue_op(walk_issue_op),
      .walk_issue_line(walk_issue_line),
      .walk_issue_set(walk_issue_set),
      .issue_walk_take_s0(take_walk),
      .issue_walk_room(issue_walk_room),
      .walk_wake(walk_wake),
      .walk_valid_s2(op_s2_q.valid && (op_s2_q.kind == OPK_WALK)),
      .walk_range_s2(op_s2_q.walk_range),
      .walk_op_s2(op_s2_q.walk_op),
      .set_s2(set_s2_q),
      .tag_s2(tag_s2_q),
      .way_state_s2(way_state_s2),
      .way_tag_s2(way_tag_s2),
      .pending_ways_s2(pending_ways_s2_q),
      .hit_s2(hit_s2),
      .hit_way_s2(hit_way_s2),
      .hit_state_s2(hit_state_s2),
      .snoop_taken_s2(do_snoop_answer_s2 && !do_snoop_from_evict_s2 && hit_s2),
      .tag_lost_s2(tag_error_s2 && tag_error_ue_s2),
      .mshr_live_s2(mshr_live_s2),
      .mshr_bias_wait_s2(mshr_bias_pending[mshr_match_index_s2_q]),
      .mshr_device_bias_s2(mshr_device_bias[mshr_match_index_s2_q]),
      .mshr_acquire_open_s2(mshr_acquire_open[mshr_match_index_s2_q]),
      .walk_room_s2(op_s2_q.walk_room),
      .evict_live_s2(evict_live_s2),
      .evict_host_s2(evict_match_dirty_s2_q),
      .evict_free_s2(evict_free_count != '0),
      .victim_valid_s2(victim_valid_s2),
      .victim_dirty_s2(victim_dirty_s2),
      .evict_alloc_entry_s2(evict_alloc_entry_s2),
      .evict_release_valid(evict_release_valid),
      .evict_release_entry(evict_release_entry),
      .walk_evict_s2(walk_evict_s2),
      .walk_flush_s2(walk_flush_s2),
      .walk_tag_write_s2(walk_tag_write_s2),
      .walk_tag_state_s2(walk_tag_state_s2),
      .walk_way_s2(walk_way_s2),
      .walk_tag_s2(walk_tag_s2),
      .walk_state_s2(walk_state_s2),
      .walk_line_s2(walk_line_s2),
      .walk_class_s2(walk_class_s2),
      .walk_alloc_s2(walk_alloc_s2),
      .walk_alloc_upgrade_s2(walk_alloc_upgrade_s2),
      .walk_mark_s2(walk_mark_s2),
      .walk_mshr_unmark(walk_mshr_unmark),
      .walk_acquire_block(walk_acquire_block),
      .walk_acquire_line(walk_acquire_line)
  );

  // A deferred snoop is issued again only after the eviction buffer has changed: victim data
  // arrived, a device memory write answered or an entry was released. An event while the snoop
  // was at s1 or s2 may not have been seen by it, so it does not wait after such an event.
  logic evict_event;
  logic evict_event_q;

  assign evict_event = evict_data_valid_s6 || mem_bank_wr_rsp_valid || evict_release_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_event_q <= 1'b0;
      defer_wait_q  <= 1'b0;
    end else begin
      evict_event_q <= evict_event;
      if (do_snoop_defer_s2 && !evict_event && !evict_event_q) begin
        defer_wait_q <= 1'b1;
      end else if (evict_event) begin
        defer_wait_q <= 1'b0;
      end
    end
  end

  // snoops that met a victim whose data is still in the pipeline or whose write is outstanding
  ntw_fifo #(
      .T(deferred_snoop_t),
      .Depth(DeferDepth)
  ) u_snoop_defer (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(do_snoop_defer_s2),
      .push_ready(defer_push_ready),
      .push_data('{from_mshr: op_s2_q.from_mshr, snoop: op_s2_q.snoop}),
      .pop_valid(defer_pop_valid),
      .pop_ready(take_snoop_defer),
      .pop_data(defer_head),
      .count(defer_count)
  );

  // the segment count goes on to s2 to start a group's later segments; the lead and segment
  // summaries are for the chain path and the bound checker
  logic [SegmentCountWidth-1:0] combine_segment_count_s1;
  logic [SegmentCountWidth-1:0] combine_segment_count_s2_q;
  logic [Ports-1:0][SegmentWidth-1:0] combine_member_segment_s5;
  logic [Ports-1:0][MapBits-1:0] combine_segment_map_s5;
  /* verilator lint_off UNUSEDSIGNAL */
  family_e combine_lead_family_s1;
  logic combine_lead_two_lane_s1;
  logic combine_lead_flexible_s1;
  logic combine_lead_narrow_s1;
  logic combine_valid_s5;
  logic [Ports-1:0] combine_member_valid_s5;
  logic [Ports-1:0] combine_segment_valid_s5;
  family_e [Ports-1:0] combine_segment_family_s5;
  logic [Ports-1:0] combine_segment_two_lane_s5;
  logic [Ports-1:0] combine_segment_flexible_s5;
  logic [SegmentCountWidth-1:0] combine_segment_count_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Ports-1:0][MapBits-1:0] combine_prefix_map_s5;

  // Only a fill with a chain reaches the chain's s5 pass. A fill without one may free its mshr
  // at s2, and a pass still in flight would clear the word maps of the line that takes it next.
  logic chain_fill_s2;

  assign chain_fill_s2 = do_fill_s2 && !do_fill_upgrade_s2 && chain_mshr_mapped[op_s2_q.mshr];

  // mshr chains: word maps, combining buffer and chain replies
  ntw_mshr_chain #(
      .Cfg(Cfg),
      .MapBits(MapBits)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_chain_candidate_s1(chain_candidate_s1),
      .pipe_chain_ports_s1(op_s1_q.ports),
      .pipe_chain_word_s1(op_s1_q.entry.word_idx),
      .mshr_chain_match_index_s1(mshr_match_index_s1),
      .combine_chain_segment_count_s1(combine_segment_count_s1),
      .combine_chain_lead_family_s1(combine_lead_family_s1),
      .combine_chain_lead_two_lane_s1(combine_lead_two_lane_s1),
      .combine_chain_lead_flexible_s1(combine_lead_flexible_s1),
      .combine_chain_lead_narrow_s1(combine_lead_narrow_s1),
      .chain_decide_join_ok_s2(chain_join_ok_s2),
      .chain_decide_fresh_ok_s2(chain_fresh_ok_s2),
      .decide_chain_s2(do_chain_s2),
      .decide_chain_mshr_s2(do_alloc_s2 ? mshr_alloc_index_s2 : mshr_match_index_s2_q),
      .decide_chain_members_s2(op_s2_q.entry.member[Ports-1:0]),
      .decide_chain_alloc_s2(do_alloc_s2),
      .decide_chain_alloc_index_s2(mshr_alloc_index_s2),
      .decide_chain_fill_s2(chain_fill_s2),
      .decide_chain_fill_index_s2(op_s2_q.mshr),
      .chain_combine_carry_s4(chain_carry_s4),
      .combine_chain_prefix_map_s5(combine_prefix_map_s5),
      .combine_chain_segment_map_s5(combine_segment_map_s5[0]),
      .data_chain_base_s5(chain_base_s5),
      .data_chain_base_poison_s5(chain_base_poison_s5),
      .chain_data_write_mask_s6(chain_write_mask_s6),
      .chain_data_write_s6(chain_write_s6),
      .chain_data_write_poison_s6(chain_write_poison_s6),
      .chain_ctrl_valid_s5(chain_events_valid_s5),
      .chain_ctrl_length_s5(chain_events_length_s5),
      .chain_reply_valid(chain_reply_valid),
      .reply_chain_ready(chain_reply_ready),
      .chain_reply_rsp(chain_reply_rsp),
      .chain_mshr_busy(chain_mshr_busy),
      .chain_mshr_mapped(chain_mshr_mapped),
      .chain_free_count(chain_free_count),
      .chain_pool_free_count(chain_pool_free_count)
  );

  // combining unit; the carry-in is the word map of a chained miss, else the identity
  ntw_combine #(
      .Width (WordWidth),
      .Inputs(Ports)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .s1_group_valid(combine_valid_s1),
      .s1_member_valid(combine_member_s1),
      .s1_op(combine_op_s1),
      .s1_size64(combine_size64_s1),
      .s1_half(combine_half_s1),
      .s1_operand(combine_operand_s1),
      .s1_segment_count(combine_segment_count_s1),
      .s1_lead_family(combine_lead_family_s1),
      .s1_lead_two_lane(combine_lead_two_lane_s1),
      .s1_lead_flexible(combine_lead_flexible_s1),
      .s1_lead_narrow(combine_lead_narrow_s1),
      .s4_carry_in_map(chain_carry_s4),
      .s5_valid(combine_valid_s5),
      .s5_member_valid(combine_member_valid_s5),
      .s5_prefix_map(combine_prefix_map_s5),
      .s5_member_segment(combine_member_segment_s5),
      .s5_segment_valid(combine_segment_valid_s5),
      .s5_segment_map(combine_segment_map_s5),
      .s5_segment_family(combine_segment_family_s5),
      .s5_segment_two_lane(combine_segment_two_lane_s5),
      .s5_segment_flexible(combine_segment_flexible_s5),
      .s5_segment_count(combine_segment_count_s5)
  );

  always_ff @(posedge clk) begin
    if (combine_valid_s1) begin
      combine_segment_count_s2_q <= combine_segment_count_s1;
    end
  end

  // atomic alu hookup
  logic alu_valid_s5;
  logic alu_continue_s5;
  logic [MapBits-1:0] alu_map_s5;
  alu_kind_e alu_kind_s5;
  logic [KeyWidth-1:0] alu_word_key_s5;
  logic [WordWidth-1:0] alu_word_s5;
  logic alu_poison_s5;
  logic [WordWidth-1:0] alu_cas_compare_s5;
  logic [WordWidth-1:0] alu_cas_swap_s5;
  logic alu_size64_s5;
  logic alu_half_s5;
  logic [WordWidth/2-1:0] alu_fadd_operand_s5;
  logic [Ports-1:0] alu_member_valid_s6;
  logic [Ports-1:0][MapBits-1:0] prefix_map_s6_q;
  logic [WordWidth-1:0] alu_result_s6;
  logic alu_result_poison_s6;
  logic alu_write_s6;
  logic [Ports-1:0][WordWidth-1:0] alu_reply_s7;
  logic alu_poison_s7;
  logic alu_fadd_done_valid;
  logic [KeyWidth-1:0] alu_fadd_done_key;
  logic [WordWidth-1:0] alu_fadd_done_word;
  logic alu_fadd_done_poison;
  logic alu_start_poison_s6;
  // the fp32 busy outputs are not needed because the issue stage tracks fp32 adds from s1, and
  // the reply ports come from the stage registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic alu_valid_s6;
  logic [WordWidth-1:0] alu_start_s6;
  logic [Ports-1:0] alu_reply_valid_s7;
  logic [FaddLatency-1:0] alu_fadd_busy;
  logic [FaddLatency-1:0][KeyWidth-1:0] alu_fadd_busy_key;
  /* verilator lint_on UNUSEDSIGNAL */

  // s3 to s7: data read, forwarding, alu, line write and responses
  ntw_bank_data #(
      .Cfg(Cfg),
      .late_t(late_t),
      .MapBits(MapBits),
      .KeyWidth(KeyWidth)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id(top_bank_id),
      .late_s2(late_s2),
      .segment_count_s2(combine_segment_count_s2_q),
      .s4_rd_valid(s4_rd_valid),
      .s4_rd_data(s4_rd_data),
      .s4_rd_ce(s4_rd_ce),
      .s4_rd_ue(s4_rd_ue),
      .s4_rd_syndrome(s4_rd_syndrome),
      .s4_rd_poison(s4_rd_poison),
      .combine_prefix_map_s5(combine_prefix_map_s5),
      .combine_member_segment_s5(combine_member_segment_s5),
      .combine_segment_map_s5(combine_segment_map_s5),
      .alu_valid_s5(alu_valid_s5),
      .alu_continue_s5(alu_continue_s5),
      .alu_map_s5(alu_map_s5),
      .alu_kind_s5(alu_kind_s5),
      .alu_word_key_s5(alu_word_key_s5),
      .alu_word_s5(alu_word_s5),
      .alu_poison_s5(alu_poison_s5),
      .alu_cas_compare_s5(alu_cas_compare_s5),
      .alu_cas_swap_s5(alu_cas_swap_s5),
      .alu_size64_s5(alu_size64_s5),
      .alu_half_s5(alu_half_s5),
      .alu_fadd_operand_s5(alu_fadd_operand_s5),
      .alu_member_valid_s6(alu_member_valid_s6),
      .prefix_map_s6_q(prefix_map_s6_q),
      .alu_result_s6(alu_result_s6),
      .alu_result_poison_s6(alu_result_poison_s6),
      .alu_write_s6(alu_write_s6),
      .alu_reply_s7(alu_reply_s7),
      .alu_start_poison_s6(alu_start_poison_s6),
      .alu_poison_s7(alu_poison_s7),
      .alu_fadd_done_valid(alu_fadd_done_valid),
      .alu_fadd_done_key(alu_fadd_done_key),
      .alu_fadd_done_word(alu_fadd_done_word),
      .alu_fadd_done_poison(alu_fadd_done_poison),
      .data_chain_base_s5(chain_base_s5),
      .data_chain_base_poison_s5(chain_base_poison_s5),
      .chain_data_write_mask_s6(chain_write_mask_s6),
      .chain_data_write_s6(chain_write_s6),
      .chain_data_write_poison_s6(chain_write_poison_s6),
      .write_s6(write_s6),
      .displaced_write_valid(displaced_write_valid),
      .evict_data_valid_s6(evict_data_valid_s6),
      .evict_data_entry_s6(evict_data_entry_s6),
      .evict_data_s6(evict_data_s6),
      .evict_data_poison_s6(evict_data_poison_s6),
      .reply_valid_s7(reply_valid_s7),
      .reply_rsp_s7(reply_rsp_s7),
      .snoop_push_s7(snoop_push_s7),
      .snoop_rsp_s7(snoop_rsp_s7),
      .ecc_ce_s5(ecc_ce_s5),
      .ecc_ue_s5(ecc_ue_s5),
      .bank_ctrl_err_valid(bank_ctrl_err_valid),
      .bank_ctrl_err(bank_ctrl_err)
  );

  // atomic alu
  ntw_atomic_alu #(
      .Width(WordWidth),
      .Inputs(Ports),
      .KeyWidth(KeyWidth)
  ) u_alu (
      .clk(clk),
      .rst_n(rst_n),
      .s5_valid(alu_valid_s5),
      .s5_continue(alu_continue_s5),
      .s5_kind(alu_kind_s5),
      .s5_word_key(alu_word_key_s5),
      .s5_word(alu_word_s5),
      .s5_poison(alu_poison_s5),
      .s5_map(alu_map_s5),
      .s5_cas_compare(alu_cas_compare_s5),
      .s5_cas_swap(alu_cas_swap_s5),
      .s5_size64(alu_size64_s5),
      .s5_half(alu_half_s5),
      .s5_fadd_operand(alu_fadd_operand_s5),
      .s6_valid(alu_valid_s6),
      .s6_start_value(alu_start_s6),
      .s6_result(alu_result_s6),
      .s6_poison(alu_start_poison_s6),
      .s6_result_poison(alu_result_poison_s6),
      .s6_write(alu_write_s6),
      .s6_member_valid(alu_member_valid_s6),
      .s6_prefix_map(prefix_map_s6_q),
      .s7_reply_valid(alu_reply_valid_s7),
      .s7_reply(alu_reply_s7),
      .s7_poison(alu_poison_s7),
      .fadd_busy(alu_fadd_busy),
      .fadd_busy_key(alu_fadd_busy_key),
      .fadd_done_valid(alu_fadd_done_valid),
      .fadd_done_key(alu_fadd_done_key),
      .fadd_done_word(alu_fadd_done_word),
      .fadd_done_poison(alu_fadd_done_poison)
  );

  // Replies kept for full lanes. The slot, the ports and the layout of each operation's replies
  // travel beside the data path from s2 to s7. The later segments of a group reach s7 in the
  // empty cycles behind it, so an empty stage at s7 takes the last operation's view.
  typedef struct packed {
    logic valid;
    logic [StoreSlotWidth-1:0] slot;
    logic [Ports-1:0] first;
    logic [Ports-1:0] extra;
    logic line;
    logic [WordIdxWidth-1:0] word;
  } store_stage_t;

  localparam int unsigned StoreStages = 5;

  logic mshr_store_valid_s2;
  logic [StoreSlotWidth-1:0] mshr_store_slot_s2;
  logic [Ports-1:0] mshr_store_first_s2;
  logic [Ports-1:0] mshr_store_extra_s2;
  store_stage_t store_s2;
  store_stage_t store_stage_q[StoreStages];
  store_stage_t store_last_q;
  // the view's valid bit only picks between the stage and the last operation
  /* verilator lint_off UNUSEDSIGNAL */
  store_stage_t store_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Ports-1:0] store_ports_s7;

  // Room is a word entry, and for a reply that can be a line also a line slot within the port's
  // share. A port without it is answered from the reply store, so a fill pass or a replay never
  // waits on a held port.
  assign replay_single = (mshr_issue_replay_ports != '0)
      && ((mshr_issue_replay_ports & (mshr_issue_replay_ports - 1'b1)) == '0);
  assign fill_room_ports = mshr_issue_fill_ports & reply_issue_available
      & reply_issue_line_available;
  assign replay_room_ports = mshr_issue_replay_ports & reply_issue_available
      & (replay_single ? reply_issue_line_available : '1);

  always_comb begin
    store_s2 = '0;
    store_s2.valid = op_s2_q.valid;
    store_s2.slot = mshr_store_slot_s2;
    store_s2.first = mshr_store_valid_s2 ? mshr_store_first_s2 : '0;
    store_s2.extra = mshr_store_valid_s2 ? mshr_store_extra_s2 : '0;
    store_s2.line = (op_s2_q.kind == OPK_FILL) || (!op_s2_q.entry.is_group
        && (op_s2_q.entry.member[op_s2_q.entry.port].op == OP_READ));
    store_s2.word = op_s2_q.entry.word_idx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < StoreStages; stage++) begin
        store_stage_q[stage] <= '0;
      end
      store_last_q <= '0;
    end else begin
      store_stage_q[0] <= store_s2;
      for (int unsigned stage = 1; stage < StoreStages; stage++) begin
        store_stage_q[stage] <= store_stage_q[stage-1];
      end
      if (store_stage_q[StoreStages-1].valid) begin
        store_last_q <= store_stage_q[StoreStages-1];
      end
    end
  end

  assign store_s7 = store_stage_q[StoreStages-1].valid ? store_stage_q[StoreStages-1]
                                                       : store_last_q;
  assign store_ports_s7 = reply_valid_s7 & (store_s7.first | store_s7.extra);

  // response lanes
  ntw_bank_reply #(
      .Cfg(Cfg)
  ) u_reply (
      .clk(clk),
      .rst_n(rst_n),
      .issue_reply_reserve_s0(reserve_ports_s0),
      .issue_reply_line_s0(reserve_line_s0),
      .decide_reply_release_s2(reply_release_s2),
      .reply_issue_available(reply_issue_available),
      .reply_issue_line_available(reply_issue_line_available),
      .pipe_reply_valid_s7(reply_valid_s7 & ~store_s7.first),
      .pipe_reply_rsp_s7(reply_rsp_s7),
      .mshr_reply_late_valid(mshr_reply_late_valid),
      .reply_mshr_late_ready(reply_mshr_late_ready),
      .mshr_reply_late_rsp(mshr_reply_late_rsp),
      .mshr_reply_late_line(mshr_reply_late_line),
      .mshr_reply_late_pending(mshr_reply_late_pending),
      .chain_reply_valid(chain_reply_valid),
      .reply_chain_ready(chain_reply_ready),
      .chain_reply_rsp(chain_reply_rsp),
      .bank_port_rsp_valid(bank_port_rsp_valid),
      .port_bank_rsp_ready(port_bank_rsp_ready),
      .bank_port_rsp(bank_port_rsp)
  );

  // snoop responses
  ntw_fifo #(
      .T(host_snp_rsp_t),
      .Depth(SnoopSlots)
  ) u_snoop_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(snoop_push_s7),
      .push_ready(snoop_rsp_push_ready),
      .push_data(snoop_rsp_s7),
      .pop_valid(bank_host_snp_rsp_valid),
      .pop_ready(host_bank_snp_rsp_ready),
      .pop_data(bank_host_snp_rsp),
      .count(snoop_occupied)
  );

  // tag pipe
  ntw_tag_pipe #(
      .Cfg(Cfg)
  ) u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .s1_valid(op_s1_q.valid),
      .s1_set(set_s1),
      .s1_tag(tag_s1),
      .s2_valid(tag_s2_valid),
      .s2_way_state(way_state_s2),
      .s2_way_tag(way_tag_s2),
      .s2_way_ce(way_ce_s2),
      .s2_way_ue(way_ue_s2),
      .s2_way_syndrome(way_syndrome_s2),
      .s2_hit(hit_s2),
      .s2_hit_way(hit_way_s2),
      .s2_hit_state(hit_state_s2),
      .s2_error_valid(tag_error_s2),
      .s2_error_uncorrectable(tag_error_ue_s2),
      .s2_error_way(tag_error_way_s2),
      .s2_error_syndrome(tag_error_syndrome_s2),
      .flip_protect(bias_bank_flip_protect),
      .flip_page(bias_bank_flip_page),
      .s2_protect_ways(protect_ways_s2),
      .s2_pending_ways(pending_ways_s2_q),
      .s2_victim_valid(victim_valid_s2),
      .s2_victim_way(victim_way_s2),
      .s2_victim_tag(victim_tag_s2),
      .s2_victim_state(victim_state_s2),
      .s2_touch_valid(do_hit_s2 || (do_alloc_s2 && !do_upgrade_s2 && !do_hold_s2)),
      .s2_touch_way(do_hit_s2 ? hit_way_s2 : victim_way_s2),
      .wr_valid(tag_wr_valid_s2),
      .wr_set(set_s2_q),
      .wr_way(tag_wr_way_s2),
      .wr_tag(walk_tag_write_s2 ? walk_tag_s2 : tag_s2_q),
      .wr_state(tag_wr_state_s2)
  );

  assign bank_ctrl_sweep_done = sweep_done;

  // tag error records, one per lookup
  logic tag_err_valid_s3_q;
  err_rec_t tag_err_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_err_valid_s3_q <= 1'b0;
    end else begin
      tag_err_valid_s3_q <= tag_error_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_error_s2) begin
      tag_err_s3_q <= '0;
      tag_err_s3_q.kind <= tag_error_ue_s2 ? ERR_TAG_UE : ERR_TAG_CE;
      tag_err_s3_q.bank <= top_bank_id;
      tag_err_s3_q.set <= set_s2_q;
      tag_err_s3_q.way <= tag_error_way_s2;
      tag_err_s3_q.syndrome <= EccWidth'(tag_error_syndrome_s2);
    end
  end

  assign bank_ctrl_tag_err_valid = tag_err_valid_s3_q;
  assign bank_ctrl_tag_err = tag_err_s3_q;

  // data array
  ntw_data_array #(
      .Cfg(Cfg)
  ) u_data_array (
      .clk(clk),
      .rst_n(rst_n),
      .s1_op_valid(op_s1_q.valid),
      .s1_set(set_s1),
      .s2_op_valid(op_s2_q.valid),
      .s2_rd_valid(late_s2.valid && late_s2.read),
      .s2_rd_set(late_s2.set),
      .s2_rd_way(late_s2.way),
      .s4_rd_valid(s4_rd_valid),
      .s4_rd_data(s4_rd_data),
      .s4_rd_ce(s4_rd_ce),
      .s4_rd_ue(s4_rd_ue),
      .s4_rd_syndrome(s4_rd_syndrome),
      .s4_rd_poison(s4_rd_poison),
      .wr_valid(write_s6.valid),
      .wr_set(write_s6.set),
      .wr_way(write_s6.way),
      .wr_word_mask(write_s6.mask),
      .wr_data(write_s6.data),
      .wr_poison(write_s6.poison),
      .wb_almost_full(wb_almost_full)
  );

  // mshr file
  logic host_to_mshr;

  assign host_to_mshr = host_bank_rsp_valid && (host_bank_rsp.id.kind == HID_MSHR);

  // every allocation but an acquisition may leave its fill's replies in the store slot
  assign alloc_reply_s2 = (op_s2_q.kind != OPK_WALK);

  // A request parks or merges on the live mshr of its line, and otherwise on the one it
  // allocates, so the list is picked by the match. The allocation itself waits for the eviction
  // buffer's release and for the walker, and would put both ahead of the replay stores.
  logic [MshrIndexWidth-1:0] park_index_s2;

  assign park_index_s2 = mshr_live_s2 ? mshr_match_index_s2_q : mshr_alloc_index_s2;

  ntw_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id(top_bank_id),
      .pipe_mshr_line_s1(line_s1),
      .pipe_mshr_set_s1(set_s1),
      .mshr_pipe_match_s1(mshr_match_s1),
      .mshr_pipe_match_index_s1(mshr_match_index_s1),
      .mshr_pipe_pending_ways_s1(pending_ways_s1),
      .mshr_valid(mshr_valid),
      .mshr_granted(mshr_granted),
      .mshr_chain_open(mshr_chain_open),
      .mshr_closed(mshr_closed),
      .chain_mshr_busy(chain_mshr_busy),
      .chain_mshr_mapped(chain_mshr_mapped),
      .mshr_read_open(mshr_read_open),
      .mshr_read_ports(mshr_read_ports),
      .mshr_read_full(mshr_read_full),
      .decide_mshr_merge_s2(do_merge_s2),
      .decide_mshr_merge_index_s2(park_index_s2),
      .decide_mshr_merge_ports_s2(op_s2_q.ports),
      .decide_mshr_merge_tag_s2(op_s2_q.entry.member[op_s2_q.entry.port].tag),
      .decide_mshr_alloc_s2(do_alloc_s2),
      .decide_mshr_alloc_line_s2(op_s2_q.entry.line_addr),
      .decide_mshr_alloc_set_s2(set_s2_q),
      .decide_mshr_alloc_way_s2((do_upgrade_s2 || do_hold_s2) ? hit_way_s2 : victim_way_s2),
      .decide_mshr_alloc_devmem_s2(devmem_s2_q),
      .decide_mshr_alloc_own_s2(own_s2 || walk_alloc_s2),
      .decide_mshr_alloc_upgrade_s2(do_upgrade_s2),
      .decide_mshr_alloc_evict_wait_s2(do_evict_wait_s2),
      .decide_mshr_alloc_hold_s2(do_hold_s2),
      .decide_mshr_alloc_evict_entry_s2(evict_match_entry_s2_q),
      .decide_mshr_alloc_host_bias_s2(walk_alloc_s2),
      .decide_mshr_alloc_reply_s2(alloc_reply_s2),
      .mshr_bias_pending(mshr_bias_pending),
      .mshr_device_bias(mshr_device_bias),
      .mshr_alloc_index(mshr_alloc_index_s2),
      .mshr_free_count(mshr_free_count),
      .mshr_idle_count(mshr_idle_count),
      .mshr_read_share_count(mshr_read_share_count),
      .decide_mshr_park_s2(do_park_s2),
      .decide_mshr_park_index_s2(park_index_s2),
      .decide_mshr_park_entry_s2(op_s2_q.entry),
      .decide_mshr_park_ports_s2(op_s2_q.ports),
      .decide_mshr_park_fadd_s2(fadd_s2),
      .replay_free_count(replay_free_count),
      .decide_mshr_replay_done_s2(do_replay_done_s2),
      .decide_mshr_replay_rearm_s2(do_rearm_s2),
      .decide_mshr_rearm_upgrade_s2(hit_s2 && (hit_state_s2 == LS_S)),
      .decide_mshr_rearm_own_s2(own_s2),
      .decide_mshr_replay_index_s2(op_s2_q.mshr),
      .decide_mshr_replay_late_s2(op_s2_q.late_ports),
      .decide_mshr_fill_done_s2(do_fill_s2),
      .decide_mshr_fill_upgrade_s2(do_fill_upgrade_s2),
      .decide_mshr_fill_index_s2(op_s2_q.mshr),
      .decide_mshr_snoop_park_s2(do_snoop_park_s2),
      .decide_mshr_snoop_index_s2(mshr_match_index_s2_q),
      .decide_mshr_snoop_s2(op_s2_q.snoop),
      .decide_mshr_copy_lost_s2(copy_lost_s2),
      .mshr_issue_snoop_valid(mshr_issue_snoop_valid),
      .mshr_issue_snoop_index(mshr_issue_snoop_index),
      .mshr_issue_snoop(mshr_issue_snoop),
      .issue_mshr_snoop_take_s0(take_snoop_mshr),
      .mshr_issue_fill_valid(mshr_issue_fill_valid),
      .mshr_issue_fill_index(mshr_issue_fill_index),
      .mshr_issue_fill_line(mshr_issue_fill_line),
      .mshr_issue_fill_way(mshr_issue_fill_way),
      .mshr_issue_fill_state(mshr_issue_fill_state),
      .mshr_issue_fill_has_data(mshr_issue_fill_has_data),
      .mshr_issue_fill_ports(mshr_issue_fill_ports),
      .mshr_issue_fill_tags(mshr_issue_fill_tags),
      .issue_mshr_fill_take_s0(take_fill),
      .issue_mshr_fill_answer_ports_s0(reserve_ports_s0),
      .mshr_issue_replay_valid(mshr_issue_replay_valid),
      .mshr_issue_replay_index(mshr_issue_replay_index),
      .mshr_issue_replay_ports(mshr_issue_replay_ports),
      .mshr_issue_replay_fadd(mshr_issue_replay_fadd),
      .issue_mshr_replay_take_s0(take_replay),
      .mshr_pipe_replay_entry_s1(replay_entry_s1),
      .mshr_pipe_fill_data_s1(fill_data_s1),
      .mshr_pipe_fill_poison_s1(fill_poison_s1),
      .mshr_pipe_fill_poison_in_s1(fill_poison_in_s1),
      .mshr_store_valid_s2(mshr_store_valid_s2),
      .mshr_store_slot_s2(mshr_store_slot_s2),
      .mshr_store_first_s2(mshr_store_first_s2),
      .mshr_store_extra_s2(mshr_store_extra_s2),
      .pipe_store_ports_s7(store_ports_s7),
      .pipe_store_slot_s7(store_s7.slot),
      .pipe_store_line_s7(store_s7.line),
      .pipe_store_word_s7(store_s7.word),
      .pipe_store_rsp_s7(reply_rsp_s7),
      .mshr_reply_late_valid(mshr_reply_late_valid),
      .reply_mshr_late_ready(reply_mshr_late_ready),
      .mshr_reply_late_rsp(mshr_reply_late_rsp),
      .mshr_reply_late_line(mshr_reply_late_line),
      .mshr_reply_late_pending(mshr_reply_late_pending),
      .mshr_host_req_valid(bank_host_req_valid),
      .host_mshr_req_ready(host_bank_req_ready),
      .mshr_host_req(bank_host_req),
      .host_mshr_rsp_valid(host_to_mshr),
      .host_mshr_rsp(host_bank_rsp),
      .bank_mem_rd_valid(bank_mem_rd_valid),
      .mem_bank_rd_ready(mem_bank_rd_ready),
      .bank_mem_rd(bank_mem_rd),
      .mem_bank_rd_valid(mem_bank_rd_valid),
      .mem_bank_rd(mem_bank_rd),
      .bank_bias_req_valid(bank_bias_req_valid),
      .bias_bank_req_ready(bias_bank_req_ready),
      .bank_bias_req(bank_bias_req),
      .bias_bank_rsp_valid(bias_bank_rsp_valid),
      .bias_bank_rsp(bias_bank_rsp),
      .evict_mshr_release_valid(evict_release_valid),
      .mshr_acquire_open(mshr_acquire_open),
      .mshr_acquire(mshr_acquire),
      .mshr_mark_shared(mshr_mark_shared),
      .walk_mshr_acquire_s2(walk_mark_s2),
      .walk_mshr_acquire_index_s2(mshr_match_index_s2_q),
      .walk_mshr_unmark(walk_mshr_unmark),
      .evict_mshr_release_entry(evict_release_entry)
  );

  // eviction buffer
  //
  // A new entry takes the walker's line in a range pass or a line operation other than an
  // acquisition, and the victim in any other pass. The pass kind picks the line, so that the
  // walker's late evict and flush decisions gate only the allocation and not the line compares
  // behind it.
  logic evict_walk_line_s2;

  assign evict_walk_line_s2 = (op_s2_q.kind == OPK_WALK)
      && (op_s2_q.walk_range || (op_s2_q.walk_op != LOP_ACQUIRE));

  ntw_evict_wb #(
      .Cfg(Cfg)
  ) u_evict (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id(top_bank_id),
      .bank_evict_alloc_valid_s2(do_evict_alloc_s2 || walk_evict_s2),
      .bank_evict_flush_valid_s2(walk_flush_s2),
      .bank_evict_line_s2(evict_walk_line_s2 ? walk_line_s2 : victim_line_s2),
      .bank_evict_state_s2(evict_walk_line_s2 ? walk_state_s2 : victim_state_s2),
      .bank_evict_class_s2(evict_walk_line_s2 ? walk_class_s2 : victim_class_s2),
      .evict_bank_entry_s2(evict_alloc_entry_s2),
      .evict_bank_free_count(evict_free_count),
      .bank_evict_data_valid_s6(evict_data_valid_s6),
      .bank_evict_data_entry_s6(evict_data_entry_s6),
      .bank_evict_data_s6(evict_data_s6),
      .bank_evict_data_poison_s6(evict_data_poison_s6),
      .bank_evict_match_line_s1(line_s1),
      .evict_bank_match_hit_s1(evict_match_s1),
      .evict_bank_match_entry_s1(evict_match_entry_s1),
      .evict_bank_match_class_s1(evict_match_class_s1),
      .evict_bank_match_data_valid_s1(evict_match_data_valid_s1),
      .evict_bank_match_data_s1(evict_match_data_s1),
      .evict_bank_match_poison_s1(evict_match_poison_s1),
      .evict_bank_match_write_s1(evict_match_write_s1),
      .evict_bank_match_taken_s1(evict_match_taken_s1),
      .bank_evict_snoop_taken_valid(do_snoop_from_evict_s2 && evict_match_dirty_s2_q),
      .bank_evict_snoop_taken_entry(evict_match_entry_s2_q),
      .evict_mem_wr_valid(bank_mem_wr_valid),
      .mem_evict_wr_ready(mem_bank_wr_ready),
      .evict_mem_wr(bank_mem_wr),
      .mem_evict_wr_rsp_valid(mem_bank_wr_rsp_valid),
      .mem_evict_wr_rsp(mem_bank_wr_rsp),
      .evict_host_wb_valid(bank_host_wb_valid),
      .host_evict_wb_ready(host_bank_wb_ready),
      .evict_host_wb(bank_host_wb),
      .host_evict_ack_valid(host_bank_ack_valid),
      .host_evict_ack_entry(host_bank_ack_entry),
      .evict_bank_release_valid(evict_release_valid),
      .evict_bank_release_entry(evict_release_entry),
      .evict_bank_release_mask(evict_release_mask),
      .evict_bank_release_line(evict_release_line)
  );

  // counters, counted once per queue entry at s2; the events are registered
  // because the snoop and ecc events follow host link inputs in the same cycle
  bank_events_t events_next;

  always_comb begin
    events_next = '0;
    events_next.read = queue_done_s2 && !atomic_s2 && !own_s2;
    events_next.write = queue_done_s2 && !atomic_s2 && own_s2;
    events_next.atomic = queue_done_s2 && atomic_s2;
    events_next.hit = queue_done_s2 && do_hit_s2;
    events_next.miss = queue_done_s2 && !do_hit_s2;
    events_next.snoop = bank_host_snp_ready;
    events_next.ecc_ce = ecc_ce_s5;
    events_next.ecc_ue = ecc_ue_s5;
    events_next.chain_valid = chain_events_valid_s5;
    events_next.chain_length = chain_events_length_s5;
    events_next.tag_ce = tag_error_s2 && !tag_error_ue_s2;
    events_next.tag_ue = tag_error_s2 && tag_error_ue_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ctrl_events <= '0;
    end else begin
      bank_ctrl_events <= events_next;
    end
  end

endmodule
