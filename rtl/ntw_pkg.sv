package ntw_pkg;

  // build configuration
  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_banks;
    int unsigned num_ways;
    int unsigned num_sets;
    int unsigned num_mshrs;
    int unsigned cbuf_entries;
    int unsigned replay_entries;
    int unsigned evict_entries;
    int unsigned num_axi;
    int unsigned axi_reads;
    int unsigned queue_depth;
    int unsigned bias_entries;
    int unsigned bias_copies;
    int unsigned word_width;
  } cfg_t;

  localparam cfg_t CfgLarge = '{
    num_ports: 8,
    num_banks: 16,
    num_ways: 16,
    num_sets: 256,
    num_mshrs: 24,
    cbuf_entries: 32,
    replay_entries: 32,
    evict_entries: 12,
    num_axi: 4,
    axi_reads: 48,
    queue_depth: 8,
    bias_entries: 2048,
    bias_copies: 4,
    word_width: 64
  };

  localparam cfg_t CfgSmall = '{
    num_ports: 4,
    num_banks: 4,
    num_ways: 8,
    num_sets: 256,
    num_mshrs: 24,
    cbuf_entries: 32,
    replay_entries: 32,
    evict_entries: 12,
    num_axi: 1,
    axi_reads: 48,
    queue_depth: 16,
    bias_entries: 2048,
    bias_copies: 1,
    word_width: 64
  };

  // proof size: the datapath units take word_width from here
  localparam cfg_t CfgFormal = '{
    num_ports: 2,
    num_banks: 1,
    num_ways: 2,
    num_sets: 4,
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

  // field widths, sized for the largest build
  localparam int unsigned MaxPorts = 8;
  localparam int unsigned MaxBanks = 16;
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned DataWidth = 512;
  localparam int unsigned ByteEnWidth = DataWidth / 8;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerLine = DataWidth / WordWidth;
  localparam int unsigned WordIdxWidth = $clog2(WordsPerLine);
  localparam int unsigned EccWidth = 8;
  localparam int unsigned CodeWordWidth = WordWidth + EccWidth;
  localparam int unsigned ReqTagWidth = 10;
  localparam int unsigned PortIdWidth = $clog2(MaxPorts);
  localparam int unsigned BankIdWidth = $clog2(MaxBanks);
  localparam int unsigned SetIdxWidth = 8;
  localparam int unsigned WayIdxWidth = 4;
  localparam int unsigned MshrIdWidth = 5;
  localparam int unsigned EvictIdWidth = 4;
  localparam int unsigned CbufIdWidth = 5;
  localparam int unsigned ReplayIdWidth = 5;
  localparam int unsigned LineTagWidth = 32;
  localparam int unsigned MaxLineTagWidth = LineAddrWidth;
  localparam int unsigned StateWidth = 3;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned PageAddrWidth = AddrWidth - PageOffsetWidth;
  localparam int unsigned LinesPerPage = 64;
  localparam int unsigned BiasWordPages = 64;
  localparam int unsigned SweepCycles = 256;

  // reads of one port an mshr answers with its fill pass
  localparam int unsigned ReadsPerPort = 6;

  // request opcodes
  typedef enum logic [3:0] {
    OP_READ  = 4'd0,
    OP_WRITE = 4'd1,
    OP_LOAD  = 4'd2,
    OP_STORE = 4'd3,
    OP_SWAP  = 4'd4,
    OP_ADD   = 4'd5,
    OP_AND   = 4'd6,
    OP_OR    = 4'd7,
    OP_XOR   = 4'd8,
    OP_SMIN  = 4'd9,
    OP_SMAX  = 4'd10,
    OP_UMIN  = 4'd11,
    OP_UMAX  = 4'd12,
    OP_CAS   = 4'd13,
    OP_FADD  = 4'd14,
    OP_RSVD  = 4'd15
  } opcode_e;

  typedef enum logic [1:0] {
    ST_OK     = 2'd0,
    ST_POISON = 2'd1,
    ST_ERROR  = 2'd2,
    ST_RSVD   = 2'd3
  } status_e;

  typedef struct packed {
    opcode_e op;
    logic size64;
    logic [AddrWidth-1:0] addr;
    logic [ReqTagWidth-1:0] tag;
    logic [DataWidth-1:0] data;
    logic [ByteEnWidth-1:0] be;
  } req_t;

  typedef struct packed {
    logic [ReqTagWidth-1:0] tag;
    status_e status;
    logic [DataWidth-1:0] data;
  } rsp_t;

  // line state and class
  typedef enum logic [StateWidth-1:0] {
    LS_I  = 3'd0,
    LS_S  = 3'd1,
    LS_E  = 3'd2,
    LS_M  = 3'd3,
    LS_DC = 3'd4,
    LS_DD = 3'd5
  } line_state_e;

  typedef enum logic [1:0] {
    LC_HOST_MEM  = 2'd0,
    LC_HOST_BIAS = 2'd1,
    LC_DEV_BIAS  = 2'd2
  } line_class_e;

  // combining maps
  typedef enum logic [2:0] {
    FAM_NONE   = 3'd0,
    FAM_ADD    = 3'd1,
    FAM_BOOL   = 3'd2,
    FAM_SCLAMP = 3'd3,
    FAM_UCLAMP = 3'd4
  } family_e;

  // add: per lane x -> konst ? a : x + a; bool: x -> (x & a) ^ b;
  // clamp: x -> min(max(x, a), b) with a <= b; family none is the identity
  typedef struct packed {
    family_e family;
    logic two_lane;
    logic konst_hi;
    logic konst_lo;
    logic [WordWidth-1:0] a;
    logic [WordWidth-1:0] b;
  } map_t;

  localparam int unsigned MapWidth = $bits(map_t);

  // segments of a group split where the family or the lane mode changes
  typedef struct packed {
    family_e family;
    logic two_lane;
  } segment_key_t;

  // nearest strict member of a scan, and whether a narrow constant came after it
  typedef struct packed {
    logic strict;
    segment_key_t key;
    logic narrow;
  } segment_scan_t;

  // loads, stores and swaps are not strict, so they take their segment's key
  function automatic segment_key_t segment_key(input opcode_e op, input logic size64);
    segment_key_t key;
    unique case (op)
      OP_ADD: key = '{family: FAM_ADD, two_lane: !size64};
      OP_AND, OP_OR, OP_XOR: key = '{family: FAM_BOOL, two_lane: 1'b0};
      OP_SMIN, OP_SMAX: key = '{family: FAM_SCLAMP, two_lane: !size64};
      OP_UMIN, OP_UMAX: key = '{family: FAM_UCLAMP, two_lane: !size64};
      default: key = '{family: FAM_NONE, two_lane: 1'b0};
    endcase
    return key;
  endfunction

  // a 32-bit store or swap cannot join a segment whose carries cross the lanes
  function automatic logic segment_word_mode(input segment_key_t key);
    return (key.family inside {FAM_ADD, FAM_SCLAMP, FAM_UCLAMP}) && !key.two_lane;
  endfunction

  function automatic segment_scan_t segment_scan_join(input segment_scan_t earlier,
                                                      input segment_scan_t later);
    segment_scan_t joined;
    joined = later;
    if (!later.strict) begin
      joined.strict = earlier.strict;
      joined.key = earlier.key;
      joined.narrow = earlier.narrow || later.narrow;
    end
    return joined;
  endfunction

  // bank input queue entry: a single request, or a group with one member per port
  typedef struct packed {
    logic valid;
    opcode_e op;
    logic size64;
    logic half;
    logic [ReqTagWidth-1:0] tag;
  } member_t;

  typedef struct packed {
    logic is_group;
    logic [LineAddrWidth-1:0] line_addr;
    logic [WordIdxWidth-1:0] word_idx;
    logic [PortIdWidth-1:0] port;
    member_t [MaxPorts-1:0] member;
    logic [DataWidth-1:0] data;
    logic [ByteEnWidth-1:0] be;
  } bank_entry_t;

  // per-port response lane from a bank
  typedef struct packed {
    logic [ReqTagWidth-1:0] tag;
    status_e status;
    logic [DataWidth-1:0] data;
  } lane_rsp_t;

  // host link
  localparam int unsigned HostIdWidth = 11;
  localparam int unsigned SnoopIdWidth = 6;

  typedef enum logic [1:0] {
    HID_MSHR  = 2'd0,
    HID_EVICT = 2'd1,
    HID_FLIP  = 2'd2
  } host_id_kind_e;

  typedef struct packed {
    host_id_kind_e kind;
    logic [BankIdWidth-1:0] bank;
    logic [MshrIdWidth-1:0] index;
  } host_id_t;

  // op code 3 of both channels is reserved
  typedef enum logic [1:0] {
    HREQ_RD_SHARED = 2'd0,
    HREQ_RD_OWN    = 2'd1,
    HREQ_UPGRADE   = 2'd2
  } host_req_op_e;

  typedef struct packed {
    host_req_op_e op;
    host_id_t id;
    logic [LineAddrWidth-1:0] line_addr;
  } host_req_t;

  typedef struct packed {
    host_id_t id;
    logic [LineAddrWidth-1:0] line_addr;
    logic has_data;
    logic keep;
    logic poison;
    logic [DataWidth-1:0] data;
  } host_wb_t;

  typedef enum logic [1:0] {
    HRSP_GRANT_S = 2'd0,
    HRSP_GRANT_E = 2'd1,
    HRSP_GRANT_M = 2'd2
  } host_rsp_op_e;

  typedef struct packed {
    host_rsp_op_e op;
    host_id_t id;
    logic has_data;
    logic poison;
    logic [DataWidth-1:0] data;
  } host_rsp_t;

  typedef struct packed {host_id_t id;} host_ack_t;

  typedef enum logic {
    SNP_INV    = 1'b0,
    SNP_SHARED = 1'b1
  } snoop_op_e;

  typedef struct packed {
    snoop_op_e op;
    logic [SnoopIdWidth-1:0] id;
    logic [LineAddrWidth-1:0] line_addr;
  } host_snp_t;

  typedef enum logic {
    SRSP_I = 1'b0,
    SRSP_S = 1'b1
  } snoop_rsp_op_e;

  typedef struct packed {
    snoop_rsp_op_e op;
    logic [SnoopIdWidth-1:0] id;
    logic has_data;
    logic poison;
    logic [DataWidth-1:0] data;
  } host_snp_rsp_t;

  // AXI4 managers
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiAddrWidth = AddrWidth;
  localparam int unsigned AxiDataWidth = DataWidth;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  // id: source (bank or bias tracker), bank within the group, mshr or eviction entry
  typedef struct packed {
    logic from_bias;
    logic [1:0] bank;
    logic [MshrIdWidth-1:0] index;
  } axi_id_t;

  typedef struct packed {
    axi_id_t id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic last;
    logic user;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    logic [AxiDataWidth-1:0] data;
    axi_resp_e resp;
    logic last;
    logic user;
  } axi_r_t;

  // bank to device memory port
  typedef struct packed {
    logic [MshrIdWidth-1:0] index;
    logic [LineAddrWidth-1:0] line_addr;
  } mem_rd_req_t;

  typedef struct packed {
    logic [MshrIdWidth-1:0] index;
    logic [DataWidth-1:0] data;
    logic poison;
    logic error;
  } mem_rd_rsp_t;

  typedef struct packed {
    logic [MshrIdWidth-1:0] index;
    logic [LineAddrWidth-1:0] line_addr;
    logic [DataWidth-1:0] data;
    logic poison;
  } mem_wr_req_t;

  typedef struct packed {
    logic [MshrIdWidth-1:0] index;
    logic error;
  } mem_wr_rsp_t;

  // bias lookups and page operations
  typedef struct packed {
    logic [BankIdWidth-1:0] bank;
    logic [MshrIdWidth-1:0] index;
    logic [PageAddrWidth-1:0] page;
  } bias_req_t;

  typedef struct packed {
    logic [MshrIdWidth-1:0] index;
    logic device_bias;
  } bias_rsp_t;

  typedef enum logic [1:0] {
    LOP_FLUSH      = 2'd0,
    LOP_INVALIDATE = 2'd1,
    LOP_ACQUIRE    = 2'd2,
    LOP_TO_DEVICE  = 2'd3
  } line_op_e;

  typedef struct packed {
    line_op_e op;
    logic [LineAddrWidth-1:0] line_addr;
  } line_op_t;

  // snooped line of a device-bias page, flushed ahead of other line operations
  typedef struct packed {
    logic [SnoopIdWidth-1:0] id;
    logic [LineAddrWidth-1:0] line_addr;
  } snoop_flush_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] start_line;
    logic [LineAddrWidth-1:0] end_line;
    logic invalidate;
  } range_op_t;

  // error log
  typedef enum logic [2:0] {
    ERR_DATA_CE    = 3'd0,
    ERR_DATA_UE    = 3'd1,
    ERR_TAG_CE     = 3'd2,
    ERR_TAG_UE     = 3'd3,
    ERR_AXI_WRITE  = 3'd4,
    ERR_AXI_READ   = 3'd5,
    ERR_HOST_UNEXP = 3'd6,
    ERR_POISON_IN  = 3'd7
  } err_type_e;

  typedef struct packed {
    err_type_e kind;
    logic [BankIdWidth-1:0] bank;
    logic [SetIdxWidth-1:0] set;
    logic [WayIdxWidth-1:0] way;
    logic [WordIdxWidth-1:0] word;
    logic [EccWidth-1:0] syndrome;
  } err_rec_t;

  // counter events from a bank, one cycle each
  typedef struct packed {
    logic read;
    logic write;
    logic atomic;
    logic hit;
    logic miss;
    logic snoop;
    logic ecc_ce;
    logic ecc_ue;
    logic group_valid;
    logic [3:0] group_size;
    logic chain_valid;
    logic [5:0] chain_length;
    logic tag_ce;
    logic tag_ue;
  } bank_events_t;

  // address placement
  function automatic logic [BankIdWidth-1:0] bank_of(
    input logic [LineAddrWidth-1:0] line_addr,
    input int unsigned bank_bits
  );
    logic [BankIdWidth-1:0] bank;
    bank = '0;
    if (bank_bits != 0) begin
      for (int unsigned bit_idx = 0; bit_idx < LineAddrWidth; bit_idx++) begin
        bank[bit_idx % bank_bits] ^= line_addr[bit_idx];
      end
    end
    return bank;
  endfunction

  // set index bits of a build, and its tag width: every line address bit above the set index,
  // and never narrower than the tag field of the 256-set builds. Only the set and bank counts
  // of the configuration are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned line_set_bits(input cfg_t cfg);
    return $clog2(cfg.num_sets);
  endfunction

  function automatic int unsigned line_tag_width(input cfg_t cfg);
    int unsigned above_set;
    above_set = LineAddrWidth - $clog2(cfg.num_banks) - line_set_bits(cfg);
    return (above_set > LineTagWidth) ? above_set : LineTagWidth;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SetIdxWidth-1:0] set_of(
    input logic [LineAddrWidth-1:0] line_addr,
    input int unsigned bank_bits,
    input int unsigned set_bits
  );
    logic [LineAddrWidth-1:0] set_mask;
    set_mask = (LineAddrWidth'(1) << set_bits) - 1'b1;
    return SetIdxWidth'((line_addr >> bank_bits) & set_mask);
  endfunction

  function automatic logic [MaxLineTagWidth-1:0] tag_of(
    input logic [LineAddrWidth-1:0] line_addr,
    input int unsigned bank_bits,
    input int unsigned set_bits
  );
    return MaxLineTagWidth'(line_addr >> (bank_bits + set_bits));
  endfunction

  // inverse of the placement: the bank's low bits come back through the hash
  function automatic logic [LineAddrWidth-1:0] line_of(
    input logic [BankIdWidth-1:0] bank,
    input logic [SetIdxWidth-1:0] set,
    input logic [MaxLineTagWidth-1:0] tag,
    input int unsigned bank_bits,
    input int unsigned set_bits
  );
    logic [LineAddrWidth-1:0] set_mask;
    logic [LineAddrWidth-1:0] upper;
    logic [BankIdWidth-1:0] fold;
    set_mask = (LineAddrWidth'(1) << set_bits) - 1'b1;
    upper = (LineAddrWidth'(tag) << (bank_bits + set_bits))
          | ((LineAddrWidth'(set) & set_mask) << bank_bits);
    fold = bank_of(upper, bank_bits) ^ bank;
    fold &= BankIdWidth'((1 << bank_bits) - 1);
    return upper | LineAddrWidth'(fold);
  endfunction

  // lines of one page that a bank holds, each acquired in its own slot; a slot without an mshr
  // to take could not send its request, so the count stops at the mshrs of a bank
  function automatic int unsigned acquire_slots(input int unsigned banks,
                                                input int unsigned mshrs);
    int unsigned lines;
    lines = LinesPerPage / banks;
    return (lines < mshrs) ? lines : mshrs;
  endfunction

  // position of the set bit of a one-hot vector, which the caller widens to OnehotWidth and
  // narrows back to its own index width
  localparam int unsigned OnehotWidth = 64;
  localparam int unsigned OnehotIndexWidth = $clog2(OnehotWidth);

  function automatic logic [OnehotIndexWidth-1:0] onehot_index(
      input logic [OnehotWidth-1:0] onehot);
    logic [OnehotIndexWidth-1:0] index;
    index = '0;
    for (int unsigned position = 0; position < OnehotWidth; position++) begin
      if (onehot[position]) begin
        index |= OnehotIndexWidth'(position);
      end
    end
    return index;
  endfunction

  // opcode classes
  function automatic logic is_atomic(input opcode_e op);
    return op inside {OP_LOAD, OP_STORE, OP_SWAP, OP_ADD, OP_AND, OP_OR, OP_XOR,
                      OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX, OP_CAS, OP_FADD};
  endfunction

  function automatic logic is_combinable(input opcode_e op);
    return op inside {OP_LOAD, OP_STORE, OP_SWAP, OP_ADD, OP_AND, OP_OR, OP_XOR,
                      OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX};
  endfunction

  // secded: hamming positions skip the powers of two, overall parity on top
  function automatic int unsigned secded_hamming_bits(input int unsigned data_bits);
    int unsigned check_bits;
    check_bits = 1;
    while ((1 << check_bits) < (data_bits + check_bits + 1)) begin
      check_bits++;
    end
    return check_bits;
  endfunction

  function automatic int unsigned secded_position(input int unsigned data_index);
    int unsigned position;
    int unsigned seen;
    position = 3;
    seen = 0;
    for (int unsigned step = 0; step < 1024; step++) begin
      if ((position & (position - 1)) != 0) begin
        if (seen == data_index) begin
          break;
        end
        seen++;
      end
      position++;
    end
    return position;
  endfunction

  localparam int unsigned SecdedMaxWidth = 512;

  function automatic logic [SecdedMaxWidth-1:0] secded_mask(
    input int unsigned data_bits,
    input int unsigned check_index
  );
    logic [SecdedMaxWidth-1:0] mask;
    mask = '0;
    for (int unsigned data_idx = 0; data_idx < data_bits; data_idx++) begin
      mask[data_idx] = ((secded_position(data_idx) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  // atomic alu operation kinds and the fp32 adder's fixed latency (s5 to result)
  typedef enum logic [1:0] {
    ALU_MAP  = 2'd0,
    ALU_CAS  = 2'd1,
    ALU_FADD = 2'd2
  } alu_kind_e;

  localparam int unsigned FaddLatency = 3;

endpackage
