module ntw_mshr_chain_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned Ports = Cfg.num_ports,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned Entries = Cfg.cbuf_entries,
    localparam int unsigned PoolEntries = Cfg.cbuf_entries,
    localparam int unsigned MshrIndexWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned EntryCountWidth = $clog2(Entries + 1),
    localparam int unsigned PoolWidth = (PoolEntries > 1) ? $clog2(PoolEntries) : 1,
    localparam int unsigned PoolCountWidth = $clog2(PoolEntries + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic decide_chain_s2,
    input logic [Entries-1:0] assigned_s2_q,
    input logic [Ports-1:0] ports_s2_q,
    input logic [Entries-1:0] entry_valid_q,
    input logic [Entries-1:0] entry_based,
    input logic [Entries-1:0] drained,
    input logic [Ports-1:0] drain_take,
    input logic [Ports-1:0][EntryWidth-1:0] drain_entry,
    input logic append_s5_valid,
    input logic [Ports-1:0] append_s5_ports,
    input logic [Ports-1:0][EntryWidth-1:0] append_s5_entry,
    input logic [PoolEntries-1:0] pool_valid_q,
    input logic [Mshrs-1:0][WordsPerLine-1:0] table_valid_q,
    input logic [Mshrs-1:0][WordsPerLine-1:0][PoolWidth-1:0] table_slot_q,
    input logic [EntryCountWidth-1:0] chain_free_count,
    input logic [PoolCountWidth-1:0] chain_pool_free_count,
    input logic fill_s5_q,
    input logic [MshrIndexWidth-1:0] fill_index_s5_q,
    input logic [Ports-1:0] chain_reply_valid,
    input logic [Ports-1:0] reply_chain_ready,
    input lane_rsp_t [Ports-1:0] chain_reply_rsp
);

  // a chain takes one free entry per member
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_chain_s2 |-> ((assigned_s2_q & entry_valid_q) == '0)
        && ($countones(assigned_s2_q) == $countones(ports_s2_q)));

  // an entry leaves the buffer only by the drain, once its base is known, and only once
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid_q[entry] && !drained[entry] |=> entry_valid_q[entry]);
    assert property (@(posedge clk) disable iff (!rst_n)
      drained[entry] |-> entry_valid_q[entry] && entry_based[entry]);
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
      drain_take[port] |-> drained[drain_entry[port]]);

    // the prefix is written into the entry the member took, before the fill bases it
    assert property (@(posedge clk) disable iff (!rst_n)
      append_s5_valid && append_s5_ports[port] |-> entry_valid_q[append_s5_entry[port]]
          && !entry_based[append_s5_entry[port]]);

    // a reply holds until the lane takes it
    assert property (@(posedge clk) disable iff (!rst_n)
      chain_reply_valid[port] && !reply_chain_ready[port] |=> chain_reply_valid[port]
          && $stable(chain_reply_rsp[port]));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(drained) == $countones(drain_take));

  // counts: every word map holds exactly one pool slot
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(chain_free_count) == Entries - $countones(entry_valid_q));
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(chain_pool_free_count) == PoolEntries - $countones(pool_valid_q));
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(pool_valid_q) == $countones(table_valid_q));

  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : g_mshr
    for (genvar word = 0; word < WordsPerLine; word++) begin : g_word
      assert property (@(posedge clk) disable iff (!rst_n)
        table_valid_q[mshr][word] |-> pool_valid_q[table_slot_q[mshr][word]]);
    end
  end

  // a fill pass closes its mshr's word maps
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_s5_q |=> (table_valid_q[$past(fill_index_s5_q)] == '0));

  cover property (@(posedge clk) disable iff (!rst_n) entry_valid_q == '1);
  cover property (@(posedge clk) disable iff (!rst_n) pool_valid_q != '0 && decide_chain_s2);
  cover property (@(posedge clk) disable iff (!rst_n) $countones(drain_take) > 1);

endmodule

bind ntw_mshr_chain ntw_mshr_chain_sva #(
    .Cfg(Cfg)
) u_chain_sva (
    .clk(clk),
    .rst_n(rst_n),
    .decide_chain_s2(decide_chain_s2),
    .assigned_s2_q(assigned_s2_q),
    .ports_s2_q(ports_s2_q),
    .entry_valid_q(entry_valid_q),
    .entry_based(entry_based),
    .drained(drained),
    .drain_take(drain_take),
    .drain_entry(drain_entry),
    .append_s5_valid(append_s5_q.valid),
    .append_s5_ports(append_s5_q.ports),
    .append_s5_entry(append_s5_q.entry),
    .pool_valid_q(pool_valid_q),
    .table_valid_q(table_valid_q),
    .table_slot_q(table_slot_q),
    .chain_free_count(chain_free_count),
    .chain_pool_free_count(chain_pool_free_count),
    .fill_s5_q(fill_s5_q),
    .fill_index_s5_q(fill_index_s5_q),
    .chain_reply_valid(chain_reply_valid),
    .reply_chain_ready(reply_chain_ready),
    .chain_reply_rsp(chain_reply_rsp)
);
