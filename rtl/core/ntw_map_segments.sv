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
    output segment_scan_t [Inputs-1:0] member_through,
    output logic [CountWidth-1:0] segment_count
);

  // member roles
  logic [Inputs-1:0] strict;
  logic [Inputs-1:0] narrow;
  segment_key_t [Inputs-1:0] key;

  always_comb begin
    for (int unsigned i = 0; i < Inputs; i++) begin
      key[i] = segment_key(member_op[i], member_size64[i]);
      strict[i] = member_valid[i] && (key[i].family != FAM_NONE);
      narrow[i] = member_valid[i] && (member_op[i] inside {OP_STORE, OP_SWAP}) && !member_size64[i];
    end
  end

  // nearest strict member preceding each member
  segment_scan_t [Inputs-1:0] preceding;

  always_comb begin
    segment_scan_t [Inputs-1:0] prefix;
    segment_scan_t [Inputs-1:0] next;
    for (int unsigned i = 0; i < Inputs; i++) begin
      prefix[i] = '{strict: strict[i], key: strict[i] ? key[i] : '0, narrow: narrow[i]};
    end
    for (int unsigned span = 1; span < Inputs; span = span * 2) begin
      next = prefix;
      for (int unsigned i = span; i < Inputs; i++) begin
        next[i] = segment_scan_join(prefix[i-span], prefix[i]);
      end
      prefix = next;
    end
    member_through = prefix;
    preceding = '0;
    for (int unsigned i = 1; i < Inputs; i++) begin
      preceding[i] = prefix[i-1];
    end
  end

  // boundaries
  //
  // every strict member of a segment has the segment's key, and after a strict member only a
  // narrow constant under a word-mode key starts a segment, so the nearest strict member and
  // the narrow constants since it decide each boundary.
  always_comb begin
    logic closed;
    for (int unsigned i = 0; i < Inputs; i++) begin
      closed = preceding[i].strict && segment_word_mode(preceding[i].key) && preceding[i].narrow;
      if (!member_valid[i]) begin
        member_boundary[i] = 1'b0;
      end else if (!strict[i]) begin
        member_boundary[i] = narrow[i] && preceding[i].strict && segment_word_mode(preceding[i].key) &&
            !preceding[i].narrow;
      end else if (!preceding[i].strict || closed) begin
        member_boundary[i] = preceding[i].narrow && segment_word_mode(key[i]);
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
