module sfec_cover_pscl_paths
  import sfec_pscl_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         update,
    input update_kind_e update_kind
);

  c_pscl_rate0 :
  cover property (@(posedge clk) disable iff (!rst_n) update && update_kind == UPDATE_RATE0);

  c_pscl_rate1 :
  cover property (@(posedge clk) disable iff (!rst_n) update && update_kind == UPDATE_RATE1);

endmodule
