// Cover points of the test plan, bound into the units of the top-level coverage build.
module sfec_cover_fifo (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready
);

  c_fifo_full_push :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule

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

module sfec_cover_harq_track (
    input logic clk,
    input logic rst_n,
    input logic older_overlap
);

  c_harq_older_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) older_overlap);

endmodule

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

bind sfec_fifo sfec_cover_fifo u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready)
);

bind sfec_dma_read sfec_cover_dma_read #(
    .NumSlots  (NumSlots),
    .CountWidth(CountWidth)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .free_count(free_count_q),
    .r_valid   (r_valid),
    .r_ready   (r_ready),
    .r_resp    (r_resp)
);

bind sfec_host_cpl sfec_cover_host_cpl #(
    .NumRings  (NumRings),
    .CountWidth(WindowCountWidth),
    .Window    (Window)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .window_count(window_count_q),
    .halted      (halted_q)
);

bind sfec_harq_track sfec_cover_harq_track u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .older_overlap(older_overlap)
);

bind sfec_ldctl_sched sfec_cover_ldctl_sched #(
    .PackTwo (PACK_TWO),
    .PackFour(PACK_FOUR)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .block_take(block_take),
    .pack      (pack)
);
