module ntw_bank_cover
  import ntw_pkg::*;
  import ntw_bank_pkg::*;
#(
    parameter cfg_t Cfg  = CfgLarge,
    parameter type  op_t = logic
) (
    input logic clk,
    input logic rst_n,
    input op_t op_s2_q,
    input logic req_s2,
    input logic tag_s2_valid,
    input logic hit_s2,
    input line_state_e hit_state_s2,
    input logic devmem_s2_q,
    input logic victim_valid_s2,
    input line_state_e victim_state_s2,
    input line_class_e victim_class_s2,
    input logic do_hit_s2,
    input logic do_alloc_s2,
    input logic do_upgrade_s2,
    input logic do_rearm_s2,
    input logic do_chain_s2,
    input logic do_snoop_park_s2,
    input logic do_evict_alloc_s2,
    input logic walk_evict_s2,
    input logic walk_flush_s2,
    input line_state_e walk_state_s2,
    input line_class_e walk_class_s2,
    input logic [Cfg.num_ways-1:0] way_ce_s2,
    input logic [Cfg.num_ways-1:0] way_ue_s2,
    input logic ecc_ce_s5,
    input logic ecc_ue_s5,
    input logic mem_bank_rd_valid,
    input mem_rd_rsp_t mem_bank_rd,
    input logic host_bank_rsp_valid,
    input host_rsp_t host_bank_rsp,
    input logic ctrl_bank_range_valid,
    input logic bank_ctrl_range_ready,
    input range_op_t ctrl_bank_range,
    input logic bank_ctrl_range_done,
    input bank_events_t bank_ctrl_events
);

  localparam int unsigned Ports = Cfg.num_ports;

  // request at s2
  logic first_s2;
  int unsigned members_s2;
  logic lone_atomic_s2;
  logic snoop_s2;
  line_state_e snoop_state_s2;

  assign first_s2 = req_s2 && !op_s2_q.from_replay;

  always_comb begin
    members_s2 = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      members_s2 += 32'(op_s2_q.entry.member[port].valid);
    end
  end

  assign lone_atomic_s2 = !op_s2_q.entry.is_group && is_atomic(
      op_s2_q.entry.member[op_s2_q.entry.port].op
  );
  assign snoop_s2 = op_s2_q.valid && (op_s2_q.kind == OPK_SNOOP) && tag_s2_valid;
  assign snoop_state_s2 = hit_s2 ? hit_state_s2 : LS_I;

  // dirty line leaving, by victim or by walker
  logic evict_s2;
  line_state_e evict_state_s2;
  line_class_e evict_class_s2;

  assign evict_s2 = do_evict_alloc_s2 || walk_evict_s2 || walk_flush_s2;
  assign evict_state_s2 = (walk_evict_s2 || walk_flush_s2) ? walk_state_s2 : victim_state_s2;
  assign evict_class_s2 = (walk_evict_s2 || walk_flush_s2) ? walk_class_s2 : victim_class_s2;

  // range kind, held from acceptance to done
  logic range_invalidate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_invalidate_q <= 1'b0;
    end else if (ctrl_bank_range_valid && bank_ctrl_range_ready) begin
      range_invalidate_q <= ctrl_bank_range.invalidate;
    end
  end

  // line state at a hit
  hit_s :
  cover property (@(posedge clk) disable iff (!rst_n) do_hit_s2 && (hit_state_s2 == LS_S));
  hit_e :
  cover property (@(posedge clk) disable iff (!rst_n) do_hit_s2 && (hit_state_s2 == LS_E));
  hit_m :
  cover property (@(posedge clk) disable iff (!rst_n) do_hit_s2 && (hit_state_s2 == LS_M));
  hit_dc :
  cover property (@(posedge clk) disable iff (!rst_n) do_hit_s2 && (hit_state_s2 == LS_DC));
  hit_dd :
  cover property (@(posedge clk) disable iff (!rst_n) do_hit_s2 && (hit_state_s2 == LS_DD));

  // line state at a miss: the victim's state, and S for an upgrade
  miss_victim_i :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_alloc_s2 && victim_valid_s2 && (victim_state_s2 == LS_I));
  miss_victim_s :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_alloc_s2 && victim_valid_s2 && (victim_state_s2 == LS_S));
  miss_victim_e :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_alloc_s2 && victim_valid_s2 && (victim_state_s2 == LS_E));
  miss_victim_m :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_alloc_s2 && victim_valid_s2 && (victim_state_s2 == LS_M));
  miss_victim_dc :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_alloc_s2 && victim_valid_s2 && (victim_state_s2 == LS_DC));
  miss_victim_dd :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_alloc_s2 && victim_valid_s2 && (victim_state_s2 == LS_DD));
  miss_upgrade_s :
  cover property (@(posedge clk) disable iff (!rst_n) do_upgrade_s2);

  // line class at a hit
  class_host_mem :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_hit_s2 && !devmem_s2_q && (hit_state_s2 inside {LS_S, LS_E, LS_M}));
  class_host_bias :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_hit_s2 && devmem_s2_q && (hit_state_s2 inside {LS_S, LS_E, LS_M}));
  class_dev_bias :
  cover property (@(posedge clk) disable iff (!rst_n)
      do_hit_s2 && (hit_state_s2 inside {LS_DC, LS_DD}));

  // snoop kind against line state
  snoop_inv_i :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_INV) && (snoop_state_s2 == LS_I));
  snoop_inv_s :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_INV) && (snoop_state_s2 == LS_S));
  snoop_inv_e :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_INV) && (snoop_state_s2 == LS_E));
  snoop_inv_m :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_INV) && (snoop_state_s2 == LS_M));
  snoop_shared_i :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_SHARED) && (snoop_state_s2 == LS_I));
  snoop_shared_s :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_SHARED) && (snoop_state_s2 == LS_S));
  snoop_shared_e :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_SHARED) && (snoop_state_s2 == LS_E));
  snoop_shared_m :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop_s2 && (op_s2_q.snoop.op == SNP_SHARED) && (snoop_state_s2 == LS_M));

  // atomics to one word: a lone atomic, then groups of two or more ports
  group_1 :
  cover property (@(posedge clk) disable iff (!rst_n) first_s2 && lone_atomic_s2);
  group_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_s2 && op_s2_q.entry.is_group && (members_s2 == 2));
  group_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_s2 && op_s2_q.entry.is_group && (members_s2 == 3));
  group_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_s2 && op_s2_q.entry.is_group && (members_s2 == 4));
  group_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_s2 && op_s2_q.entry.is_group && (members_s2 == 5));
  group_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_s2 && op_s2_q.entry.is_group && (members_s2 == 6));
  group_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_s2 && op_s2_q.entry.is_group && (members_s2 == 7));
  group_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_s2 && op_s2_q.entry.is_group && (members_s2 == 8));

  // mshr cases
  chain_append :
  cover property (@(posedge clk) disable iff (!rst_n) do_chain_s2 && !do_alloc_s2);
  fill_with_chain :
  cover property (@(posedge clk) disable iff (!rst_n) bank_ctrl_events.chain_valid);
  snoop_in_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) do_snoop_park_s2);
  replay_rearm :
  cover property (@(posedge clk) disable iff (!rst_n) do_rearm_s2);

  // poison and errors arriving with a line
  fill_poison :
  cover property (@(posedge clk) disable iff (!rst_n) mem_bank_rd_valid && mem_bank_rd.poison);
  fill_error :
  cover property (@(posedge clk) disable iff (!rst_n) mem_bank_rd_valid && mem_bank_rd.error);
  host_poison :
  cover property (@(posedge clk) disable iff (!rst_n) host_bank_rsp_valid && host_bank_rsp.poison);

  // dirty evictions by kind
  evict_host_mem_m :
  cover property (@(posedge clk) disable iff (!rst_n)
      evict_s2 && (evict_state_s2 == LS_M) && (evict_class_s2 == LC_HOST_MEM));
  evict_host_bias_m :
  cover property (@(posedge clk) disable iff (!rst_n)
      evict_s2 && (evict_state_s2 == LS_M) && (evict_class_s2 == LC_HOST_BIAS));
  evict_dev_bias_dd :
  cover property (@(posedge clk) disable iff (!rst_n) evict_s2 && (evict_state_s2 == LS_DD));

  // range operations
  range_flush :
  cover property (@(posedge clk) disable iff (!rst_n) bank_ctrl_range_done && !range_invalidate_q);
  range_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) bank_ctrl_range_done && range_invalidate_q);

  // ecc
  tag_ce :
  cover property (@(posedge clk) disable iff (!rst_n) tag_s2_valid && (way_ce_s2 != '0));
  tag_ue :
  cover property (@(posedge clk) disable iff (!rst_n) tag_s2_valid && (way_ue_s2 != '0));
  data_ce :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_ce_s5);
  data_ue :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_ue_s5);

endmodule

bind ntw_bank ntw_bank_cover #(
    .Cfg (Cfg),
    .op_t(op_t)
) u_bank_cover (.*);
