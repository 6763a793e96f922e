module ntw_bank
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned BankId = 0
) (
    input  logic clk,
    input  logic rst_n,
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
    input logic host_bank_rsp_valid,
    input host_rsp_t host_bank_rsp,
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

    // maintenance, counters and errors
    input logic ctrl_bank_range_valid,
    output logic bank_ctrl_range_ready,
    input range_op_t ctrl_bank_range,
    output logic bank_ctrl_range_done,
    output bank_events_t bank_ctrl_events,
    output logic bank_ctrl_err_valid,
    output err_rec_t bank_ctrl_err
);

  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Ways = Cfg.num_ways;
  localparam int unsigned Mshrs = Cfg.num_mshrs;
  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned MshrIndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1;
  localparam int unsigned MshrCountWidth = $clog2(Mshrs + 1);
  localparam int unsigned ReplayCountWidth = $clog2(Cfg.replay_entries + 1);
  localparam int unsigned EvictCountWidth = $clog2(Cfg.evict_entries + 1);
  localparam int unsigned SnoopSlots = 2;
  localparam int unsigned SnoopSlotWidth = $clog2(SnoopSlots + 1);
  localparam int unsigned WindowDepth = 4;
  localparam int unsigned WindowPtrWidth = $clog2(WindowDepth);
  localparam int unsigned WindowCountWidth = $clog2(WindowDepth + 1);
  localparam int unsigned DeferDepth = 4;
  localparam int unsigned DeferCountWidth = $clog2(DeferDepth + 1);

  typedef enum logic [1:0] {
    OPK_REQ,
    OPK_FILL,
    OPK_SNOOP,
    OPK_WALK
  } op_kind_e;

  typedef struct packed {
    logic valid;
    op_kind_e kind;
    logic from_queue;
    logic from_replay;
    logic from_mshr;
    logic kill;
    logic last_part;
    logic [MshrIndexWidth-1:0] mshr;
    logic [Ports-1:0] ports;
    bank_entry_t entry;
    host_snp_t snoop;
    line_state_e fill_state;
    logic fill_has_data;
    logic [WayIdxWidth-1:0] fill_way;
    logic walk_range;
    line_op_e walk_op;
    logic [SetIdxWidth-1:0] walk_set;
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
  } late_t;

  // line write at s6 and s7, for forwarding into s5
  typedef struct packed {
    logic valid;
    logic [SetIdxWidth-1:0] set;
    logic [WayIdxWidth-1:0] way;
    logic [WordsPerLine-1:0] mask;
    logic [DataWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
  } line_write_t;

  function automatic logic needs_own(input opcode_e op);
    return op != OP_READ;
  endfunction

  function automatic logic state_allows(input line_state_e state, input logic own);
    if (own) begin
      return state inside {LS_E, LS_M, LS_DC, LS_DD};
    end
    return state != LS_I;
  endfunction

  function automatic line_state_e written_state(input line_state_e state);
    return (state inside {LS_DC, LS_DD}) ? LS_DD : LS_M;
  endfunction

  function automatic logic [Ports-1:0] entry_ports(input member_t [MaxPorts-1:0] members);
    logic [Ports-1:0] ports;
    for (int unsigned port = 0; port < Ports; port++) begin
      ports[port] = members[port].valid;
    end
    return ports;
  endfunction

  function automatic logic in_devmem(input logic [LineAddrWidth-1:0] line_addr,
                                     input logic [LineAddrWidth-1:0] base,
                                     input logic [LineAddrWidth-1:0] limit);
    return (line_addr >= base) && (line_addr < limit);
  endfunction

  typedef struct packed {
    logic from_mshr;
    host_snp_t snoop;
  } deferred_snoop_t;

  // pipeline registers
  op_t op_s1_q;
  // the walker's set is read at s1 only
  /* verilator lint_off UNUSEDSIGNAL */
  op_t op_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  late_t late_s3_q;
  late_t late_s4_q;
  late_t late_s5_q;
  late_t late_s6_q;
  // the last stage uses only the reply and snoop fields
  /* verilator lint_off UNUSEDSIGNAL */
  late_t late_s7_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_write_t write_s6_q;
  line_write_t write_s7_q;

  // unit and mshr signals used ahead of their instances
  logic sweep_done;
  logic wb_almost_full;
  logic mshr_issue_snoop_valid;
  logic [MshrIndexWidth-1:0] mshr_issue_snoop_index;
  host_snp_t mshr_issue_snoop;
  logic mshr_issue_fill_valid;
  logic [MshrIndexWidth-1:0] mshr_issue_fill_index;
  logic [LineAddrWidth-1:0] mshr_issue_fill_line;
  logic [WayIdxWidth-1:0] mshr_issue_fill_way;
  line_state_e mshr_issue_fill_state;
  logic mshr_issue_fill_has_data;
  logic mshr_issue_replay_valid;
  logic [MshrIndexWidth-1:0] mshr_issue_replay_index;
  logic [Ports-1:0] mshr_issue_replay_ports;
  logic mshr_issue_replay_fadd;
  logic [MshrCountWidth-1:0] mshr_free_count;
  logic [ReplayCountWidth-1:0] replay_free_count;
  logic [Mshrs-1:0] mshr_valid;
  logic [Mshrs-1:0] mshr_granted;
  logic [Mshrs-1:0] mshr_valid_prev_q;
  logic [Ports-1:0] reply_issue_available;
  logic evict_release_valid;
  logic [EvictIdWidth-1:0] evict_release_entry;
  logic cancel_s2;
  logic queue_done_s2;

  // walkers
  logic walk_issue_valid;
  logic walk_issue_range;
  line_op_e walk_issue_op;
  logic [LineAddrWidth-1:0] walk_issue_line;
  logic [SetIdxWidth-1:0] walk_issue_set;
  logic take_walk;

  // s0 select: snoops, fills, replays, walkers, then queue entries
  logic issue_enable;
  logic snoop_slot_available;
  logic defer_pop_valid;
  deferred_snoop_t defer_head;
  logic [DeferCountWidth-1:0] defer_count;
  logic take_snoop_defer;
  logic take_snoop_mshr;
  logic take_snoop_host;
  logic take_snoop;
  logic take_fill;
  logic take_replay;
  logic take_request;
  logic from_router;

  bank_entry_t window_q[WindowDepth];
  logic [WindowPtrWidth-1:0] window_head_q;
  logic [WindowCountWidth-1:0] window_count_q;
  logic [WindowCountWidth-1:0] window_issued_q;
  logic window_hold_q;
  logic window_reissue;
  logic [WindowPtrWidth-1:0] window_issue_slot;
  logic [WindowPtrWidth-1:0] window_tail_slot;
  logic window_wake;

  bank_entry_t request_entry;
  logic [Ports-1:0] request_ports;
  logic split_active_q;
  logic [Ports-1:0] split_remaining_q;
  logic [Ports-1:0] entry_members;
  logic request_last;
  logic [1:0] reserve_in_flight;
  logic resources_free;
  logic [Ports-1:0] reserve_ports_s0;
  op_t op_s0;

  // an fp32 add writes its word FaddLatency cycles after s5, so the cycles behind it stay empty:
  // the write takes the free s6 slot and the next operation on the word sees the sum
  logic [$clog2(FaddLatency+1)-1:0] fadd_hold_q;
  logic fadd_issue_s0;

  assign issue_enable = sweep_done && !wb_almost_full && (fadd_hold_q == '0);
  assign fadd_issue_s0 = (take_replay && mshr_issue_replay_fadd)
      || (take_request && !request_entry.is_group
          && (request_entry.member[request_entry.port].op == OP_FADD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_hold_q <= '0;
    end else if (fadd_issue_s0) begin
      fadd_hold_q <= ($clog2(FaddLatency + 1))'(FaddLatency);
    end else if (fadd_hold_q != '0) begin
      fadd_hold_q <= fadd_hold_q - 1'b1;
    end
  end

  assign window_reissue = (window_issued_q != window_count_q);
  assign window_issue_slot = window_head_q + WindowPtrWidth'(window_issued_q);
  assign window_tail_slot = window_head_q + WindowPtrWidth'(window_count_q);
  assign request_entry = window_reissue ? window_q[window_issue_slot] : router_bank_entry;
  assign entry_members = entry_ports(
      request_entry.member
  ) & (split_active_q ? split_remaining_q : '1);

  // a group goes out as runs of one opcode and size in port order, one run per cycle, so every
  // run is a single combining segment
  always_comb begin
    logic run_started;
    logic run_open;
    opcode_e lead_op;
    logic lead_size64;
    request_ports = '0;
    run_started = 1'b0;
    run_open = 1'b1;
    lead_op = OP_READ;
    lead_size64 = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (entry_members[port]) begin
        if (!run_started) begin
          run_started = 1'b1;
          lead_op = request_entry.member[port].op;
          lead_size64 = request_entry.member[port].size64;
          request_ports[port] = 1'b1;
        end else if (run_open && (request_entry.member[port].op == lead_op)
                     && (request_entry.member[port].size64 == lead_size64)) begin
          request_ports[port] = 1'b1;
        end else begin
          run_open = 1'b0;
        end
      end
    end
  end

  assign request_last = ((entry_members & ~request_ports) == '0);

  // each queue entry in s1 or s2 may still need one mshr and one replay entry
  assign reserve_in_flight = 2'(op_s1_q.valid && op_s1_q.from_queue)
      + 2'(op_s2_q.valid && op_s2_q.from_queue);
  assign resources_free = (32'(mshr_free_count) > 32'(reserve_in_flight))
      && (32'(replay_free_count) > 32'(reserve_in_flight))
      && ((request_ports & ~reply_issue_available) == '0);

  // the rest of a group goes first when it can, so nothing else comes between its runs; it
  // steps aside while it waits for resources, since fills and replays are what free them
  logic split_go;

  assign split_go = issue_enable && split_active_q && resources_free;
  assign take_snoop_defer = issue_enable && !split_go && defer_pop_valid && snoop_slot_available;
  assign take_snoop_mshr = issue_enable && !split_go && !defer_pop_valid && mshr_issue_snoop_valid
      && snoop_slot_available;
  assign take_snoop_host = issue_enable && !split_go && !defer_pop_valid
      && !mshr_issue_snoop_valid && (defer_count == '0) && host_bank_snp_valid
      && snoop_slot_available;
  assign take_snoop = take_snoop_defer || take_snoop_mshr || take_snoop_host;
  assign take_fill = issue_enable && !split_go && !take_snoop && mshr_issue_fill_valid;
  assign take_replay = issue_enable && !split_go && !take_snoop && !take_fill
      && mshr_issue_replay_valid && ((mshr_issue_replay_ports & ~reply_issue_available) == '0);
  assign take_walk = issue_enable && !split_go && !take_snoop && !take_fill && !take_replay
      && walk_issue_valid;
  assign take_request = split_go || (issue_enable && !split_active_q && !take_snoop && !take_fill
      && !take_replay && !take_walk && resources_free
      && (window_reissue ? !window_hold_q
                         : (router_bank_valid && (32'(window_count_q) < WindowDepth))));
  assign from_router = take_request && !window_reissue;

  assign bank_router_pop = from_router;
  assign bank_host_snp_ready = take_snoop_host;

  always_comb begin
    reserve_ports_s0 = '0;
    if (take_replay) begin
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
    end else if (take_walk) begin
      op_s0.kind = OPK_WALK;
      op_s0.walk_range = walk_issue_range;
      op_s0.walk_op = walk_issue_op;
      op_s0.walk_set = walk_issue_set;
      op_s0.entry.line_addr = walk_issue_line;
    end else if (take_replay) begin
      op_s0.kind = OPK_REQ;
      op_s0.from_replay = 1'b1;
      op_s0.last_part = 1'b1;
      op_s0.mshr = mshr_issue_replay_index;
      op_s0.ports = mshr_issue_replay_ports;
    end else begin
      op_s0.kind = OPK_REQ;
      op_s0.from_queue = 1'b1;
      op_s0.last_part = request_last;
      op_s0.entry = request_entry;
      op_s0.ports = request_ports;
    end
  end

  // issue window: a queue entry stays here from issue until it passes s2, so a cancel can
  // rewind to it and send it and every younger entry again in order
  assign window_wake = evict_release_valid || ((mshr_valid_prev_q & ~mshr_valid) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_head_q <= '0;
      window_count_q <= '0;
      window_issued_q <= '0;
      window_hold_q <= 1'b0;
      mshr_valid_prev_q <= '0;
      split_active_q <= 1'b0;
      split_remaining_q <= '0;
    end else begin
      if (cancel_s2) begin
        split_active_q <= 1'b0;
      end else if (take_request) begin
        split_active_q <= !request_last;
        split_remaining_q <= entry_members & ~request_ports;
      end
      window_head_q <= window_head_q + WindowPtrWidth'(queue_done_s2);
      window_count_q <= window_count_q + WindowCountWidth'(from_router)
          - WindowCountWidth'(queue_done_s2);
      if (cancel_s2) begin
        window_issued_q <= '0;
      end else begin
        window_issued_q <= window_issued_q + WindowCountWidth'(take_request && request_last)
            - WindowCountWidth'(queue_done_s2);
      end
      if (cancel_s2) begin
        window_hold_q <= 1'b1;
      end else if (window_wake) begin
        window_hold_q <= 1'b0;
      end
      mshr_valid_prev_q <= mshr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (from_router) begin
      window_q[window_tail_slot] <= router_bank_entry;
    end
  end

  // snoop response slots, reserved at s0
  logic [SnoopSlotWidth-1:0] snoop_reserved_q;
  logic [SnoopSlotWidth-1:0] snoop_occupied;
  logic snoop_release_s2;
  logic snoop_push_s7;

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

  // s1: bodies from the mshr, placement and address matches
  bank_entry_t replay_entry_s1;
  logic [DataWidth-1:0] fill_data_s1;
  logic fill_poison_s1;
  op_t op_s1;
  logic [SetIdxWidth-1:0] set_s1;
  logic [LineTagWidth-1:0] tag_s1;
  logic devmem_s1;
  logic mshr_match_s1;
  logic [MshrIndexWidth-1:0] mshr_match_index_s1;
  logic [Ways-1:0] pending_ways_s1;
  logic evict_match_s1;
  logic [EvictIdWidth-1:0] evict_match_entry_s1;
  line_class_e evict_match_class_s1;
  logic evict_match_data_valid_s1;
  logic [DataWidth-1:0] evict_match_data_s1;
  logic evict_match_poison_s1;

  always_comb begin
    op_s1 = op_s1_q;
    if (op_s1_q.from_replay) begin
      op_s1.entry = replay_entry_s1;
    end
    if (cancel_s2 && op_s1_q.from_queue) begin
      op_s1.kill = 1'b1;
    end
  end

  assign set_s1 = ((op_s1.kind == OPK_WALK) && op_s1.walk_range) ? op_s1.walk_set : set_of(
      op_s1.entry.line_addr, BankBits
  );
  assign tag_s1 = tag_of(op_s1.entry.line_addr, BankBits);
  assign devmem_s1 = in_devmem(
      op_s1.entry.line_addr, ctrl_bank_devmem_base, ctrl_bank_devmem_limit
  );

  // s1 combining inputs, one member per port
  logic combine_valid_s1;
  logic [Ports-1:0] combine_member_s1;
  opcode_e [Ports-1:0] combine_op_s1;
  logic [Ports-1:0] combine_size64_s1;
  logic [Ports-1:0] combine_half_s1;
  logic [Ports-1:0][WordWidth-1:0] combine_operand_s1;

  assign combine_valid_s1 = op_s1.valid && (op_s1.kind == OPK_REQ);

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      combine_member_s1[port] = combine_valid_s1 && op_s1.ports[port] &&
          is_combinable(op_s1.entry.member[port].op);
      combine_op_s1[port] = op_s1.entry.member[port].op;
      combine_size64_s1[port] = op_s1.entry.member[port].size64;
      combine_half_s1[port] = op_s1.entry.member[port].half;
      combine_operand_s1[port] = op_s1.entry.is_group ? op_s1.entry.data[port*WordWidth+:WordWidth]
          : op_s1.entry.data[op_s1.entry.word_idx*WordWidth+:WordWidth];
    end
  end

  // s1 to s2
  logic [SetIdxWidth-1:0] set_s2_q;
  logic [LineTagWidth-1:0] tag_s2_q;
  logic devmem_s2_q;
  logic mshr_match_s2_q;
  logic [MshrIndexWidth-1:0] mshr_match_index_s2_q;
  logic [Ways-1:0] pending_ways_s2_q;
  logic evict_match_s2_q;
  logic [EvictIdWidth-1:0] evict_match_entry_s2_q;
  logic evict_match_data_valid_s2_q;
  logic evict_match_dirty_s2_q;
  logic [DataWidth-1:0] evict_match_data_s2_q;
  logic evict_match_poison_s2_q;
  logic [DataWidth-1:0] fill_data_s2_q;
  logic fill_poison_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2_q <= '0;
    end else begin
      op_s2_q <= op_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_s1_q.valid) begin
      set_s2_q <= set_s1;
      tag_s2_q <= tag_s1;
      devmem_s2_q <= devmem_s1;
      mshr_match_s2_q <= mshr_match_s1;
      mshr_match_index_s2_q <= mshr_match_index_s1;
      pending_ways_s2_q <= pending_ways_s1;
      evict_match_s2_q <= evict_match_s1
          && !(evict_release_valid && (evict_release_entry == evict_match_entry_s1));
      evict_match_entry_s2_q <= evict_match_entry_s1;
      evict_match_data_valid_s2_q <= evict_match_data_valid_s1;
      evict_match_dirty_s2_q <= (evict_match_class_s1 != LC_DEV_BIAS);
      evict_match_data_s2_q <= evict_match_data_s1;
      evict_match_poison_s2_q <= evict_match_poison_s1;
      fill_data_s2_q <= fill_data_s1;
      fill_poison_s2_q <= fill_poison_s1;
    end
  end

  // s2: tag result; the per-way views, the fifo readies and the release line are read only by
  // the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_s2_valid;
  line_state_e [Ways-1:0] way_state_s2;
  logic [Ways-1:0][LineTagWidth-1:0] way_tag_s2;
  logic [Ways-1:0][secded_hamming_bits(LineTagWidth+StateWidth):0] way_syndrome_s2;
  logic defer_push_ready;
  logic snoop_rsp_push_ready;
  logic [LineAddrWidth-1:0] evict_release_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Ways-1:0] way_ce_s2;
  logic [Ways-1:0] way_ue_s2;
  logic hit_s2;
  logic [WayIdxWidth-1:0] hit_way_s2;
  line_state_e hit_state_s2;
  logic victim_valid_s2;
  logic [WayIdxWidth-1:0] victim_way_s2;
  logic [LineTagWidth-1:0] victim_tag_s2;
  line_state_e victim_state_s2;

  // s2 decision
  logic walk_alloc_s2;
  logic walk_alloc_upgrade_s2;
  opcode_e op_code_s2;
  logic req_s2;
  logic atomic_s2;
  logic error_op_s2;
  logic fadd_s2;
  logic own_s2;
  logic mshr_live_s2;
  logic evict_live_s2;
  logic state_ok_s2;
  logic victim_dirty_s2;
  logic [LineAddrWidth-1:0] victim_line_s2;
  line_class_e victim_class_s2;
  logic [EvictCountWidth-1:0] evict_free_count;
  logic [EvictIdWidth-1:0] evict_alloc_entry_s2;
  logic [MshrIndexWidth-1:0] mshr_alloc_index_s2;

  logic do_hit_s2;
  logic do_park_s2;
  logic do_alloc_s2;
  logic do_upgrade_s2;
  logic do_evict_wait_s2;
  logic do_rearm_s2;
  logic do_replay_done_s2;
  logic do_fill_s2;
  logic do_snoop_park_s2;
  logic do_snoop_defer_s2;
  logic do_snoop_answer_s2;
  logic do_snoop_from_evict_s2;
  logic do_evict_alloc_s2;
  logic copy_lost_s2;

  logic tag_wr_valid_s2;
  logic [WayIdxWidth-1:0] tag_wr_way_s2;
  line_state_e tag_wr_state_s2;
  late_t late_s2;
  logic [Ports-1:0] reply_release_s2;

  assign op_code_s2 = op_s2_q.entry.member[op_s2_q.entry.port].op;
  assign req_s2 = op_s2_q.valid && !op_s2_q.kill && (op_s2_q.kind == OPK_REQ);
  assign atomic_s2 = op_s2_q.entry.is_group || is_atomic(op_code_s2);
  assign error_op_s2 = !op_s2_q.entry.is_group && ((op_code_s2 == OP_RSVD)
      || ((op_code_s2 == OP_FADD) && op_s2_q.entry.member[op_s2_q.entry.port].size64));
  assign fadd_s2 = !op_s2_q.entry.is_group && (op_code_s2 == OP_FADD);
  assign own_s2 = op_s2_q.entry.is_group || (needs_own(op_code_s2) && !error_op_s2);
  assign mshr_live_s2 = mshr_match_s2_q && mshr_valid[mshr_match_index_s2_q];

  // an eviction entry released while the operation moved to s2 no longer holds the line
  assign evict_live_s2 = evict_match_s2_q
      && !(evict_release_valid && (evict_release_entry == evict_match_entry_s2_q));
  assign state_ok_s2 = hit_s2 && state_allows(hit_state_s2, own_s2);
  assign victim_dirty_s2 = victim_state_s2 inside {LS_M, LS_DD};
  assign victim_line_s2 = line_of(BankIdWidth'(BankId), set_s2_q, victim_tag_s2, BankBits);
  assign victim_class_s2 = (victim_state_s2 == LS_DD) ? LC_DEV_BIAS : (in_devmem(
      victim_line_s2, ctrl_bank_devmem_base, ctrl_bank_devmem_limit
  ) ? LC_HOST_BIAS : LC_HOST_MEM);
  assign queue_done_s2 = req_s2 && op_s2_q.from_queue && !cancel_s2 && op_s2_q.last_part;

  always_comb begin
    do_hit_s2 = 1'b0;
    do_park_s2 = 1'b0;
    do_alloc_s2 = 1'b0;
    do_upgrade_s2 = 1'b0;
    do_evict_wait_s2 = 1'b0;
    do_rearm_s2 = 1'b0;
    do_replay_done_s2 = 1'b0;
    do_fill_s2 = 1'b0;
    do_snoop_park_s2 = 1'b0;
    do_snoop_defer_s2 = 1'b0;
    do_snoop_answer_s2 = 1'b0;
    do_snoop_from_evict_s2 = 1'b0;
    do_evict_alloc_s2 = 1'b0;
    copy_lost_s2 = 1'b0;
    cancel_s2 = 1'b0;

    // requests: replays own their mshr, queue entries park behind any mshr on the line
    if (req_s2 && op_s2_q.from_replay) begin
      if (state_ok_s2) begin
        do_hit_s2 = 1'b1;
        do_replay_done_s2 = 1'b1;
      end else begin
        do_rearm_s2 = 1'b1;
      end
    end else if (req_s2) begin
      if (error_op_s2) begin
        do_hit_s2 = 1'b1;
      end else if (mshr_live_s2) begin
        do_park_s2 = 1'b1;
      end else if (state_ok_s2 && !evict_live_s2) begin
        do_hit_s2 = 1'b1;
      end else if (hit_s2 && own_s2 && (hit_state_s2 == LS_S)) begin
        do_alloc_s2 = 1'b1;
        do_upgrade_s2 = 1'b1;
        do_park_s2 = 1'b1;
      end else if (!victim_valid_s2 || (victim_dirty_s2 && (evict_free_count == '0))) begin
        cancel_s2 = 1'b1;
      end else begin
        do_alloc_s2 = 1'b1;
        do_park_s2 = 1'b1;
        do_evict_wait_s2 = evict_live_s2;
        do_evict_alloc_s2 = victim_dirty_s2;
      end
    end

    if (op_s2_q.valid && !op_s2_q.kill && (op_s2_q.kind == OPK_FILL)) begin
      do_fill_s2 = 1'b1;
    end

    if (walk_alloc_s2) begin
      do_alloc_s2 = 1'b1;
      do_upgrade_s2 = walk_alloc_upgrade_s2;
      do_evict_alloc_s2 = !walk_alloc_upgrade_s2 && victim_dirty_s2;
    end

    // snoops: wait in a granted mshr, retry while a victim's data is on its way, else answer
    if (op_s2_q.valid && (op_s2_q.kind == OPK_SNOOP)) begin
      if (!op_s2_q.from_mshr && mshr_live_s2 && mshr_granted[mshr_match_index_s2_q]) begin
        do_snoop_park_s2 = 1'b1;
      end else if (evict_live_s2 && !evict_match_data_valid_s2_q) begin
        do_snoop_defer_s2 = 1'b1;
      end else if (evict_live_s2) begin
        do_snoop_from_evict_s2 = 1'b1;
        do_snoop_answer_s2 = 1'b1;
      end else begin
        do_snoop_answer_s2 = 1'b1;
        copy_lost_s2 = mshr_live_s2 && hit_s2 && (op_s2_q.snoop.op == SNP_INV);
      end
    end
  end

  // walker passes
  logic walk_evict_s2;
  logic walk_flush_s2;
  logic walk_tag_write_s2;
  line_state_e walk_tag_state_s2;
  logic [WayIdxWidth-1:0] walk_way_s2;
  logic [LineTagWidth-1:0] walk_tag_s2;
  line_state_e walk_state_s2;
  logic [LineAddrWidth-1:0] walk_line_s2;
  line_class_e walk_class_s2;
  logic [Mshrs-1:0] mshr_bias_pending;

  ntw_bank_walker #(
      .Cfg(Cfg),
      .BankId(BankId)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_bank_devmem_base(ctrl_bank_devmem_base),
      .ctrl_bank_devmem_limit(ctrl_bank_devmem_limit),
      .bias_bank_op_valid(bias_bank_op_valid),
      .bank_bias_op_ready(bank_bias_op_ready),
      .bias_bank_op(bias_bank_op),
      .bank_bias_op_done_valid(bank_bias_op_done_valid),
      .bank_bias_op_done_owned(bank_bias_op_done_owned),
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
      .walk_wake(window_wake),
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
      .mshr_live_s2(mshr_live_s2),
      .mshr_bias_wait_s2(mshr_bias_pending[mshr_match_index_s2_q]),
      .evict_live_s2(evict_live_s2),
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
      .walk_alloc_upgrade_s2(walk_alloc_upgrade_s2)
  );

  // tag write: written line, cleared victim, filled line or snooped state
  always_comb begin
    tag_wr_valid_s2 = 1'b0;
    tag_wr_way_s2   = hit_way_s2;
    tag_wr_state_s2 = hit_state_s2;
    if (do_hit_s2 && own_s2 && (written_state(hit_state_s2) != hit_state_s2)) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_state_s2 = written_state(hit_state_s2);
    end
    if (do_alloc_s2 && !do_upgrade_s2) begin
      tag_wr_valid_s2 = (victim_state_s2 != LS_I);
      tag_wr_way_s2   = victim_way_s2;
      tag_wr_state_s2 = LS_I;
    end
    if (do_fill_s2) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_way_s2   = op_s2_q.fill_way;
      tag_wr_state_s2 = op_s2_q.fill_state;
    end
    if (do_snoop_answer_s2 && hit_s2 && (hit_state_s2 inside {LS_S, LS_E, LS_M})) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_state_s2 = (op_s2_q.snoop.op == SNP_SHARED) ? LS_S : LS_I;
    end
    if (walk_tag_write_s2) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_way_s2   = walk_way_s2;
      tag_wr_state_s2 = walk_tag_state_s2;
    end
  end

  // work for s3 and beyond
  always_comb begin
    late_s2 = '0;
    late_s2.set = set_s2_q;
    late_s2.way = hit_way_s2;
    late_s2.ports = op_s2_q.ports;
    late_s2.word = op_s2_q.entry.word_idx;
    late_s2.members = op_s2_q.entry.member[Ports-1:0];
    late_s2.lead_size64 = op_s2_q.entry.member[op_s2_q.entry.port].size64;
    late_s2.lead_half = op_s2_q.entry.member[op_s2_q.entry.port].half;
    late_s2.data = op_s2_q.entry.data;
    late_s2.be = op_s2_q.entry.be;
    late_s2.evict_entry = evict_alloc_entry_s2;
    if (do_hit_s2) begin
      late_s2.valid = 1'b1;
      late_s2.read = 1'b1;
      late_s2.reply = 1'b1;
      late_s2.write = own_s2 && !atomic_s2;
      late_s2.read = !error_op_s2;
      late_s2.error = error_op_s2;
      late_s2.atomic = atomic_s2 && !late_s2.error;
      late_s2.cas = !op_s2_q.entry.is_group && (op_code_s2 == OP_CAS);
      late_s2.fadd = fadd_s2;
    end
    if (do_evict_alloc_s2) begin
      late_s2.valid = 1'b1;
      late_s2.read  = 1'b1;
      late_s2.evict = 1'b1;
      late_s2.way   = victim_way_s2;
    end
    if (walk_evict_s2 || walk_flush_s2) begin
      late_s2.valid = 1'b1;
      late_s2.read  = 1'b1;
      late_s2.evict = 1'b1;
      late_s2.way   = walk_way_s2;
    end
    if (do_fill_s2 && op_s2_q.fill_has_data) begin
      late_s2.valid = 1'b1;
      late_s2.fill = 1'b1;
      late_s2.way = op_s2_q.fill_way;
      late_s2.data = fill_data_s2_q;
      late_s2.poison = fill_poison_s2_q;
    end
    if (do_snoop_answer_s2) begin
      late_s2.valid = 1'b1;
      late_s2.snoop = 1'b1;
      late_s2.snoop_rsp.id = op_s2_q.snoop.id;
      late_s2.snoop_rsp.op = SRSP_I;
      if (do_snoop_from_evict_s2) begin
        if (hit_s2 && (op_s2_q.snoop.op == SNP_SHARED)) begin
          late_s2.snoop_rsp.op = SRSP_S;
        end
        late_s2.snoop_rsp.has_data = evict_match_dirty_s2_q;
        late_s2.data = evict_match_data_s2_q;
        late_s2.poison = evict_match_poison_s2_q;
      end else if (hit_s2 && (hit_state_s2 inside {LS_S, LS_E, LS_M})) begin
        late_s2.snoop_rsp.op = (op_s2_q.snoop.op == SNP_SHARED) ? SRSP_S : SRSP_I;
        late_s2.snoop_rsp.has_data = (hit_state_s2 == LS_M);
        late_s2.read = (hit_state_s2 == LS_M);
      end
    end
  end

  // reservations handed back at s2
  always_comb begin
    reply_release_s2 = '0;
    if (op_s2_q.valid && (op_s2_q.kind == OPK_REQ) && !do_hit_s2) begin
      reply_release_s2 = op_s2_q.ports;
    end
  end

  assign snoop_release_s2 = op_s2_q.valid && (op_s2_q.kind == OPK_SNOOP)
      && (do_snoop_park_s2 || do_snoop_defer_s2);

  // snoops that met a victim whose data is still in the pipeline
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

  // s2 to s3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_s3_q <= '0;
      late_s4_q <= '0;
    end else begin
      late_s3_q <= late_s2;
      late_s4_q <= late_s3_q;
    end
  end

  // s4 to s5
  logic s4_rd_valid;
  logic [DataWidth-1:0] s4_rd_data;
  logic [WordsPerLine-1:0] s4_rd_ce;
  logic [WordsPerLine-1:0] s4_rd_ue;
  logic [WordsPerLine-1:0][EccWidth-1:0] s4_rd_syndrome;
  logic [WordsPerLine-1:0] s4_rd_poison;
  logic [DataWidth-1:0] line_s5_q;
  logic [WordsPerLine-1:0] ce_s5_q;
  logic [WordsPerLine-1:0] ue_s5_q;
  logic [WordsPerLine-1:0][EccWidth-1:0] syndrome_s5_q;
  logic [WordsPerLine-1:0] poison_s5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_s5_q <= '0;
    end else begin
      late_s5_q <= late_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_rd_valid) begin
      line_s5_q <= s4_rd_data;
      ce_s5_q <= s4_rd_ce;
      ue_s5_q <= s4_rd_ue;
      syndrome_s5_q <= s4_rd_syndrome;
      poison_s5_q <= s4_rd_poison;
    end
  end

  // s5 line after forwarding
  logic [DataWidth-1:0] line_s5;
  logic [WordsPerLine-1:0] poison_s5;
  logic [WordsPerLine-1:0] forwarded_s5;
  logic [WordsPerLine-1:0] ce_s5;
  logic [WordsPerLine-1:0] ue_s5;
  line_write_t write_s5;
  late_t late_s5;

  // combining unit; no chain is composed in front, so the carry-in is the identity
  localparam int unsigned MapBits = 2 * WordWidth + 6;
  localparam int unsigned SegmentWidth = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned SegmentCountWidth = $clog2(Ports + 1);

  // every run issued is one segment, so only the first segment map is applied; the other
  // outputs are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SegmentCountWidth-1:0] combine_segment_count_s1;
  family_e combine_lead_family_s1;
  logic combine_lead_two_lane_s1;
  logic combine_lead_flexible_s1;
  logic combine_lead_narrow_s1;
  logic combine_valid_s5;
  logic [Ports-1:0] combine_member_valid_s5;
  logic [Ports-1:0][SegmentWidth-1:0] combine_member_segment_s5;
  logic [Ports-1:0] combine_segment_valid_s5;
  logic [Ports-1:0][MapBits-1:0] combine_segment_map_s5;
  family_e [Ports-1:0] combine_segment_family_s5;
  logic [Ports-1:0] combine_segment_two_lane_s5;
  logic [Ports-1:0] combine_segment_flexible_s5;
  logic [SegmentCountWidth-1:0] combine_segment_count_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Ports-1:0][MapBits-1:0] combine_prefix_map_s5;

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
      .s4_carry_in_map('0),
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

  // atomic alu. The key carries a two-bit cycle count, so it never matches the alu's own
  // forwards from s6 and s7: those miss a plain write that sits between two atomics on a word,
  // while the line forwarding below covers both stages and every kind of write.
  localparam int unsigned KeyWidth = SetIdxWidth + WayIdxWidth + WordIdxWidth + 2;

  logic [1:0] key_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_cycle_q <= '0;
    end else begin
      key_cycle_q <= key_cycle_q + 1'b1;
    end
  end

  logic [WordWidth-1:0] alu_result_s6;
  logic alu_result_poison_s6;
  logic alu_write_s6;
  logic [Ports-1:0][WordWidth-1:0] alu_reply_s7;
  logic alu_poison_s7;
  logic [Ports-1:0][MapBits-1:0] prefix_map_s6_q;
  logic [WordIdxWidth-1:0] cas_compare_word_s5;

  logic alu_fadd_done_valid;
  logic [KeyWidth-1:0] alu_fadd_done_key;
  logic [WordWidth-1:0] alu_fadd_done_word;
  logic alu_fadd_done_poison;
  // the fp32 busy outputs are not needed because the cycles behind a sum stay empty, and the
  // reply ports come from the stage registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic alu_valid_s6;
  logic [WordWidth-1:0] alu_start_s6;
  logic alu_start_poison_s6;
  logic [Ports-1:0] alu_reply_valid_s7;
  logic [FaddLatency-1:0] alu_fadd_busy;
  logic [FaddLatency-1:0][KeyWidth-1:0] alu_fadd_busy_key;
  /* verilator lint_on UNUSEDSIGNAL */

  // the compare value of a cas sits in the other half of the line
  assign cas_compare_word_s5 = late_s5_q.word ^ WordIdxWidth'(WordsPerLine / 2);

  always_ff @(posedge clk) begin
    if (late_s5_q.valid && late_s5_q.atomic) begin
      prefix_map_s6_q <= (late_s5_q.cas || late_s5_q.fadd) ? '0 : combine_prefix_map_s5;
    end
  end

  ntw_atomic_alu #(
      .Width(WordWidth),
      .Inputs(Ports),
      .KeyWidth(KeyWidth)
  ) u_alu (
      .clk(clk),
      .rst_n(rst_n),
      .s5_valid(late_s5_q.valid && late_s5_q.atomic),
      .s5_kind(late_s5_q.fadd ? ALU_FADD : (late_s5_q.cas ? ALU_CAS : ALU_MAP)),
      .s5_word_key({late_s5_q.set, late_s5_q.way, late_s5_q.word, key_cycle_q}),
      .s5_word(line_s5[late_s5_q.word*WordWidth+:WordWidth]),
      .s5_poison(poison_s5[late_s5_q.word] || ue_s5[late_s5_q.word]),
      .s5_map(combine_segment_map_s5[0]),
      .s5_cas_compare(late_s5_q.data[cas_compare_word_s5*WordWidth+:WordWidth]),
      .s5_cas_swap(late_s5_q.data[late_s5_q.word*WordWidth+:WordWidth]),
      .s5_size64(late_s5_q.lead_size64),
      .s5_half(late_s5_q.lead_half),
      .s5_fadd_operand(late_s5_q.lead_half
                        ? late_s5_q.data[late_s5_q.word*WordWidth+WordWidth/2+:WordWidth/2]
                        : late_s5_q.data[late_s5_q.word*WordWidth+:WordWidth/2]),
      .s6_valid(alu_valid_s6),
      .s6_start_value(alu_start_s6),
      .s6_result(alu_result_s6),
      .s6_poison(alu_start_poison_s6),
      .s6_result_poison(alu_result_poison_s6),
      .s6_write(alu_write_s6),
      .s6_member_valid((late_s6_q.valid && late_s6_q.atomic) ? late_s6_q.ports : '0),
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

  // s6 line write with the alu word merged in, or an fp32 sum in its reserved slot
  line_write_t write_s6;
  logic [SetIdxWidth-1:0] fadd_set;
  logic [WayIdxWidth-1:0] fadd_way;
  logic [WordIdxWidth-1:0] fadd_word;
  // the cycle count in the key only keeps the alu's forwards from matching
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] fadd_cycle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {fadd_set, fadd_way, fadd_word, fadd_cycle} = alu_fadd_done_key;

  always_comb begin
    write_s6 = write_s6_q;
    if (late_s6_q.valid && late_s6_q.atomic && alu_write_s6) begin
      write_s6.valid = 1'b1;
      write_s6.mask[late_s6_q.word] = 1'b1;
      write_s6.data[late_s6_q.word*WordWidth+:WordWidth] = alu_result_s6;
      write_s6.poison[late_s6_q.word] = alu_result_poison_s6;
    end
    if (alu_fadd_done_valid) begin
      write_s6 = '0;
      write_s6.valid = 1'b1;
      write_s6.set = fadd_set;
      write_s6.way = fadd_way;
      write_s6.mask[fadd_word] = 1'b1;
      write_s6.data[fadd_word*WordWidth+:WordWidth] = alu_fadd_done_word;
      write_s6.poison[fadd_word] = alu_fadd_done_poison;
    end
  end

  // s5: writes made after the array read are forwarded here, newest last

  always_comb begin
    line_s5 = line_s5_q;
    poison_s5 = poison_s5_q;
    forwarded_s5 = '0;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if (write_s7_q.valid && (write_s7_q.set == late_s5_q.set)
          && (write_s7_q.way == late_s5_q.way) && write_s7_q.mask[word]) begin
        line_s5[word*WordWidth+:WordWidth] = write_s7_q.data[word*WordWidth+:WordWidth];
        poison_s5[word] = write_s7_q.poison[word];
        forwarded_s5[word] = 1'b1;
      end
      if (write_s6.valid && (write_s6.set == late_s5_q.set)
          && (write_s6.way == late_s5_q.way) && write_s6.mask[word]) begin
        line_s5[word*WordWidth+:WordWidth] = write_s6.data[word*WordWidth+:WordWidth];
        poison_s5[word] = write_s6.poison[word];
        forwarded_s5[word] = 1'b1;
      end
    end
  end

  assign ce_s5 = (late_s5_q.valid && late_s5_q.read) ? (ce_s5_q & ~forwarded_s5) : '0;
  assign ue_s5 = (late_s5_q.valid && late_s5_q.read) ? (ue_s5_q & ~forwarded_s5) : '0;

  // s5 results: the line written at s6 and the data carried to the reply
  logic [7:0] word_be;

  always_comb begin
    word_be = '0;
    write_s5 = '0;
    write_s5.set = late_s5_q.set;
    write_s5.way = late_s5_q.way;
    write_s5.data = line_s5;
    late_s5 = late_s5_q;
    late_s5.data = '0;
    late_s5.poison = 1'b0;

    // scrub corrected words and mark uncorrectable ones poisoned
    if (late_s5_q.read) begin
      write_s5.mask   = ce_s5 | ue_s5;
      write_s5.poison = poison_s5 | ue_s5;
    end

    if (late_s5_q.write) begin
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        word_be = late_s5_q.be[word*8+:8];
        for (int unsigned byte_idx = 0; byte_idx < 8; byte_idx++) begin
          if (word_be[byte_idx]) begin
            write_s5.data[word*WordWidth+byte_idx*8+:8] =
                late_s5_q.data[word*WordWidth+byte_idx*8+:8];
          end
        end
        if (word_be != '0) begin
          write_s5.mask[word] = 1'b1;
        end
        if (word_be == '1) begin
          write_s5.poison[word] = 1'b0;
        end
      end
    end

    if (late_s5_q.fill) begin
      write_s5.mask   = '1;
      write_s5.data   = late_s5_q.data;
      write_s5.poison = {WordsPerLine{late_s5_q.poison}};
    end

    write_s5.valid = late_s5_q.valid && (write_s5.mask != '0);

    // reply, victim and snoop data
    if (late_s5_q.reply && !late_s5_q.write && !late_s5_q.error) begin
      late_s5.data   = line_s5;
      late_s5.poison = ((poison_s5 | ue_s5) != '0);
    end
    if (late_s5_q.evict || (late_s5_q.snoop && late_s5_q.read)) begin
      late_s5.data   = line_s5;
      late_s5.poison = ((poison_s5 | ue_s5) != '0);
    end
    if (late_s5_q.snoop && !late_s5_q.read) begin
      late_s5.data   = late_s5_q.data;
      late_s5.poison = late_s5_q.poison;
    end
  end

  // s5 to s7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_s6_q  <= '0;
      late_s7_q  <= '0;
      write_s6_q <= '0;
      write_s7_q <= '0;
    end else begin
      late_s6_q  <= late_s5;
      late_s7_q  <= late_s6_q;
      write_s6_q <= write_s5;
      write_s7_q <= write_s6;
    end
  end

  // s7: responses
  logic [Ports-1:0] reply_valid_s7;
  lane_rsp_t [Ports-1:0] reply_rsp_s7;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      reply_valid_s7[port] = late_s7_q.valid && late_s7_q.reply && late_s7_q.ports[port];
      reply_rsp_s7[port].tag = late_s7_q.members[port].tag;
      reply_rsp_s7[port].data = late_s7_q.data;
      if (late_s7_q.atomic) begin
        reply_rsp_s7[port].data = '0;
        if (late_s7_q.members[port].size64) begin
          reply_rsp_s7[port].data[late_s7_q.word*WordWidth+:WordWidth] = alu_reply_s7[port];
        end else if (late_s7_q.members[port].half) begin
          reply_rsp_s7[port].data[late_s7_q.word*WordWidth+WordWidth/2+:WordWidth/2] =
              alu_reply_s7[port][WordWidth-1:WordWidth/2];
        end else begin
          reply_rsp_s7[port].data[late_s7_q.word*WordWidth+:WordWidth/2] =
              alu_reply_s7[port][WordWidth/2-1:0];
        end
      end
      if (late_s7_q.error) begin
        reply_rsp_s7[port].status = ST_ERROR;
      end else if (late_s7_q.atomic ? alu_poison_s7 : late_s7_q.poison) begin
        reply_rsp_s7[port].status = ST_POISON;
      end else begin
        reply_rsp_s7[port].status = ST_OK;
      end
    end
  end

  ntw_bank_reply #(
      .Cfg(Cfg)
  ) u_reply (
      .clk(clk),
      .rst_n(rst_n),
      .issue_reply_reserve_s0(reserve_ports_s0),
      .decide_reply_release_s2(reply_release_s2),
      .reply_issue_available(reply_issue_available),
      .pipe_reply_valid_s7(reply_valid_s7),
      .pipe_reply_rsp_s7(reply_rsp_s7),
      .bank_port_rsp_valid(bank_port_rsp_valid),
      .port_bank_rsp_ready(port_bank_rsp_ready),
      .bank_port_rsp(bank_port_rsp)
  );

  host_snp_rsp_t snoop_rsp_s7;

  assign snoop_push_s7 = late_s7_q.valid && late_s7_q.snoop;

  always_comb begin
    snoop_rsp_s7 = late_s7_q.snoop_rsp;
    snoop_rsp_s7.data = late_s7_q.data;
    snoop_rsp_s7.poison = late_s7_q.poison && late_s7_q.snoop_rsp.has_data;
  end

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
      .s2_pending_ways(pending_ways_s2_q),
      .s2_victim_valid(victim_valid_s2),
      .s2_victim_way(victim_way_s2),
      .s2_victim_tag(victim_tag_s2),
      .s2_victim_state(victim_state_s2),
      .s2_touch_valid(do_hit_s2 || (do_alloc_s2 && !do_upgrade_s2)),
      .s2_touch_way(do_hit_s2 ? hit_way_s2 : victim_way_s2),
      .wr_valid(tag_wr_valid_s2),
      .wr_set(set_s2_q),
      .wr_way(tag_wr_way_s2),
      .wr_tag(walk_tag_write_s2 ? walk_tag_s2 : tag_s2_q),
      .wr_state(tag_wr_state_s2)
  );

  assign bank_ctrl_sweep_done = sweep_done;

  // data array
  ntw_data_array #(
      .Cfg(Cfg)
  ) u_data_array (
      .clk(clk),
      .rst_n(rst_n),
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
  logic mshr_host_req_valid;
  logic host_mshr_req_ready;
  host_req_t mshr_host_req;
  logic host_to_mshr;
  logic host_to_evict;

  assign host_to_evict = host_bank_rsp_valid && (host_bank_rsp.id.kind == HID_EVICT);
  assign host_to_mshr  = host_bank_rsp_valid && (host_bank_rsp.id.kind == HID_MSHR);

  ntw_mshr #(
      .Cfg(Cfg),
      .BankId(BankId)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_mshr_line_s1(op_s1.entry.line_addr),
      .pipe_mshr_set_s1(set_s1),
      .mshr_pipe_match_s1(mshr_match_s1),
      .mshr_pipe_match_index_s1(mshr_match_index_s1),
      .mshr_pipe_pending_ways_s1(pending_ways_s1),
      .mshr_valid(mshr_valid),
      .mshr_granted(mshr_granted),
      .decide_mshr_alloc_s2(do_alloc_s2),
      .decide_mshr_alloc_line_s2(op_s2_q.entry.line_addr),
      .decide_mshr_alloc_set_s2(set_s2_q),
      .decide_mshr_alloc_way_s2(do_upgrade_s2 ? hit_way_s2 : victim_way_s2),
      .decide_mshr_alloc_devmem_s2(devmem_s2_q),
      .decide_mshr_alloc_own_s2(own_s2 || walk_alloc_s2),
      .decide_mshr_alloc_upgrade_s2(do_upgrade_s2),
      .decide_mshr_alloc_evict_wait_s2(do_evict_wait_s2),
      .decide_mshr_alloc_evict_entry_s2(evict_match_entry_s2_q),
      .decide_mshr_alloc_host_bias_s2(walk_alloc_s2),
      .mshr_bias_pending(mshr_bias_pending),
      .mshr_alloc_index(mshr_alloc_index_s2),
      .mshr_free_count(mshr_free_count),
      .decide_mshr_park_s2(do_park_s2),
      .decide_mshr_park_index_s2(do_alloc_s2 ? mshr_alloc_index_s2 : mshr_match_index_s2_q),
      .decide_mshr_park_entry_s2(op_s2_q.entry),
      .decide_mshr_park_ports_s2(op_s2_q.ports),
      .decide_mshr_park_own_s2(own_s2),
      .decide_mshr_park_fadd_s2(fadd_s2),
      .replay_free_count(replay_free_count),
      .decide_mshr_replay_done_s2(do_replay_done_s2),
      .decide_mshr_replay_rearm_s2(do_rearm_s2),
      .decide_mshr_rearm_upgrade_s2(hit_s2 && (hit_state_s2 == LS_S)),
      .decide_mshr_rearm_own_s2(own_s2),
      .decide_mshr_replay_index_s2(op_s2_q.mshr),
      .decide_mshr_fill_done_s2(do_fill_s2),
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
      .issue_mshr_fill_take_s0(take_fill),
      .mshr_issue_replay_valid(mshr_issue_replay_valid),
      .mshr_issue_replay_index(mshr_issue_replay_index),
      .mshr_issue_replay_ports(mshr_issue_replay_ports),
      .mshr_issue_replay_fadd(mshr_issue_replay_fadd),
      .issue_mshr_replay_take_s0(take_replay),
      .mshr_pipe_replay_entry_s1(replay_entry_s1),
      .mshr_pipe_fill_data_s1(fill_data_s1),
      .mshr_pipe_fill_poison_s1(fill_poison_s1),
      .mshr_host_req_valid(mshr_host_req_valid),
      .host_mshr_req_ready(host_mshr_req_ready),
      .mshr_host_req(mshr_host_req),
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
      .evict_mshr_release_entry(evict_release_entry)
  );

  // eviction buffer
  logic evict_host_req_valid;
  logic host_evict_req_ready;
  host_req_t evict_host_req;

  ntw_evict_wb #(
      .Cfg(Cfg),
      .BankId(BankId)
  ) u_evict (
      .clk(clk),
      .rst_n(rst_n),
      .bank_evict_alloc_valid_s2(do_evict_alloc_s2 || walk_evict_s2),
      .bank_evict_flush_valid_s2(walk_flush_s2),
      .bank_evict_line_s2((walk_evict_s2 || walk_flush_s2) ? walk_line_s2 : victim_line_s2),
      .bank_evict_state_s2((walk_evict_s2 || walk_flush_s2) ? walk_state_s2 : victim_state_s2),
      .bank_evict_class_s2((walk_evict_s2 || walk_flush_s2) ? walk_class_s2 : victim_class_s2),
      .evict_bank_entry_s2(evict_alloc_entry_s2),
      .evict_bank_free_count(evict_free_count),
      .bank_evict_data_valid_s6(late_s6_q.valid && late_s6_q.evict),
      .bank_evict_data_entry_s6(late_s6_q.evict_entry),
      .bank_evict_data_s6(late_s6_q.data),
      .bank_evict_data_poison_s6(late_s6_q.poison),
      .bank_evict_match_line_s1(op_s1.entry.line_addr),
      .evict_bank_match_hit_s1(evict_match_s1),
      .evict_bank_match_entry_s1(evict_match_entry_s1),
      .evict_bank_match_class_s1(evict_match_class_s1),
      .evict_bank_match_data_valid_s1(evict_match_data_valid_s1),
      .evict_bank_match_data_s1(evict_match_data_s1),
      .evict_bank_match_poison_s1(evict_match_poison_s1),
      .bank_evict_snoop_taken_valid(do_snoop_from_evict_s2 && evict_match_dirty_s2_q),
      .bank_evict_snoop_taken_entry(evict_match_entry_s2_q),
      .evict_mem_wr_valid(bank_mem_wr_valid),
      .mem_evict_wr_ready(mem_bank_wr_ready),
      .evict_mem_wr(bank_mem_wr),
      .mem_evict_wr_rsp_valid(mem_bank_wr_rsp_valid),
      .mem_evict_wr_rsp(mem_bank_wr_rsp),
      .evict_host_req_valid(evict_host_req_valid),
      .host_evict_req_ready(host_evict_req_ready),
      .evict_host_req(evict_host_req),
      .host_evict_ack_valid(host_to_evict),
      .host_evict_ack_entry(EvictIdWidth'(host_bank_rsp.id.index)),
      .evict_bank_release_valid(evict_release_valid),
      .evict_bank_release_entry(evict_release_entry),
      .evict_bank_release_line(evict_release_line)
  );

  // host request channel: writebacks first since they free entries, and a request that was
  // presented stays until it is taken
  logic host_mux_locked_q;
  logic host_mux_evict_q;
  logic host_mux_evict;

  assign host_mux_evict = host_mux_locked_q ? host_mux_evict_q : evict_host_req_valid;
  assign bank_host_req_valid = host_mux_evict ? evict_host_req_valid : mshr_host_req_valid;
  assign bank_host_req = host_mux_evict ? evict_host_req : mshr_host_req;
  assign host_evict_req_ready = host_bank_req_ready && host_mux_evict;
  assign host_mshr_req_ready = host_bank_req_ready && !host_mux_evict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_mux_locked_q <= 1'b0;
      host_mux_evict_q  <= 1'b0;
    end else begin
      host_mux_locked_q <= bank_host_req_valid && !host_bank_req_ready;
      host_mux_evict_q  <= host_mux_evict;
    end
  end

  // counters, counted once per queue entry at s2
  always_comb begin
    bank_ctrl_events = '0;
    bank_ctrl_events.read = queue_done_s2 && !atomic_s2 && !own_s2;
    bank_ctrl_events.write = queue_done_s2 && !atomic_s2 && own_s2;
    bank_ctrl_events.atomic = queue_done_s2 && atomic_s2;
    bank_ctrl_events.hit = queue_done_s2 && do_hit_s2;
    bank_ctrl_events.miss = queue_done_s2 && do_alloc_s2;
    bank_ctrl_events.snoop = take_snoop_host;
    bank_ctrl_events.ecc_ce = (ce_s5 != '0);
    bank_ctrl_events.ecc_ue = (ue_s5 != '0);
  end

  // error records: data errors at s5 go ahead of tag errors from the same cycle
  logic tag_err_s3_q;
  err_rec_t tag_err_rec_s3_q;
  logic [WordIdxWidth-1:0] err_word_s5;
  err_rec_t data_err_rec_s5;

  always_comb begin
    err_word_s5 = '0;
    for (int word = int'(WordsPerLine) - 1; word >= 0; word--) begin
      if (ce_s5[word] || ue_s5[word]) begin
        err_word_s5 = WordIdxWidth'(word);
      end
    end
    data_err_rec_s5 = '0;
    data_err_rec_s5.kind = (ue_s5 != '0) ? ERR_DATA_UE : ERR_DATA_CE;
    data_err_rec_s5.bank = BankIdWidth'(BankId);
    data_err_rec_s5.set = late_s5_q.set;
    data_err_rec_s5.way = late_s5_q.way;
    data_err_rec_s5.word = err_word_s5;
    data_err_rec_s5.syndrome = syndrome_s5_q[err_word_s5];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_err_s3_q <= 1'b0;
    end else begin
      tag_err_s3_q <= ((way_ce_s2 | way_ue_s2) != '0);
    end
  end

  always_ff @(posedge clk) begin
    tag_err_rec_s3_q <= '0;
    tag_err_rec_s3_q.kind <= (way_ue_s2 != '0) ? ERR_TAG_UE : ERR_TAG_CE;
    tag_err_rec_s3_q.bank <= BankIdWidth'(BankId);
    tag_err_rec_s3_q.set <= set_s2_q;
  end

  assign bank_ctrl_err_valid = ((ce_s5 | ue_s5) != '0) || tag_err_s3_q;
  assign bank_ctrl_err = ((ce_s5 | ue_s5) != '0) ? data_err_rec_s5 : tag_err_rec_s3_q;

endmodule
