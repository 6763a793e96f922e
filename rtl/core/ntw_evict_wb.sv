module ntw_evict_wb
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned CountWidth = $clog2(Cfg.evict_entries + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [BankIdWidth-1:0] top_bank_id,

    // victim allocation and range flush at S2, sharing the line fields
    input logic bank_evict_alloc_valid_s2,
    input logic bank_evict_flush_valid_s2,
    input logic [LineAddrWidth-1:0] bank_evict_line_s2,
    // the state follows from the class and is checked against it only in the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input line_state_e bank_evict_state_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input line_class_e bank_evict_class_s2,
    output logic [EvictIdWidth-1:0] evict_bank_entry_s2,
    output logic [CountWidth-1:0] evict_bank_free_count,

    // victim data, later in the same pass
    input logic bank_evict_data_valid_s6,
    input logic [EvictIdWidth-1:0] bank_evict_data_entry_s6,
    input logic [DataWidth-1:0] bank_evict_data_s6,
    input logic bank_evict_data_poison_s6,

    // address match, with the allocation at S2 bypassed in
    input logic [LineAddrWidth-1:0] bank_evict_match_line_s1,
    output logic evict_bank_match_hit_s1,
    output logic [EvictIdWidth-1:0] evict_bank_match_entry_s1,
    output line_class_e evict_bank_match_class_s1,
    output logic evict_bank_match_data_valid_s1,
    output logic [DataWidth-1:0] evict_bank_match_data_s1,
    output logic evict_bank_match_poison_s1,
    output logic evict_bank_match_write_s1,
    output logic evict_bank_match_taken_s1,

    // a snoop took the data of a dirty host line in the buffer
    input logic bank_evict_snoop_taken_valid,
    input logic [EvictIdWidth-1:0] bank_evict_snoop_taken_entry,

    // device memory writes
    output logic evict_mem_wr_valid,
    input logic mem_evict_wr_ready,
    output mem_wr_req_t evict_mem_wr,
    input logic mem_evict_wr_rsp_valid,
    // write errors are logged by the device memory port
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_wr_rsp_t mem_evict_wr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // host writebacks
    output logic evict_host_wb_valid,
    input logic host_evict_wb_ready,
    output host_wb_t evict_host_wb,
    input logic host_evict_ack_valid,
    input logic [EvictIdWidth-1:0] host_evict_ack_entry,

    // entry freed, wakes misses held on the line
    output logic evict_bank_release_valid,
    output logic [EvictIdWidth-1:0] evict_bank_release_entry,
    output logic [Cfg.evict_entries-1:0] evict_bank_release_mask,
    output logic [LineAddrWidth-1:0] evict_bank_release_line
);

  localparam int unsigned Entries = Cfg.evict_entries;
  localparam int unsigned SlotWidth = (Entries > 1) ? $clog2(Entries) : 1;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [EvictIdWidth-1:0] entry_id_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line_addr;
    line_class_e line_class;
    logic keep;
  } entry_info_t;

  // entry arrays hold only the configured entries, so the upper index bits are
  // zero in builds with fewer than sixteen
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotWidth-1:0] slot(input logic [EvictIdWidth-1:0] index);
    return SlotWidth'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_mask_t mask_of(input logic [EvictIdWidth-1:0] index);
    entry_mask_t onehot;
    onehot = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      onehot[entry] = (index == EvictIdWidth'(entry));
    end
    return onehot;
  endfunction

  // entry state
  entry_mask_t valid_q;
  entry_mask_t newest_q;
  entry_mask_t has_data_q;
  entry_mask_t poison_q;
  entry_mask_t write_todo_q;
  entry_mask_t write_wait_q;
  entry_mask_t wb_todo_q;
  entry_mask_t wb_wait_q;
  entry_mask_t taken_q;
  entry_mask_t order_q[Entries];
  entry_info_t [Entries-1:0] info_q;
  logic [Entries-1:0][DataWidth-1:0] data_q;

  // allocation
  logic new_valid_s2;
  entry_mask_t free_mask;
  entry_mask_t first_free;
  entry_mask_t new_mask_s2;
  entry_mask_t same_line_s2;

  assign new_valid_s2 = bank_evict_alloc_valid_s2 || bank_evict_flush_valid_s2;
  assign free_mask = ~valid_q;
  assign first_free = free_mask & (~free_mask + 1'b1);
  assign evict_bank_entry_s2 = EvictIdWidth'(onehot_index(OnehotWidth'(first_free)));
  assign new_mask_s2 = new_valid_s2 ? first_free : '0;
  assign evict_bank_free_count = CountWidth'($countones(free_mask));

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      same_line_s2[entry] = valid_q[entry] && (info_q[entry].line_addr == bank_evict_line_s2);
    end
  end

  // a snoop that takes an entry also stops it from being picked in the same cycle
  entry_mask_t taken_mask;

  assign taken_mask = bank_evict_snoop_taken_valid ? mask_of(bank_evict_snoop_taken_entry) : '0;

  // address match
  entry_mask_t match_mask_s1;
  logic [EvictIdWidth-1:0] stored_entry_s1;
  logic bypass_hit_s1;
  logic data_bypass_s1;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      match_mask_s1[entry] = valid_q[entry] && newest_q[entry]
          && (info_q[entry].line_addr == bank_evict_match_line_s1);
    end
  end

  assign stored_entry_s1 = EvictIdWidth'(onehot_index(OnehotWidth'(match_mask_s1)));
  assign bypass_hit_s1 = new_valid_s2 && (bank_evict_line_s2 == bank_evict_match_line_s1);
  assign data_bypass_s1 = bank_evict_data_valid_s6 && (bank_evict_data_entry_s6 == stored_entry_s1);

  always_comb begin
    evict_bank_match_hit_s1 = bypass_hit_s1 || (match_mask_s1 != '0);
    evict_bank_match_entry_s1 = stored_entry_s1;
    evict_bank_match_class_s1 = info_q[slot(stored_entry_s1)].line_class;
    evict_bank_match_data_valid_s1 = has_data_q[slot(stored_entry_s1)] || data_bypass_s1;
    evict_bank_match_data_s1 = data_q[slot(stored_entry_s1)];
    evict_bank_match_poison_s1 = poison_q[slot(stored_entry_s1)];
    evict_bank_match_write_s1 = write_todo_q[slot(stored_entry_s1)] ||
        write_wait_q[slot(stored_entry_s1)];
    // a take in this cycle counts, so that the snoop behind it finds the line gone
    evict_bank_match_taken_s1 = taken_q[slot(stored_entry_s1)] ||
        ((taken_mask & match_mask_s1) != '0);
    if (data_bypass_s1) begin
      evict_bank_match_data_s1   = bank_evict_data_s6;
      evict_bank_match_poison_s1 = bank_evict_data_poison_s6;
    end
    if (bypass_hit_s1) begin
      evict_bank_match_entry_s1 = evict_bank_entry_s2;
      evict_bank_match_class_s1 = bank_evict_class_s2;
      evict_bank_match_data_valid_s1 = 1'b0;
      evict_bank_match_write_s1 = (bank_evict_class_s2 != LC_HOST_MEM);
      evict_bank_match_taken_s1 = 1'b0;
    end
  end

  // ordering: an entry starts only after every older entry of its line has been released
  entry_mask_t order_clear;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      order_clear[entry] = (order_q[entry] == '0);
    end
  end

  // victim data arriving this cycle may start its write or writeback at once
  entry_mask_t data_mask;
  entry_mask_t data_ready;

  assign data_mask  = bank_evict_data_valid_s6 ? mask_of(bank_evict_data_entry_s6) : '0;
  assign data_ready = has_data_q | data_mask;

  // each entry offers its own number to the issue registers
  entry_id_t [Entries-1:0] entry_number;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      entry_number[entry] = EvictIdWidth'(entry);
    end
  end

  // device memory write issue
  logic write_busy_q;
  entry_id_t write_entry_q;
  logic write_fire;
  logic unused_write_load;
  entry_mask_t write_candidate;
  entry_mask_t unused_write_ready;
  entry_id_t unused_write_next;

  assign write_fire = write_busy_q && mem_evict_wr_ready;
  assign write_candidate = valid_q & write_todo_q & data_ready & order_clear & ~taken_mask
      & ~(write_busy_q ? mask_of(
      write_entry_q
  ) : '0);

  ntw_rr_arb_reg #(
      .T(entry_id_t),
      .Width(Entries),
      .ResetData(1'b1)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .in_valid(write_candidate),
      .in_ready(unused_write_ready),
      .in_data(entry_number),
      .load(unused_write_load),
      .load_data(unused_write_next),
      .out_valid(write_busy_q),
      .out_ready(mem_evict_wr_ready),
      .out_data(write_entry_q)
  );

  always_comb begin
    evict_mem_wr_valid = write_busy_q;
    evict_mem_wr.index = MshrIdWidth'(write_entry_q);
    evict_mem_wr.line_addr = info_q[slot(write_entry_q)].line_addr;
    evict_mem_wr.data = data_q[slot(write_entry_q)];
    evict_mem_wr.poison = poison_q[slot(write_entry_q)];
  end

  // host writeback issue, after any device memory write of the entry
  logic wb_busy_q;
  entry_id_t wb_entry_q;
  logic wb_live_q;
  logic wb_withdraw;
  logic wb_fire;
  logic wb_load;
  entry_mask_t wb_candidate;
  entry_mask_t wb_data_ready;
  entry_mask_t unused_wb_ready;
  entry_id_t unused_wb_next;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      wb_data_ready[entry] = data_ready[entry] || (info_q[entry].line_class != LC_HOST_MEM);
    end
  end

  // A writeback in the output register has not reached the host link yet. A snoop that takes
  // its entry withdraws it, and the stale register is then emptied as if it had been taken.
  assign wb_withdraw = wb_busy_q && !wb_live_q;
  assign wb_fire = wb_live_q && host_evict_wb_ready;
  assign wb_candidate = valid_q & wb_todo_q & ~write_todo_q & ~write_wait_q & wb_data_ready
      & order_clear & ~taken_mask & ~(wb_busy_q ? mask_of(
      wb_entry_q
  ) : '0);

  ntw_rr_arb_reg #(
      .T(entry_id_t),
      .Width(Entries),
      .ResetData(1'b1)
  ) u_wb_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .in_valid(wb_candidate),
      .in_ready(unused_wb_ready),
      .in_data(entry_number),
      .load(wb_load),
      .load_data(unused_wb_next),
      .out_valid(wb_busy_q),
      .out_ready(host_evict_wb_ready || wb_withdraw),
      .out_data(wb_entry_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_live_q <= 1'b0;
    end else if (wb_load) begin
      wb_live_q <= 1'b1;
    end else if (wb_fire || taken_mask[slot(wb_entry_q)]) begin
      wb_live_q <= 1'b0;
    end
  end

  always_comb begin
    evict_host_wb_valid = wb_live_q;
    evict_host_wb.id.kind = HID_EVICT;
    evict_host_wb.id.bank = top_bank_id;
    evict_host_wb.id.index = MshrIdWidth'(wb_entry_q);
    evict_host_wb.line_addr = info_q[slot(wb_entry_q)].line_addr;
    evict_host_wb.has_data = (info_q[slot(wb_entry_q)].line_class == LC_HOST_MEM);
    evict_host_wb.keep = info_q[slot(wb_entry_q)].keep;
    evict_host_wb.poison = poison_q[slot(wb_entry_q)] && evict_host_wb.has_data;
    evict_host_wb.data = data_q[slot(wb_entry_q)];
  end

  // release, one entry per cycle, in the cycle its last response arrives
  entry_mask_t write_done_mask;
  entry_mask_t wb_done_mask;
  entry_mask_t finished;
  entry_mask_t release_grant;
  logic [EvictIdWidth-1:0] release_entry;

  assign write_done_mask = mem_evict_wr_rsp_valid ? mask_of(
      EvictIdWidth'(mem_evict_wr_rsp.index)
  ) : '0;
  assign wb_done_mask = host_evict_ack_valid ? mask_of(host_evict_ack_entry) : '0;
  assign finished = valid_q & ~write_todo_q & (~write_wait_q | write_done_mask) & ~wb_todo_q
      & (~wb_wait_q | wb_done_mask) & order_clear;

  ntw_rr_arb #(
      .Width(Entries)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(finished),
      .advance(1'b1),
      .grant(release_grant)
  );

  assign release_entry = EvictIdWidth'(onehot_index(OnehotWidth'(release_grant)));
  assign evict_bank_release_valid = (finished != '0);
  assign evict_bank_release_entry = release_entry;
  // The grant is also given as a mask, so that a unit holding an entry number tests it with an
  // and-or select instead of a compare behind the encoder. A write response reaches the lookup's
  // s2 decision this way.
  assign evict_bank_release_mask = release_grant;
  assign evict_bank_release_line = info_q[slot(release_entry)].line_addr;

  // events into the entries
  entry_mask_t write_sent_mask;
  entry_mask_t wb_sent_mask;
  entry_mask_t write_held_mask;

  assign write_sent_mask = write_fire ? mask_of(write_entry_q) : '0;
  assign wb_sent_mask = wb_fire ? mask_of(wb_entry_q) : '0;

  // a device memory write already presented is not withdrawn when a snoop takes the line
  assign write_held_mask = write_busy_q ? mask_of(write_entry_q) : '0;

  // control flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      newest_q <= '0;
      has_data_q <= '0;
      poison_q <= '0;
      write_todo_q <= '0;
      write_wait_q <= '0;
      wb_todo_q <= '0;
      wb_wait_q <= '0;
      taken_q <= '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        order_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (evict_bank_release_valid && release_grant[entry]) begin
          valid_q[entry] <= 1'b0;
          newest_q[entry] <= 1'b0;
          has_data_q[entry] <= 1'b0;
        end

        // older entries of the line leave the order mask as they go
        if (evict_bank_release_valid) begin
          order_q[entry][slot(release_entry)] <= 1'b0;
        end

        if (new_mask_s2[entry]) begin
          valid_q[entry] <= 1'b1;
          newest_q[entry] <= 1'b1;
          has_data_q[entry] <= 1'b0;
          order_q[entry] <= same_line_s2 & ~(evict_bank_release_valid ? release_grant : '0);
          write_todo_q[entry] <= (bank_evict_class_s2 != LC_HOST_MEM);
          write_wait_q[entry] <= 1'b0;
          // a flushed host-bias line stays in E with no host message
          wb_todo_q[entry] <= (bank_evict_class_s2 == LC_HOST_MEM)
              || ((bank_evict_class_s2 == LC_HOST_BIAS) && !bank_evict_flush_valid_s2);
          wb_wait_q[entry] <= 1'b0;
          taken_q[entry] <= 1'b0;
        end else begin
          if (new_valid_s2 && same_line_s2[entry]) begin
            newest_q[entry] <= 1'b0;
          end

          if (data_mask[entry]) begin
            has_data_q[entry] <= 1'b1;
            poison_q[entry]   <= bank_evict_data_poison_s6;
          end

          // device writes free the data slot at the handshake
          if (write_sent_mask[entry]) begin
            write_todo_q[entry] <= 1'b0;
            write_wait_q[entry] <= 1'b1;
            if (info_q[entry].line_class == LC_DEV_BIAS) begin
              has_data_q[entry] <= 1'b0;
            end
          end
          if (write_done_mask[entry]) begin
            write_wait_q[entry] <= 1'b0;
          end

          if (wb_sent_mask[entry]) begin
            wb_todo_q[entry] <= 1'b0;
            wb_wait_q[entry] <= 1'b1;
          end
          if (wb_done_mask[entry]) begin
            wb_wait_q[entry] <= 1'b0;
          end

          // The host holds the line now, so steps not yet on the host link are dropped. A
          // writeback handed on in this same cycle is already waiting for its WB_ACK.
          if (taken_mask[entry]) begin
            taken_q[entry]   <= 1'b1;
            wb_todo_q[entry] <= 1'b0;
            if (!write_held_mask[entry]) begin
              write_todo_q[entry] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // line and data storage
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (new_mask_s2[entry]) begin
        info_q[entry].line_addr <= bank_evict_line_s2;
        info_q[entry].line_class <= bank_evict_class_s2;
        info_q[entry].keep <= bank_evict_flush_valid_s2;
      end
      if (data_mask[entry]) begin
        data_q[entry] <= bank_evict_data_s6;
      end
    end
  end

endmodule
