module ntw_ram_1p #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 256,
  parameter int unsigned Granule = Width,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned MaskWidth = Width / Granule
) (
  input logic clk,
  input logic enable,
  input logic write,
  input logic [AddrWidth-1:0] addr,
  input logic [MaskWidth-1:0] write_mask,
  input logic [Width-1:0] write_data,
  output logic [Width-1:0] read_data
);

  // behavioral model, one cycle read latency; a write returns no data
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk) begin
    if (enable && write) begin
      for (int unsigned granule_idx = 0; granule_idx < MaskWidth; granule_idx++) begin
        if (write_mask[granule_idx]) begin
          memory_q[addr][granule_idx*Granule+:Granule] <= write_data[granule_idx*Granule+:Granule];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= memory_q[addr];
    end
  end

endmodule
