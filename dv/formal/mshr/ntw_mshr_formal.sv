module ntw_mshr_formal
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgFormal,
    // free line bits; the rest are zero
    parameter int unsigned LineBits = 2,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned Ways = Cfg.num_ways,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned IndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned CountWidth = $clog2(Mshrs + 1),
    localparam int unsigned ReplayCountWidth = $clog2(Cfg.replay_entries + 1),
    localparam int unsigned MapBits = 2 * WordWidth + 6
) (
    input logic clk,
    input logic rst_n,

    // s0 choice: a request, a fill pass, a replay pass or nothing
    input logic [1:0] issue_kind_s0,
    input logic [LineBits-1:0] issue_line_s0,

    // s2 choices
    input logic request_alloc_pick,
    input logic request_park_pick,
    input logic replay_done_pick,
    input logic alloc_devmem,
    input logic alloc_own,
    input logic alloc_upgrade,
    input logic alloc_evict_wait,
    input logic alloc_host_bias,
    input logic alloc_hold,
    input logic alloc_way,
    input logic park_fadd,
    input logic rearm_upgrade,
    input logic rearm_own,

    // chains: whether a request is a combinable single segment, its members and key
    input logic chain_pick_s1,
    input logic [Ports-1:0] chain_ports_s1,
    input logic [WordIdxWidth-1:0] chain_word_s1,
    input family_e chain_family_s1,
    input logic chain_two_lane_s1,
    input logic chain_flexible_s1,
    input logic chain_narrow_s1,
    input logic [Ports-1:0] chain_reply_ready,

    // responders
    input logic host_mshr_req_ready,
    input logic host_mshr_rsp_valid,
    input host_rsp_op_e host_rsp_op,
    input logic host_rsp_has_data,
    input logic [IndexWidth-1:0] host_rsp_index,
    input logic mem_bank_rd_ready,
    input logic mem_bank_rd_valid,
    input logic [IndexWidth-1:0] mem_rsp_index,
    input logic bias_bank_req_ready,
    input logic bias_bank_rsp_valid,
    input logic [IndexWidth-1:0] bias_rsp_index,
    input logic bias_rsp_device,
    input logic evict_mshr_release_valid,
    input logic evict_mshr_release_entry,

    // snoops parked at s2 on a live mshr, and the s0 choice to take one
    input logic snoop_park_pick,
    input logic snoop_park_index,
    input logic snoop_take_pick
);

  localparam logic [1:0] KindNone = 2'd0;
  localparam logic [1:0] KindRequest = 2'd1;
  localparam logic [1:0] KindFill = 2'd2;
  localparam logic [1:0] KindReplay = 2'd3;

  logic mshr_pipe_match_s1;
  logic [IndexWidth-1:0] mshr_pipe_match_index_s1;
  logic [Ways-1:0] mshr_pipe_pending_ways_s1;
  logic [Mshrs-1:0] mshr_valid;
  logic [Mshrs-1:0] mshr_granted;
  logic [Mshrs-1:0] mshr_bias_pending;
  logic [IndexWidth-1:0] mshr_alloc_index;
  logic [CountWidth-1:0] mshr_free_count;
  logic [ReplayCountWidth-1:0] replay_free_count;
  logic mshr_issue_snoop_valid;
  logic [IndexWidth-1:0] mshr_issue_snoop_index;
  host_snp_t mshr_issue_snoop;
  logic mshr_issue_fill_valid;
  logic [IndexWidth-1:0] mshr_issue_fill_index;
  logic [LineAddrWidth-1:0] mshr_issue_fill_line;
  logic [WayIdxWidth-1:0] mshr_issue_fill_way;
  line_state_e mshr_issue_fill_state;
  logic mshr_issue_fill_has_data;
  // reads merged into a fill are not driven here; the wrapper sends no merge
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Mshrs-1:0] mshr_read_open;
  logic [Mshrs-1:0][Ports-1:0] mshr_read_ports;
  logic [Ports-1:0] mshr_issue_fill_ports;
  logic [Ports-1:0][ReqTagWidth-1:0] mshr_issue_fill_tags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mshr_issue_replay_valid;
  logic [IndexWidth-1:0] mshr_issue_replay_index;
  logic [Ports-1:0] mshr_issue_replay_ports;
  logic mshr_issue_replay_fadd;
  bank_entry_t mshr_pipe_replay_entry_s1;
  logic [DataWidth-1:0] mshr_pipe_fill_data_s1;
  logic mshr_pipe_fill_poison_s1;
  logic mshr_host_req_valid;
  host_req_t mshr_host_req;
  logic [Mshrs-1:0] mshr_chain_open;
  logic [Mshrs-1:0] chain_mshr_busy;
  logic [Mshrs-1:0] chain_mshr_mapped;
  logic chain_join_ok_s2;
  logic chain_fresh_ok_s2;
  logic bank_mem_rd_valid;
  mem_rd_req_t bank_mem_rd;
  logic bank_bias_req_valid;
  bias_req_t bank_bias_req;

  // the run starts in reset; later resets are free
  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @* begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // s0 issue: a fill or replay pass only when the mshr offers one
  logic issue_fill_s0;
  logic issue_replay_s0;
  logic issue_request_s0;

  // a snoop taken at s0 holds the stage, and an s2 that holds no request may park a snoop on a
  // live mshr that holds none
  logic snoop_take_s0;
  logic snoop_park_s2;
  logic [IndexWidth-1:0] snoop_index_s2;
  host_snp_t snoop_s2;

