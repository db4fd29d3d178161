module sfec_cover_penc (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        pbch,
    input logic [10:0] coded_bits
);

  // PDCCH aggregation levels, 108 coded bits per control channel element
  c_penc_al1 :
  cover property (@(posedge clk) disable iff (!rst_n) start && !pbch && coded_bits == 11'd108);

  c_penc_al2 :
  cover property (@(posedge clk) disable iff (!rst_n) start && !pbch && coded_bits == 11'd216);

  c_penc_al4 :
  cover property (@(posedge clk) disable iff (!rst_n) start && !pbch && coded_bits == 11'd432);

  c_penc_al8 :
  cover property (@(posedge clk) disable iff (!rst_n) start && !pbch && coded_bits == 11'd864);

  c_penc_al16 :
  cover property (@(posedge clk) disable iff (!rst_n) start && !pbch && coded_bits == 11'd1728);

  c_penc_pbch :
  cover property (@(posedge clk) disable iff (!rst_n) start && pbch);

endmodule
