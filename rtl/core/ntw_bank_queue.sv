module ntw_bank_queue
  import ntw_pkg::*;
#(
    parameter int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // up to two entries per cycle, slot 1 only with slot 0
    input logic [1:0] push_valid,
    input bank_entry_t [1:0] push_entry,

    output logic head_valid,
    output bank_entry_t head_entry,
    input logic pop,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  bank_entry_t [Depth-1:0] storage_q;
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [PtrWidth-1:0] tail_next;
  logic [CountWidth-1:0] count_q;
  logic pop_fire;
  logic [1:0] push_fire;
  logic [CountWidth-1:0] push_number;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_valid = (count_q != '0);
  assign head_entry = storage_q[head_q];
  assign count = count_q;
  assign pop_fire = head_valid && pop;
  assign push_fire = push_valid;
  assign tail_next = next_ptr(tail_q);
  assign push_number = CountWidth'(push_fire[0]) + CountWidth'(push_fire[1]);

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop_fire) begin
        head_q <= next_ptr(head_q);
      end
      if (push_fire[1]) begin
        tail_q <= next_ptr(tail_next);
      end else if (push_fire[0]) begin
        tail_q <= tail_next;
      end
      if (pop_fire || (push_number != '0)) begin
        count_q <= count_q + push_number - CountWidth'(pop_fire);
      end
    end
  end

  // storage, one register per slot so that synthesis keeps it out of memory inference
  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    logic write_first;
    logic write_second;

    assign write_first  = push_fire[0] && (tail_q == PtrWidth'(slot));
    assign write_second = push_fire[1] && (tail_next == PtrWidth'(slot));

    always_ff @(posedge clk) begin
      if (write_first || write_second) begin
        storage_q[slot] <= write_second ? push_entry[1] : push_entry[0];
      end
    end
  end

endmodule
