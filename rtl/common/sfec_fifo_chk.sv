// FIFO occupancy rules, bound into every sfec_fifo.
module sfec_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     Width-1:0] out_data,
    input logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < FullCount)
  else $error("push into a full FIFO");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("pop from an empty FIFO");

  // The count can only leave its range when its width allows values above Depth
  if ((1 << CountWidth) - 1 > Depth) begin : g_range
    a_count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FullCount)
    else $error("FIFO count out of range");
  end

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )))
  else $error("FIFO count does not follow pushes and pops");

  sfec_chk_handshake #(
      .Width(Width)
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload(out_data)
  );

endmodule

bind sfec_fifo sfec_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
