// Occupancy and output rules of the shared descriptor queues.
module sfec_host_queue_chk
  import sfec_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [NumRings-1:0]                 in_valid,
    input logic [NumRings-1:0]                 in_ready,
    input logic [NumRings-1:0]                 out_valid,
    input logic [NumRings-1:0]                 out_ready,
    input logic [NumRings-1:0][     Width-1:0] out_data,
    input logic [NumRings-1:0][CountWidth-1:0] count,
    input logic [NumRings-1:0]                 grant
);

  logic [NumRings-1:0] push;
  logic [NumRings-1:0] pop;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_valid))
  else $error("descriptor beats for two rings in one cycle");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("two descriptor queue reads in one cycle");

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    a_room :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid[ring] |-> in_ready[ring])
    else $error("ring %0d descriptor arrived with its queue full", ring);

    a_count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count[ring]) <= Depth)
    else $error("ring %0d queue count out of range", ring);

    a_count_tracks :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count[ring] == $past(
        count[ring]
    ) + CountWidth'($past(
        push[ring]
    )) - CountWidth'($past(
        pop[ring]
    )))
    else $error("ring %0d queue count does not follow pushes and pops", ring);

    a_pop_when_held :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[ring] |-> count[ring] != '0)
    else $error("ring %0d presents a descriptor from an empty queue", ring);

    sfec_chk_handshake #(
        .Width(Width)
    ) u_out_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (out_valid[ring]),
        .ready  (out_ready[ring]),
        .payload(out_data[ring])
    );
  end

endmodule

bind sfec_host_queue sfec_host_queue_chk #(
    .Width(Width),
    .Depth(Depth)
) u_queue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .grant    (grant)
);
