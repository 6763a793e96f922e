module ntw_mshr_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned IndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned CountWidth = $clog2(Mshrs + 1),
    localparam int unsigned ReplayCountWidth = $clog2(Cfg.replay_entries + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [Mshrs-1:0] valid,
    input logic [Mshrs-1:0][LineAddrWidth-1:0] entry_line,
    input logic decide_mshr_alloc_s2,
    input logic decide_mshr_alloc_reply_s2,
    input logic [IndexWidth-1:0] mshr_alloc_index,
    input logic [CountWidth-1:0] mshr_free_count,
    input logic decide_mshr_park_s2,
    input logic [IndexWidth-1:0] decide_mshr_park_index_s2,
    input logic [ReplayCountWidth-1:0] replay_free_count,
    input logic decide_mshr_replay_done_s2,
    input logic decide_mshr_replay_rearm_s2,
    input logic [IndexWidth-1:0] decide_mshr_replay_index_s2,
    input logic [Mshrs-1:0] list_nonempty,
    input logic [Mshrs-1:0] chain_mshr_busy,
    input logic [Mshrs-1:0] chain_mshr_mapped,
    input logic [Mshrs-1:0] entry_own,
    input logic [Mshrs-1:0] entry_hold,
    input logic [Mshrs-1:0] entry_marked,
    input line_state_e [Mshrs-1:0] entry_fill_state,
    input logic [Mshrs-1:0] mshr_read_open,
    input logic [Mshrs-1:0][Ports-1:0] mshr_read_ports,
    input logic decide_mshr_merge_s2,
    input logic [IndexWidth-1:0] decide_mshr_merge_index_s2,
    input logic [Ports-1:0] decide_mshr_merge_ports_s2,
    input logic decide_mshr_fill_done_s2,
    input logic decide_mshr_fill_upgrade_s2,
    input logic [IndexWidth-1:0] decide_mshr_fill_index_s2,
    input logic issue_mshr_fill_take_s0,
    input logic [IndexWidth-1:0] mshr_issue_fill_index,
    input logic [Ports-1:0] issue_mshr_fill_answer_ports_s0,
    input logic [Mshrs-1:0] mshr_closed,
    input logic [Mshrs-1:0][Ports-1:0] mshr_read_full,
    input logic [Mshrs-1:0][Ports-1:0] extra_ports,
    input logic merge_extra_s2,
    input logic [Mshrs-1:0] store_fill_busy,
    input logic store_fill_s2,
    input logic [Ports-1:0] mshr_reply_late_valid,
    input logic mshr_host_req_valid,
    input logic host_mshr_req_ready,
    input host_req_t mshr_host_req,
    input logic bank_mem_rd_valid,
    input logic mem_bank_rd_ready,
    input mem_rd_req_t bank_mem_rd,
    input logic bank_bias_req_valid,
    input logic bias_bank_req_ready,
    input bias_req_t bank_bias_req,
    input logic decide_mshr_alloc_devmem_s2,
    input logic decide_mshr_alloc_upgrade_s2,
    input logic decide_mshr_alloc_host_bias_s2,
    input logic decide_mshr_rearm_upgrade_s2,
    input logic [Mshrs-1:0] mshr_bias_pending,
    input logic bias_bank_rsp_valid,
    input bias_rsp_t bias_bank_rsp
);

  // one mshr per line
  for (genvar first = 0; first < Mshrs; first++) begin : g_first
    for (genvar second = first + 1; second < Mshrs; second++) begin : g_second
      assert property (@(posedge clk) disable iff (!rst_n)
        !(valid[first] && valid[second] && (entry_line[first] == entry_line[second])));
    end
  end

  // allocation takes an idle entry, and a read miss one whose store slot is empty
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_alloc_s2 |-> !valid[mshr_alloc_index]);
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_alloc_s2 && decide_mshr_alloc_reply_s2 |-> (mshr_free_count != '0));

  // parking needs a live mshr and a replay entry
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_park_s2 |-> (replay_free_count != '0)
        && (valid[decide_mshr_park_index_s2]
            || (decide_mshr_alloc_s2 && (mshr_alloc_index == decide_mshr_park_index_s2))));

  // a replay resolves against a live list, and a list is never appended and popped together
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_replay_done_s2 |-> list_nonempty[decide_mshr_replay_index_s2]);
  assert property (@(posedge clk) disable iff (!rst_n)
    (decide_mshr_replay_done_s2 || decide_mshr_replay_rearm_s2)
        |-> valid[decide_mshr_replay_index_s2]);
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decide_mshr_park_s2 && decide_mshr_replay_done_s2));

  // nothing parks behind an mshr past its first fill pass, so its replay list only shrinks
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_park_s2 && !(decide_mshr_alloc_s2 && (mshr_alloc_index == decide_mshr_park_index_s2))
        |-> !mshr_closed[decide_mshr_park_index_s2]);

  // a chain waiting for its fill belongs to a live mshr, which never frees before the fill
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_chain
    assert property (@(posedge clk) disable iff (!rst_n) chain_mshr_busy[slot] |-> valid[slot]);
  end

  // a read merges into a read miss's mshr that nothing else has reached yet, at most
  // ReadsPerPort times per port
  assert property (@(posedge clk) disable iff (!rst_n) decide_mshr_merge_s2 |-> $onehot(
      decide_mshr_merge_ports_s2
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_merge_s2 && !(decide_mshr_alloc_s2 && (mshr_alloc_index == decide_mshr_merge_index_s2))
        |-> valid[decide_mshr_merge_index_s2] && mshr_read_open[decide_mshr_merge_index_s2]
            && !list_nonempty[decide_mshr_merge_index_s2]
            && !chain_mshr_mapped[decide_mshr_merge_index_s2]
            && ((mshr_read_full[decide_mshr_merge_index_s2] & decide_mshr_merge_ports_s2) == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decide_mshr_merge_s2 && decide_mshr_park_s2));

  // merged reads stay until a fill pass answers them, and the fill pass reads them at s0 after
  // the last merge
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_merged
    logic merge_here;
    assign merge_here = decide_mshr_merge_s2 && (decide_mshr_merge_index_s2 == IndexWidth'(slot));
    assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_read_ports[slot] != '0) |-> valid[slot] && !entry_own[slot]);
    assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_read_ports[slot] != '0) && !(decide_mshr_fill_done_s2
                                         && (decide_mshr_fill_index_s2 == IndexWidth'(slot)))
          |=> (mshr_read_ports[slot] & $past(
        mshr_read_ports[slot]
    )) == $past(
        mshr_read_ports[slot]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_mshr_fill_take_s0 && (mshr_issue_fill_index == IndexWidth'(slot))
          |-> !merge_here ##1 !merge_here ##1 !merge_here);
  end

  // A fill pass answers only recorded reads. Replies it leaves in the store take the slot of
  // its entry, which is not allocated again until they have drained.
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_mshr_fill_take_s0 |-> (issue_mshr_fill_answer_ports_s0
                                 & ~mshr_read_ports[mshr_issue_fill_index]) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mshr_reply_late_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
    store_fill_s2 |-> !store_fill_busy[decide_mshr_fill_index_s2]);
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_alloc_s2 && decide_mshr_alloc_reply_s2 |-> !store_fill_busy[mshr_alloc_index]);
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_merge_s2 |-> !store_fill_busy[decide_mshr_merge_index_s2]);

  // A port's extra reads are kept only beside its first, and their tags are written only
  // while the entry's store slot is empty, so a fill pass never finds tags of an earlier one.
  for (genvar slot = 0; slot < Mshrs; slot++) begin : g_extra
    assert property (@(posedge clk) disable iff (!rst_n)
      ((extra_ports[slot] | mshr_read_full[slot]) & ~mshr_read_ports[slot]) == '0);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_extra_s2 |-> !store_fill_busy[decide_mshr_merge_index_s2]);

  // an entry past its first fill pass takes no parked request
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_park_s2 && !(decide_mshr_alloc_s2 && (mshr_alloc_index == decide_mshr_park_index_s2))
        |-> !mshr_closed[decide_mshr_park_index_s2]);

  // a chain is applied only by a fill that brings ownership; a shared fill under a chain asks
  // for the upgrade
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_fill_done_s2 && chain_mshr_mapped[decide_mshr_fill_index_s2]
        && !decide_mshr_fill_upgrade_s2
        |-> (entry_fill_state[decide_mshr_fill_index_s2] != LS_S));
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_fill_upgrade_s2 |-> decide_mshr_fill_done_s2
        && (entry_fill_state[decide_mshr_fill_index_s2] == LS_S));
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_fill_done_s2 && decide_mshr_fill_upgrade_s2
        |=> valid[$past(
      decide_mshr_fill_index_s2
  )] && entry_own[$past(
      decide_mshr_fill_index_s2
  )]);

  // a hold is never marked: the acquisition waits for it to free and then finds the line or
  // requests it
  assert property (@(posedge clk) disable iff (!rst_n) (valid & entry_hold & entry_marked) == '0);

  // requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_host_req_valid && !host_mshr_req_ready |=> mshr_host_req_valid
        && $stable(
      mshr_host_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_mem_rd_valid && !mem_bank_rd_ready |=> bank_mem_rd_valid && $stable(
      bank_mem_rd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_bias_req_valid && !bias_bank_req_ready |=> bank_bias_req_valid
        && $stable(
      bank_bias_req
  ));

  // A device memory entry asks the host only with host bias known for its page: a bias answer
  // of host bias since its allocation or its last re-arm, an S copy it upgrades, or an
  // acquisition of a page the flip found host bias.
  logic [Mshrs-1:0] devmem_q;
  logic [Mshrs-1:0] host_bias_q;
  logic [IndexWidth-1:0] host_req_index;
  logic [IndexWidth-1:0] bias_rsp_index;

  assign host_req_index = IndexWidth'(mshr_host_req.id.index);
  assign bias_rsp_index = IndexWidth'(bias_bank_rsp.index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      devmem_q <= '0;
      host_bias_q <= '0;
    end else begin
      if (decide_mshr_alloc_s2) begin
        devmem_q[mshr_alloc_index] <= decide_mshr_alloc_devmem_s2;
        host_bias_q[mshr_alloc_index] <= decide_mshr_alloc_upgrade_s2
            || decide_mshr_alloc_host_bias_s2;
      end
      if (bias_bank_rsp_valid && mshr_bias_pending[bias_rsp_index]) begin
        host_bias_q[bias_rsp_index] <= !bias_bank_rsp.device_bias;
      end
      if (decide_mshr_replay_rearm_s2) begin
        host_bias_q[decide_mshr_replay_index_s2] <= decide_mshr_rearm_upgrade_s2;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_host_req_valid && devmem_q[host_req_index] |-> host_bias_q[host_req_index]);

  cover property (@(posedge clk) disable iff (!rst_n) mshr_free_count == '0);
  cover property (@(posedge clk) disable iff (!rst_n) replay_free_count == '0);
  cover property (@(posedge clk) disable iff (!rst_n) decide_mshr_replay_rearm_s2);
  cover property (@(posedge clk) disable iff (!rst_n)
    decide_mshr_merge_s2 && !decide_mshr_alloc_s2);
  cover property (@(posedge clk) disable iff (!rst_n) decide_mshr_fill_upgrade_s2);
  cover property (@(posedge clk) disable iff (!rst_n) store_fill_s2);
  cover property (@(posedge clk) disable iff (!rst_n) extra_ports != '0);
  cover property (@(posedge clk) disable iff (!rst_n) mshr_read_full != '0);

endmodule

bind ntw_mshr ntw_mshr_sva #(
    .Cfg(Cfg)
) u_mshr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .entry_line(entry_line),
    .decide_mshr_alloc_s2(decide_mshr_alloc_s2),
    .decide_mshr_alloc_reply_s2(decide_mshr_alloc_reply_s2),
    .mshr_alloc_index(mshr_alloc_index),
    .mshr_free_count(mshr_free_count),
    .decide_mshr_park_s2(decide_mshr_park_s2),
    .decide_mshr_park_index_s2(decide_mshr_park_index_s2),
    .replay_free_count(replay_free_count),
    .decide_mshr_replay_done_s2(decide_mshr_replay_done_s2),
    .decide_mshr_replay_rearm_s2(decide_mshr_replay_rearm_s2),
    .decide_mshr_replay_index_s2(decide_mshr_replay_index_s2),
    .list_nonempty(list_nonempty),
    .chain_mshr_busy(chain_mshr_busy),
    .chain_mshr_mapped(chain_mshr_mapped),
    .entry_own(entry_own),
    .entry_hold(entry_hold),
    .entry_marked(entry_marked),
    .entry_fill_state(entry_fill_state),
    .mshr_read_open(mshr_read_open),
    .mshr_read_ports(mshr_read_ports),
    .decide_mshr_merge_s2(decide_mshr_merge_s2),
    .decide_mshr_merge_index_s2(decide_mshr_merge_index_s2),
    .decide_mshr_merge_ports_s2(decide_mshr_merge_ports_s2),
    .decide_mshr_fill_done_s2(decide_mshr_fill_done_s2),
    .decide_mshr_fill_upgrade_s2(decide_mshr_fill_upgrade_s2),
    .decide_mshr_fill_index_s2(decide_mshr_fill_index_s2),
    .issue_mshr_fill_take_s0(issue_mshr_fill_take_s0),
    .mshr_issue_fill_index(mshr_issue_fill_index),
    .issue_mshr_fill_answer_ports_s0(issue_mshr_fill_answer_ports_s0),
    .mshr_closed(mshr_closed),
    .mshr_read_full(mshr_read_full),
    .extra_ports(extra_ports),
    .merge_extra_s2(merge_extra_s2),
    .store_fill_busy(store_fill_busy),
    .store_fill_s2(store_fill_s2),
    .mshr_reply_late_valid(mshr_reply_late_valid),
    .mshr_host_req_valid(mshr_host_req_valid),
    .host_mshr_req_ready(host_mshr_req_ready),
    .mshr_host_req(mshr_host_req),
    .bank_mem_rd_valid(bank_mem_rd_valid),
    .mem_bank_rd_ready(mem_bank_rd_ready),
    .bank_mem_rd(bank_mem_rd),
    .bank_bias_req_valid(bank_bias_req_valid),
    .bias_bank_req_ready(bias_bank_req_ready),
    .bank_bias_req(bank_bias_req),
    .decide_mshr_alloc_devmem_s2(decide_mshr_alloc_devmem_s2),
    .decide_mshr_alloc_upgrade_s2(decide_mshr_alloc_upgrade_s2),
    .decide_mshr_alloc_host_bias_s2(decide_mshr_alloc_host_bias_s2),
    .decide_mshr_rearm_upgrade_s2(decide_mshr_rearm_upgrade_s2),
    .mshr_bias_pending(mshr_bias_pending),
    .bias_bank_rsp_valid(bias_bank_rsp_valid),
    .bias_bank_rsp(bias_bank_rsp)
);
