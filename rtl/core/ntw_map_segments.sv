module ntw_map_segments
  import ntw_pkg::*;
#(
    parameter  int unsigned Inputs     = 8,
    localparam int unsigned CountWidth = $clog2(Inputs + 1)
) (
    input logic [Inputs-1:0] member_valid,
    input opcode_e [Inputs-1:0] member_op,
    input logic [Inputs-1:0] member_size64,
    output logic [Inputs-1:0] member_boundary,
    output logic [CountWidth-1:0] segment_count
);

  typedef struct packed {
    family_e family;
    logic two_lane;
  } key_t;

  typedef struct packed {
    logic strict;
    key_t key;
    logic narrow;
  } scan_t;

  function automatic key_t op_key(input opcode_e op, input logic size64);
    key_t key;
    unique case (op)
      OP_ADD: key = '{family: FAM_ADD, two_lane: !size64};
      OP_AND, OP_OR, OP_XOR: key = '{family: FAM_BOOL, two_lane: 1'b0};
      OP_SMIN, OP_SMAX: key = '{family: FAM_SCLAMP, two_lane: !size64};
      OP_UMIN, OP_UMAX: key = '{family: FAM_UCLAMP, two_lane: !size64};
      default: key = '{family: FAM_NONE, two_lane: 1'b0};
    endcase
    return key;
  endfunction

  function automatic logic word_mode(input key_t key);
    return (key.family inside {FAM_ADD, FAM_SCLAMP, FAM_UCLAMP}) && !key.two_lane;
  endfunction

  function automatic scan_t scan_join(input scan_t earlier, input scan_t later);
    scan_t joined;
    joined = later;
    if (!later.strict) begin
      joined.strict = earlier.strict;
      joined.key = earlier.key;
      joined.narrow = earlier.narrow || later.narrow;
    end
    return joined;
  endfunction

  // member roles
  logic [Inputs-1:0] strict;
  logic [Inputs-1:0] narrow;
  key_t [Inputs-1:0] key;

  always_comb begin
    for (int unsigned i = 0; i < Inputs; i++) begin
      key[i] = op_key(member_op[i], member_size64[i]);
      strict[i] = member_valid[i] && (key[i].family != FAM_NONE);
      narrow[i] = member_valid[i] && (member_op[i] inside {OP_STORE, OP_SWAP}) && !member_size64[i];
    end
  end

  // nearest strict member preceding each member
  scan_t [Inputs-1:0] preceding;

  always_comb begin
    scan_t [Inputs-1:0] prefix;
    scan_t [Inputs-1:0] next;
    for (int unsigned i = 0; i < Inputs; i++) begin
      prefix[i] = '{strict: strict[i], key: strict[i] ? key[i] : '0, narrow: narrow[i]};
    end
    for (int unsigned span = 1; span < Inputs; span = span * 2) begin
      next = prefix;
      for (int unsigned i = span; i < Inputs; i++) begin
        next[i] = scan_join(prefix[i-span], prefix[i]);
      end
      prefix = next;
    end
    preceding = '0;
    for (int unsigned i = 1; i < Inputs; i++) begin
      preceding[i] = prefix[i-1];
    end
  end

  // boundaries, by the same rule as the combining unit
  always_comb begin
    logic closed;
    for (int unsigned i = 0; i < Inputs; i++) begin
      closed = preceding[i].strict && word_mode(preceding[i].key) && preceding[i].narrow;
      if (!member_valid[i]) begin
        member_boundary[i] = 1'b0;
      end else if (!strict[i]) begin
        member_boundary[i] = narrow[i] && preceding[i].strict && word_mode(preceding[i].key) &&
            !preceding[i].narrow;
      end else if (!preceding[i].strict || closed) begin
        member_boundary[i] = preceding[i].narrow && word_mode(key[i]);
      end else begin
        member_boundary[i] = (key[i] != preceding[i].key);
      end
    end
  end

  // a group is at least one segment
  always_comb begin
    logic [CountWidth-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < Inputs; i++) begin
      count = count + CountWidth'(member_boundary[i]);
    end
    segment_count = (member_valid != '0) ? count + 1'b1 : '0;
  end

  if (Inputs < 1) begin : g_bad_size
    $error("ntw_map_segments needs at least one input");
  end

endmodule
