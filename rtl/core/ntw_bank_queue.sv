module ntw_bank_queue
  import ntw_pkg::*;
#(
    parameter int unsigned Depth = 8,
    // the RAM wrappers build arrays up to this size from flops
    parameter int unsigned RamMinBits = 4096,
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
  localparam int unsigned EntryWidth = $bits(bank_entry_t);
  localparam int unsigned HalfDepth = Depth / 2;

  // Two entries are written per cycle, so a RAM queue is split into an even and an odd half.
  // When a half is small enough that the wrapper would build it from flops anyway, the queue
  // keeps its own registers, which are read in the cycle of use and need no bypass.
  localparam bit UseRam = (Depth > 2) && (HalfDepth * EntryWidth > RamMinBits);

  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] head_next;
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
  assign count = count_q;
  assign pop_fire = head_valid && pop;
  assign push_fire = push_valid;
  assign head_next = next_ptr(head_q);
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
        head_q <= head_next;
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

  if (UseRam) begin : g_ram

    if ((Depth % 2) != 0) begin : g_depth_check
      $error("a RAM queue needs an even depth");
    end

    localparam int unsigned HalfWidth = $clog2(HalfDepth);

    // entry n is word n / 2 of half n % 2, so the two entries of a push and the head and the
    // entry behind it always fall in different halves
    logic half_read_enable;
    logic [1:0][HalfWidth-1:0] half_read_addr;
    logic [1:0][EntryWidth-1:0] half_read_data;
    logic [1:0] half_write_enable;
    logic [1:0][HalfWidth-1:0] half_write_addr;
    logic [1:0][EntryWidth-1:0] half_write_data;
    logic [1:0] bypass_load;
    logic [1:0] bypass_valid_q;
    logic [1:0][EntryWidth-1:0] bypass_entry_q;
    logic head_half;

    // an empty queue with no push has no head next cycle
    assign half_read_enable = head_valid || push_fire[0];

    for (genvar half = 0; half < 2; half++) begin : g_half
      logic head_here;
      logic first_here;

      assign head_here = (head_q[0] == 1'(half));
      assign first_here = (tail_q[0] == 1'(half));

      // both candidates for next cycle's head are read, one per half
      assign half_read_addr[half] = head_here ? HalfWidth'(head_q >> 1) : HalfWidth'(head_next >> 1);

      assign half_write_enable[half] = first_here ? push_fire[0] : push_fire[1];
      assign half_write_addr[half] = first_here ? HalfWidth'(tail_q >> 1) : HalfWidth'(tail_next >> 1);
      assign half_write_data[half] = first_here ? push_entry[0] : push_entry[1];

      ntw_ram_1r1w #(
          .Width(EntryWidth),
          .Depth(HalfDepth)
      ) u_half (
          .clk(clk),
          .rst_n(rst_n),
          .read_enable(half_read_enable),
          .read_addr(half_read_addr[half]),
          .read_data(half_read_data[half]),
          .write_enable(half_write_enable[half]),
          .write_addr(half_write_addr[half]),
          .write_mask(1'b1),
          .write_data(half_write_data[half])
      );

      // The RAM returns the old contents when a word is read and written in one cycle, so an
      // entry pushed into the head or the slot behind it is taken from a register instead.
      assign bypass_load[half] = half_read_enable && half_write_enable[half]
          && (half_write_addr[half] == half_read_addr[half]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bypass_valid_q[half] <= 1'b0;
        end else begin
          bypass_valid_q[half] <= bypass_load[half];
        end
      end

      always_ff @(posedge clk) begin
        if (bypass_load[half]) begin
          bypass_entry_q[half] <= half_write_data[half];
        end
      end
    end

    // head
    assign head_half = head_q[0];
    assign head_entry = bank_entry_t'(bypass_valid_q[head_half] ? bypass_entry_q[head_half]
                                                                : half_read_data[head_half]);

  end else begin : g_flops

    bank_entry_t [Depth-1:0] storage_q;

    assign head_entry = storage_q[head_q];

    // one register per slot so that synthesis keeps it out of memory inference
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

  end

endmodule
