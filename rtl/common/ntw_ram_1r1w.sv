module ntw_ram_1r1w #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 256,
  parameter int unsigned Granule = Width,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned MaskWidth = Width / Granule
) (
  input logic clk,
  input logic read_enable,
  input logic [AddrWidth-1:0] read_addr,
  output logic [Width-1:0] read_data,
  input logic write_enable,
  input logic [AddrWidth-1:0] write_addr,
  input logic [MaskWidth-1:0] write_mask,
  input logic [Width-1:0] write_data
);

  // behavioral model, one cycle read latency; a read and a write to one
  // address in the same cycle return the old contents
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
        if (write_mask[granule_idx]) begin
          memory_q[write_addr][granule_idx*Granule+:Granule] <=
              write_data[granule_idx*Granule+:Granule];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory_q[read_addr];
    end
  end

endmodule
