// Ring order, stream framing and store ownership rules of the polar front end.
module sfec_pfront_chk
  import sfec_pkg::*;
  import sfec_pfront_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    // PORTS
    input logic                                               desc_valid,
    input logic                                               desc_ready,
    input ring_index_t                                        desc_index,
    input logic                                               cpl_valid,
    input logic                                               cpl_ready,
    input cpl_record_t                                        cpl_record,
    input logic                                               req_valid,
    input logic                                               in_valid,
    input logic                                               in_ready,
    input polar_cw_t                                          in_cw,
    input logic        [PolarBeatPositions-1:0][LlrWidth-1:0] in_llr,
    input polar_kind_e [PolarBeatPositions-1:0]               in_kind,
    input logic                                               in_last,
    input logic                                               out_valid,
    input logic                                               out_ready,
    input logic                                               out_last,
    // INTERNAL STATE
    input logic                                               fetch_start,
    input logic                                               fetch_done,
    input logic                                               store_read,
    input logic                                               store_write,
    input logic                                               recover_start,
    input logic                                               recover_idle,
    input logic                                               recover_pipe_busy,
    input logic                                               segment_valid
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned BeatCountWidth = 12;
  localparam int unsigned StreamWidth = $bits(polar_cw_t) + $bits(in_llr) + $bits(in_kind) + 1;

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width(StreamWidth)
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_cw, in_llr, in_kind, in_last})
  );

  // RESET
  // Only the block's ports are gated with rst_n, so a unit's valids are low from the
  // cycle after a reset cycle, once the flops behind them have cleared.
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !cpl_valid && !req_valid && !in_valid)
  else $error("a polar front end output is valid after a reset cycle");

  // COMPLETIONS
  sfec_chk_completion #(
      .Depth(QueueDepth)
  ) u_completion_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc_valid(desc_valid),
      .desc_ready(desc_ready),
      .desc_index(desc_index),
      .cpl_valid (cpl_valid),
      .cpl_ready (cpl_ready),
      .cpl_record(cpl_record)
  );

  // STORE OWNERSHIP
  a_fetch_into_free_store :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> fetch_done)
  else $error("segment fetch started while the store is still filling");

  a_store_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_read && store_write))
  else $error("store read and LLR write meet on the one-port store");

  a_recover_after_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) recover_start |-> fetch_done && recover_idle)
  else $error("rate recovery started before its segment was stored");

  // The walk pipeline drains before the segment record, so an idle recovery holds no index
  a_recover_pipe_empty :
  assert property (@(posedge clk) disable iff (!rst_n) recover_idle |-> !recover_pipe_busy)
  else $error("rate-recovery pipeline busy while no segment is in progress");

  // CODEWORD FRAMING
  // A codeword is exactly N/32 beats, and its decoded bits leave only against a segment record.
  logic [BeatCountWidth-1:0] in_beat_q;
  logic [BeatCountWidth-1:0] in_beats;

  assign in_beats = BeatCountWidth'(1'b1) << (in_cw.log2_n - 4'd5);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat_q <= '0;
    end else if (in_valid && in_ready) begin
      in_beat_q <= in_last ? '0 : (in_beat_q + 1'b1);
    end
  end

  a_in_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_last == (in_beat_q == in_beats - 1'b1)))
  else $error("codeword stream does not end after N/32 beats");

  a_output_has_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready && out_last |-> segment_valid)
  else $error("decoded segment without its segment record");

endmodule

bind sfec_pfront sfec_pfront_chk u_pfront_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .desc_valid       (desc.valid),
    .desc_ready       (desc.ready),
    .desc_index       (desc.index),
    .cpl_valid        (cpl.valid),
    .cpl_ready        (cpl.ready),
    .cpl_record       (cpl.record),
    .req_valid        (llr_rd.req_valid),
    .in_valid         (pol.in_valid),
    .in_ready         (pol.in_ready),
    .in_cw            (pol.in_cw),
    .in_llr           (pol.in_llr),
    .in_kind          (pol.in_kind),
    .in_last          (pol.in_last),
    .out_valid        (pol.out_valid),
    .out_ready        (pol.out_ready),
    .out_last         (pol.out_last),
    .fetch_start      (fetch_start),
    .fetch_done       (fetch_done),
    .store_read       (store_read),
    .store_write      (u_fetch.response),
    .recover_start    (recover_start),
    .recover_idle     (recover_idle),
    .recover_pipe_busy(u_recover.pipe_busy),
    .segment_valid    (segment_valid)
);

bind sfec_pfront sfec_dma_client_rd_chk u_llr_rd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(llr_rd.req_valid),
    .req_ready(llr_rd.req_ready),
    .req_addr (llr_rd.req_addr),
    .req_len  (llr_rd.req_len),
    .rsp_valid(llr_rd.rsp_valid),
    .rsp_ready(llr_rd.rsp_ready)
);
