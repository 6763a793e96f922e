module ntw_secded_enc
  import ntw_pkg::*;
#(
  parameter int unsigned Width = 64,
  localparam int unsigned HammingWidth = secded_hamming_bits(Width),
  localparam int unsigned CheckWidth = HammingWidth + 1
) (
  input logic [Width-1:0] data,
  output logic [CheckWidth-1:0] check
);

  logic [HammingWidth-1:0] hamming;

  for (genvar check_idx = 0; check_idx < HammingWidth; check_idx++) begin : g_check
    localparam logic [Width-1:0] CheckMask = Width'(secded_mask(Width, check_idx));
    assign hamming[check_idx] = ^(data & CheckMask);
  end

  // overall parity last
  assign check = {(^data) ^ (^hamming), hamming};

endmodule
