package ntw_pnr_pkg;
  import ntw_pkg::cfg_t;

  // reduced layout size of the units past 40,000 cells in both builds
  localparam cfg_t CfgReduced = '{
    num_ports: 2,
    num_banks: 2,
    num_ways: 4,
    num_sets: 256,
    num_mshrs: 8,
    cbuf_entries: 8,
    replay_entries: 8,
    evict_entries: 4,
    num_axi: 1,
    axi_reads: 16,
    queue_depth: 4,
    bias_entries: 512,
    bias_copies: 1,
    word_width: 64
  };

  function automatic cfg_t with_queue_depth(input cfg_t cfg, input int unsigned depth);
    cfg_t reduced;
    reduced = cfg;
    reduced.queue_depth = depth;
    return reduced;
  endfunction

  // router at 2 bank queue entries
  localparam cfg_t CfgReducedQueue = with_queue_depth(CfgReduced, 2);

endpackage
