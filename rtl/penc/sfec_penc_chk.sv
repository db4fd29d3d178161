// Ring order and write ordering rules of the polar encoder.
module sfec_penc_chk
  import sfec_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        desc_valid,
    input logic        desc_ready,
    input ring_index_t desc_index,
    input logic        cpl_valid,
    input logic        cpl_ready,
    input cpl_record_t cpl_record,
    input logic        aw_valid,
    input logic        w_valid,
    input logic        code_done,
    input logic        write_start,
    input logic        write_done,
    input logic        coding,
    input logic        writing
);

  // RESET
  // Only the block's ports are gated with rst_n, so a unit's valids are low from the
  // cycle after a reset cycle, once the flops behind them have cleared.
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !cpl_valid && !aw_valid && !w_valid)
  else $error("a polar encoder output is valid after a reset cycle");

  // COMPLETIONS
  sfec_chk_completion #(
      .Depth(1)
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

  // WRITES
  a_write_after_code :
  assert property (@(posedge clk) disable iff (!rst_n) write_start |-> code_done)
  else $error("coded bits written before the codeword is complete");

  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid || w_valid |-> writing)
  else $error("coded-bit write outside the write phase");

  a_completion_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !writing && !coding)
  else $error("completion offered while the job still codes or writes");

  a_done_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> writing)
  else $error("write done outside the write phase");

endmodule

bind sfec_penc sfec_penc_chk u_penc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .desc_valid (desc.valid),
    .desc_ready (desc.ready),
    .desc_index (desc.index),
    .cpl_valid  (cpl.valid),
    .cpl_ready  (cpl.ready),
    .cpl_record (cpl.record),
    .aw_valid   (out_wr.aw_valid),
    .w_valid    (out_wr.w_valid),
    .code_done  (code_done),
    .write_start(write_start),
    .write_done (write_done),
    .coding     (state_q == ENC_CODE),
    .writing    (state_q == ENC_WRITE)
);
