module sfec_cover_ldctl_sched #(
    parameter logic [1:0] PackTwo  = 2'd1,
    parameter logic [1:0] PackFour = 2'd2
) (
    input logic       clk,
    input logic       rst_n,
    input logic       block_take,
    input logic [1:0] pack
);

  logic taken_q;

  always_ff @(posedge clk) taken_q <= block_take;

  c_pack_two :
  cover property (@(posedge clk) disable iff (!rst_n) taken_q && pack == PackTwo);

  c_pack_four :
  cover property (@(posedge clk) disable iff (!rst_n) taken_q && pack == PackFour);

endmodule
