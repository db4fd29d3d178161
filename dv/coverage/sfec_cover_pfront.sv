module sfec_cover_pfront (
    input logic clk,
    input logic rst_n,
    input logic checking,
    input logic fetch_error,
    input logic invalid,
    input logic two_segments
);

  c_uci_two_segments :
  cover property (@(posedge clk) disable iff (!rst_n) checking && !fetch_error && !invalid && two_segments);

endmodule
