module ntw_bank_lookup
  import ntw_pkg::*;
  import ntw_bank_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter type op_t = logic,
    parameter type late_t = logic,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Ways = Cfg.num_ways,
    localparam int unsigned Slots = acquire_slots(Cfg.num_banks, Cfg.num_mshrs),
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned MshrIndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned EvictCountWidth = $clog2(Cfg.evict_entries + 1),
    localparam int unsigned TagWidth = line_tag_width(Cfg)
) (
    input logic clk,
    input logic rst_n,
    input logic [BankIdWidth-1:0] top_bank_id,
    input logic [LineAddrWidth-1:0] ctrl_bank_devmem_base,
    input logic [LineAddrWidth-1:0] ctrl_bank_devmem_limit,

    // s1 operation and its bodies from the mshr file
    input op_t op_s1_q,
    input bank_entry_t replay_entry_s1,
    input logic [DataWidth-1:0] fill_data_s1,
    input logic fill_poison_s1,
    input logic fill_poison_in_s1,
    output logic [LineAddrWidth-1:0] line_s1,
    output logic [SetIdxWidth-1:0] set_s1,
    output logic [TagWidth-1:0] tag_s1,

    // s1 combining inputs
    output logic combine_valid_s1,
    output logic [Ports-1:0] combine_member_s1,
    output opcode_e [Ports-1:0] combine_op_s1,
    output logic [Ports-1:0] combine_size64_s1,
    output logic [Ports-1:0] combine_half_s1,
    output logic [Ports-1:0][WordWidth-1:0] combine_operand_s1,

    // mshr chains: the s1 candidate and what the chain state allows at s2
    output logic pipe_chain_candidate_s1,
    input logic chain_decide_join_ok_s2,
    input logic chain_decide_fresh_ok_s2,
    input logic [Mshrs-1:0] mshr_chain_open,
    input logic [Mshrs-1:0] chain_mshr_mapped,
    input logic [Mshrs-1:0] mshr_read_open,
    input logic [Mshrs-1:0][Ports-1:0] mshr_read_full,

    // s1 address matches
    input logic mshr_match_s1,
    input logic [MshrIndexWidth-1:0] mshr_match_index_s1,
    input logic [Ways-1:0] pending_ways_s1,
    input logic evict_match_s1,
    input logic [EvictIdWidth-1:0] evict_match_entry_s1,
    input line_class_e evict_match_class_s1,
    input logic evict_match_data_valid_s1,
    input logic [DataWidth-1:0] evict_match_data_s1,
    input logic evict_match_poison_s1,
    input logic evict_match_write_s1,
    input logic evict_match_taken_s1,

    // mshr and eviction buffer state
    input logic [Mshrs-1:0] mshr_valid,
    input logic [Mshrs-1:0] mshr_granted,
    input logic [Mshrs-1:0] mshr_closed,
    input logic [Cfg.num_mshrs-1:0] mshr_acquire,
    input logic [Cfg.num_mshrs-1:0] mshr_mark_shared,
    input logic [Slots-1:0] walk_acquire_block,
    input logic [Slots-1:0][LineAddrWidth-1:0] walk_acquire_line,
    input logic [Cfg.evict_entries-1:0] evict_release_mask,
    input logic [EvictCountWidth-1:0] evict_free_count,
    input logic [EvictIdWidth-1:0] evict_alloc_entry_s2,

    // s2 tag result
    input logic hit_s2,
    input logic [WayIdxWidth-1:0] hit_way_s2,
    input line_state_e hit_state_s2,
    input logic hit_converted_s2,
    input logic victim_valid_s2,
    input logic [WayIdxWidth-1:0] victim_way_s2,
    input logic [TagWidth-1:0] victim_tag_s2,
    input line_state_e victim_state_s2,

    // walker passes
    input logic walk_alloc_s2,
    input logic walk_alloc_upgrade_s2,
    input logic walk_evict_s2,
    input logic walk_flush_s2,
    input logic walk_tag_write_s2,
    input line_state_e walk_tag_state_s2,
    input logic [WayIdxWidth-1:0] walk_way_s2,

    // s2 registers
    output op_t op_s2_q,
    output logic [SetIdxWidth-1:0] set_s2_q,
    output logic [TagWidth-1:0] tag_s2_q,
    output logic devmem_s2_q,
    output logic [MshrIndexWidth-1:0] mshr_match_index_s2_q,
    output logic [Ways-1:0] pending_ways_s2_q,
    output logic [EvictIdWidth-1:0] evict_match_entry_s2_q,
    output logic evict_match_dirty_s2_q,

    // s2 decision
    output logic req_s2,
    output logic atomic_s2,
    output logic fadd_s2,
    output logic own_s2,
    output logic mshr_live_s2,
    output logic evict_live_s2,
    output logic victim_dirty_s2,
    output logic [LineAddrWidth-1:0] victim_line_s2,
    output line_class_e victim_class_s2,
    output logic queue_done_s2,
    output logic cancel_s2,
    output logic do_hit_s2,
    output logic do_park_s2,
    output logic do_chain_s2,
    output logic do_merge_s2,
    output logic do_alloc_s2,
    output logic do_upgrade_s2,
    output logic do_evict_wait_s2,
    output logic do_hold_s2,
    output logic do_rearm_s2,
    output logic do_replay_done_s2,
    output logic do_fill_s2,
    output logic do_fill_upgrade_s2,
    output logic do_snoop_park_s2,
    output logic do_snoop_defer_s2,
    output logic do_snoop_answer_s2,
    output logic do_snoop_from_evict_s2,
    output logic do_evict_alloc_s2,
    output logic copy_lost_s2,

    // tag write, work for s3 and reservations handed back
    output logic tag_wr_valid_s2,
    output logic [WayIdxWidth-1:0] tag_wr_way_s2,
    output line_state_e tag_wr_state_s2,
    output late_t late_s2,
    output logic [Ports-1:0] reply_release_s2,
    output logic snoop_release_s2
);

  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned SetBits = line_set_bits(Cfg);

  typedef logic [Cfg.evict_entries-1:0] evict_mask_t;

  function automatic evict_mask_t evict_mask_of(input logic [EvictIdWidth-1:0] entry);
    evict_mask_t onehot;
    for (int unsigned index = 0; index < Cfg.evict_entries; index++) begin
      onehot[index] = (entry == EvictIdWidth'(index));
    end
    return onehot;
  endfunction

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

  function automatic logic in_devmem(input logic [LineAddrWidth-1:0] line_addr,
                                     input logic [LineAddrWidth-1:0] base,
                                     input logic [LineAddrWidth-1:0] limit);
    return (line_addr >= base) && (line_addr < limit);
  endfunction

  // s1: bodies from the mshr, placement and address matches
  op_t  op_s1;
  logic devmem_s1;

  always_comb begin
    op_s1 = op_s1_q;
    if (op_s1_q.from_replay) begin
      op_s1.entry = replay_entry_s1;
    end
    if (cancel_s2 && op_s1_q.from_queue) begin
      op_s1.kill = 1'b1;
    end
  end

  assign line_s1 = op_s1.entry.line_addr;
  assign set_s1 = ((op_s1.kind == OPK_WALK) && op_s1.walk_range) ? op_s1.walk_set : set_of(
      op_s1.entry.line_addr, BankBits, SetBits
  );
  assign tag_s1 = TagWidth'(tag_of(op_s1.entry.line_addr, BankBits, SetBits));
  assign devmem_s1 = in_devmem(
      op_s1.entry.line_addr, ctrl_bank_devmem_base, ctrl_bank_devmem_limit
  );

  // s1 combining inputs, one member per port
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

  // an entry whose members are all combinable may join a chain at s2
  assign pipe_chain_candidate_s1 = combine_valid_s1 && op_s1.from_queue && !op_s1.kill
      && (op_s1.ports != '0) && (combine_member_s1 == op_s1.ports);

  // s1 to s2
  logic acquire_match_s2_q;
  logic mshr_match_s2_q;
  logic evict_match_s2_q;
  logic evict_match_data_valid_s2_q;
  logic [DataWidth-1:0] evict_match_data_s2_q;
  logic evict_match_poison_s2_q;
  logic evict_match_write_s2_q;
  logic evict_match_taken_s2_q;
  logic [DataWidth-1:0] fill_data_s2_q;
  logic fill_poison_s2_q;
  logic fill_poison_in_s2_q;

  logic [Slots-1:0] acquire_match_s1;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_acquire_match
    assign acquire_match_s1[slot] = walk_acquire_block[slot]
        && (line_s1 == walk_acquire_line[slot]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2_q <= '0;
      acquire_match_s2_q <= 1'b0;
    end else begin
      op_s2_q <= op_s1;
      acquire_match_s2_q <= (acquire_match_s1 != '0);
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
          && ((evict_release_mask & evict_mask_of(evict_match_entry_s1)) == '0);
      evict_match_entry_s2_q <= evict_match_entry_s1;
      evict_match_data_valid_s2_q <= evict_match_data_valid_s1;
      evict_match_dirty_s2_q <= (evict_match_class_s1 != LC_DEV_BIAS);
      evict_match_data_s2_q <= evict_match_data_s1;
      evict_match_poison_s2_q <= evict_match_poison_s1;
      evict_match_write_s2_q <= evict_match_write_s1;
      evict_match_taken_s2_q <= evict_match_taken_s1;
      fill_data_s2_q <= fill_data_s1;
      fill_poison_s2_q <= fill_poison_s1;
      fill_poison_in_s2_q <= fill_poison_in_s1;
    end
  end

  // s2 decision
  opcode_e op_code_s2;
  logic error_op_s2;
  logic state_ok_s2;
  logic snoop_line_held_s2;
  logic evict_snoop_live_s2;
  logic snoop_line_dirty_s2;
  logic read_s2;
  logic merge_ok_s2;
  logic snoop_line_device_s2;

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
      && ((evict_release_mask & evict_mask_of(evict_match_entry_s2_q)) == '0);
  assign state_ok_s2 = hit_s2 && state_allows(hit_state_s2, own_s2);

  // an entry whose data a snoop took holds the line for requests only
  assign evict_snoop_live_s2 = evict_live_s2 && !evict_match_taken_s2_q;

  // a read joins the fill of a read miss while its port has fewer than ReadsPerPort reads there
  assign read_s2 = !op_s2_q.entry.is_group && (op_code_s2 == OP_READ);
  assign merge_ok_s2 = read_s2 && mshr_read_open[mshr_match_index_s2_q]
      && ((mshr_read_full[mshr_match_index_s2_q] & op_s2_q.ports) == '0);

  // a snoop takes a device-bias line as it would an E or M line, and drops it: its page is on
  // its way to host bias. An E or M line of a committed flip page not yet converted is taken as
  // DC or DD.
  assign snoop_line_held_s2 = hit_s2 && (hit_state_s2 inside {LS_S, LS_E, LS_M, LS_DC, LS_DD});
  assign snoop_line_device_s2 = (hit_state_s2 inside {LS_DC, LS_DD}) || hit_converted_s2;
  assign snoop_line_dirty_s2 = hit_state_s2 inside {LS_M, LS_DD};
  assign victim_dirty_s2 = victim_state_s2 inside {LS_M, LS_DD};
  assign victim_line_s2 = line_of(
      top_bank_id, set_s2_q, MaxLineTagWidth'(victim_tag_s2), BankBits, SetBits
  );
  assign victim_class_s2 = (victim_state_s2 == LS_DD) ? LC_DEV_BIAS : (in_devmem(
      victim_line_s2, ctrl_bank_devmem_base, ctrl_bank_devmem_limit
  ) ? LC_HOST_BIAS : LC_HOST_MEM);
  assign queue_done_s2 = req_s2 && op_s2_q.from_queue && !cancel_s2;

  always_comb begin
    do_hit_s2 = 1'b0;
    do_park_s2 = 1'b0;
    do_chain_s2 = 1'b0;
    do_merge_s2 = 1'b0;
    do_alloc_s2 = 1'b0;
    do_upgrade_s2 = 1'b0;
    do_evict_wait_s2 = 1'b0;
    do_hold_s2 = 1'b0;
    do_rearm_s2 = 1'b0;
    do_replay_done_s2 = 1'b0;
    do_fill_s2 = 1'b0;
    do_fill_upgrade_s2 = 1'b0;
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
      end else if (mshr_live_s2 && mshr_chain_open[mshr_match_index_s2_q]
                   && chain_decide_join_ok_s2) begin
        do_chain_s2 = 1'b1;
      end else if (mshr_live_s2 && merge_ok_s2) begin
        do_merge_s2 = 1'b1;
      end else if (mshr_live_s2 && read_s2 && state_ok_s2 && !evict_live_s2
                   && mshr_mark_shared[mshr_match_index_s2_q]) begin
        // A marked mshr past its shared fill records no more reads and waits for its upgrade.
        // A read takes the S copy, as it would with no mshr on the line.
        do_hit_s2 = 1'b1;
      end else if (mshr_live_s2 && (mshr_closed[mshr_match_index_s2_q]
                                    || (hit_s2 && (hit_state_s2 inside {LS_E, LS_M, LS_DC, LS_DD})
                                        && mshr_granted[mshr_match_index_s2_q]))) begin
        // An mshr past its first fill pass, or whose line is filled, only drains replays and
        // replies. Parking here would keep a hot line behind its replays for good, so the entry
        // waits for the mshr to free. An mshr that holds a flushed line until its writeback's
        // release has no grant yet, and entries park behind it.
        cancel_s2 = 1'b1;
      end else if (mshr_live_s2) begin
        do_park_s2 = 1'b1;
      end else if (state_ok_s2 && !evict_live_s2) begin
        do_hit_s2 = 1'b1;
      end else if (acquire_match_s2_q) begin
        // the waiting acquisition takes the line's next mshr, and the entry waits for that one
        cancel_s2 = 1'b1;
      end else if (hit_s2 && evict_live_s2) begin
        // A flushed line stays cached while its writeback is in the buffer, and a miss there
        // would fill a second copy into another way. The entry parks in an mshr on the line's
        // own way that sends nothing and replays it after the entry's release.
        do_alloc_s2 = 1'b1;
        do_hold_s2 = 1'b1;
        do_evict_wait_s2 = 1'b1;
        do_park_s2 = 1'b1;
      end else if (hit_s2 && own_s2 && (hit_state_s2 == LS_S)) begin
        do_alloc_s2 = 1'b1;
        do_upgrade_s2 = 1'b1;
        do_chain_s2 = chain_decide_fresh_ok_s2;
        do_park_s2 = !chain_decide_fresh_ok_s2;
      end else if (!victim_valid_s2 || (victim_dirty_s2 && (evict_free_count == '0))) begin
        cancel_s2 = 1'b1;
      end else begin
        do_alloc_s2 = 1'b1;
        do_chain_s2 = chain_decide_fresh_ok_s2;
        do_merge_s2 = read_s2;
        do_park_s2 = !chain_decide_fresh_ok_s2 && !read_s2;
        do_evict_wait_s2 = evict_live_s2;
        do_evict_alloc_s2 = victim_dirty_s2;
      end
    end

    // a shared fill under a chain or a flip's acquisition answers its reads and asks for the
    // upgrade
    if (op_s2_q.valid && !op_s2_q.kill && (op_s2_q.kind == OPK_FILL)) begin
      do_fill_s2 = 1'b1;
      do_fill_upgrade_s2 = (op_s2_q.fill_state == LS_S)
          && (chain_mshr_mapped[op_s2_q.mshr] || mshr_acquire[op_s2_q.mshr]);
    end

    if (walk_alloc_s2) begin
      do_alloc_s2 = 1'b1;
      do_upgrade_s2 = walk_alloc_upgrade_s2;
      do_evict_alloc_s2 = !walk_alloc_upgrade_s2 && victim_dirty_s2;
    end

    // snoops: wait in a granted mshr, and for a device memory write of the line in the eviction
    // buffer, queued or issued, so that no later host write to the line is overtaken; a host
    // victim's data is answered from the buffer
    if (op_s2_q.valid && (op_s2_q.kind == OPK_SNOOP)) begin
      if (!op_s2_q.from_mshr && mshr_live_s2 && mshr_granted[mshr_match_index_s2_q]) begin
        do_snoop_park_s2 = 1'b1;
      end else if (evict_snoop_live_s2 && (!evict_match_data_valid_s2_q
                                           || !evict_match_dirty_s2_q
                                           || evict_match_write_s2_q)) begin
        do_snoop_defer_s2 = 1'b1;
      end else if (evict_snoop_live_s2) begin
        do_snoop_from_evict_s2 = 1'b1;
        do_snoop_answer_s2 = 1'b1;
      end else begin
        do_snoop_answer_s2 = 1'b1;
        copy_lost_s2 = mshr_live_s2 && hit_s2 && (op_s2_q.snoop.op == SNP_INV);
      end
    end
  end

  // tag write: written line, cleared victim, filled line or snooped state
  always_comb begin
    tag_wr_valid_s2 = 1'b0;
    tag_wr_way_s2   = hit_way_s2;
    tag_wr_state_s2 = hit_state_s2;
    if (do_hit_s2 && own_s2 && (written_state(hit_state_s2) != hit_state_s2)) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_state_s2 = written_state(hit_state_s2);
    end
    if (do_alloc_s2 && !do_upgrade_s2 && !do_hold_s2) begin
      tag_wr_valid_s2 = (victim_state_s2 != LS_I);
      tag_wr_way_s2   = victim_way_s2;
      tag_wr_state_s2 = LS_I;
    end
    if (do_fill_s2) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_way_s2   = op_s2_q.fill_way;
      tag_wr_state_s2 = (chain_mshr_mapped[op_s2_q.mshr] && !do_fill_upgrade_s2)
          ? written_state(op_s2_q.fill_state) : op_s2_q.fill_state;
    end
    if (do_snoop_answer_s2 && snoop_line_held_s2) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_state_s2 = ((op_s2_q.snoop.op == SNP_SHARED) && !snoop_line_device_s2) ? LS_S : LS_I;
    end
    if (walk_tag_write_s2) begin
      tag_wr_valid_s2 = 1'b1;
      tag_wr_way_s2   = walk_way_s2;
      tag_wr_state_s2 = walk_tag_state_s2;
    end
  end

  // way of the work for s3
  //
  // The way is picked by the registered operation kind and, for a request or a line operation, by
  // the hit alone, so that the tag result reaches the data array address through one and-or
  // select instead of through the s2 decision. A request's victim is read only on the allocating
  // branch, which a hit that may be used never reaches, and a line operation evicts only a line it
  // found. Where the decision gives no work for s3 the way is not used.
  logic use_fill_way_s2;
  logic use_walk_way_s2;
  logic use_hit_way_s2;
  logic use_victim_way_s2;
  logic [WayIdxWidth-1:0] late_way_s2;

  always_comb begin
    use_fill_way_s2 = (op_s2_q.kind == OPK_FILL);
    use_walk_way_s2 = (op_s2_q.kind == OPK_WALK) && op_s2_q.walk_range;
    unique case (op_s2_q.kind)
      OPK_REQ: begin
        use_hit_way_s2 = error_op_s2
            || (state_ok_s2 && (op_s2_q.from_replay || !evict_live_s2));
      end
      OPK_WALK: use_hit_way_s2 = !op_s2_q.walk_range && hit_s2;
      OPK_SNOOP: use_hit_way_s2 = 1'b1;
      default: use_hit_way_s2 = 1'b0;
    endcase
    use_victim_way_s2 = !use_fill_way_s2 && !use_walk_way_s2 && !use_hit_way_s2;
    late_way_s2 = ({WayIdxWidth{use_fill_way_s2}} & op_s2_q.fill_way)
        | ({WayIdxWidth{use_walk_way_s2}} & walk_way_s2)
        | ({WayIdxWidth{use_hit_way_s2}} & hit_way_s2)
        | ({WayIdxWidth{use_victim_way_s2}} & victim_way_s2);
  end

  // work for s3 and beyond
  always_comb begin
    late_s2 = '0;
    late_s2.set = set_s2_q;
    late_s2.way = late_way_s2;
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
    end
    if (walk_evict_s2 || walk_flush_s2) begin
      late_s2.valid = 1'b1;
      late_s2.read  = 1'b1;
      late_s2.evict = 1'b1;
    end
    if (do_fill_s2 && !op_s2_q.fill_has_data
        && (chain_mshr_mapped[op_s2_q.mshr] || (op_s2_q.ports != '0))) begin
      late_s2.valid = 1'b1;
      late_s2.read = 1'b1;
    end
    if (do_fill_s2 && op_s2_q.fill_has_data) begin
      late_s2.valid = 1'b1;
      late_s2.fill = 1'b1;
      late_s2.data = fill_data_s2_q;
      late_s2.poison = fill_poison_s2_q;
      late_s2.poison_in = fill_poison_in_s2_q;
    end
    if (do_fill_s2 && (op_s2_q.ports != '0)) begin
      late_s2.reply = 1'b1;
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
      end else if (snoop_line_held_s2) begin
        late_s2.snoop_rsp.op = ((op_s2_q.snoop.op == SNP_SHARED) && !snoop_line_device_s2) ? SRSP_S
                                                                                           : SRSP_I;
        late_s2.snoop_rsp.has_data = snoop_line_dirty_s2;
        late_s2.read = snoop_line_dirty_s2;
      end
    end
  end

  // reservations handed back at s2; a replay's ports without a lane slot reserved none
  always_comb begin
    reply_release_s2 = '0;
    if (op_s2_q.valid && (op_s2_q.kind == OPK_REQ) && !do_hit_s2) begin
      reply_release_s2 = op_s2_q.ports & ~op_s2_q.late_ports;
    end
  end

  assign snoop_release_s2 = op_s2_q.valid && (op_s2_q.kind == OPK_SNOOP)
      && (do_snoop_park_s2 || do_snoop_defer_s2);

endmodule