`ifdef MSHR_SNOOP
  assign snoop_take_s0 = mshr_issue_snoop_valid && snoop_take_pick;
`else
  assign snoop_take_s0 = 1'b0;
`endif

  always @* begin
    if (snoop_take_s0) begin
      assume (issue_kind_s0 == KindNone);
    end
  end

  assign issue_request_s0 = (issue_kind_s0 == KindRequest);
  assign issue_fill_s0 = (issue_kind_s0 == KindFill) && mshr_issue_fill_valid;
  assign issue_replay_s0 = (issue_kind_s0 == KindReplay) && mshr_issue_replay_valid;

  // s1 and s2 registers
  logic [1:0] kind_s1_q;
  logic [LineAddrWidth-1:0] line_s1_q;
  logic [IndexWidth-1:0] index_s1_q;
  logic [1:0] kind_s2_q;
  logic [LineAddrWidth-1:0] line_s2_q;
  logic [IndexWidth-1:0] index_s2_q;
  logic match_s2_q;
  line_state_e fill_state_s1_q;
  line_state_e fill_state_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s1_q <= KindNone;
      kind_s2_q <= KindNone;
    end else begin
      kind_s1_q <= issue_request_s0 ? KindRequest :
          issue_fill_s0 ? KindFill : issue_replay_s0 ? KindReplay : KindNone;
      kind_s2_q <= kind_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    line_s1_q  <= LineAddrWidth'(issue_line_s0);
    index_s1_q <= issue_fill_s0 ? mshr_issue_fill_index : mshr_issue_replay_index;
    line_s2_q  <= line_s1_q;
    index_s2_q <= (kind_s1_q == KindRequest) ? mshr_pipe_match_index_s1 : index_s1_q;
    match_s2_q <= mshr_pipe_match_s1;
    fill_state_s1_q <= mshr_issue_fill_state;
    fill_state_s2_q <= fill_state_s1_q;
  end

  // a shared fill under a chain asks again with UPGRADE, as the bank decides it
  logic decide_fill_upgrade_s2;

  assign decide_fill_upgrade_s2 = (kind_s2_q == KindFill) && (fill_state_s2_q == LS_S)
      && chain_mshr_mapped[index_s2_q];

  // s2 decisions as the bank makes them
  logic live_s2;
  logic request_s2;
  logic decide_alloc_s2;
  logic decide_park_s2;
  logic [IndexWidth-1:0] decide_park_index_s2;
  bank_entry_t decide_park_entry_s2;

  assign request_s2 = (kind_s2_q == KindRequest);
  assign live_s2 = match_s2_q && mshr_valid[index_s2_q];
  logic decide_chain_s2;

  assign decide_alloc_s2 = request_s2 && !live_s2 && request_alloc_pick &&
      (mshr_free_count != '0) && (replay_free_count != '0);
  assign decide_chain_s2 = request_s2 && (live_s2
      ? (mshr_chain_open[index_s2_q] && chain_join_ok_s2) : (decide_alloc_s2 && chain_fresh_ok_s2));
  assign decide_park_s2 = request_s2 && (replay_free_count != '0) && !decide_chain_s2 &&
      (live_s2 ? request_park_pick : decide_alloc_s2);
  assign decide_park_index_s2 = live_s2 ? index_s2_q : mshr_alloc_index;

  // a request that hits a flushed line still in the eviction buffer allocates a hold, which
  // waits for the release, parks the request and joins no chain
  logic decide_hold_s2;

  assign decide_hold_s2 = decide_alloc_s2 && alloc_hold;

  always @* begin
    if (decide_hold_s2) begin
      assume (alloc_evict_wait && !alloc_upgrade && !decide_chain_s2);
    end
  end

  always_comb begin
    decide_park_entry_s2 = '0;
    decide_park_entry_s2.line_addr = line_s2_q;
    decide_park_entry_s2.member[0].valid = 1'b1;
  end

`ifdef MSHR_SNOOP
  assign snoop_index_s2 = IndexWidth'(snoop_park_index);
  assign snoop_park_s2 = snoop_park_pick && (kind_s2_q == KindNone)
      && mshr_valid[snoop_index_s2] && !u_dut.entry_q[snoop_index_s2].snoop_valid;
