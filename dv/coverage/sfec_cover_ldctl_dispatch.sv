module sfec_cover_ldctl_dispatch #(
    parameter logic [1:0] PackOne = 2'd0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       full,
    input logic [1:0] full_pack,
    input logic       close_incompatible,
    input logic       close_hold
);

  // Closes of a packed group
  c_close_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && (full_pack != PackOne));

  c_close_incompatible :
  cover property (@(posedge clk) disable iff (!rst_n) close_incompatible);

  c_close_hold :
  cover property (@(posedge clk) disable iff (!rst_n) close_hold);

endmodule
