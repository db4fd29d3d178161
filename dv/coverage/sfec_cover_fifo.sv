module sfec_cover_fifo (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready
);

  c_fifo_full_push :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule
