module sfec_cover_tbcrc_enc_seg (
    input logic clk,
    input logic rst_n,
    input logic job_take,
    input logic crc_long
);

  c_enc_crc16 :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && !crc_long);

endmodule
