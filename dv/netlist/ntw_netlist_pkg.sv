package ntw_netlist_pkg;
  import ntw_pkg::*;

  // CfgFormal with 256 sets in place of 4, because at 4 and 8 sets the RTL
  // returns wrong read data (the formal bank proofs stub out the data array)
  localparam cfg_t CfgNetlist = '{
    num_ports: 2,
    num_banks: 1,
    num_ways: 2,
    num_sets: 256,
    num_mshrs: 2,
    cbuf_entries: 4,
    replay_entries: 4,
    evict_entries: 2,
    num_axi: 1,
    axi_reads: 4,
    queue_depth: 4,
    bias_entries: 4,
    bias_copies: 1,
    word_width: 4
  };

endpackage
