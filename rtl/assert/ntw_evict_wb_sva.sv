module ntw_evict_wb_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Entries = Cfg.evict_entries,
    localparam int unsigned CountWidth = $clog2(Cfg.evict_entries + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic bank_evict_alloc_valid_s2,
    input logic bank_evict_flush_valid_s2,
    input logic [LineAddrWidth-1:0] bank_evict_line_s2,
    input line_state_e bank_evict_state_s2,
    input line_class_e bank_evict_class_s2,
    input logic [EvictIdWidth-1:0] evict_bank_entry_s2,
    input logic [CountWidth-1:0] evict_bank_free_count,
    input logic bank_evict_data_valid_s6,
    input logic [EvictIdWidth-1:0] bank_evict_data_entry_s6,
    input logic evict_bank_match_hit_s1,
    input logic bank_evict_snoop_taken_valid,
    input logic [EvictIdWidth-1:0] bank_evict_snoop_taken_entry,
    input logic evict_mem_wr_valid,
    input logic mem_evict_wr_ready,
    input mem_wr_req_t evict_mem_wr,
    input logic mem_evict_wr_rsp_valid,
    // the error bit is the device memory port's concern
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_wr_rsp_t mem_evict_wr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic evict_host_wb_valid,
    input logic host_evict_wb_ready,
    input host_wb_t evict_host_wb,
    input logic host_evict_ack_valid,
    input logic [EvictIdWidth-1:0] host_evict_ack_entry,
    input logic evict_bank_release_valid,
    input logic [EvictIdWidth-1:0] evict_bank_release_entry,
    input logic [Entries-1:0] evict_bank_release_mask,
    input logic [Entries-1:0] valid_q,
    input logic [Entries-1:0] write_todo_q,
    input logic [Entries-1:0] write_wait_q,
    input logic [Entries-1:0] wb_wait_q
);

  logic new_valid_s2;
  logic [LineAddrWidth-1:0] line_shadow_q[Entries];
  line_class_e class_shadow_q[Entries];
  logic [Entries-1:0] data_seen_q;
  logic [Entries-1:0] taken_seen_q;
  logic wb_withdrawn;
  logic [Entries-1:0] write_busy;
  logic same_line_writes;

  assign new_valid_s2 = bank_evict_alloc_valid_s2 || bank_evict_flush_valid_s2;

  // shadow of each entry's line and class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_seen_q  <= '0;
      taken_seen_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (new_valid_s2 && (evict_bank_entry_s2 == EvictIdWidth'(entry))) begin
          line_shadow_q[entry] <= bank_evict_line_s2;
          class_shadow_q[entry] <= bank_evict_class_s2;
          data_seen_q[entry] <= 1'b0;
          taken_seen_q[entry] <= 1'b0;
        end else if (bank_evict_data_valid_s6
            && (bank_evict_data_entry_s6 == EvictIdWidth'(entry))) begin
          data_seen_q[entry] <= 1'b1;
        end
        if (bank_evict_snoop_taken_valid
            && (bank_evict_snoop_taken_entry == EvictIdWidth'(entry))) begin
          taken_seen_q[entry] <= 1'b1;
        end
      end
    end
  end

  // writes in flight or presented, per entry
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      write_busy[entry] = write_wait_q[entry]
          || (evict_mem_wr_valid && (evict_mem_wr.index == MshrIdWidth'(entry)));
    end
    same_line_writes = 1'b0;
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        if (write_busy[first] && write_busy[second]
            && (line_shadow_q[first] == line_shadow_q[second])) begin
          same_line_writes = 1'b1;
        end
      end
    end
  end

  // allocation
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_evict_alloc_valid_s2 && bank_evict_flush_valid_s2));
  assert property (@(posedge clk) disable iff (!rst_n)
      new_valid_s2 |-> (evict_bank_free_count != '0) && !valid_q[evict_bank_entry_s2]);
  assert property (@(posedge clk) disable iff (!rst_n)
      new_valid_s2 |-> ((bank_evict_class_s2 == LC_DEV_BIAS) ? (bank_evict_state_s2 == LS_DD)
                                                             : (bank_evict_state_s2 == LS_M)));
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_bank_free_count == CountWidth'($countones(
      ~valid_q
  )));

  // data arrives once for an allocated entry
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_evict_data_valid_s6 |-> valid_q[bank_evict_data_entry_s6]
                                   && !data_seen_q[bank_evict_data_entry_s6]);

  // snoops take host lines only
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_evict_snoop_taken_valid |-> valid_q[bank_evict_snoop_taken_entry]
          && (class_shadow_q[bank_evict_snoop_taken_entry] != LC_DEV_BIAS));

  // the data of an entry goes to one snoop, and a writeback that the snoop withdrew is not offered
  // again
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_evict_snoop_taken_valid |-> !taken_seen_q[bank_evict_snoop_taken_entry]);
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_host_wb_valid |-> !taken_seen_q[EvictIdWidth'(evict_host_wb.id.index)]);

  // a snoop takes an entry only once its device memory write has been answered, so the write
  // is never dropped and never lands after the host has the line
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_evict_snoop_taken_valid |-> !write_todo_q[bank_evict_snoop_taken_entry]
          && !write_wait_q[bank_evict_snoop_taken_entry]
          && !(evict_mem_wr_valid
               && (EvictIdWidth'(evict_mem_wr.index) == bank_evict_snoop_taken_entry)));

  // request handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_mem_wr_valid && !mem_evict_wr_ready |=> evict_mem_wr_valid && $stable(
      evict_mem_wr
  ));
  assign wb_withdrawn = bank_evict_snoop_taken_valid
      && (bank_evict_snoop_taken_entry == EvictIdWidth'(evict_host_wb.id.index));

  // a writeback holds until taken, unless a snoop takes its entry first
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_host_wb_valid && !host_evict_wb_ready && !wb_withdrawn
      |=> evict_host_wb_valid && $stable(
      evict_host_wb
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_host_wb_valid && !host_evict_wb_ready && wb_withdrawn |=> !evict_host_wb_valid);

  // a writeback names an entry that waits to send it, and only host memory lines carry data
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_host_wb_valid |-> valid_q[EvictIdWidth'(evict_host_wb.id.index)]
          && (evict_host_wb.id.kind == HID_EVICT)
          && !wb_wait_q[EvictIdWidth'(evict_host_wb.id.index)]
          && (evict_host_wb.has_data
              == (class_shadow_q[EvictIdWidth'(evict_host_wb.id.index)] == LC_HOST_MEM)));

  // responses only for entries that wait for them
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_evict_wr_rsp_valid |-> write_wait_q[EvictIdWidth'(mem_evict_wr_rsp.index)]);
  assert property (@(posedge clk) disable iff (!rst_n)
      host_evict_ack_valid |-> wb_wait_q[host_evict_ack_entry]);

  // writes issue with data and name an allocated entry
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_mem_wr_valid |-> valid_q[EvictIdWidth'(evict_mem_wr.index)]
                             && data_seen_q[EvictIdWidth'(evict_mem_wr.index)]);
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_bank_release_valid |-> valid_q[evict_bank_release_entry]);
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_bank_release_mask == (evict_bank_release_valid
          ? (Entries'(1) << evict_bank_release_entry) : '0));

  // never two writes of one line outstanding to device memory
  assert property (@(posedge clk) disable iff (!rst_n) !same_line_writes);

  cover property (@(posedge clk) disable iff (!rst_n)
      new_valid_s2 && (evict_bank_free_count == CountWidth'(1)));
  cover property (@(posedge clk) disable iff (!rst_n) evict_mem_wr_valid && !mem_evict_wr_ready);
  cover property (@(posedge clk) disable iff (!rst_n) evict_host_wb_valid && !host_evict_wb_ready);
  cover property (@(posedge clk) disable iff (!rst_n)
      evict_host_wb_valid && !host_evict_wb_ready && wb_withdrawn);
  cover property (@(posedge clk) disable iff (!rst_n)
      bank_evict_snoop_taken_valid && wb_wait_q[bank_evict_snoop_taken_entry]);
  cover property (@(posedge clk) disable iff (!rst_n)
      mem_evict_wr_rsp_valid && host_evict_ack_valid);
  cover property (@(posedge clk) disable iff (!rst_n) evict_bank_match_hit_s1 && new_valid_s2);
  cover property (@(posedge clk) disable iff (!rst_n) $countones(write_wait_q) > 1);

endmodule

bind ntw_evict_wb ntw_evict_wb_sva #(.Cfg(Cfg)) u_evict_wb_sva (.*);
