module ntw_bank_issue
  import ntw_pkg::*;
  import ntw_bank_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter type op_t = logic,
    parameter int unsigned WindowDepth = 4,
    parameter int unsigned SnoopSlots = 2,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned MshrIndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned MshrCountWidth = $clog2(Mshrs + 1),
    localparam int unsigned ReplayCountWidth = $clog2(Cfg.replay_entries + 1),
    localparam int unsigned SnoopSlotWidth = $clog2(SnoopSlots + 1),
    localparam int unsigned WindowCountWidth = $clog2(WindowDepth + 1),
    localparam int unsigned SegmentCountWidth = $clog2(Ports + 1),
    localparam int unsigned BankBits = $clog2(Cfg.num_banks),
    localparam int unsigned SetBits = line_set_bits(Cfg)
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_done,
    input logic wb_almost_full,
    input logic displaced_write_valid,

    // input queue head
    input logic router_bank_valid,
    input bank_entry_t router_bank_entry,
    output logic bank_router_pop,

    // snoops from the host, the mshr file and the deferred queue
    input logic host_bank_snp_valid,
    input host_snp_t host_bank_snp,
    output logic bank_host_snp_ready,
    input logic defer_pop_valid,
    input deferred_snoop_t defer_head,
    input logic defer_empty,
    output logic take_snoop_defer,
    input logic mshr_issue_snoop_valid,
    input logic [MshrIndexWidth-1:0] mshr_issue_snoop_index,
    input host_snp_t mshr_issue_snoop,
    output logic take_snoop_mshr,

    // fills and replays; the lane checks see only the ports with a free lane slot, and the
    // readers and members are the ports the operation answers, the others from the store
    input logic mshr_issue_fill_valid,
    input logic [MshrIndexWidth-1:0] mshr_issue_fill_index,
    input logic [LineAddrWidth-1:0] mshr_issue_fill_line,
    input logic [WayIdxWidth-1:0] mshr_issue_fill_way,
    input line_state_e mshr_issue_fill_state,
    input logic mshr_issue_fill_has_data,
    input logic [Ports-1:0] mshr_issue_fill_ports,
    input logic [Ports-1:0][ReqTagWidth-1:0] mshr_issue_fill_tags,
    input logic [Ports-1:0] mshr_issue_fill_readers,
    output logic take_fill,
    input logic mshr_issue_replay_valid,
    input logic [MshrIndexWidth-1:0] mshr_issue_replay_index,
    input logic [Ports-1:0] mshr_issue_replay_ports,
    input logic [Ports-1:0] mshr_issue_replay_members,
    input logic mshr_issue_replay_single,
    input logic mshr_issue_replay_fadd,
    input logic [LineAddrWidth-1:0] replay_line_s1,
    input logic [WordIdxWidth-1:0] replay_word_s1,
    output logic take_replay,

    // walkers
    input logic walk_issue_valid,
    input logic walk_issue_range,
    input line_op_e walk_issue_op,
    input logic [LineAddrWidth-1:0] walk_issue_line,
    input logic [SetIdxWidth-1:0] walk_issue_set,
    output logic take_walk,
    output logic issue_walk_room,

    // reservations
    input logic [MshrCountWidth-1:0] mshr_free_count,
    input logic [MshrCountWidth-1:0] mshr_idle_count,
    input logic [Ports-1:0][MshrCountWidth-1:0] mshr_read_share_count,
    input logic [ReplayCountWidth-1:0] replay_free_count,
    input logic [Ports-1:0] reply_issue_available,
    input logic [Ports-1:0] reply_issue_line_available,
    output logic [Ports-1:0] reserve_ports_s0,
    output logic reserve_line_s0,
    input logic [SnoopSlotWidth-1:0] snoop_occupied,
    input logic snoop_release_s2,
    input logic snoop_push_s7,

    // window rewind and wake
    input logic [Mshrs-1:0] mshr_valid,
    input logic evict_release_valid,
    input logic [acquire_slots(Cfg.num_banks, Cfg.num_mshrs)-1:0] walk_acquire_block,
    input logic queue_op_s2,
    input logic queue_done_s2,
    input logic cancel_s2,
    output logic window_wake,
    output logic [WindowCountWidth-1:0] window_count_q,
    output logic [WindowCountWidth-1:0] window_issued_q,
    output logic window_hold_q,
    output logic segment_hold,
    output logic [SegmentCountWidth-1:0] follow_slots_q,

    output op_t op_s1_q
);

  localparam int unsigned WindowPtrWidth = $clog2(WindowDepth);
  // mshrs that one port's recorded and stored reads may hold
  localparam int unsigned ReadShare = Mshrs / 2;

  function automatic logic [Ports-1:0] entry_ports(input member_t [MaxPorts-1:0] members);
    logic [Ports-1:0] ports;
    for (int unsigned port = 0; port < Ports; port++) begin
      ports[port] = members[port].valid;
    end
    return ports;
  endfunction

  // s0 select: snoops, fills, replays, walkers, then queue entries
  logic snoop_slot_available;
  logic take_snoop_host;
  logic take_snoop;
  logic take_request;
  logic from_router;
  logic [Mshrs-1:0] mshr_valid_prev_q;
  logic [acquire_slots(Cfg.num_banks, Cfg.num_mshrs)-1:0] acquire_block_prev_q;

  bank_entry_t window_q[WindowDepth];
  logic [WindowPtrWidth-1:0] window_head_q;
  logic window_reissue;
  logic [WindowPtrWidth-1:0] window_issue_slot;
  logic [WindowPtrWidth-1:0] window_tail_slot;

  bank_entry_t request_entry;
  logic [Ports-1:0] request_ports;
  logic [1:0] reserve_in_flight;
  logic walk_line_s1;
  logic walk_line_s2_q;
  logic [1:0] mshr_reserve_in_flight;
  logic [MshrCountWidth-1:0] mshr_free_q;
  logic [MshrCountWidth-1:0] mshr_idle_q;
  logic [ReplayCountWidth-1:0] replay_free_q;
  logic mshr_room;
  logic mshr_idle_room;
  logic [Ports-1:0] read_ports_s1_q;
  logic [Ports-1:0] read_ports_s2_q;
  logic [Ports-1:0][MshrCountWidth-1:0] read_share_q;
  logic [Ports-1:0] read_share_room;
  logic [Ports-1:0] fill_answer_ports;
  logic [Ports-1:0] request_line_ports;
  logic resources_free;
  op_t op_s0;

  // an fp32 add writes its word FaddLatency cycles after s5. Until its s5 is that close, later
  // operations on the word, and misses to its set that could evict it, wait. The operation issued
  // FaddLatency - 1 cycles after it would write the array in the same cycle as the sum, so only
  // snoops, which write nothing but a rare scrub, issue in that slot. A group of several
  // segments also waits while one of its later segments would take that slot.
  localparam int unsigned FaddWindow = FaddLatency - 1;
  localparam int unsigned ScrubGuardCycles = 7;

  typedef struct packed {
    logic valid;
    logic from_replay;
    logic [MshrIndexWidth-1:0] mshr;
    logic [LineAddrWidth-1:0] line_addr;
    logic [WordIdxWidth-1:0] word;
  } fadd_track_t;

  logic issue_enable;
  logic fadd_issue_s0;
  logic fadd_s1_q;
  fadd_track_t fadd_track[FaddWindow];
  fadd_track_t fadd_older_q[FaddWindow-1];
  logic fadd_slot_reserved;
  logic request_atomic;
  logic request_blocked;
  logic replay_blocked;
  logic fill_blocked;
  logic walk_blocked;
  logic snoop_blocked;
  logic [LineAddrWidth-1:0] snoop_line_s0;
  logic [SetIdxWidth-1:0] walk_set_s0;
  logic [$clog2(ScrubGuardCycles+1)-1:0] scrub_guard_q;
  logic [SegmentCountWidth-1:0] request_slots_s0;
  logic [SegmentCountWidth-1:0] replay_slots_s0;

  assign issue_enable = sweep_done && !wb_almost_full && !displaced_write_valid;
  assign fadd_issue_s0 = (take_replay && mshr_issue_replay_fadd)
      || (take_request && !request_entry.is_group
          && (request_entry.member[request_entry.port].op == OP_FADD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_s1_q <= 1'b0;
    end else begin
      fadd_s1_q <= fadd_issue_s0;
    end
  end

  // fp32 adds in s1 up to the reserved slot; a replay's address is known from s1
  always_comb begin
    fadd_track[0].valid = fadd_s1_q && op_s1_q.valid;
    fadd_track[0].from_replay = op_s1_q.from_replay;
    fadd_track[0].mshr = op_s1_q.mshr;
    fadd_track[0].line_addr = op_s1_q.from_replay ? replay_line_s1 : op_s1_q.entry.line_addr;
    fadd_track[0].word = op_s1_q.from_replay ? replay_word_s1 : op_s1_q.entry.word_idx;
    for (int unsigned stage = 1; stage < FaddWindow; stage++) begin
      fadd_track[stage] = fadd_older_q[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < FaddWindow - 1; stage++) begin
        fadd_older_q[stage] <= '0;
      end
    end else begin
      for (int unsigned stage = 0; stage < FaddWindow - 1; stage++) begin
        fadd_older_q[stage] <= fadd_track[stage];
      end
    end
  end

  assign fadd_slot_reserved = fadd_track[FaddWindow-1].valid;
  assign request_atomic = request_entry.is_group
      || is_atomic(request_entry.member[request_entry.port].op);
  assign snoop_line_s0 = defer_pop_valid ? defer_head.snoop.line_addr
                       : (mshr_issue_snoop_valid ? mshr_issue_snoop.line_addr
                                                 : host_bank_snp.line_addr);
  assign walk_set_s0 = walk_issue_range ? walk_issue_set : set_of(
      walk_issue_line, BankBits, SetBits
  );

  // waits behind the fp32 adds in flight
  always_comb begin
    request_blocked = fadd_slot_reserved;
    replay_blocked = fadd_slot_reserved;
    fill_blocked = fadd_slot_reserved;
    walk_blocked = fadd_slot_reserved;
    snoop_blocked = fadd_slot_reserved && (scrub_guard_q != '0);
    for (int unsigned stage = 0; stage < FaddWindow; stage++) begin
      if (fadd_track[stage].valid) begin
        if ((set_of(fadd_track[stage].line_addr, BankBits, SetBits)
             == set_of(request_entry.line_addr, BankBits, SetBits))
            && ((fadd_track[stage].line_addr != request_entry.line_addr) || !request_atomic
                || (fadd_track[stage].word == request_entry.word_idx))) begin
          request_blocked = 1'b1;
        end
        if (fadd_track[stage].from_replay && (fadd_track[stage].mshr == mshr_issue_replay_index))
        begin
          replay_blocked = 1'b1;
        end
        if ((stage + 32'(request_slots_s0)) >= FaddWindow) begin
          request_blocked = 1'b1;
        end
        if ((stage + 32'(replay_slots_s0)) >= FaddWindow) begin
          replay_blocked = 1'b1;
        end
        if (fadd_track[stage].line_addr == mshr_issue_fill_line) begin
          fill_blocked = 1'b1;
        end
        if (set_of(fadd_track[stage].line_addr, BankBits, SetBits) == walk_set_s0) begin
          walk_blocked = 1'b1;
        end
        if (fadd_track[stage].line_addr == snoop_line_s0) begin
          snoop_blocked = 1'b1;
        end
      end
    end
  end

  // one scrub at most is displaced by a sum at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_guard_q <= '0;
    end else if (take_snoop && fadd_slot_reserved) begin
      scrub_guard_q <= ($clog2(ScrubGuardCycles + 1))'(ScrubGuardCycles);
    end else if (scrub_guard_q != '0) begin
      scrub_guard_q <= scrub_guard_q - 1'b1;
    end
  end

  assign window_reissue = (window_issued_q != window_count_q);
  assign window_issue_slot = window_head_q + WindowPtrWidth'(window_issued_q);
  assign window_tail_slot = window_head_q + WindowPtrWidth'(window_count_q);
  assign request_entry = window_reissue ? window_q[window_issue_slot] : router_bank_entry;
  assign request_ports = entry_ports(request_entry.member);

  // segments of a group, counted here so its alu cycles can be reserved at issue
  logic [Ports-1:0] segment_member_s0;
  opcode_e [Ports-1:0] segment_op_s0;
  logic [Ports-1:0] segment_size64_s0;
  // the boundaries are the combining unit's business; only the count is used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ports-1:0] segment_boundary_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SegmentCountWidth-1:0] segment_count_s0;
  segment_scan_t [Ports-1:0] segment_through_s0;
  logic [SegmentCountWidth-1:0] replay_members_s0;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      segment_member_s0[port] = request_ports[port] && is_combinable(request_entry.member[port].op);
      segment_op_s0[port] = request_entry.member[port].op;
      segment_size64_s0[port] = request_entry.member[port].size64;
    end
  end

  ntw_map_segments #(
      .Inputs(Ports)
  ) u_segments (
      .member_valid(segment_member_s0),
      .member_op(segment_op_s0),
      .member_size64(segment_size64_s0),
      .member_boundary(segment_boundary_s0),
      .member_through(segment_through_s0),
      .segment_count(segment_count_s0)
  );

  // issue needs the count alone
  logic unused_segment_through;
  assign unused_segment_through = ^segment_through_s0;

  // A replay's body is read only at s1, so a replayed group reserves one alu cycle per member,
  // which covers any number of segments it can have.
  assign replay_members_s0 = SegmentCountWidth'($countones(mshr_issue_replay_members));
  assign segment_hold = (follow_slots_q != '0);

  // alu slots from s0 on that a request or a replay fills
  assign request_slots_s0 = request_entry.is_group ? segment_count_s0 : SegmentCountWidth'(1);
  assign replay_slots_s0 = (replay_members_s0 > 1) ? replay_members_s0 : SegmentCountWidth'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_slots_q <= '0;
    end else if (take_replay && (replay_members_s0 > 1)) begin
      follow_slots_q <= replay_members_s0 - 1'b1;
    end else if (take_request && request_entry.is_group && (segment_count_s0 > 1)) begin
      follow_slots_q <= segment_count_s0 - 1'b1;
    end else if (segment_hold) begin
      follow_slots_q <= follow_slots_q - 1'b1;
    end
  end

  // each queue entry in s1 or s2 may still need one mshr and one replay entry
  assign reserve_in_flight = 2'(op_s1_q.valid && op_s1_q.from_queue) + 2'(queue_op_s2);
  assign resources_free = mshr_room
      && (32'(replay_free_q) > 32'(reserve_in_flight))
      && ((request_ports & ~reply_issue_available) == '0)
      && ((request_line_ports & ~reply_issue_line_available) == '0)
      && ((request_line_ports & ~read_share_room) == '0);

  // The free counts come from registers to keep the entry states off the router pop. Each
  // holds last cycle's count less the entry that the operation then at s2 may have taken, so
  // it never exceeds the true count. It is one low for a cycle after an s2 operation that took
  // no entry, and it sees a freed entry one cycle late.
  logic s2_may_alloc;

  assign s2_may_alloc = queue_op_s2 || walk_line_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_free_q   <= MshrCountWidth'(Mshrs);
      mshr_idle_q   <= MshrCountWidth'(Mshrs);
      replay_free_q <= ReplayCountWidth'(Cfg.replay_entries);
    end else begin
      mshr_free_q   <= (s2_may_alloc && (mshr_free_count != '0))
          ? mshr_free_count - 1'b1 : mshr_free_count;
      mshr_idle_q   <= (s2_may_alloc && (mshr_idle_count != '0))
          ? mshr_idle_count - 1'b1 : mshr_idle_count;
      replay_free_q <= (queue_op_s2 && (replay_free_count != '0))
          ? replay_free_count - 1'b1 : replay_free_count;
    end
  end

  // A read that misses is recorded in an mshr whose store slot is empty, and a fill pass that
  // finds its port without room keeps it there, so each port may hold only ReadShare such
  // mshrs. A read takes a place at s0 as it takes a lane slot, and a held port's read waits at
  // the queue head once its places are taken. The count is registered as the free counts are.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ports_s1_q <= '0;
      read_ports_s2_q <= '0;
      read_share_q <= '0;
    end else begin
      read_ports_s1_q <= take_request ? request_line_ports : '0;
      read_ports_s2_q <= read_ports_s1_q;
      for (int unsigned port = 0; port < Ports; port++) begin
        read_share_q[port] <= mshr_read_share_count[port]
            + MshrCountWidth'(read_ports_s2_q[port]);
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      read_share_room[port] = (32'(read_share_q[port]) + 32'(read_ports_s1_q[port])
                               + 32'(read_ports_s2_q[port])) < ReadShare;
    end
  end

  // An acquisition can allocate an mshr at s2 without passing the queue's check, and with none
  // free the allocation would overwrite a live entry. A pass issued with room reserves one as a
  // queue entry does. A pass without room still marks the line's mshr, and it allocates nothing;
  // the walker holds it until there is room again.
  assign walk_line_s1 = op_s1_q.valid && (op_s1_q.kind == OPK_WALK) && !op_s1_q.walk_range
      && (op_s1_q.walk_op == LOP_ACQUIRE) && op_s1_q.walk_room;
  assign mshr_reserve_in_flight = reserve_in_flight + 2'(walk_line_s1) + 2'(walk_line_s2_q);
  assign mshr_room = (32'(mshr_free_q) > 32'(mshr_reserve_in_flight));
  assign mshr_idle_room = (32'(mshr_idle_q) > 32'(mshr_reserve_in_flight));
  assign issue_walk_room = mshr_idle_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_line_s2_q <= 1'b0;
    end else begin
      walk_line_s2_q <= walk_line_s1;
    end
  end

  // the cycles after a group of several segments belong to its later segments in the alu
  assign take_snoop_defer = issue_enable && !segment_hold && defer_pop_valid
      && snoop_slot_available && !snoop_blocked;
  assign take_snoop_mshr = issue_enable && !segment_hold && !defer_pop_valid
      && mshr_issue_snoop_valid && snoop_slot_available && !snoop_blocked;
  assign take_snoop_host = issue_enable && !segment_hold && !defer_pop_valid
      && !mshr_issue_snoop_valid && defer_empty && host_bank_snp_valid
      && snoop_slot_available && !snoop_blocked;
  assign take_snoop = take_snoop_defer || take_snoop_mshr || take_snoop_host;
  // The fill and replay ports come in with room already checked, and the others are answered
  // from the reply store, so neither waits for a lane.
  assign fill_answer_ports = mshr_issue_fill_ports;
  assign take_fill = issue_enable && !segment_hold && !take_snoop && mshr_issue_fill_valid
      && !fill_blocked;
  assign take_replay = issue_enable && !segment_hold && !take_snoop && !take_fill
      && mshr_issue_replay_valid && !replay_blocked;
  assign take_walk = issue_enable && !segment_hold && !take_snoop && !take_fill && !take_replay
      && walk_issue_valid && !walk_blocked;
  assign take_request = issue_enable && !segment_hold && !take_snoop && !take_fill
      && !take_replay && !take_walk && resources_free && !request_blocked
      && (window_reissue ? !window_hold_q
                         : (router_bank_valid && (32'(window_count_q) < WindowDepth)));
  assign from_router = take_request && !window_reissue;

  assign bank_router_pop = from_router;
  assign bank_host_snp_ready = take_snoop_host;

  // line slots: a read from the queue, one per fill pass, and a replay of one request, whose
  // opcode is not known before s1
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      request_line_ports[port] = request_ports[port] && !request_entry.is_group
          && (request_entry.member[port].op == OP_READ);
    end
  end

  assign reserve_line_s0 = (take_fill && (fill_answer_ports != '0))
      || (take_replay && mshr_issue_replay_single && (mshr_issue_replay_ports != '0))
      || (take_request && (request_line_ports != '0));

  always_comb begin
    reserve_ports_s0 = '0;
    if (take_fill) begin
      reserve_ports_s0 = fill_answer_ports;
    end else if (take_replay) begin
      reserve_ports_s0 = mshr_issue_replay_ports;
    end else if (take_request) begin
      reserve_ports_s0 = request_ports;
    end
  end

  always_comb begin
    op_s0 = '0;
    op_s0.valid = take_snoop || take_fill || take_replay || take_walk || take_request;
    if (take_snoop) begin
      op_s0.kind = OPK_SNOOP;
      op_s0.from_mshr = take_snoop_defer ? defer_head.from_mshr : take_snoop_mshr;
      op_s0.snoop = take_snoop_defer ? defer_head.snoop
                  : (take_snoop_mshr ? mshr_issue_snoop : host_bank_snp);
      op_s0.entry.line_addr = op_s0.snoop.line_addr;
      op_s0.mshr = mshr_issue_snoop_index;
    end else if (take_fill) begin
      op_s0.kind = OPK_FILL;
      op_s0.mshr = mshr_issue_fill_index;
      op_s0.entry.line_addr = mshr_issue_fill_line;
      op_s0.fill_state = mshr_issue_fill_state;
      op_s0.fill_has_data = mshr_issue_fill_has_data;
      op_s0.fill_way = mshr_issue_fill_way;
      op_s0.ports = mshr_issue_fill_readers;
      op_s0.late_ports = mshr_issue_fill_readers & ~fill_answer_ports;
      for (int unsigned port = 0; port < Ports; port++) begin
        op_s0.entry.member[port].tag = mshr_issue_fill_tags[port];
      end
    end else if (take_walk) begin
      op_s0.kind = OPK_WALK;
      op_s0.walk_range = walk_issue_range;
      op_s0.walk_op = walk_issue_op;
      op_s0.walk_set = walk_issue_set;
      op_s0.walk_room = mshr_idle_room;
      op_s0.entry.line_addr = walk_issue_line;
    end else if (take_replay) begin
      op_s0.kind = OPK_REQ;
      op_s0.from_replay = 1'b1;
      op_s0.mshr = mshr_issue_replay_index;
      op_s0.ports = mshr_issue_replay_members;
      op_s0.late_ports = mshr_issue_replay_members & ~mshr_issue_replay_ports;
    end else begin
      op_s0.kind = OPK_REQ;
      op_s0.from_queue = 1'b1;
      op_s0.entry = request_entry;
      op_s0.ports = request_ports;
    end
  end

  // issue window: a queue entry stays here from issue until it passes s2, so a cancel can
  // rewind to it and send it and every younger entry again in order
  assign window_wake = evict_release_valid || ((mshr_valid_prev_q & ~mshr_valid) != '0)
      || ((acquire_block_prev_q & ~walk_acquire_block) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_head_q <= '0;
      window_count_q <= '0;
      window_issued_q <= '0;
      window_hold_q <= 1'b0;
      mshr_valid_prev_q <= '0;
      acquire_block_prev_q <= '0;
    end else begin
      window_head_q <= window_head_q + WindowPtrWidth'(queue_done_s2);
      window_count_q <= window_count_q + WindowCountWidth'(from_router)
          - WindowCountWidth'(queue_done_s2);
      if (cancel_s2) begin
        window_issued_q <= '0;
      end else begin
        window_issued_q <= window_issued_q + WindowCountWidth'(take_request)
            - WindowCountWidth'(queue_done_s2);
      end
      if (cancel_s2) begin
        window_hold_q <= 1'b1;
      end else if (window_wake) begin
        window_hold_q <= 1'b0;
      end
      mshr_valid_prev_q <= mshr_valid;
      acquire_block_prev_q <= walk_acquire_block;
    end
  end

  always_ff @(posedge clk) begin
    if (from_router) begin
      window_q[window_tail_slot] <= router_bank_entry;
    end
  end

  // snoop response slots, reserved at s0
  logic [SnoopSlotWidth-1:0] snoop_reserved_q;

  assign snoop_slot_available = (32'(snoop_reserved_q) + 32'(snoop_occupied)) < SnoopSlots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_reserved_q <= '0;
    end else if (take_snoop || snoop_release_s2 || snoop_push_s7) begin
      snoop_reserved_q <= snoop_reserved_q + SnoopSlotWidth'(take_snoop)
          - SnoopSlotWidth'(snoop_release_s2) - SnoopSlotWidth'(snoop_push_s7);
    end
  end

  // s0 to s1; a cancel at s2 also takes the queue entry issued in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1_q <= '0;
    end else begin
      op_s1_q <= op_s0;
      op_s1_q.kill <= cancel_s2 && op_s0.from_queue;
    end
  end

endmodule
