module ntw_evict_wb
  import ntw_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  parameter int unsigned BankId = 0,
  localparam int unsigned CountWidth = $clog2(Cfg.evict_entries + 1)
) (
  input logic clk,
  input logic rst_n,

  // victim allocation and range flush at S2, sharing the line fields
  input logic bank_evict_alloc_valid_s2,
  input logic bank_evict_flush_valid_s2,
  input logic [LineAddrWidth-1:0] bank_evict_line_s2,
  input line_state_e bank_evict_state_s2,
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

  // a snoop took the data of a dirty host line in the buffer
  input logic bank_evict_snoop_taken_valid,
  input logic [EvictIdWidth-1:0] bank_evict_snoop_taken_entry,

  // device memory writes
  output logic evict_mem_wr_valid,
  input logic mem_evict_wr_ready,
  output mem_wr_req_t evict_mem_wr,
  input logic mem_evict_wr_rsp_valid,
  input mem_wr_rsp_t mem_evict_wr_rsp,

  // host writebacks
  output logic evict_host_req_valid,
  input logic host_evict_req_ready,
  output host_req_t evict_host_req,
  input logic host_evict_ack_valid,
  input logic [EvictIdWidth-1:0] host_evict_ack_entry,

  // entry freed, wakes misses held on the line
  output logic evict_bank_release_valid,
  output logic [EvictIdWidth-1:0] evict_bank_release_entry,
  output logic [LineAddrWidth-1:0] evict_bank_release_line
);

endmodule
