// Ordering, handshake and read-credit rules of the encode side of the TB unit.
module sfec_tbcrc_enc_chk
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    // PORTS
    input logic                            desc_valid,
    input logic                            desc_ready,
    input ring_index_t                     desc_index,
    input logic                            cpl_valid,
    input logic                            cpl_ready,
    input cpl_record_t                     cpl_record,
    input logic                            req_valid,
    input logic        [BurstLenWidth-1:0] req_len,
    input logic                            rsp_valid,
    input logic                            cmd_valid,
    input logic                            cmd_ready,
    input enc_cmd_t                        cmd,
    input logic                            word_valid,
    input logic                            word_ready,
    input logic        [     WordBits-1:0] word,
    input logic                            word_last,
    input logic                            word_error,
    input logic                            done_valid,
    input logic                            done_ready,
    // INTERNAL STATE
    input logic        [              5:0] reserved,
    input logic                            beat_room
);

  localparam int unsigned BufferBeats = 32;
  localparam int unsigned QueueDepth = 16;

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width($bits(enc_cmd_t))
  ) u_cmd_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_valid),
      .ready  (cmd_ready),
      .payload(cmd)
  );

  sfec_chk_handshake #(
      .Width(WordBits + 2)
  ) u_word_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (word_valid),
      .ready  (word_ready),
      .payload({word, word_last, word_error})
  );

  // RESET
  // Only the block's ports are gated with rst_n, so a unit's valids are low from the
  // cycle after a reset cycle, once the flops behind them have cleared.
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !cpl_valid && !req_valid && !cmd_valid &&
      !word_valid)
  else $error("an encode-side output is valid after a reset cycle");

  // READ CREDITS
  // A burst is asked for only when the beat buffer has room for all of it.
  a_credit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> 32'(reserved) + 32'(req_len) + 1 <= BufferBeats)
  else $error("a payload burst without buffer room for all its beats");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved) <= BufferBeats)
  else $error("payload credits exceed the buffer");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> beat_room)
  else $error("a payload beat found the buffer full");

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

  a_done_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) done_ready |-> done_valid)
  else $error("a job end taken that was not offered");

endmodule

bind sfec_tbcrc_enc sfec_tbcrc_enc_chk u_tbcrc_enc_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .desc_valid(desc.valid),
    .desc_ready(desc.ready),
    .desc_index(desc.index),
    .cpl_valid (cpl.valid),
    .cpl_ready (cpl.ready),
    .cpl_record(cpl.record),
    .req_valid (payload_rd.req_valid),
    .req_len   (payload_rd.req_len),
    .rsp_valid (payload_rd.rsp_valid),
    .cmd_valid (enc.cmd_valid),
    .cmd_ready (enc.cmd_ready),
    .cmd       (enc.cmd),
    .word_valid(enc.word_valid),
    .word_ready(enc.word_ready),
    .word      (enc.word),
    .word_last (enc.word_last),
    .word_error(enc.word_error),
    .done_valid(enc.done_valid),
    .done_ready(enc.done_ready),
    .reserved  (u_read.reserved_q),
    .beat_room (u_read.buffer_ready)
);

bind sfec_tbcrc_enc sfec_dma_client_rd_chk u_payload_rd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(payload_rd.req_valid),
    .req_ready(payload_rd.req_ready),
    .req_addr (payload_rd.req_addr),
    .req_len  (payload_rd.req_len),
    .rsp_valid(payload_rd.rsp_valid),
    .rsp_ready(payload_rd.rsp_ready)
);
