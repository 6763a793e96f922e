module ntw_mshr_replay_sva
  import ntw_pkg::*;
#(
    parameter int unsigned Entries = 32,
    parameter int unsigned Slots = 56,
    parameter int unsigned Ports = 4,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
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
    input logic [Ports-1:0] claim_second_s2,
    input logic [Slots-1:0] slot_busy,
    input logic [Slots-1:0][Ports-1:0] first_q,
    input logic [Slots-1:0][Ports-1:0] second_q,
    input logic [Slots-1:0][Ports-1:0] written_q,
    input logic store_write_s8_q,
    input logic [SlotWidth-1:0] store_slot_s8_q,
    input logic [Ports-1:0] store_ports_s8_q,
    input logic drain_valid_s1_q,
    input logic [SlotWidth-1:0] drain_slot_s1_q,
    input logic [PortWidth-1:0] drain_port_s1_q,
    input logic drain_second_s1_q,
    input logic [Ports-1:0] store_reply_valid
);

  // an entry is appended only when neither its list nor a stored reply holds it
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_replay_append_s2 |-> free_mask[free_index]);

  // a slot is claimed free, for some reply, and a port's second read only beside its first
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_s2 |-> !slot_busy[store_slot_s2] && ((claim_first_s2 | claim_second_s2) != '0));

  // replies are written only into the ports their slot was claimed for
  assert property (@(posedge clk) disable iff (!rst_n)
    store_write_s8_q |-> (store_ports_s8_q
                          & ~(first_q[store_slot_s8_q] | second_q[store_slot_s8_q])) == '0);

  // an offer names a written reply that has not gone yet, and one port at a time
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid_s1_q |-> written_q[drain_slot_s1_q][drain_port_s1_q]
        && (drain_second_s1_q ? second_q[drain_slot_s1_q][drain_port_s1_q]
                              : first_q[drain_slot_s1_q][drain_port_s1_q]));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store_reply_valid));

  cover property (@(posedge clk) disable iff (!rst_n) drain_valid_s1_q && drain_second_s1_q);
  cover property (@(posedge clk) disable iff (!rst_n) store_write_s8_q && !$onehot(
      store_ports_s8_q
  ));
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy[Entries-1:0] != '0);

endmodule

bind ntw_mshr_replay ntw_mshr_replay_sva #(
    .Entries(Entries),
    .Slots  (Slots),
    .Ports  (Ports)
) u_mshr_replay_sva (
    .clk(clk),
    .rst_n(rst_n),
    .decide_replay_append_s2(decide_replay_append_s2),
    .free_mask(free_mask),
    .free_index(free_index),
    .claim_s2(claim_s2),
    .store_slot_s2(store_slot_s2),
    .claim_first_s2(claim_first_s2),
    .claim_second_s2(claim_second_s2),
    .slot_busy(slot_busy),
    .first_q(first_q),
    .second_q(second_q),
    .written_q(written_q),
    .store_write_s8_q(store_write_s8_q),
    .store_slot_s8_q(store_slot_s8_q),
    .store_ports_s8_q(store_ports_s8_q),
    .drain_valid_s1_q(drain_valid_s1_q),
    .drain_slot_s1_q(drain_slot_s1_q),
    .drain_port_s1_q(drain_port_s1_q),
    .drain_second_s1_q(drain_second_s1_q),
    .store_reply_valid(store_reply_valid)
);
