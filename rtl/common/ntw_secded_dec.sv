module ntw_secded_dec
  import ntw_pkg::*;
#(
  parameter int unsigned Width = 64,
  localparam int unsigned HammingWidth = secded_hamming_bits(Width),
  localparam int unsigned CheckWidth = HammingWidth + 1
) (
  input logic [Width-1:0] data,
  input logic [CheckWidth-1:0] check,
  output logic [Width-1:0] data_corrected,
  output logic [CheckWidth-1:0] syndrome,
  output logic error_correctable,
  output logic error_uncorrectable
);

  logic [CheckWidth-1:0] check_recomputed;
  logic [HammingWidth-1:0] hamming_syndrome;
  logic parity_error;

  ntw_secded_enc #(
    .Width(Width)
  ) u_enc (
    .data(data),
    .check(check_recomputed)
  );

  assign hamming_syndrome = check[HammingWidth-1:0] ^ check_recomputed[HammingWidth-1:0];
  assign parity_error = check[CheckWidth-1] ^ check_recomputed[CheckWidth-1] ^ (^hamming_syndrome);
  assign syndrome = {parity_error, hamming_syndrome};

  // odd weight is a single error, even nonzero weight a double
  assign error_correctable = parity_error;
  assign error_uncorrectable = !parity_error && (hamming_syndrome != '0);

  for (genvar data_idx = 0; data_idx < Width; data_idx++) begin : g_correct
    localparam logic [HammingWidth-1:0] Position = HammingWidth'(secded_position(data_idx));
    assign data_corrected[data_idx] = data[data_idx] ^ (parity_error && (hamming_syndrome == Position));
  end

endmodule
