module sfec_cover_polar_build (
    input logic       clk,
    input logic       rst_n,
    input logic       done,
    input logic [1:0] mode,
    input logic       parity_check,
    input logic       weighted_parity
);

  c_polar_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) done && mode == sfec_polar_pkg::POLAR_REPEAT);

  c_polar_puncture :
  cover property (@(posedge clk) disable iff (!rst_n) done && mode == sfec_polar_pkg::POLAR_PUNCTURE);

  c_polar_shorten :
  cover property (@(posedge clk) disable iff (!rst_n) done && mode == sfec_polar_pkg::POLAR_SHORTEN);

  c_polar_pc_weighted :
  cover property (@(posedge clk) disable iff (!rst_n) done && parity_check && weighted_parity);

  c_polar_pc_unweighted :
  cover property (@(posedge clk) disable iff (!rst_n) done && parity_check && !weighted_parity);

endmodule
