module fakeregfile_128x64 (
  input logic rclk,
  input logic ren_in,
  input logic [6:0] raddr_in,
  output logic [63:0] rdata_out,
  input logic wclk,
  input logic wen_in,
  input logic [6:0] waddr_in,
  input logic [63:0] wmask_in,
  input logic [63:0] wdata_in
);

  logic [63:0] memory_q[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the address being written returns the old contents
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end
  end

endmodule
