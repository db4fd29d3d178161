module sfec_cover_ldenc_load
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     take,
    input enc_cmd_t cmd
);

  logic [NcbWidth:0] full_buffer;

  assign full_buffer = (NcbWidth + 1)'(cmd.z) * (NcbWidth + 1)'(cmd.base_graph ? 50 : 66);

  c_enc_qm1 :
  cover property (@(posedge clk) disable iff (!rst_n) take && cmd.qm == 4'd1);

  c_enc_qm2 :
  cover property (@(posedge clk) disable iff (!rst_n) take && cmd.qm == 4'd2);

  c_enc_qm4 :
  cover property (@(posedge clk) disable iff (!rst_n) take && cmd.qm == 4'd4);

  c_enc_qm6 :
  cover property (@(posedge clk) disable iff (!rst_n) take && cmd.qm == 4'd6);

  c_enc_qm8 :
  cover property (@(posedge clk) disable iff (!rst_n) take && cmd.qm == 4'd8);

  c_enc_limited_ncb :
  cover property (@(posedge clk) disable iff (!rst_n) take && (NcbWidth + 1)'(cmd.ncb) < full_buffer);

  c_enc_multi_block :
  cover property (@(posedge clk) disable iff (!rst_n) take && cmd.first && !cmd.last);

endmodule
