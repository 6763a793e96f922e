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

  // records of one cycle take consecutive free slots
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic overflow_q;
  err_rec_t storage_q[Depth];
  logic [Sources-1:0][OffsetWidth-1:0] offset;
  logic [Sources-1:0] accept;
  logic [OffsetWidth-1:0] accepted;
  logic [CountWidth-1:0] free;
  logic dropped;
  logic pop_fire;

  assign free = CountWidth'(Depth) - count_q;
  assign pop_fire = ctrl_log_pop && (count_q != '0);

  always_comb begin
    accepted = '0;
    dropped  = 1'b0;
    for (int unsigned source = 0; source < Sources; source++) begin
      offset[source] = accepted;
      accept[source] = in_valid_q[source] && (32'(accepted) < 32'(free));
      if (accept[source]) begin
        accepted = accepted + 1'b1;
      end
      if (in_valid_q[source] && !accept[source]) begin
        dropped = 1'b1;
      end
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

  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < Sources; source++) begin
      if (accept[source]) begin
        storage_q[tail_q+PtrWidth'(offset[source])] <= in_record_q[source];
      end
    end
  end

  assign log_ctrl_valid = (count_q != '0);
  assign log_ctrl_record = storage_q[head_q];
  assign log_ctrl_count = count_q;
  assign log_ctrl_overflow = overflow_q;

endmodule
