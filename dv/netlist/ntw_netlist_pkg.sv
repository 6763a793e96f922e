package ntw_netlist_pkg;
  import ntw_pkg::*;

  localparam cfg_t CfgNetlist = CfgFormal;

endpackage