`else
  assign snoop_index_s2 = '0;
  assign snoop_park_s2 = 1'b0;
`endif

  always_comb begin
    snoop_s2 = '0;
    snoop_s2.op = SNP_INV;
    snoop_s2.line_addr = u_dut.entry_line[snoop_index_s2];
  end

  host_rsp_t   host_mshr_rsp;
  mem_rd_rsp_t mem_bank_rd;
  bias_rsp_t   bias_bank_rsp;

  always_comb begin
    host_mshr_rsp = '0;
    host_mshr_rsp.op = host_rsp_op;
    host_mshr_rsp.id.kind = HID_MSHR;
    host_mshr_rsp.id.index = MshrIdWidth'(host_rsp_index);
    host_mshr_rsp.has_data = host_rsp_has_data;
    mem_bank_rd = '0;
    mem_bank_rd.index = MshrIdWidth'(mem_rsp_index);
    bias_bank_rsp = '0;
    bias_bank_rsp.index = MshrIdWidth'(bias_rsp_index);
    bias_bank_rsp.device_bias = bias_rsp_device;
  end

  ntw_mshr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_bank_id('0),
      .pipe_mshr_line_s1(line_s1_q),
      .pipe_mshr_set_s1(set_of(line_s1_q, 0, line_set_bits(Cfg))),
      .mshr_pipe_match_s1(mshr_pipe_match_s1),
      .mshr_pipe_match_index_s1(mshr_pipe_match_index_s1),
      .mshr_pipe_pending_ways_s1(mshr_pipe_pending_ways_s1),
      .mshr_valid(mshr_valid),
      .mshr_granted(mshr_granted),
      .mshr_chain_open(mshr_chain_open),
      .chain_mshr_busy(chain_mshr_busy),
      .chain_mshr_mapped(chain_mshr_mapped),
      .mshr_read_open(mshr_read_open),
      .mshr_read_ports(mshr_read_ports),
      .decide_mshr_merge_s2(1'b0),
      .decide_mshr_merge_index_s2('0),
      .decide_mshr_merge_ports_s2('0),
      .decide_mshr_merge_tag_s2('0),
      .decide_mshr_alloc_s2(decide_alloc_s2),
      .decide_mshr_alloc_line_s2(line_s2_q),
      .decide_mshr_alloc_set_s2(set_of(line_s2_q, 0, line_set_bits(Cfg))),
      .decide_mshr_alloc_way_s2(WayIdxWidth'(alloc_way)),
      .decide_mshr_alloc_devmem_s2(alloc_devmem),
      .decide_mshr_alloc_own_s2(alloc_own),
      .decide_mshr_alloc_upgrade_s2(alloc_upgrade),
      .decide_mshr_alloc_evict_wait_s2(alloc_evict_wait),
      .decide_mshr_alloc_evict_entry_s2('0),
      .decide_mshr_alloc_host_bias_s2(alloc_host_bias),
      .decide_mshr_alloc_reply_s2(1'b1),
      .mshr_bias_pending(mshr_bias_pending),
      .mshr_alloc_index(mshr_alloc_index),
      .mshr_free_count(mshr_free_count),
      .decide_mshr_park_s2(decide_park_s2),
      .decide_mshr_park_index_s2(decide_park_index_s2),
      .decide_mshr_park_entry_s2(decide_park_entry_s2),
      .decide_mshr_park_ports_s2(Ports'(1)),
      .decide_mshr_park_fadd_s2(park_fadd),
      .replay_free_count(replay_free_count),
      .decide_mshr_replay_done_s2((kind_s2_q == KindReplay) && replay_done_pick),
      .decide_mshr_replay_rearm_s2((kind_s2_q == KindReplay) && !replay_done_pick),
      .decide_mshr_rearm_upgrade_s2(rearm_upgrade),
      .decide_mshr_rearm_own_s2(rearm_own),
      .decide_mshr_replay_index_s2(index_s2_q),
      .decide_mshr_replay_late_s2('0),
      .decide_mshr_fill_done_s2(kind_s2_q == KindFill),
      .decide_mshr_fill_upgrade_s2(decide_fill_upgrade_s2),
      .decide_mshr_fill_index_s2(index_s2_q),
      .decide_mshr_snoop_park_s2(snoop_park_s2),
      .decide_mshr_snoop_index_s2(snoop_index_s2),
      .decide_mshr_snoop_s2(snoop_s2),
      .decide_mshr_copy_lost_s2(1'b0),
      .decide_mshr_alloc_hold_s2(decide_hold_s2),
      .mshr_issue_snoop_valid(mshr_issue_snoop_valid),
      .mshr_issue_snoop_index(mshr_issue_snoop_index),
      .mshr_issue_snoop(mshr_issue_snoop),
      .issue_mshr_snoop_take_s0(snoop_take_s0),
      .mshr_issue_fill_valid(mshr_issue_fill_valid),
      .mshr_issue_fill_index(mshr_issue_fill_index),
      .mshr_issue_fill_line(mshr_issue_fill_line),
      .mshr_issue_fill_way(mshr_issue_fill_way),
      .mshr_issue_fill_state(mshr_issue_fill_state),
      .mshr_issue_fill_has_data(mshr_issue_fill_has_data),
      .mshr_issue_fill_ports(mshr_issue_fill_ports),
      .mshr_issue_fill_tags(mshr_issue_fill_tags),
      .issue_mshr_fill_take_s0(issue_fill_s0),
      .issue_mshr_fill_answer_ports_s0(mshr_issue_fill_ports),
      .mshr_issue_replay_valid(mshr_issue_replay_valid),
      .mshr_issue_replay_index(mshr_issue_replay_index),
      .mshr_issue_replay_ports(mshr_issue_replay_ports),
      .mshr_issue_replay_fadd(mshr_issue_replay_fadd),
      .issue_mshr_replay_take_s0(issue_replay_s0),
      .mshr_pipe_replay_entry_s1(mshr_pipe_replay_entry_s1),
      .mshr_pipe_fill_data_s1(mshr_pipe_fill_data_s1),
      .mshr_pipe_fill_poison_s1(mshr_pipe_fill_poison_s1),
      .pipe_store_ports_s7('0),
      .pipe_store_slot_s7('0),
      .pipe_store_line_s7(1'b0),
      .pipe_store_word_s7('0),
      .pipe_store_rsp_s7('0),
      .mshr_reply_late_valid(),
      .reply_mshr_late_ready('0),
      .mshr_reply_late_rsp(),
      .mshr_host_req_valid(mshr_host_req_valid),
      .host_mshr_req_ready(host_mshr_req_ready),
      .mshr_host_req(mshr_host_req),
      .host_mshr_rsp_valid(host_mshr_rsp_valid),
      .host_mshr_rsp(host_mshr_rsp),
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
      .evict_mshr_release_valid(evict_mshr_release_valid),
      .evict_mshr_release_entry(EvictIdWidth'(evict_mshr_release_entry)),
      .mshr_mark_shared(),
      .walk_mshr_acquire_s2(1'b0),
      .walk_mshr_acquire_index_s2('0),
      .walk_mshr_unmark(1'b0)
  );

  // the chain state behind the same decisions; maps, data and replies are free
  member_t [Ports-1:0] chain_members_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MapBits-1:0] chain_carry_s4;
  logic [WordsPerLine-1:0] chain_write_mask_s6;
  logic [DataWidth-1:0] chain_write_s6;
  logic [WordsPerLine-1:0] chain_write_poison_s6;
  logic chain_events_valid_s5;
  logic [5:0] chain_events_length_s5;
  logic [Ports-1:0] chain_reply_valid;
  lane_rsp_t [Ports-1:0] chain_reply_rsp;
  logic [$clog2(Cfg.cbuf_entries+1)-1:0] chain_free_count;
  logic [$clog2(Cfg.cbuf_entries+1)-1:0] chain_pool_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    chain_members_s2 = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      chain_members_s2[port].valid = 1'b1;
      chain_members_s2[port].size64 = 1'b1;
    end
  end

  ntw_mshr_chain #(
      .Cfg(Cfg)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_chain_candidate_s1((kind_s1_q == KindRequest) && chain_pick_s1
                               && (chain_ports_s1 != '0)),
      .pipe_chain_ports_s1(chain_ports_s1),
      .pipe_chain_word_s1(chain_word_s1),
      .mshr_chain_match_index_s1(mshr_pipe_match_index_s1),
      .combine_chain_segment_count_s1(2'(1)),
      .combine_chain_lead_family_s1(chain_family_s1),
      .combine_chain_lead_two_lane_s1(chain_two_lane_s1),
      .combine_chain_lead_flexible_s1(chain_flexible_s1),
      .combine_chain_lead_narrow_s1(chain_narrow_s1),
      .chain_decide_join_ok_s2(chain_join_ok_s2),
      .chain_decide_fresh_ok_s2(chain_fresh_ok_s2),
      .decide_chain_s2(decide_chain_s2),
      .decide_chain_mshr_s2(decide_park_index_s2),
      .decide_chain_members_s2(chain_members_s2),
      .decide_chain_alloc_s2(decide_alloc_s2),
      .decide_chain_alloc_index_s2(mshr_alloc_index),
      .decide_chain_fill_s2(kind_s2_q == KindFill),
      .decide_chain_fill_index_s2(index_s2_q),
      .chain_combine_carry_s4(chain_carry_s4),
      .combine_chain_prefix_map_s5('0),
      .combine_chain_segment_map_s5('0),
      .data_chain_base_s5('0),
      .data_chain_base_poison_s5('0),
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

`ifdef MSHR_SNOOP
  // latencies of the bank and its environment. S0 takes an offered snoop within IssueWait
  // cycles, a fill within IssueWait cycles without a snoop taken and a replay within IssueWait
  // cycles without a snoop or fill taken, as its priority orders them. Every channel takes its
  // request within IssueWait cycles, and every host, device memory, bias and eviction wait of
  // an mshr ends within AnswerWait cycles.
  localparam int unsigned IssueWait = 2;
  localparam int unsigned AnswerWait = 4;
  localparam int unsigned Offers = 6;

  // states of ntw_mshr, which keeps its state type to itself
  localparam logic [3:0] StateEvictWait = 4'd1;
  localparam logic [3:0] StateBiasWait = 4'd3;
  localparam logic [3:0] StateHostWait = 4'd5;
  localparam logic [3:0] StateMemReq = 4'd6;
  localparam logic [3:0] StateMemWait = 4'd7;

  logic [Offers-1:0] offer_held;
  logic [Offers-1:0] offer_passed;
  logic [Offers-1:0][2:0] offer_wait_q;
  logic [Mshrs-1:0][2:0] answer_wait_q;
  logic [Mshrs-1:0] answer_open;
  logic [Mshrs-1:0] answer_given;

  assign offer_held = {
    mshr_issue_snoop_valid && !snoop_take_s0,
    mshr_issue_fill_valid && !issue_fill_s0,
    mshr_issue_replay_valid && !issue_replay_s0,
    mshr_host_req_valid && !host_mshr_req_ready,
    bank_mem_rd_valid && !mem_bank_rd_ready,
    bank_bias_req_valid && !bias_bank_req_ready
  };

  assign offer_passed = {
    1'b0,
    snoop_take_s0,
    snoop_take_s0 || issue_fill_s0,
    3'b000
  };

  // the host answers no request of an mshr while it holds a snoop of the line, as a home agent
  // that serializes the two, and the answer's latency counts from the snoop's issue
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_answer
    assign answer_open[slot] = (u_dut.entry_q[slot].state
        inside {StateEvictWait, StateBiasWait, StateMemWait})
        || ((u_dut.entry_q[slot].state == StateHostWait) && !u_dut.entry_q[slot].snoop_valid);
    assign answer_given[slot] = ((u_dut.entry_q[slot].state == StateEvictWait)
                                 && evict_mshr_release_valid && !evict_mshr_release_entry)
        || ((u_dut.entry_q[slot].state == StateBiasWait) && bias_bank_rsp_valid
            && (bias_rsp_index == IndexWidth'(slot)))
        || ((u_dut.entry_q[slot].state == StateHostWait) && host_mshr_rsp_valid
            && (host_rsp_index == IndexWidth'(slot)))
        || ((u_dut.entry_q[slot].state == StateMemWait) && mem_bank_rd_valid
            && (mem_rsp_index == IndexWidth'(slot)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait_q  <= '0;
      answer_wait_q <= '0;
    end else begin
      for (int unsigned offer = 0; offer < Offers; offer++) begin
        if (!offer_held[offer]) begin
          offer_wait_q[offer] <= '0;
        end else if (!offer_passed[offer]) begin
          offer_wait_q[offer] <= offer_wait_q[offer] + 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < Mshrs; slot++) begin
        answer_wait_q[slot] <= (answer_open[slot] && !answer_given[slot])
            ? answer_wait_q[slot] + 1'b1 : '0;
      end
    end
  end

  always @* begin
    if (host_mshr_rsp_valid) begin
      assume (!u_dut.entry_q[host_rsp_index].snoop_valid);
    end
    if (rst_n) begin
      for (int unsigned offer = 0; offer < Offers; offer++) begin
        assume (offer_wait_q[offer] < 3'(IssueWait));
      end
      for (int unsigned slot = 0; slot < Mshrs; slot++) begin
        assume (answer_wait_q[slot] < 3'(AnswerWait));
      end
    end
  end
`endif

  // reachability of the cases the proof is about
  logic [Mshrs-1:0] valid_prev_q;

  always_ff @(posedge clk) begin
    valid_prev_q <= mshr_valid;
  end

  always @* begin
    if (rst_n && !first_cycle) begin
      cover (&mshr_valid);
      cover ((kind_s2_q == KindReplay) && replay_done_pick);
      cover ((kind_s2_q == KindReplay) && !replay_done_pick);
      cover (decide_park_s2 && live_s2);
      cover ((valid_prev_q & ~mshr_valid) != '0);
      cover (decide_alloc_s2 && (mshr_pipe_match_s1 == 1'b0) && match_s2_q);
      cover (decide_chain_s2 && live_s2);
      cover (chain_events_valid_s5);
      cover ((chain_reply_valid & chain_reply_ready) != '0);
      cover ((kind_s2_q == KindReplay) && replay_done_pick && u_dut.entry_q[index_s2_q].hold);
      cover ((kind_s2_q == KindReplay) && !replay_done_pick && u_dut.entry_q[index_s2_q].hold);
`ifdef MSHR_SNOOP
      cover (snoop_park_s2 && u_dut.entry_q[snoop_index_s2].granted
             && (u_dut.list_count[snoop_index_s2] != '0));
      cover (snoop_take_s0 && (u_checker.snoop_age_q[mshr_issue_snoop_index] >= 6'd12));
      cover (snoop_park_s2 && u_dut.entry_q[snoop_index_s2].granted
             && (u_dut.entry_q[snoop_index_s2].state == StateMemReq)
             && (32'(u_dut.list_count[snoop_index_s2]) == Cfg.replay_entries));
`endif
    end
  end

  ntw_mshr_formal_sva #(
      .Cfg(Cfg)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .valid(u_dut.valid),
      .entry_line(u_dut.entry_line),
      .list_count(u_dut.list_count),
      .chain_mshr_busy(chain_mshr_busy),
      .issue_mshr_fill_take_s0(issue_fill_s0),
      .mshr_issue_fill_index(mshr_issue_fill_index),
      .decide_mshr_fill_done_s2(kind_s2_q == KindFill),
      .decide_mshr_fill_index_s2(index_s2_q),
      .issue_mshr_replay_take_s0(issue_replay_s0),
      .mshr_issue_replay_index(mshr_issue_replay_index),
      .decide_mshr_replay_done_s2((kind_s2_q == KindReplay) && replay_done_pick),
      .decide_mshr_replay_rearm_s2((kind_s2_q == KindReplay) && !replay_done_pick),
      .decide_mshr_replay_index_s2(index_s2_q),
      .decide_mshr_snoop_park_s2(snoop_park_s2),
      .decide_mshr_snoop_index_s2(snoop_index_s2),
      .issue_mshr_snoop_take_s0(snoop_take_s0),
      .mshr_issue_snoop_index(mshr_issue_snoop_index)
  );

endmodule
