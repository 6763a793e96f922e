module ntw_bank_walker
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Ways = Cfg.num_ways,
    localparam int unsigned BankBits = $clog2(Cfg.num_banks),
    localparam int unsigned Slots = acquire_slots(Cfg.num_banks, Cfg.num_mshrs),
    localparam int unsigned SetBits = line_set_bits(Cfg),
    localparam int unsigned TagWidth = line_tag_width(Cfg)
) (
    input logic clk,
    input logic rst_n,
    input logic [BankIdWidth-1:0] top_bank_id,
    input logic [LineAddrWidth-1:0] ctrl_bank_devmem_base,
    input logic [LineAddrWidth-1:0] ctrl_bank_devmem_limit,

    // bias line operations
    input logic bias_bank_op_valid,
    output logic bank_bias_op_ready,
    input line_op_t bias_bank_op,
    output logic bank_bias_op_done_valid,
    output logic bank_bias_op_done_owned,
    output logic bank_bias_op_done_acquire,

    // page of a flip to device bias: out of victim choice, out of range walks once frozen, and
    // a line of it that leaves the device is reported
    input logic bias_bank_flip_protect,
    input logic bias_bank_flip_frozen,
    input logic bias_bank_flip_abort,
    output logic bank_bias_flip_lost,
    input logic [Ways-1:0] tag_walk_protect_ways_s2,

    // range flush and invalidate
    input logic ctrl_bank_range_valid,
    output logic bank_ctrl_range_ready,
    input range_op_t ctrl_bank_range,
    output logic bank_ctrl_range_done,

    // s0 pass
    output logic walk_issue_valid,
    output logic walk_issue_range,
    output line_op_e walk_issue_op,
    output logic [LineAddrWidth-1:0] walk_issue_line,
    output logic [SetIdxWidth-1:0] walk_issue_set,
    input logic issue_walk_take_s0,
    input logic issue_walk_room,
    input logic walk_wake,

    // s2 view of the pass
    input logic walk_valid_s2,
    input logic walk_range_s2,
    input line_op_e walk_op_s2,
    input logic [SetIdxWidth-1:0] set_s2,
    input logic [TagWidth-1:0] tag_s2,
    input line_state_e [Ways-1:0] way_state_s2,
    input logic [Ways-1:0][TagWidth-1:0] way_tag_s2,
    input logic [Ways-1:0] pending_ways_s2,
    input logic hit_s2,
    input logic [WayIdxWidth-1:0] hit_way_s2,
    input line_state_e hit_state_s2,
    input logic snoop_taken_s2,
    input logic tag_lost_s2,
    input logic mshr_live_s2,
    input logic mshr_bias_wait_s2,
    input logic mshr_device_bias_s2,
    input logic mshr_acquire_open_s2,
    input logic walk_room_s2,
    input logic evict_live_s2,
    input logic evict_host_s2,
    input logic evict_free_s2,
    input logic victim_valid_s2,
    input logic victim_dirty_s2,
    input logic [EvictIdWidth-1:0] evict_alloc_entry_s2,
    input logic evict_release_valid,
    input logic [EvictIdWidth-1:0] evict_release_entry,

    // s2 actions
    output logic walk_evict_s2,
    output logic walk_flush_s2,
    output logic walk_tag_write_s2,
    output line_state_e walk_tag_state_s2,
    output logic [WayIdxWidth-1:0] walk_way_s2,
    output logic [TagWidth-1:0] walk_tag_s2,
    output line_state_e walk_state_s2,
    output logic [LineAddrWidth-1:0] walk_line_s2,
    output line_class_e walk_class_s2,
    output logic walk_alloc_s2,
    output logic walk_alloc_upgrade_s2,
    output logic walk_mark_s2,
    output logic walk_mshr_unmark,

    // lines of acquisitions that have not yet taken their mshrs
    output logic [Slots-1:0] walk_acquire_block,
    output logic [Slots-1:0][LineAddrWidth-1:0] walk_acquire_line
);

  localparam int unsigned WayBits = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned SlotBits = (Slots > 1) ? $clog2(Slots) : 1;

  function automatic logic in_devmem(input logic [LineAddrWidth-1:0] line_addr,
                                     input logic [LineAddrWidth-1:0] base,
                                     input logic [LineAddrWidth-1:0] limit);
    return (line_addr >= base) && (line_addr < limit);
  endfunction

  // walkers: one bias line operation, one range walk and one acquisition per line of a page that
  // the bank holds, each with its own pass. An acquisition can wait for a host grant, so it has
  // its own slots to keep the line operations of snoop-started flips from waiting behind it, and
  // a page's acquisitions wait for their grants together.
  logic line_op_valid_q;
  line_op_t line_op_q;
  logic line_op_busy_q;
  logic line_op_hold_q;
  logic line_op_wait_q;
  logic [EvictIdWidth-1:0] line_op_entry_q;
  logic [Slots-1:0] acquire_valid_q;
  logic [Slots-1:0][LineAddrWidth-1:0] acquire_line_q;
  logic [Slots-1:0] acquire_busy_q;
  logic [Slots-1:0] acquire_hold_q;
  logic [Slots-1:0] acquire_allocated_q;
  logic [Slots-1:0] acquire_report_q;
  logic [Slots-1:0] acquire_owned_q;
  logic [Slots-1:0] acquire_room_wait_q;
  logic [Slots-1:0] acquire_ready;
  logic [Slots-1:0] acquire_grant;
  logic [Slots-1:0] acquire_free;
  logic [Slots-1:0] acquire_report_pick;
  logic [SlotBits-1:0] acquire_issue_slot;
  logic [SlotBits-1:0] acquire_load_slot;
  logic [SlotBits-1:0] acquire_report_slot;
  logic [SlotBits-1:0] acquire_slot_s1_q;
  logic [SlotBits-1:0] acquire_slot_s2_q;
  logic acquire_take;
  logic acquire_reported;
  logic range_valid_q;
  range_op_t range_q;
  logic [SetIdxWidth:0] range_set_q;
  logic range_busy_q;
  logic range_hold_q;
  logic [Cfg.evict_entries-1:0] range_entries_q;
  logic walk_line_ready;
  logic walk_acquire_ready;
  logic walk_range_ready;
  logic bias_op_acquire;
  logic line_op_load;
  logic acquire_load;

  assign walk_line_ready = line_op_valid_q && !line_op_busy_q && !line_op_hold_q && !line_op_wait_q;
  // An abort gates only the choice of an acquisition pass, after the slot arbitration, so
  // that the abort input reaches the issue stage through two gates.
  assign acquire_ready = acquire_valid_q & ~acquire_busy_q & ~acquire_hold_q & ~acquire_report_q
      & ~(issue_walk_room ? '0 : acquire_room_wait_q);
  assign walk_acquire_ready = (acquire_ready != '0) && !bias_bank_flip_abort;
  assign walk_range_ready = range_valid_q && !range_busy_q && !range_hold_q
      && (32'(range_set_q) < Cfg.num_sets);

  // operation slots
  assign bias_op_acquire = (bias_bank_op.op == LOP_ACQUIRE);
  assign acquire_free = ~acquire_valid_q & (acquire_valid_q + 1'b1);
  assign acquire_load_slot = SlotBits'(onehot_index(OnehotWidth'(acquire_free)));
  assign bank_bias_op_ready = bias_op_acquire ? (acquire_free != '0) : !line_op_valid_q;
  assign line_op_load = bias_bank_op_valid && !bias_op_acquire && !line_op_valid_q;
  assign acquire_load = bias_bank_op_valid && bias_op_acquire && (acquire_free != '0);

  // acquisition passes in rotation
  assign acquire_take = issue_walk_take_s0 && !walk_line_ready && walk_acquire_ready;

  ntw_rr_arb #(
      .Width(Slots)
  ) u_acquire_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(acquire_ready),
      .advance(acquire_take),
      .grant(acquire_grant)
  );

  assign acquire_issue_slot = SlotBits'(onehot_index(OnehotWidth'(acquire_grant)));
  assign bank_ctrl_range_ready = !range_valid_q;

  // pass choice: line operation, then acquisition, then range walk
  assign walk_issue_valid = walk_line_ready || walk_acquire_ready || walk_range_ready;
  assign walk_issue_range = !walk_line_ready && !walk_acquire_ready;
  assign walk_issue_op = walk_line_ready ? line_op_q.op : LOP_ACQUIRE;
  assign walk_issue_line = walk_line_ready ? line_op_q.line_addr
      : acquire_line_q[acquire_issue_slot];
  assign walk_issue_set = SetIdxWidth'(range_set_q);

  // walker passes: a line operation acts on its line, a range pass on the first line of its set
  // in the range that needs work
  logic walk_s2;
  logic walk_done_s2;
  logic walk_owned_s2;
  logic walk_retry_s2;
  logic walk_room_retry_s2;
  logic walk_wait_s2;
  logic walk_next_set_s2;
  logic walk_mark_case_s2;
  logic walk_evict_hold_s2;
  logic [Ways-1:0] range_match_s2;
  logic [Ways-1:0] range_ready_s2;
  logic [Ways-1:0] way_devmem_s2;
  logic [Ways-1:0][LineAddrWidth-1:0] way_line_s2;

  assign walk_s2 = walk_valid_s2;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      way_line_s2[way] = line_of(top_bank_id, set_s2, MaxLineTagWidth'(way_tag_s2[way]), BankBits,
                                 SetBits);
      range_match_s2[way] = (way_state_s2[way] != LS_I)
          && (way_line_s2[way] >= range_q.start_line) && (way_line_s2[way] < range_q.end_line)
          && (range_q.invalidate || (way_state_s2[way] inside {LS_M, LS_DD}));
      way_devmem_s2[way] = in_devmem(way_line_s2[way], ctrl_bank_devmem_base,
                                     ctrl_bank_devmem_limit);
    end
    range_ready_s2 = range_match_s2 & ~pending_ways_s2
        & ~(bias_bank_flip_frozen ? tag_walk_protect_ways_s2 : '0);
  end

  always_comb begin
    walk_way_s2 = hit_way_s2;
    for (int way = int'(Ways) - 1; way >= 0; way--) begin
      if (walk_range_s2 && range_ready_s2[way]) begin
        walk_way_s2 = WayIdxWidth'(way);
      end
    end
  end

  assign walk_tag_s2 = walk_range_s2 ? way_tag_s2[walk_way_s2] : tag_s2;
  assign walk_state_s2 = walk_range_s2 ? way_state_s2[walk_way_s2] : hit_state_s2;
  // a range pass takes its way's line as the range compare found it, so the line's hash is not
  // made again after the way select
  assign walk_line_s2 = walk_range_s2 ? way_line_s2[WayBits'(walk_way_s2)]
      : line_of(top_bank_id, set_s2, MaxLineTagWidth'(tag_s2), BankBits, SetBits);
  // A line operation flushes only device-bias lines, so its dirty lines go to device memory
  // without a writeback. The window compare is made per way ahead of the range walk's way select
  // to keep it off the select path.
  assign walk_class_s2 = (!walk_range_s2 || (walk_state_s2 == LS_DD)) ? LC_DEV_BIAS
      : (way_devmem_s2[WayBits'(walk_way_s2)] ? LC_HOST_BIAS : LC_HOST_MEM);

  // A live eviction entry of the line holds every line pass that is neither aborted nor marks an
  // mshr, and an invalidate only for a device-bias entry. The hold is applied after the decision, because evict_live_s2 follows a device memory
  // write response in the same cycle and goes on to the mshr allocation.
  assign walk_mark_case_s2 = (walk_op_s2 == LOP_ACQUIRE) && mshr_live_s2 && mshr_acquire_open_s2
      && !acquire_allocated_q[acquire_slot_s2_q];
  assign walk_evict_hold_s2 = walk_s2 && !walk_range_s2 && evict_live_s2
      && ((walk_op_s2 != LOP_INVALIDATE) || !evict_host_s2)
      && !((walk_op_s2 == LOP_ACQUIRE) && bias_bank_flip_abort) && !walk_mark_case_s2;

  always_comb begin
    logic dirty;
    logic present;
    logic held_device;
    walk_done_s2 = 1'b0;
    walk_owned_s2 = 1'b0;
    walk_retry_s2 = 1'b0;
    walk_room_retry_s2 = 1'b0;
    walk_mark_s2 = 1'b0;
    walk_wait_s2 = 1'b0;
    walk_next_set_s2 = 1'b0;
    walk_evict_s2 = 1'b0;
    walk_flush_s2 = 1'b0;
    walk_tag_write_s2 = 1'b0;
    walk_tag_state_s2 = LS_I;
    walk_alloc_s2 = 1'b0;
    walk_alloc_upgrade_s2 = 1'b0;
    dirty = walk_state_s2 inside {LS_M, LS_DD};
    present = walk_range_s2 ? (range_ready_s2 != '0) : hit_s2;
    held_device = hit_s2 && (hit_state_s2 inside {LS_DC, LS_DD});

    if (walk_s2 && walk_range_s2) begin
      if (range_ready_s2 == '0) begin
        walk_retry_s2 = (range_match_s2 != '0);
        walk_next_set_s2 = (range_match_s2 == '0);
      end else if (dirty && !evict_free_s2) begin
        walk_retry_s2 = 1'b1;
      end else begin
        walk_tag_write_s2 = 1'b1;
        walk_evict_s2 = dirty && range_q.invalidate;
        walk_flush_s2 = dirty && !range_q.invalidate;
        walk_tag_state_s2 = range_q.invalidate ? LS_I : ((walk_state_s2 == LS_DD) ? LS_DC : LS_E);
      end
    end else if (walk_s2) begin
      // A line whose mshr has a fill pass ahead is acquired through that mshr, which the mark
      // makes bring ownership, and the acquisition then waits for it to free. An mshr in its
      // bias lookup has sent nothing and its line is not cached, and its lookup can wait for a
      // flip walked after this operation, so every operation but an acquisition passes over it.
      // A conversion also passes over an mshr whose lookup answered device bias, because its
      // fill brings the line in DC or DD, and waiting for that fill is not in the flip time.
      // An invalidate gives up only DC and DD lines, since the page's bias may not be known: it
      // waits for device-bias mshrs and device memory writes, and leaves lines under a host grant,
      // their mshrs and their writebacks to the host.
      if ((walk_op_s2 == LOP_ACQUIRE) && bias_bank_flip_abort) begin
        walk_done_s2 = 1'b1;
      end else if (walk_mark_case_s2) begin
        walk_mark_s2  = 1'b1;
        walk_retry_s2 = 1'b1;
      end else if ((walk_op_s2 == LOP_INVALIDATE) ? (mshr_live_s2 && mshr_device_bias_s2)
                   : (mshr_live_s2 && !((walk_op_s2 != LOP_ACQUIRE) && mshr_bias_wait_s2)
                      && !((walk_op_s2 == LOP_TO_DEVICE) && mshr_device_bias_s2))) begin
        walk_retry_s2 = 1'b1;
      end else begin
        unique case (walk_op_s2)
          LOP_INVALIDATE, LOP_FLUSH: begin
            if ((walk_op_s2 == LOP_INVALIDATE) && !held_device) begin
              walk_done_s2 = 1'b1;
            end else if (present && dirty && !evict_free_s2) begin
              walk_retry_s2 = 1'b1;
            end else if (present) begin
              walk_tag_write_s2 = 1'b1;
              walk_evict_s2 = dirty && (walk_op_s2 == LOP_INVALIDATE);
              walk_flush_s2 = dirty && (walk_op_s2 == LOP_FLUSH);
              walk_tag_state_s2 = (walk_op_s2 == LOP_INVALIDATE) ? LS_I
                  : ((walk_state_s2 == LS_DD) ? LS_DC : ((walk_state_s2 == LS_M) ? LS_E
                                                         : walk_state_s2));
              walk_wait_s2 = dirty;
              walk_done_s2 = !dirty;
            end else begin
              walk_done_s2 = 1'b1;
            end
          end
          LOP_ACQUIRE: begin
            // a line is acquired once: found without ownership after its own request, it was lost
            if (present && (hit_state_s2 != LS_S)) begin
              walk_done_s2  = 1'b1;
              walk_owned_s2 = 1'b1;
            end else if (acquire_allocated_q[acquire_slot_s2_q]) begin
              walk_done_s2 = 1'b1;
            end else if (!walk_room_s2) begin
              walk_retry_s2 = 1'b1;
              walk_room_retry_s2 = 1'b1;
            end else if (present) begin
              walk_alloc_s2 = 1'b1;
              walk_alloc_upgrade_s2 = 1'b1;
              walk_retry_s2 = 1'b1;
            end else if (!victim_valid_s2 || (victim_dirty_s2 && !evict_free_s2)) begin
              walk_retry_s2 = 1'b1;
            end else begin
              walk_alloc_s2 = 1'b1;
              walk_retry_s2 = 1'b1;
            end
          end
          LOP_TO_DEVICE: begin
            walk_done_s2 = 1'b1;
            walk_owned_s2 = 1'b1;
            walk_tag_write_s2 = present && (hit_state_s2 inside {LS_E, LS_M});
            walk_tag_state_s2 = (hit_state_s2 == LS_M) ? LS_DD : LS_DC;
          end
          default: begin
            walk_done_s2 = 1'b1;
          end
        endcase
      end
    end

    if (walk_evict_hold_s2) begin
      walk_done_s2 = 1'b0;
      walk_owned_s2 = 1'b0;
      walk_retry_s2 = 1'b1;
      walk_room_retry_s2 = 1'b0;
      walk_wait_s2 = 1'b0;
      walk_evict_s2 = 1'b0;
      walk_flush_s2 = 1'b0;
      walk_tag_write_s2 = 1'b0;
      walk_tag_state_s2 = LS_I;
      walk_alloc_s2 = 1'b0;
      walk_alloc_upgrade_s2 = 1'b0;
    end
  end

  // walker state
  logic line_op_done_q;
  logic line_op_owned_q;
  logic walk_acquire_s2;
  logic [Slots-1:0] acquire_drop;
  logic range_done_q;
  logic [Cfg.evict_entries-1:0] release_mask;

  logic frozen_q;
  logic lost_q;

  assign walk_acquire_s2 = walk_s2 && !walk_range_s2 && (walk_op_s2 == LOP_ACQUIRE);
  assign acquire_drop = acquire_valid_q & ~acquire_busy_q & ~acquire_report_q;
  assign walk_mshr_unmark = bias_bank_flip_abort;

  always_comb begin
    release_mask = '0;
    if (evict_release_valid) begin
      release_mask[evict_release_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_op_valid_q <= 1'b0;
      line_op_busy_q <= 1'b0;
      line_op_hold_q <= 1'b0;
      line_op_wait_q <= 1'b0;
      line_op_entry_q <= '0;
      acquire_valid_q <= '0;
      acquire_busy_q <= '0;
      acquire_hold_q <= '0;
      acquire_allocated_q <= '0;
      acquire_report_q <= '0;
      acquire_owned_q <= '0;
      acquire_room_wait_q <= '0;
      acquire_slot_s1_q <= '0;
      acquire_slot_s2_q <= '0;
      line_op_done_q <= 1'b0;
      line_op_owned_q <= 1'b0;
      range_valid_q <= 1'b0;
      range_set_q <= '0;
      range_busy_q <= 1'b0;
      range_hold_q <= 1'b0;
      range_entries_q <= '0;
      range_done_q <= 1'b0;
      frozen_q <= 1'b0;
    end else begin
      line_op_done_q <= 1'b0;
      line_op_owned_q <= 1'b0;
      range_done_q <= 1'b0;
      frozen_q <= bias_bank_flip_frozen;

      // bias line operation
      if (line_op_load) begin
        line_op_valid_q <= 1'b1;
      end
      if (issue_walk_take_s0 && walk_line_ready) begin
        line_op_busy_q <= 1'b1;
      end
      if (walk_wake) begin
        line_op_hold_q <= 1'b0;
      end
      if (walk_s2 && !walk_range_s2 && !walk_acquire_s2) begin
        line_op_busy_q <= 1'b0;
        if (walk_retry_s2) begin
          line_op_hold_q <= 1'b1;
        end
        if (walk_wait_s2) begin
          line_op_wait_q  <= 1'b1;
          line_op_entry_q <= evict_alloc_entry_s2;
        end
        if (walk_done_s2) begin
          line_op_valid_q <= 1'b0;
          line_op_done_q  <= 1'b1;
          line_op_owned_q <= walk_owned_s2;
        end
      end
      if (line_op_wait_q && evict_release_valid && (evict_release_entry == line_op_entry_q)) begin
        line_op_wait_q  <= 1'b0;
        line_op_valid_q <= 1'b0;
        line_op_done_q  <= 1'b1;
      end

      // acquisitions; one completion is reported in each cycle free of line operation
      // completions
      if (acquire_load) begin
        acquire_valid_q[acquire_load_slot] <= 1'b1;
        acquire_allocated_q[acquire_load_slot] <= 1'b0;
      end
      if (acquire_take) begin
        acquire_busy_q[acquire_issue_slot] <= 1'b1;
        acquire_room_wait_q[acquire_issue_slot] <= 1'b0;
      end
      acquire_slot_s1_q <= acquire_issue_slot;
      acquire_slot_s2_q <= acquire_slot_s1_q;
      if (walk_wake) begin
        acquire_hold_q <= '0;
      end

      // An aborted flip's acquisitions report at once, unowned, whatever they wait for. An
      // mshr that one allocated goes on as any other, and the marks are taken back.
      if (bias_bank_flip_abort) begin
        acquire_report_q <= acquire_report_q | acquire_drop;
        acquire_owned_q <= acquire_owned_q & ~acquire_drop;
        acquire_hold_q <= '0;
        acquire_room_wait_q <= '0;
      end
      if (walk_acquire_s2) begin
        acquire_busy_q[acquire_slot_s2_q] <= 1'b0;
        // a pass without mshr room waits for room rather than for a wake, which it could miss
        if (walk_retry_s2 && !walk_room_retry_s2) begin
          acquire_hold_q[acquire_slot_s2_q] <= 1'b1;
        end
        if (walk_room_retry_s2) begin
          acquire_room_wait_q[acquire_slot_s2_q] <= 1'b1;
        end
        if (walk_alloc_s2 || walk_mark_s2) begin
          acquire_allocated_q[acquire_slot_s2_q] <= 1'b1;
        end
        if (walk_done_s2) begin
          acquire_report_q[acquire_slot_s2_q] <= 1'b1;
          acquire_owned_q[acquire_slot_s2_q]  <= walk_owned_s2;
        end
      end
      if (acquire_reported) begin
        acquire_report_q[acquire_report_slot] <= 1'b0;
        acquire_valid_q[acquire_report_slot]  <= 1'b0;
      end

      // range walk; one held on a frozen page's line is woken when the freeze ends
      if (ctrl_bank_range_valid && bank_ctrl_range_ready) begin
        range_valid_q <= 1'b1;
        range_set_q <= '0;
        range_entries_q <= '0;
      end
      if (issue_walk_take_s0 && walk_issue_range) begin
        range_busy_q <= 1'b1;
      end
      if (walk_wake || (frozen_q && !bias_bank_flip_frozen)) begin
        range_hold_q <= 1'b0;
      end
      range_entries_q <= (range_entries_q & ~release_mask)
          | ((walk_s2 && walk_range_s2 && (walk_evict_s2 || walk_flush_s2))
             ? (Cfg.evict_entries'(1) << evict_alloc_entry_s2) : '0);
      if (walk_s2 && walk_range_s2) begin
        range_busy_q <= 1'b0;
        if (walk_retry_s2) begin
          range_hold_q <= 1'b1;
        end
        if (walk_next_set_s2) begin
          range_set_q <= range_set_q + 1'b1;
        end
      end
      if (range_valid_q && !range_busy_q && (32'(range_set_q) >= Cfg.num_sets)
          && (range_entries_q == '0) && !(ctrl_bank_range_valid && bank_ctrl_range_ready)) begin
        range_valid_q <= 1'b0;
        range_done_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_op_load) begin
      line_op_q <= bias_bank_op;
    end
    if (acquire_load) begin
      acquire_line_q[acquire_load_slot] <= bias_bank_op.line_addr;
    end
    if (ctrl_bank_range_valid && bank_ctrl_range_ready) begin
      range_q <= ctrl_bank_range;
    end
  end

  // lines of the flip page that leave the device: a range pass that writes one, a snoop that
  // takes one, and any uncorrectable tag error, whose line is not known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= bias_bank_flip_protect
          && ((walk_s2 && walk_range_s2 && walk_tag_write_s2
              && tag_walk_protect_ways_s2[WayBits'(walk_way_s2)])
              || (snoop_taken_s2 && tag_walk_protect_ways_s2[WayBits'(hit_way_s2)]) || tag_lost_s2);
    end
  end

  assign bank_bias_flip_lost = lost_q;
  assign acquire_report_pick = acquire_report_q & (~acquire_report_q + 1'b1);
  assign acquire_report_slot = SlotBits'(onehot_index(OnehotWidth'(acquire_report_pick)));
  assign acquire_reported = (acquire_report_q != '0) && !line_op_done_q;
  assign bank_bias_op_done_valid = line_op_done_q || (acquire_report_q != '0);
  assign bank_bias_op_done_owned = line_op_done_q ? line_op_owned_q
      : acquire_owned_q[acquire_report_slot];
  assign bank_bias_op_done_acquire = !line_op_done_q;
  assign bank_ctrl_range_done = range_done_q;

  // Requests to the line take no mshr until the acquisition has its own, so it waits for at most
  // the mshr it found.
  assign walk_acquire_block = acquire_valid_q & ~acquire_allocated_q & ~acquire_report_q;
  assign walk_acquire_line = acquire_line_q;

endmodule
