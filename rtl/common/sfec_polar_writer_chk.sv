// Burst, beat and response rules of the polar result writer.
module sfec_polar_writer_chk
  import sfec_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start,
    input logic                           done,
    input logic                           aw_valid,
    input logic                           aw_ready,
    input logic                           w_valid,
    input logic                           w_ready,
    input logic                           w_last,
    input logic                           b_valid
);

  localparam int unsigned CountWidth = 8;

  typedef logic [CountWidth-1:0] count_t;

  // BURST TRACKING
  logic                       aw_take;
  logic                       w_take;
  logic                       in_burst_q;
  count_t                     outstanding_q;
  logic                       busy_q;

  assign aw_take = aw_valid && aw_ready;
  assign w_take  = w_valid && w_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst_q    <= 1'b0;
      outstanding_q <= '0;
      busy_q        <= 1'b0;
    end else begin
      if (aw_take) begin
        in_burst_q <= 1'b1;
      end else if (w_take && w_last) begin
        in_burst_q <= 1'b0;
      end
      outstanding_q <= outstanding_q + count_t'(aw_take) - count_t'(b_valid);
      if (start) busy_q <= 1'b1;
      else if (done) busy_q <= 1'b0;
    end
  end

  // PROPERTIES
  // The valids are low from the cycle after a reset cycle, once the state has cleared.
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !aw_valid && !w_valid)
  else $error("polar writer active after a reset cycle");

  a_one_burst_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> !in_burst_q)
  else $error("burst address offered before the previous burst's beats");

  a_done_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> !in_burst_q && (outstanding_q == count_t'(b_valid)))
  else $error("writer done with bursts or responses outstanding");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q)
  else $error("writer started while busy");

endmodule

bind sfec_polar_writer sfec_polar_writer_chk u_writer_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (start),
    .done    (done),
    .aw_valid(out_wr.aw_valid),
    .aw_ready(out_wr.aw_ready),
    .w_valid (out_wr.w_valid),
    .w_ready (out_wr.w_ready),
    .w_last  (out_wr.w_last),
    .b_valid (out_wr.b_valid)
);

bind sfec_polar_writer sfec_dma_client_wr_chk u_out_wr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_valid(out_wr.aw_valid),
    .aw_ready(out_wr.aw_ready),
    .aw_addr (out_wr.aw_addr),
    .aw_len  (out_wr.aw_len),
    .aw_tag  (out_wr.aw_tag),
    .w_valid (out_wr.w_valid),
    .w_ready (out_wr.w_ready),
    .w_data  (out_wr.w_data),
    .w_strb  (out_wr.w_strb),
    .w_last  (out_wr.w_last),
    .b_valid (out_wr.b_valid)
);
