module sfec_cover_dma_read #(
    parameter int unsigned NumSlots   = 32,
    parameter int unsigned CountWidth = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [CountWidth-1:0] free_count,
    input logic                  r_valid,
    input logic                  r_ready,
    input logic [           1:0] r_resp
);

  c_dma_slots_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);

  c_dma_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_valid && r_ready && r_resp[1]);

  c_dma_reset_outstanding :
  cover property (@(posedge clk) !rst_n && free_count != CountWidth'(NumSlots) && free_count != '0);

endmodule
