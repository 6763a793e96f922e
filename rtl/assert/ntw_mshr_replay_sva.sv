module ntw_mshr_replay_sva
  import ntw_pkg::*;
#(
    parameter int unsigned Entries = 32,
    parameter int unsigned Slots = 56,
    parameter int unsigned Ports = 4,
    parameter int unsigned Lists = 24,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned ListWidth = (Lists > 1) ? $clog2(Lists) : 1,
    localparam int unsigned ExtraWidth = $clog2(ReadsPerPort),
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned PortWidth = (Ports > 1) ? $clog2(Ports) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic decide_replay_append_s2,
    input logic [Entries-1:0] free_mask,
    input logic [EntryWidth-1:0] free_index,
    input logic claim_s2,
    input logic [SlotWidth-1:0] store_slot_s2,
    input logic [Ports-1:0] claim_first_s2,
    input logic [Ports-1:0] claim_extra_s2,
    input logic [Slots-1:0] slot_busy,
    input logic [Slots-1:0][Ports-1:0] first_q,
    input logic [Slots-1:0][Ports-1:0] extra_pending,
    input logic [Lists-1:0][Ports-1:0][ExtraWidth-1:0] extra_count_q,
    input logic [Lists-1:0][Ports-1:0][ExtraWidth-1:0] extra_next_q,
    input logic decide_store_read_s2,
    input logic [ListWidth-1:0] decide_store_read_list_s2,
    input logic [Ports-1:0] decide_store_read_ports_s2,
    input logic [Ports-1:0][ExtraWidth-1:0] decide_store_read_place_s2,
    input logic [Slots-1:0][Ports-1:0] written_q,
    input logic store_write_s8_q,
    input logic [SlotWidth-1:0] store_slot_s8_q,
    input logic [Ports-1:0] store_ports_s8_q,
    input logic drain_valid_s1_q,
    input logic [SlotWidth-1:0] drain_slot_s1_q,
    input logic [PortWidth-1:0] drain_port_s1_q,
    input logic drain_extra_s1_q,
    input logic [Ports-1:0] store_reply_valid
);

  // an entry is appended only when neither its list nor a stored reply holds it
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_replay_append_s2 |-> free_mask[free_index]);

  // a slot is claimed free and for some reply, and extra reads only into a fill slot
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_s2 |-> !slot_busy[store_slot_s2] && ((claim_first_s2 | claim_extra_s2) != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_s2 && (claim_extra_s2 != '0) |-> (store_slot_s2 >= SlotWidth'(Entries)));

  // A read tag is written for one port, into a free place of a list whose fill slot has
  // nothing left to drain, so no tag is overwritten before its reply has gone.
  assert property (@(posedge clk) disable iff (!rst_n) decide_store_read_s2 |-> $onehot(
      decide_store_read_ports_s2
  ) && !slot_busy[Entries+32'(decide_store_read_list_s2)]);
  for (genvar port = 0; port < Ports; port++) begin : g_read_place
    assert property (@(posedge clk) disable iff (!rst_n)
      decide_store_read_s2 && decide_store_read_ports_s2[port]
          |-> (decide_store_read_place_s2[port] < ExtraWidth'(ReadsPerPort - 1)));
  end

  // extra reads drain in order, never past the count the fill pass left
  for (genvar list = 0; list < Lists; list++) begin : g_extra
    for (genvar port = 0; port < Ports; port++) begin : g_port
      assert property (@(posedge clk) disable iff (!rst_n)
        (extra_next_q[list][port] <= extra_count_q[list][port])
            && (extra_count_q[list][port] < ExtraWidth'(ReadsPerPort)));
    end
  end

  // replies are written only into the ports their slot was claimed for
  assert property (@(posedge clk) disable iff (!rst_n)
    store_write_s8_q |-> (store_ports_s8_q
                          & ~(first_q[store_slot_s8_q] | extra_pending[store_slot_s8_q])) == '0);

  // an offer names a written reply that has not gone yet, and one port at a time
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid_s1_q |-> written_q[drain_slot_s1_q][drain_port_s1_q]
        && (drain_extra_s1_q ? extra_pending[drain_slot_s1_q][drain_port_s1_q]
                             : first_q[drain_slot_s1_q][drain_port_s1_q]));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store_reply_valid));

  cover property (@(posedge clk) disable iff (!rst_n) drain_valid_s1_q && drain_extra_s1_q);
  cover property (@(posedge clk) disable iff (!rst_n)
    decide_store_read_s2 && (decide_store_read_place_s2 != '0));
  cover property (@(posedge clk) disable iff (!rst_n) store_write_s8_q && !$onehot(
      store_ports_s8_q
  ));
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy[Entries-1:0] != '0);

endmodule

bind ntw_mshr_replay ntw_mshr_replay_sva #(
    .Entries(Entries),
    .Slots  (Slots),
    .Ports  (Ports),
    .Lists  (Lists)
) u_mshr_replay_sva (
    .clk(clk),
    .rst_n(rst_n),
    .decide_replay_append_s2(decide_replay_append_s2),
    .free_mask(free_mask),
    .free_index(free_index),
    .claim_s2(claim_s2),
    .store_slot_s2(store_slot_s2),
    .claim_first_s2(claim_first_s2),
    .claim_extra_s2(claim_extra_s2),
    .slot_busy(slot_busy),
    .first_q(first_q),
    .extra_pending(extra_pending),
    .extra_count_q(extra_count_q),
    .extra_next_q(extra_next_q),
    .decide_store_read_s2(decide_store_read_s2),
    .decide_store_read_list_s2(decide_store_read_list_s2),
    .decide_store_read_ports_s2(decide_store_read_ports_s2),
    .decide_store_read_place_s2(decide_store_read_place_s2),
    .written_q(written_q),
    .store_write_s8_q(store_write_s8_q),
    .store_slot_s8_q(store_slot_s8_q),
    .store_ports_s8_q(store_ports_s8_q),
    .drain_valid_s1_q(drain_valid_s1_q),
    .drain_slot_s1_q(drain_slot_s1_q),
    .drain_port_s1_q(drain_port_s1_q),
    .drain_extra_s1_q(drain_extra_s1_q),
    .store_reply_valid(store_reply_valid)
);
