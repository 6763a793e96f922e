module ntw_mshr
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned Ways = Cfg.num_ways,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned IndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned CountWidth = $clog2(Mshrs + 1),
    localparam int unsigned ReplayCountWidth = $clog2(Cfg.replay_entries + 1),
    localparam int unsigned StoreSlotWidth = $clog2(Cfg.replay_entries + Mshrs),
    localparam int unsigned ExtraWidth = $clog2(ReadsPerPort)
) (
    input logic clk,
    input logic rst_n,
    input logic [BankIdWidth-1:0] top_bank_id,

    // s1 address match, with the s2 allocation bypassed in
    input logic [LineAddrWidth-1:0] pipe_mshr_line_s1,
    input logic [SetIdxWidth-1:0] pipe_mshr_set_s1,
    output logic mshr_pipe_match_s1,
    output logic [IndexWidth-1:0] mshr_pipe_match_index_s1,
    output logic [Ways-1:0] mshr_pipe_pending_ways_s1,
    output logic [Mshrs-1:0] mshr_valid,
    output logic [Mshrs-1:0] mshr_granted,
    output logic [Mshrs-1:0] mshr_chain_open,
    output logic [Mshrs-1:0] mshr_closed,
    input logic [Mshrs-1:0] chain_mshr_busy,
    input logic [Mshrs-1:0] chain_mshr_mapped,

    // reads answered by the fill pass
    output logic [Mshrs-1:0] mshr_read_open,
    output logic [Mshrs-1:0][Ports-1:0] mshr_read_ports,
    output logic [Mshrs-1:0][Ports-1:0] mshr_read_full,
    input logic decide_mshr_merge_s2,
    input logic [IndexWidth-1:0] decide_mshr_merge_index_s2,
    input logic [Ports-1:0] decide_mshr_merge_ports_s2,
    input logic [ReqTagWidth-1:0] decide_mshr_merge_tag_s2,

    // allocation at s2
    input logic decide_mshr_alloc_s2,
    input logic [LineAddrWidth-1:0] decide_mshr_alloc_line_s2,
    input logic [SetIdxWidth-1:0] decide_mshr_alloc_set_s2,
    input logic [WayIdxWidth-1:0] decide_mshr_alloc_way_s2,
    input logic decide_mshr_alloc_devmem_s2,
    input logic decide_mshr_alloc_own_s2,
    input logic decide_mshr_alloc_upgrade_s2,
    input logic decide_mshr_alloc_evict_wait_s2,
    input logic decide_mshr_alloc_hold_s2,
    input logic [EvictIdWidth-1:0] decide_mshr_alloc_evict_entry_s2,
    input logic decide_mshr_alloc_host_bias_s2,
    input logic decide_mshr_alloc_reply_s2,
    output logic [Mshrs-1:0] mshr_bias_pending,
    output logic [Mshrs-1:0] mshr_device_bias,
    output logic [IndexWidth-1:0] mshr_alloc_index,
    output logic [CountWidth-1:0] mshr_free_count,
    output logic [CountWidth-1:0] mshr_idle_count,
    output logic [Ports-1:0][CountWidth-1:0] mshr_read_share_count,

    // parked requests and their replays at s2
    input logic decide_mshr_park_s2,
    input logic [IndexWidth-1:0] decide_mshr_park_index_s2,
    input bank_entry_t decide_mshr_park_entry_s2,
    input logic [Ports-1:0] decide_mshr_park_ports_s2,
    input logic decide_mshr_park_fadd_s2,
    output logic [ReplayCountWidth-1:0] replay_free_count,
    input logic decide_mshr_replay_done_s2,
    input logic decide_mshr_replay_rearm_s2,
    input logic decide_mshr_rearm_upgrade_s2,
    input logic decide_mshr_rearm_own_s2,
    input logic [IndexWidth-1:0] decide_mshr_replay_index_s2,
    input logic [Ports-1:0] decide_mshr_replay_late_s2,
    input logic decide_mshr_fill_done_s2,
    input logic decide_mshr_fill_upgrade_s2,
    input logic [IndexWidth-1:0] decide_mshr_fill_index_s2,

    // snoops held in the mshr, and copies a snoop took
    input logic decide_mshr_snoop_park_s2,
    input logic [IndexWidth-1:0] decide_mshr_snoop_index_s2,
    input host_snp_t decide_mshr_snoop_s2,
    input logic decide_mshr_copy_lost_s2,

    // s0 candidates
    output logic mshr_issue_snoop_valid,
    output logic [IndexWidth-1:0] mshr_issue_snoop_index,
    output host_snp_t mshr_issue_snoop,
    input logic issue_mshr_snoop_take_s0,
    output logic mshr_issue_fill_valid,
    output logic [IndexWidth-1:0] mshr_issue_fill_index,
    output logic [LineAddrWidth-1:0] mshr_issue_fill_line,
    output logic [WayIdxWidth-1:0] mshr_issue_fill_way,
    output line_state_e mshr_issue_fill_state,
    output logic mshr_issue_fill_has_data,
    output logic [Ports-1:0] mshr_issue_fill_ports,
    output logic [Ports-1:0][ReqTagWidth-1:0] mshr_issue_fill_tags,
    input logic issue_mshr_fill_take_s0,
    input logic [Ports-1:0] issue_mshr_fill_answer_ports_s0,
    output logic mshr_issue_replay_valid,
    output logic [IndexWidth-1:0] mshr_issue_replay_index,
    output logic [Ports-1:0] mshr_issue_replay_ports,
    output logic mshr_issue_replay_fadd,
    input logic issue_mshr_replay_take_s0,

    // s1 bodies of the operation issued at s0
    output bank_entry_t mshr_pipe_replay_entry_s1,
    output logic [DataWidth-1:0] mshr_pipe_fill_data_s1,
    output logic mshr_pipe_fill_poison_s1,
    output logic mshr_pipe_fill_poison_in_s1,

    // replies kept for full lanes: claimed at s2, written from s7, drained to the lanes
    output logic mshr_store_valid_s2,
    output logic [StoreSlotWidth-1:0] mshr_store_slot_s2,
    output logic [Ports-1:0] mshr_store_first_s2,
    output logic [Ports-1:0] mshr_store_extra_s2,
    input logic [Ports-1:0] pipe_store_ports_s7,
    input logic [StoreSlotWidth-1:0] pipe_store_slot_s7,
    input logic pipe_store_line_s7,
    input logic [WordIdxWidth-1:0] pipe_store_word_s7,
    input lane_rsp_t [Ports-1:0] pipe_store_rsp_s7,
    output logic [Ports-1:0] mshr_reply_late_valid,
    input logic [Ports-1:0] reply_mshr_late_ready,
    output lane_rsp_t mshr_reply_late_rsp,
    output logic mshr_reply_late_line,
    output logic [Ports-1:0] mshr_reply_late_pending,

    // host agent
    output logic mshr_host_req_valid,
    input logic host_mshr_req_ready,
    output host_req_t mshr_host_req,
    input logic host_mshr_rsp_valid,
    input host_rsp_t host_mshr_rsp,

    // device memory reads
    output logic bank_mem_rd_valid,
    input logic mem_bank_rd_ready,
    output mem_rd_req_t bank_mem_rd,
    input logic mem_bank_rd_valid,
    input mem_rd_rsp_t mem_bank_rd,

    // bias lookups
    output logic bank_bias_req_valid,
    input logic bias_bank_req_ready,
    output bias_req_t bank_bias_req,
    input logic bias_bank_rsp_valid,
    input bias_rsp_t bias_bank_rsp,

    // eviction entries released
    input logic evict_mshr_release_valid,
    input logic [EvictIdWidth-1:0] evict_mshr_release_entry,

    // flip acquisitions taken through an mshr
    output logic [Mshrs-1:0] mshr_acquire_open,
    output logic [Mshrs-1:0] mshr_acquire,
    output logic [Mshrs-1:0] mshr_mark_shared,
    input logic walk_mshr_acquire_s2,
    input logic [IndexWidth-1:0] walk_mshr_acquire_index_s2,
    input logic walk_mshr_unmark
);

  typedef enum logic [3:0] {
    MS_IDLE,
    MS_EVICT_WAIT,
    MS_BIAS_REQ,
    MS_BIAS_WAIT,
    MS_HOST_REQ,
    MS_HOST_WAIT,
    MS_MEM_REQ,
    MS_MEM_WAIT,
    MS_FILL,
    MS_ACTIVE
  } mshr_state_e;

  typedef struct packed {
    mshr_state_e state;
    logic [LineAddrWidth-1:0] line_addr;
    logic [SetIdxWidth-1:0] set;
    logic [WayIdxWidth-1:0] way;
    logic devmem;
    line_class_e line_class;
    logic device_bias;
    logic own;
    logic upgrade;
    logic copy;
    logic hold;
    logic granted;
    line_state_e fill_state;
    logic fill_has_data;
    logic fill_from_host;
    logic fill_poison;
    logic fill_poison_in;
    logic fill_issued;
    logic fill_done;
    logic replay_busy;
    logic [EvictIdWidth-1:0] evict_entry;
    logic snoop_valid;
    host_snp_t snoop;
    logic [ReplayCountWidth-1:0] snoop_ahead;
    logic closed;
    logic [Ports-1:0] read_ports;
    logic [Ports-1:0][ReqTagWidth-1:0] read_tags;
    logic [Ports-1:0][ExtraWidth-1:0] extra_count;
    logic [Ports-1:0] store_ports;
    logic acquire;
    logic acquire_own;
    logic acquire_upgrade;
  } mshr_entry_t;

  mshr_entry_t [Mshrs-1:0] entry_q;

  function automatic line_state_e grant_state(input host_rsp_op_e op);
    case (op)
      HRSP_GRANT_S: return LS_S;
      HRSP_GRANT_E: return LS_E;
      default: return LS_M;
    endcase
  endfunction

  // occupancy
  logic [Mshrs-1:0] valid;
  logic [Mshrs-1:0][LineAddrWidth-1:0] entry_line;
  logic [Mshrs-1:0] free_mask;
  // read only by the assertion module
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Mshrs-1:0] entry_own;
  logic [Mshrs-1:0] entry_hold;
  logic [Mshrs-1:0] entry_marked;
  line_state_e [Mshrs-1:0] entry_fill_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Mshrs-1:0] store_fill_busy;
  logic [Mshrs-1:0][Ports-1:0] extra_ports;

  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_valid
    assign valid[slot] = (entry_q[slot].state != MS_IDLE);
    assign entry_own[slot] = entry_q[slot].own;
    assign entry_hold[slot] = entry_q[slot].hold;
    assign entry_marked[slot] = entry_q[slot].acquire;
    assign entry_fill_state[slot] = entry_q[slot].fill_state;
    assign mshr_closed[slot] = entry_q[slot].closed;
    assign mshr_granted[slot] = entry_q[slot].granted;
    assign entry_line[slot] = entry_q[slot].line_addr;
    assign mshr_bias_pending[slot] = entry_q[slot].state inside {MS_BIAS_REQ, MS_BIAS_WAIT};
    assign mshr_device_bias[slot] = valid[slot] && entry_q[slot].device_bias;
    for (genvar port = 0; port < Ports; port++) begin : g_extra
      assign extra_ports[slot][port] = (entry_q[slot].extra_count[port] != '0);
    end
  end

  assign mshr_valid = valid;

  // An entry with a fill pass still ahead can carry a flip's acquisition: a shared fill then asks
  // for the upgrade, and one that has sent nothing and answers no read asks for ownership. A hold
  // is never marked, because a snoop can take its line before the release. The acquisition waits
  // for it to free and then finds the line or requests it.
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_acquire
    assign mshr_acquire_open[slot] = valid[slot] && (entry_q[slot].state != MS_ACTIVE)
        && !entry_q[slot].hold;
    assign mshr_acquire[slot] = entry_q[slot].acquire && !walk_mshr_unmark;
  end

  // An allocation whose fill pass may leave a reply in the store takes an entry whose slot is
  // empty. An acquisition leaves none, so it takes an idle entry whose slot still holds replies
  // first, and stored replies keep no entry from a flip.
  logic [Mshrs-1:0] reuse_mask;
  logic [IndexWidth-1:0] free_index;
  logic [IndexWidth-1:0] reuse_index;

  assign free_mask = ~valid & ~store_fill_busy;
  assign reuse_mask = ~valid & store_fill_busy;
  assign mshr_free_count = CountWidth'($countones(free_mask));
  assign mshr_idle_count = CountWidth'($countones(~valid));

  always_comb begin
    free_index  = '0;
    reuse_index = '0;
    for (int slot = int'(Mshrs) - 1; slot >= 0; slot--) begin
      if (free_mask[slot]) begin
        free_index = IndexWidth'(slot);
      end
      if (reuse_mask[slot]) begin
        reuse_index = IndexWidth'(slot);
      end
    end
  end

  assign mshr_alloc_index = (decide_mshr_alloc_reply_s2 || (reuse_mask == '0)) ? free_index
                                                                              : reuse_index;

  // entries a port's reads hold: recorded and waiting for the fill, or kept in the store
  logic [Mshrs-1:0][Ports-1:0] store_fill_ports;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      logic [Mshrs-1:0] held;
      for (int unsigned slot = 0; slot < Mshrs; slot++) begin
        held[slot] = (valid[slot] && entry_q[slot].read_ports[port])
            || store_fill_ports[slot][port];
      end
      mshr_read_share_count[port] = CountWidth'($countones(held));
    end
  end

  // s1 match
  logic [Mshrs-1:0] line_match_s1;
  logic alloc_bypass_s1;

  always_comb begin
    mshr_pipe_pending_ways_s1 = '0;
    for (int unsigned slot = 0; slot < Mshrs; slot++) begin
      line_match_s1[slot] = valid[slot] && (entry_line[slot] == pipe_mshr_line_s1);
      if (valid[slot] && (entry_q[slot].set == pipe_mshr_set_s1)) begin
        mshr_pipe_pending_ways_s1[entry_q[slot].way[WayWidth-1:0]] = 1'b1;
      end
    end
    if (decide_mshr_alloc_s2 && (decide_mshr_alloc_set_s2 == pipe_mshr_set_s1)) begin
      mshr_pipe_pending_ways_s1[decide_mshr_alloc_way_s2[WayWidth-1:0]] = 1'b1;
    end
  end

  assign alloc_bypass_s1 = decide_mshr_alloc_s2 && (decide_mshr_alloc_line_s2 == pipe_mshr_line_s1);
  assign mshr_pipe_match_s1 = alloc_bypass_s1 || (line_match_s1 != '0);
  assign mshr_pipe_match_index_s1 = alloc_bypass_s1 ? mshr_alloc_index
      : IndexWidth'(onehot_index(OnehotWidth'(line_match_s1)));

  // replay lists and the reply store
  logic store_fill_s2;
  logic store_replay_s2;
  logic [Mshrs-1:0] list_nonempty;
  logic [Mshrs-1:0][Ports-1:0] list_head_ports;
  logic [Mshrs-1:0] list_head_fadd;
  logic [Mshrs-1:0][ReplayCountWidth-1:0] list_count;
  logic merge_extra_s2;

  // a merged read beside its port's first goes to the store's read tags
  assign merge_extra_s2 = decide_mshr_merge_s2
      && !(decide_mshr_alloc_s2 && (mshr_alloc_index == decide_mshr_merge_index_s2))
      && ((entry_q[decide_mshr_merge_index_s2].read_ports & decide_mshr_merge_ports_s2) != '0);

  ntw_mshr_replay #(
      .Cfg(Cfg)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .decide_replay_append_s2(decide_mshr_park_s2),
      .decide_replay_append_list_s2(decide_mshr_park_index_s2),
      .decide_replay_append_entry_s2(decide_mshr_park_entry_s2),
      .decide_replay_append_ports_s2(decide_mshr_park_ports_s2),
      .decide_replay_append_fadd_s2(decide_mshr_park_fadd_s2),
      .replay_free_count(replay_free_count),
      .decide_replay_pop_s2(decide_mshr_replay_done_s2),
      .decide_replay_pop_list_s2(decide_mshr_replay_index_s2),
      .issue_replay_read_s0(issue_mshr_replay_take_s0),
      .issue_replay_read_list_s0(mshr_issue_replay_index),
      .replay_pipe_entry_s1(mshr_pipe_replay_entry_s1),
      .replay_list_nonempty(list_nonempty),
      .replay_list_head_ports(list_head_ports),
      .replay_list_head_fadd(list_head_fadd),
      .replay_list_count(list_count),
      .decide_replay_pop_late_s2(decide_mshr_replay_late_s2),
      .decide_store_fill_s2(store_fill_s2),
      .decide_store_fill_list_s2(decide_mshr_fill_index_s2),
      .decide_store_fill_late_s2(entry_q[decide_mshr_fill_index_s2].store_ports),
      .decide_store_fill_extra_s2(entry_q[decide_mshr_fill_index_s2].extra_count),
      .decide_store_read_s2(merge_extra_s2),
      .decide_store_read_list_s2(decide_mshr_merge_index_s2),
      .decide_store_read_ports_s2(decide_mshr_merge_ports_s2),
      .decide_store_read_place_s2(entry_q[decide_mshr_merge_index_s2].extra_count),
      .decide_store_read_tag_s2(decide_mshr_merge_tag_s2),
      .store_slot_s2(mshr_store_slot_s2),
      .store_fill_busy(store_fill_busy),
      .store_fill_ports(store_fill_ports),
      .pipe_store_ports_s7(pipe_store_ports_s7),
      .pipe_store_slot_s7(pipe_store_slot_s7),
      .pipe_store_line_s7(pipe_store_line_s7),
      .pipe_store_word_s7(pipe_store_word_s7),
      .pipe_store_rsp_s7(pipe_store_rsp_s7),
      .store_reply_valid(mshr_reply_late_valid),
      .reply_store_ready(reply_mshr_late_ready),
      .store_reply_rsp(mshr_reply_late_rsp),
      .store_reply_line(mshr_reply_late_line),
      .store_reply_pending(mshr_reply_late_pending)
  );

  // A fill pass whose reads find a full lane, or that answers more than one read of a port,
  // leaves them in the store, and a replay does the same for its ports without a lane slot.
  assign store_fill_s2 = decide_mshr_fill_done_s2
      && ((entry_q[decide_mshr_fill_index_s2].store_ports
           | extra_ports[decide_mshr_fill_index_s2]) != '0);
  assign store_replay_s2 = decide_mshr_replay_done_s2 && (decide_mshr_replay_late_s2 != '0);
  assign mshr_store_valid_s2 = store_fill_s2 || store_replay_s2;
  assign mshr_store_first_s2 = store_fill_s2 ? entry_q[decide_mshr_fill_index_s2].store_ports
                                             : decide_mshr_replay_late_s2;
  assign mshr_store_extra_s2 = store_fill_s2 ? extra_ports[decide_mshr_fill_index_s2] : '0;

  // a chain is open to atomics until the fill pass issues, and closes early once anything parks
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_chain_open
    assign mshr_chain_open[slot] = valid[slot]
        && !entry_q[slot].fill_issued && !entry_q[slot].fill_done
        && (entry_q[slot].state != MS_ACTIVE) && !entry_q[slot].snoop_valid
        && !list_nonempty[slot];
  end

  // A read miss's mshr takes later reads until its fill data arrives, and only while no write
  // or atomic has reached the line. Closing at MS_FILL rather than at the fill issue keeps the
  // read ports the fill pass reads at s0 from changing under it. Up to ReadsPerPort reads per
  // port are kept, every one after the first answered from the store.
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_read_open
    assign mshr_read_open[slot] = valid[slot] && !entry_q[slot].own && !entry_q[slot].closed
        && !store_fill_busy[slot]
        && (entry_q[slot].state inside {MS_EVICT_WAIT, MS_BIAS_REQ, MS_BIAS_WAIT, MS_HOST_REQ,
                                        MS_HOST_WAIT, MS_MEM_REQ, MS_MEM_WAIT})
        && !entry_q[slot].snoop_valid && !list_nonempty[slot] && !chain_mshr_mapped[slot];
    assign mshr_read_ports[slot] = entry_q[slot].read_ports;
    for (genvar port = 0; port < Ports; port++) begin : g_full
      assign mshr_read_full[slot][port] =
          (entry_q[slot].extra_count[port] == ExtraWidth'(ReadsPerPort - 1));
    end
  end

  // a marked entry past its shared fill waits for the upgrade with nothing parked or chained
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_mark_shared
    assign mshr_mark_shared[slot] = mshr_acquire[slot] && entry_q[slot].closed
        && entry_q[slot].upgrade && (entry_q[slot].state inside {MS_HOST_REQ, MS_HOST_WAIT})
        && !entry_q[slot].replay_busy && !list_nonempty[slot] && !chain_mshr_mapped[slot];
  end

  // s0 candidates
  logic [Mshrs-1:0] snoop_ready;
  logic [Mshrs-1:0] fill_ready;
  logic [Mshrs-1:0] replay_ready;
  logic [Mshrs-1:0] snoop_grant;
  logic [Mshrs-1:0] fill_grant;
  logic [Mshrs-1:0] replay_grant;

  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_ready
    logic settled;

    assign settled = (entry_q[slot].state == MS_ACTIVE) && entry_q[slot].fill_done
        && !entry_q[slot].replay_busy;
    assign snoop_ready[slot] = entry_q[slot].snoop_valid
        && ((settled && (entry_q[slot].snoop_ahead == '0)) || !entry_q[slot].granted);
    assign fill_ready[slot] = (entry_q[slot].state == MS_FILL) && !entry_q[slot].fill_issued;
    assign replay_ready[slot] = settled && list_nonempty[slot]
        && !(entry_q[slot].snoop_valid && (entry_q[slot].snoop_ahead == '0));
  end

  ntw_rr_arb #(
      .Width(Mshrs)
  ) u_snoop_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(snoop_ready),
      .advance(issue_mshr_snoop_take_s0),
      .grant(snoop_grant)
  );

  ntw_rr_arb #(
      .Width(Mshrs)
  ) u_fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(fill_ready),
      .advance(issue_mshr_fill_take_s0),
      .grant(fill_grant)
  );

  // the replay arbiter moves on even when the winner's lane is full, so one full lane holds
  // back only its own line
  ntw_rr_arb #(
      .Width(Mshrs)
  ) u_replay_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(replay_ready),
      .advance(1'b1),
      .grant(replay_grant)
  );

  assign mshr_issue_snoop_valid = (snoop_ready != '0);
  assign mshr_issue_snoop_index = IndexWidth'(onehot_index(OnehotWidth'(snoop_grant)));
  assign mshr_issue_snoop = entry_q[mshr_issue_snoop_index].snoop;

  assign mshr_issue_fill_valid = (fill_ready != '0);
  assign mshr_issue_fill_index = IndexWidth'(onehot_index(OnehotWidth'(fill_grant)));
  assign mshr_issue_fill_line = entry_q[mshr_issue_fill_index].line_addr;
  assign mshr_issue_fill_way = entry_q[mshr_issue_fill_index].way;
  assign mshr_issue_fill_state = entry_q[mshr_issue_fill_index].fill_state;
  assign mshr_issue_fill_has_data = entry_q[mshr_issue_fill_index].fill_has_data;
  assign mshr_issue_fill_ports = entry_q[mshr_issue_fill_index].read_ports;
  assign mshr_issue_fill_tags = entry_q[mshr_issue_fill_index].read_tags;

  assign mshr_issue_replay_valid = (replay_ready != '0);
  assign mshr_issue_replay_index = IndexWidth'(onehot_index(OnehotWidth'(replay_grant)));
  assign mshr_issue_replay_ports = list_head_ports[mshr_issue_replay_index];
  assign mshr_issue_replay_fadd = list_head_fadd[mshr_issue_replay_index];

  // host requests
  logic [Mshrs-1:0] host_ready;
  logic [Mshrs-1:0] host_presented;
  logic [IndexWidth-1:0] host_index;
  logic host_fire;

  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_host_ready
    assign host_ready[slot] = (entry_q[slot].state == MS_HOST_REQ);
  end

  assign host_fire = mshr_host_req_valid && host_mshr_req_ready;

  // the entry on the host channel, whose request may not change
  always_comb begin
    host_presented = '0;
    host_presented[host_index] = mshr_host_req_valid;
  end

  ntw_rr_arb_hold #(
      .Width(Mshrs)
  ) u_host_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(host_ready),
      .valid(mshr_host_req_valid),
      .ready(host_mshr_req_ready),
      .index(host_index)
  );

  always_comb begin
    mshr_host_req = '0;
    mshr_host_req.id.kind = HID_MSHR;
    mshr_host_req.id.bank = top_bank_id;
    mshr_host_req.id.index = MshrIdWidth'(host_index);
    mshr_host_req.line_addr = entry_q[host_index].line_addr;
    if (entry_q[host_index].upgrade) begin
      mshr_host_req.op = HREQ_UPGRADE;
    end else if (entry_q[host_index].own) begin
      mshr_host_req.op = HREQ_RD_OWN;
    end else begin
      mshr_host_req.op = HREQ_RD_SHARED;
    end
  end

  // device memory reads
  logic [Mshrs-1:0] mem_ready;
  logic [IndexWidth-1:0] mem_index;
  logic mem_fire;

  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_mem_ready
    assign mem_ready[slot] = (entry_q[slot].state == MS_MEM_REQ);
  end

  assign mem_fire = bank_mem_rd_valid && mem_bank_rd_ready;

  ntw_rr_arb_hold #(
      .Width(Mshrs)
  ) u_mem_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(mem_ready),
      .valid(bank_mem_rd_valid),
      .ready(mem_bank_rd_ready),
      .index(mem_index)
  );

  assign bank_mem_rd.index = MshrIdWidth'(mem_index);
  assign bank_mem_rd.line_addr = entry_q[mem_index].line_addr;

  // bias lookups
  logic [Mshrs-1:0] bias_ready;
  logic [IndexWidth-1:0] bias_index;
  logic bias_fire;

  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_bias_ready
    assign bias_ready[slot] = (entry_q[slot].state == MS_BIAS_REQ);
  end

  assign bias_fire = bank_bias_req_valid && bias_bank_req_ready;

  ntw_rr_arb_hold #(
      .Width(Mshrs)
  ) u_bias_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(bias_ready),
      .valid(bank_bias_req_valid),
      .ready(bias_bank_req_ready),
      .index(bias_index)
  );

  assign bank_bias_req.bank  = top_bank_id;
  assign bank_bias_req.index = MshrIdWidth'(bias_index);
  assign bank_bias_req.page  = entry_q[bias_index].line_addr[LineAddrWidth-1-:PageAddrWidth];

  // fill data, one buffer per source so that a grant and a memory read can land together
  logic [IndexWidth-1:0] host_rsp_index;
  logic [IndexWidth-1:0] mem_rsp_index;
  logic [IndexWidth-1:0] bias_rsp_index;
  logic host_rsp_data;
  logic [DataWidth-1:0] host_buffer_data;
  logic [DataWidth-1:0] mem_buffer_data;
  logic fill_from_host_s1_q;
  logic fill_poison_s1_q;
  logic fill_poison_in_s1_q;

  assign host_rsp_index = IndexWidth'(host_mshr_rsp.id.index);
  assign mem_rsp_index  = IndexWidth'(mem_bank_rd.index);
  assign bias_rsp_index = IndexWidth'(bias_bank_rsp.index);
  assign host_rsp_data  = host_mshr_rsp_valid && host_mshr_rsp.has_data;

  ntw_ram_1r1w #(
      .Width(DataWidth),
      .Depth(Mshrs)
  ) u_host_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(issue_mshr_fill_take_s0),
      .read_addr(mshr_issue_fill_index),
      .read_data(host_buffer_data),
      .write_enable(host_rsp_data),
      .write_addr(host_rsp_index),
      .write_mask(1'b1),
      .write_data(host_mshr_rsp.data)
  );

  ntw_ram_1r1w #(
      .Width(DataWidth),
      .Depth(Mshrs)
  ) u_mem_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(issue_mshr_fill_take_s0),
      .read_addr(mshr_issue_fill_index),
      .read_data(mem_buffer_data),
      .write_enable(mem_bank_rd_valid),
      .write_addr(mem_rsp_index),
      .write_mask(1'b1),
      .write_data(mem_bank_rd.data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_from_host_s1_q <= 1'b0;
      fill_poison_s1_q <= 1'b0;
      fill_poison_in_s1_q <= 1'b0;
    end else if (issue_mshr_fill_take_s0) begin
      fill_from_host_s1_q <= entry_q[mshr_issue_fill_index].fill_from_host;
      fill_poison_s1_q <= entry_q[mshr_issue_fill_index].fill_poison;
      fill_poison_in_s1_q <= entry_q[mshr_issue_fill_index].fill_poison_in;
    end
  end

  assign mshr_pipe_fill_data_s1   = fill_from_host_s1_q ? host_buffer_data : mem_buffer_data;
  assign mshr_pipe_fill_poison_s1 = fill_poison_s1_q;
  assign mshr_pipe_fill_poison_in_s1 = fill_poison_in_s1_q;

  // entry updates
  logic [IndexWidth-1:0] host_fire_index;

  assign host_fire_index = host_index;

  mshr_entry_t [Mshrs-1:0] entry_next;

  always_comb begin
    for (int unsigned slot = 0; slot < Mshrs; slot++) begin
      begin
        mshr_entry_t entry;
        logic alloc_here;
        logic park_here;
        logic snoop_park_here;
        logic merge_here;
        entry = entry_q[slot];
        alloc_here = decide_mshr_alloc_s2 && (mshr_alloc_index == IndexWidth'(slot));
        park_here = decide_mshr_park_s2 && (decide_mshr_park_index_s2 == IndexWidth'(slot));
        snoop_park_here = decide_mshr_snoop_park_s2
            && (decide_mshr_snoop_index_s2 == IndexWidth'(slot));
        merge_here = decide_mshr_merge_s2 && (decide_mshr_merge_index_s2 == IndexWidth'(slot));

        // allocation
        if (alloc_here) begin
          entry = '0;
          entry.line_addr = decide_mshr_alloc_line_s2;
          entry.set = decide_mshr_alloc_set_s2;
          entry.way = decide_mshr_alloc_way_s2;
          entry.devmem = decide_mshr_alloc_devmem_s2;
          entry.line_class = decide_mshr_alloc_devmem_s2 ? LC_DEV_BIAS : LC_HOST_MEM;
          entry.own = decide_mshr_alloc_own_s2;
          entry.upgrade = decide_mshr_alloc_upgrade_s2;
          entry.copy = decide_mshr_alloc_upgrade_s2;
          entry.evict_entry = decide_mshr_alloc_evict_entry_s2;
          // a hold keeps a line that is still cached: it requests nothing, and its replays
          // find the line after the release
          if (decide_mshr_alloc_hold_s2) begin
            entry.hold = 1'b1;
            entry.own = 1'b1;
            entry.copy = 1'b1;
            entry.fill_done = 1'b1;
          end
          if (decide_mshr_alloc_evict_wait_s2) begin
            entry.state = MS_EVICT_WAIT;
          end else if (decide_mshr_alloc_devmem_s2 && !decide_mshr_alloc_upgrade_s2
                       && !decide_mshr_alloc_host_bias_s2) begin
            entry.state = MS_BIAS_REQ;
          end else begin
            entry.state = MS_HOST_REQ;
            entry.line_class = decide_mshr_alloc_devmem_s2 ? LC_HOST_BIAS : LC_HOST_MEM;
          end
        end

        // merged reads, a port's later ones counted here and kept in the store
        if (merge_here) begin
          for (int unsigned port = 0; port < Ports; port++) begin
            if (decide_mshr_merge_ports_s2[port] && entry.read_ports[port]) begin
              entry.extra_count[port] = entry.extra_count[port] + 1'b1;
            end else if (decide_mshr_merge_ports_s2[port]) begin
              entry.read_ports[port] = 1'b1;
              entry.read_tags[port]  = decide_mshr_merge_tag_s2;
            end
          end
        end

        // flip acquisition
        if (walk_mshr_acquire_s2 && (walk_mshr_acquire_index_s2 == IndexWidth'(slot))) begin
          entry.acquire = 1'b1;
          if ((entry_q[slot].state inside {MS_EVICT_WAIT, MS_BIAS_REQ, MS_BIAS_WAIT})
              && (entry_q[slot].read_ports == '0)) begin
            entry.own = 1'b1;
            entry.acquire_own = !entry_q[slot].own;
          end
        end

        // read-after-evict wait ends with the release of the entry
        if ((entry_q[slot].state == MS_EVICT_WAIT) && evict_mshr_release_valid
            && (evict_mshr_release_entry == entry_q[slot].evict_entry)) begin
          entry.state = entry_q[slot].hold ? MS_ACTIVE
              : (entry_q[slot].devmem ? MS_BIAS_REQ : MS_HOST_REQ);
          entry.granted = entry_q[slot].hold;
          entry.closed = entry_q[slot].hold;
        end

        // bias answer; a device-bias miss holds the line as a grant does from here, so a snoop
        // checked after it waits for the fill rather than being answered from a state the fill
        // replaces, and the read can wait behind others of its manager without losing the line
        if (bias_bank_rsp_valid && (bias_rsp_index == IndexWidth'(slot))
            && (entry_q[slot].state == MS_BIAS_WAIT)) begin
          if (bias_bank_rsp.device_bias) begin
            entry.line_class = LC_DEV_BIAS;
            entry.device_bias = 1'b1;
            entry.fill_state = LS_DC;
            entry.state = MS_MEM_REQ;
            entry.granted = 1'b1;
          end else begin
            entry.line_class = LC_HOST_BIAS;
            entry.state = MS_HOST_REQ;
          end
        end
        if (bias_fire && (bias_index == IndexWidth'(slot))) begin
          entry.state = MS_BIAS_WAIT;
        end

        // host request and grant
        if (host_fire && (host_fire_index == IndexWidth'(slot))) begin
          entry.state = MS_HOST_WAIT;
        end
        if (host_mshr_rsp_valid && (host_rsp_index == IndexWidth'(slot))
            && (entry_q[slot].state == MS_HOST_WAIT)) begin
          entry.granted = 1'b1;
          entry.fill_state = grant_state(host_mshr_rsp.op);
          entry.fill_from_host = 1'b1;
          entry.fill_poison = host_mshr_rsp.poison;
          entry.fill_poison_in = host_mshr_rsp.poison && host_mshr_rsp.has_data;
          entry.fill_has_data = host_mshr_rsp.has_data;
          if (host_mshr_rsp.has_data || entry_q[slot].copy) begin
            entry.state = MS_FILL;
          end else if (entry_q[slot].devmem) begin
            entry.state = MS_MEM_REQ;
          end else begin
            // a host line granted without data and without a copy is kept poisoned
            entry.fill_has_data = 1'b1;
            entry.fill_poison = 1'b1;
            entry.state = MS_FILL;
          end
        end

        // every entry that reaches the device read already holds its grant
        if (mem_fire && (mem_index == IndexWidth'(slot))) begin
          entry.state = MS_MEM_WAIT;
        end
        if (mem_bank_rd_valid && (mem_rsp_index == IndexWidth'(slot))
            && (entry_q[slot].state == MS_MEM_WAIT)) begin
          entry.fill_has_data = 1'b1;
          entry.fill_from_host = 1'b0;
          entry.fill_poison = mem_bank_rd.poison || mem_bank_rd.error;
          entry.fill_poison_in = mem_bank_rd.poison && !mem_bank_rd.error;
          entry.state = MS_FILL;
        end

        // fill pass
        if (issue_mshr_fill_take_s0 && (mshr_issue_fill_index == IndexWidth'(slot))) begin
          entry.fill_issued = 1'b1;
          entry.store_ports = entry_q[slot].read_ports & ~issue_mshr_fill_answer_ports_s0;
        end

        // From its first fill pass the entry takes no more parked requests, so its replay list
        // only shrinks and the entry frees in a bounded time after its grants.
        if (decide_mshr_fill_done_s2 && (decide_mshr_fill_index_s2 == IndexWidth'(slot))) begin
          entry.state = MS_ACTIVE;
          entry.fill_done = 1'b1;
          entry.copy = 1'b1;
          entry.closed = 1'b1;
          entry.read_ports = '0;
          entry.extra_count = '0;
          entry.store_ports = '0;
        end

        // a shared fill has answered its reads and left the line in S; its chain waits for
        // the upgrade, and the line's data is the copy the upgrade grant may omit
        if (decide_mshr_fill_done_s2 && decide_mshr_fill_upgrade_s2
            && (decide_mshr_fill_index_s2 == IndexWidth'(slot))) begin
          entry.state = MS_HOST_REQ;
          entry.own = 1'b1;
          entry.upgrade = 1'b1;
          entry.copy = 1'b1;
          entry.granted = 1'b0;
          entry.fill_issued = 1'b0;
          entry.fill_done = 1'b0;
          entry.fill_has_data = 1'b0;
          entry.acquire_upgrade = !chain_mshr_mapped[slot];
        end

        // An aborted flip takes its mark back. Ownership or an upgrade that only the mark asked
        // for and that is not yet on the host channel is dropped, so the entry asks for RD_SHARED
        // or ends in S after its shared fill.
        if (walk_mshr_unmark && entry_q[slot].acquire) begin
          entry.acquire = 1'b0;
          if (entry_q[slot].acquire_own && !host_presented[slot]
              && (entry_q[slot].state inside {MS_EVICT_WAIT, MS_BIAS_REQ, MS_BIAS_WAIT,
                                              MS_HOST_REQ})) begin
            entry.own = 1'b0;
          end
          if (entry_q[slot].acquire_upgrade && !host_presented[slot]
              && (entry_q[slot].state == MS_HOST_REQ)) begin
            entry.state = MS_ACTIVE;
            entry.own = 1'b0;
            entry.upgrade = 1'b0;
            entry.granted = 1'b1;
            entry.fill_issued = 1'b1;
            entry.fill_done = 1'b1;
          end
          entry.acquire_own = 1'b0;
          entry.acquire_upgrade = 1'b0;
        end

        // replays
        if (issue_mshr_replay_take_s0 && (mshr_issue_replay_index == IndexWidth'(slot))) begin
          entry.replay_busy = 1'b1;
        end
        if ((decide_mshr_replay_done_s2 || decide_mshr_replay_rearm_s2)
            && (decide_mshr_replay_index_s2 == IndexWidth'(slot))) begin
          entry.replay_busy = 1'b0;
          if (decide_mshr_replay_done_s2 && (entry_q[slot].snoop_ahead != '0)) begin
            entry.snoop_ahead = entry_q[slot].snoop_ahead - 1'b1;
          end
          // A device memory line that was lost starts again at its bias lookup, as a miss does,
          // because its page may have started a flip since the last answer. A line still held
          // in S is under the host's coherence and asks for the upgrade.
          if (decide_mshr_replay_rearm_s2) begin
            entry.state = (entry_q[slot].devmem && !decide_mshr_rearm_upgrade_s2) ? MS_BIAS_REQ
                                                                                : MS_HOST_REQ;
            entry.hold = 1'b0;
            entry.device_bias = 1'b0;
            entry.upgrade = decide_mshr_rearm_upgrade_s2;
            entry.copy = decide_mshr_rearm_upgrade_s2;
            entry.own = decide_mshr_rearm_own_s2;
            entry.acquire_own = 1'b0;
            entry.acquire_upgrade = 1'b0;
            entry.granted = 1'b0;
            entry.fill_issued = 1'b0;
            entry.fill_done = 1'b0;
            entry.fill_has_data = 1'b0;
          end
        end

        // snoops
        if (snoop_park_here) begin
          entry.snoop_valid = 1'b1;
          entry.snoop = decide_mshr_snoop_s2;
          entry.snoop_ahead = list_count[slot];
        end
        if (issue_mshr_snoop_take_s0 && (mshr_issue_snoop_index == IndexWidth'(slot))) begin
          entry.snoop_valid = 1'b0;
        end
        if (decide_mshr_copy_lost_s2 && (decide_mshr_snoop_index_s2 == IndexWidth'(slot))) begin
          entry.copy = 1'b0;
        end

        // free once the fill has passed, its chain is based and nothing waits on the line
        if ((entry_q[slot].state == MS_ACTIVE) && entry_q[slot].fill_done
            && !entry_q[slot].replay_busy && !list_nonempty[slot] && !entry_q[slot].snoop_valid
            && !chain_mshr_busy[slot] && !park_here && !snoop_park_here) begin
          entry.state = MS_IDLE;
        end

        entry_next[slot] = entry;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_next;
    end
  end

endmodule
