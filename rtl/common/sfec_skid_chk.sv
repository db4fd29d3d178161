// Output handshake rules, bound into every sfec_skid.
module sfec_skid_chk #(
    parameter int unsigned Width = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data
);

  sfec_chk_handshake #(
      .Width(Width)
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload(out_data)
  );

endmodule

bind sfec_skid sfec_skid_chk #(
    .Width(Width)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
