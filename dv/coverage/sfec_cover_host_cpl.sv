module sfec_cover_host_cpl #(
    parameter int unsigned NumRings = 4,
    parameter int unsigned CountWidth = 5,
    parameter int unsigned Window = 16
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [NumRings-1:0][CountWidth-1:0] window_count,
    input logic [NumRings-1:0]                 halted
);

  logic window_full;

  always_comb begin
    window_full = 1'b0;
    for (int ring = 0; ring < int'(NumRings); ring++) begin
      window_full |= window_count[ring] == CountWidth'(Window);
    end
  end

  c_cpl_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) window_full);

  c_ring_halted :
  cover property (@(posedge clk) disable iff (!rst_n) halted != '0);

endmodule
