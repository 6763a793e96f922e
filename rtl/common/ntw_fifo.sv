module ntw_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    output logic push_ready,
    input T push_data,
    output logic pop_valid,
    input logic pop_ready,
    output T pop_data,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  T [Depth-1:0] storage_q;
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic push_fire;
  logic pop_fire;

  assign push_ready = (count_q != CountWidth'(Depth));
  assign pop_valid = (count_q != '0);
  assign pop_data = storage_q[head_q];
  assign count = count_q;
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_fire) begin
        tail_q <= next_ptr(tail_q);
      end
      if (pop_fire) begin
        head_q <= next_ptr(head_q);
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // storage, one register per slot so that synthesis keeps it out of memory inference
  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (push_fire && (tail_q == PtrWidth'(slot))) begin
        storage_q[slot] <= push_data;
      end
    end
  end

endmodule
