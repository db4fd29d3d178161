// Registered pipeline slice with a skid entry, full throughput with a registered ready.
module sfec_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             out_valid_q;
  logic [Width-1:0] out_data_q;
  logic             skid_valid_q;
  logic [Width-1:0] skid_data_q;
  logic             advance;

  assign in_ready  = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign advance   = out_ready || !out_valid_q;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q  <= skid_valid_q || in_valid;
      skid_valid_q <= 1'b0;
    end else if (in_valid && in_ready) begin
      skid_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (advance) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end else if (in_valid && in_ready) begin
      skid_data_q <= in_data;
    end
  end

endmodule
