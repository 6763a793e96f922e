module ntw_tag_pipe_sva
  import ntw_pkg::*;
#(
    parameter int unsigned Ways = 16,
    parameter int unsigned Sets = 256,
    parameter int unsigned Banks = 16,
    parameter int unsigned TagWidth = LineTagWidth
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_done,
    input logic s1_valid,
    input logic wr_valid,
    input logic s2_valid,
    input logic [Ways-1:0] s2_way_hit,
    input logic [Ways-1:0] s2_way_ce,
    input logic [Ways-1:0] s2_way_ue,
    input logic [Ways-1:0] s2_code_match,
    input logic s2_hit,
    input line_state_e s2_hit_state,
    input logic [Ways-1:0] s2_pending_ways,
    input logic flip_protect_q,
    input logic [PageAddrWidth-1:0] flip_page,
    input logic [Ways-1:0] s2_protect_ways,
    input line_state_e [Ways-1:0] s2_way_state,
    input logic [Ways-1:0][TagWidth-1:0] s2_way_tag,
    input logic s2_victim_valid,
    input logic [WayIdxWidth-1:0] s2_victim_way,
    input logic s2_touch_valid,
    input logic [WayIdxWidth-1:0] s2_touch_way,
    input logic [WayIdxWidth-1:0] wr_way,
    input logic [SetIdxWidth-1:0] wr_set,
    input logic [SetIdxWidth-1:0] s2_set,
    input logic s2_error_valid
);

  localparam int unsigned WayWidth = $clog2(Ways);

  // way fields stay inside the build
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (int'(wr_way) < int'(Ways)));
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_touch_valid |-> (int'(s2_touch_way) < int'(Ways)));
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_victim_valid |-> (int'(s2_victim_way) < int'(Ways)));

  // nothing is issued during the reset sweep, and the sweep runs once
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> sweep_done);
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> sweep_done);
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> sweep_done);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sweep_done, s2_valid}));

  // at most one way holds a line; a corrected way may fake a second raw match
  assert property (@(posedge clk) disable iff (!rst_n) (s2_valid && (s2_way_ce == '0)) |-> $onehot0(
      s2_way_hit
  ));
  assert property (@(posedge clk) disable iff (!rst_n) s2_hit |-> (s2_hit_state != LS_I));

  // the code word matches leave out the decoder's uncorrectable flag, which never goes with them
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid |-> ((s2_code_match & s2_way_ue) == '0));

  // a pending or protected way is never a victim
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_victim_valid |-> !s2_pending_ways[s2_victim_way[WayWidth-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_victim_valid |-> !s2_protect_ways[s2_victim_way[WayWidth-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid |-> (s2_victim_valid == ((s2_pending_ways | s2_protect_ways) != '1)));

  // the flip page is registered, so it must not move while the registered protection is on
  assert property (@(posedge clk) disable iff (!rst_n) flip_protect_q |-> $stable(flip_page));

  // the protected ways are those whose decoded line lies in the live page; the bank hash only
  // sets line bits below the page, so bank 0 stands in for the bank
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned PageLineBits = PageOffsetWidth - LineOffsetWidth;

  logic [Ways-1:0] decoded_protect_ways;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      logic [LineAddrWidth-1:0] way_line;
      way_line = line_of('0, s2_set, MaxLineTagWidth'(s2_way_tag[way]), BankBits, SetBits);
      decoded_protect_ways[way] = flip_protect_q && (s2_way_state[way] != LS_I)
          && (PageAddrWidth'(way_line >> PageLineBits) == flip_page);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid |-> (s2_protect_ways == decoded_protect_ways));

  // a scrub shares the ram write with the lookup's own state write, so both name one set
  assert property (@(posedge clk) disable iff (!rst_n)
    (s2_error_valid && wr_valid) |-> (wr_set[$clog2(Sets)-1:0] == s2_set[$clog2(Sets)-1:0]));
  assert property (@(posedge clk) disable iff (!rst_n) s2_error_valid |-> s2_valid);

  // touches belong to a lookup in s2
  assert property (@(posedge clk) disable iff (!rst_n) s2_touch_valid |-> s2_valid);

endmodule

bind ntw_tag_pipe ntw_tag_pipe_sva #(
    .Ways(Cfg.num_ways),
    .Sets(Cfg.num_sets),
    .Banks(Cfg.num_banks),
    .TagWidth(line_tag_width(Cfg))
) u_tag_pipe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
    .s1_valid(s1_valid),
    .wr_valid(wr_valid),
    .s2_valid(s2_valid),
    .s2_way_hit(s2_way_hit),
    .s2_way_ce(s2_way_ce),
    .s2_way_ue(s2_ue),
    .s2_code_match(s2_code_match),
    .s2_hit(s2_hit),
    .s2_hit_state(s2_hit_state),
    .s2_pending_ways(s2_pending_ways),
    .flip_protect_q(flip_protect_q),
    .flip_page(flip_page),
    .s2_protect_ways(s2_protect_ways),
    .s2_way_state(s2_way_state),
    .s2_way_tag(s2_way_tag),
    .s2_victim_valid(s2_victim_valid),
    .s2_victim_way(s2_victim_way),
    .s2_touch_valid(s2_touch_valid),
    .s2_touch_way(s2_touch_way),
    .wr_way(wr_way),
    .wr_set(wr_set),
    .s2_set(SetIdxWidth'(s2_set_q)),
    .s2_error_valid(s2_error_valid)
);
