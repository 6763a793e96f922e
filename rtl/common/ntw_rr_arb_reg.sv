module ntw_rr_arb_reg #(
    parameter type T = logic,
    parameter int unsigned Width = 4,
    parameter bit ResetData = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [Width-1:0] in_valid,
    output logic [Width-1:0] in_ready,
    input T [Width-1:0] in_data,
    output logic load,
    output T load_data,
    output logic out_valid,
    input logic out_ready,
    output T out_data
);

  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1;

  logic [Width-1:0] grant;
  logic [IndexWidth-1:0] winner;
  logic valid_q;
  T data_q;

  // the register loads when it is empty or being taken
  assign load = enable && (!valid_q || out_ready) && (in_valid != '0);

  ntw_rr_arb #(
      .Width(Width)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(in_valid),
      .advance(load),
      .grant(grant)
  );

  always_comb begin
    winner = '0;
    for (int unsigned source = 0; source < Width; source++) begin
      if (grant[source]) begin
        winner |= IndexWidth'(source);
      end
      in_ready[source] = load && grant[source];
    end
  end

  assign load_data = in_data[winner];

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
    end else if (out_ready) begin
      valid_q <= 1'b0;
    end
  end

  if (ResetData) begin : g_data_reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_q <= '0;
      end else if (load) begin
        data_q <= load_data;
      end
    end
  end else begin : g_data
    always_ff @(posedge clk) begin
      if (load) begin
        data_q <= load_data;
      end
    end
  end

  assign out_valid = valid_q;
  assign out_data  = data_q;

endmodule
