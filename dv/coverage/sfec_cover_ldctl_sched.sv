module sfec_cover_ldctl_sched #(
    parameter logic        [1:0] PackTwo     = 2'd1,
    parameter logic        [1:0] PackFour    = 2'd2,
    parameter int unsigned       BypassDepth = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           block_take,
    input logic [                    1:0] pack,
    input logic                           issue,
    input logic                           waiting,
    input logic                           window_hit,
    input logic                           bypass,
    input logic [$clog2(BypassDepth)-1:0] bypass_source
);

  logic taken_q;

  always_ff @(posedge clk) taken_q <= block_take;

  c_pack_two :
  cover property (@(posedge clk) disable iff (!rst_n) taken_q && pack == PackTwo);

  c_pack_four :
  cover property (@(posedge clk) disable iff (!rst_n) taken_q && pack == PackFour);

  // Bypassed reads at every distance from the write, and a read held back by a write that
  // skipped a segment
  c_bypass_distance1 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && bypass && (bypass_source == 0));

  c_bypass_distance2 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && bypass && (bypass_source == 1));

  c_bypass_distance3 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && bypass && (bypass_source == 2));

  c_bypass_distance4 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && bypass && (bypass_source == 3));

  c_bypass_refused :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && window_hit && !bypass);

endmodule
