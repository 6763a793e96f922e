package ntw_netlist_pkg;
  import ntw_pkg::*;

  // The RTL bench can be built at another set count (make NETLIST_SETS=n), while the synthesized
  // netlist keeps the 4 sets of CfgFormal.
`ifndef NTW_NETLIST_SETS
`define NTW_NETLIST_SETS 4
`endif

  function automatic cfg_t netlist_cfg();
    cfg_t cfg;
    cfg = CfgFormal;
    cfg.num_sets = `NTW_NETLIST_SETS;
    return cfg;
  endfunction

  localparam cfg_t CfgNetlist = netlist_cfg();

endpackage
