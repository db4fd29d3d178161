module sfec_cover_harq_track (
    input logic clk,
    input logic rst_n,
    input logic older_overlap
);

  c_harq_older_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) older_overlap);

endmodule
