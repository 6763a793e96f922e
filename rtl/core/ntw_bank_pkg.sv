package ntw_bank_pkg;
  import ntw_pkg::*;

  typedef enum logic [1:0] {
    OPK_REQ,
    OPK_FILL,
    OPK_SNOOP,
    OPK_WALK
  } op_kind_e;

  typedef struct packed {
    logic from_mshr;
    host_snp_t snoop;
  } deferred_snoop_t;

  // line write at s6 and s7, for forwarding into s5
  typedef struct packed {
    logic valid;
    logic [SetIdxWidth-1:0] set;
    logic [WayIdxWidth-1:0] way;
    logic [WordsPerLine-1:0] mask;
    logic [DataWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
  } line_write_t;

endpackage
