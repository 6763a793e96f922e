module ntw_ctrl_log
  import ntw_pkg::*;
#(
    parameter int unsigned Sources = 4,
    parameter int unsigned Depth = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [Sources-1:0] source_log_valid,
    input err_rec_t [Sources-1:0] source_log_record,

    input logic ctrl_log_pop,
    input logic ctrl_log_overflow_clear,
    output logic log_ctrl_valid,
    output err_rec_t log_ctrl_record,
    output logic [CountWidth-1:0] log_ctrl_count,
    output logic log_ctrl_overflow
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned OffsetWidth = $clog2(Sources + 1);
  localparam int unsigned PrefixLevels = (Sources > 1) ? $clog2(Sources) : 1;

  // slot arithmetic wraps by truncation
  if ((Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("log depth must be a power of two");
  end

  // input register
  logic [Sources-1:0] in_valid_q;
  err_rec_t [Sources-1:0] in_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= source_log_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < Sources; source++) begin
      if (source_log_valid[source]) begin
        in_record_q[source] <= source_log_record[source];
      end
    end
  end

  // rank of each record among the records of its cycle, by a log-depth prefix
  // count, registered before the records meet the free slot count
  logic [PrefixLevels:0][Sources-1:0][OffsetWidth-1:0] prefix;
  logic [Sources-1:0][OffsetWidth-1:0] rank;
  logic [OffsetWidth-1:0] arrived;

  always_comb begin
    prefix = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      prefix[0][source] = OffsetWidth'(in_valid_q[source]);
    end
    for (int unsigned level = 1; level <= PrefixLevels; level++) begin
      for (int unsigned source = 0; source < Sources; source++) begin
        prefix[level][source] = prefix[level-1][source];
        if (source >= (1 << (level - 1))) begin
          prefix[level][source] = prefix[level-1][source] + prefix[level-1][source-(1<<(level-1))];
        end
      end
    end
    for (int unsigned source = 0; source < Sources; source++) begin
      rank[source] = prefix[PrefixLevels][source] - OffsetWidth'(in_valid_q[source]);
    end
    arrived = prefix[PrefixLevels][Sources-1];
  end

  logic [Sources-1:0] ranked_valid_q;
  logic [Sources-1:0][OffsetWidth-1:0] rank_q;
  logic [OffsetWidth-1:0] arrived_q;
  err_rec_t [Sources-1:0] ranked_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked_valid_q <= '0;
      arrived_q <= '0;
    end else begin
      ranked_valid_q <= in_valid_q;
      arrived_q <= arrived;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < Sources; source++) begin
      if (in_valid_q[source]) begin
        rank_q[source] <= rank[source];
        ranked_record_q[source] <= in_record_q[source];
      end
    end
  end

  // records of one cycle take consecutive free slots in rank order, and the
  // ranks past the free slots are dropped
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic overflow_q;
  err_rec_t storage_q[Depth];
  logic [Sources-1:0] accept;
  logic [OffsetWidth-1:0] accepted;
  logic [CountWidth-1:0] free;
  logic dropped;
  logic pop_fire;

  assign free = CountWidth'(Depth) - count_q;
  assign pop_fire = ctrl_log_pop && (count_q != '0);
  assign dropped = (32'(arrived_q) > 32'(free));
  assign accepted = dropped ? OffsetWidth'(free) : arrived_q;

  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      accept[source] = ranked_valid_q[source] && (32'(rank_q[source]) < 32'(free));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (pop_fire) begin
        head_q <= head_q + 1'b1;
      end
      if (accepted != '0) begin
        tail_q <= tail_q + PtrWidth'(accepted);
      end
      if (pop_fire || (accepted != '0)) begin
        count_q <= count_q + CountWidth'(accepted) - CountWidth'(pop_fire);
      end
      if (dropped) begin
        overflow_q <= 1'b1;
      end else if (ctrl_log_overflow_clear) begin
        overflow_q <= 1'b0;
      end
    end
  end

  // each slot takes the one accepted record ranked to it, so the select is
  // one-hot and needs no priority
  logic [Depth-1:0] slot_take;
  err_rec_t [Depth-1:0] slot_record;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      slot_take[slot]   = 1'b0;
      slot_record[slot] = '0;
      for (int unsigned source = 0; source < Sources; source++) begin
        if (accept[source] && ((tail_q + PtrWidth'(rank_q[source])) == PtrWidth'(slot))) begin
          slot_take[slot]   = 1'b1;
          slot_record[slot] = slot_record[slot] | ranked_record_q[source];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (slot_take[slot]) begin
        storage_q[slot] <= slot_record[slot];
      end
    end
  end

  assign log_ctrl_valid = (count_q != '0);
  assign log_ctrl_record = storage_q[head_q];
  assign log_ctrl_count = count_q;
  assign log_ctrl_overflow = overflow_q;

endmodule
