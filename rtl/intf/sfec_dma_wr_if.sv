// One write client of the DMA. A burst is presented only when all its beats are ready.
interface sfec_dma_wr_if
  import sfec_pkg::*;
();
  logic                     aw_valid;
  logic                     aw_ready;
  beat_addr_t               aw_addr;
  logic [BurstLenWidth-1:0] aw_len;  // beats minus one
  dma_tag_t                 aw_tag;
  logic                     w_valid;
  logic                     w_ready;
  beat_t                    w_data;
  strb_t                    w_strb;
  logic                     w_last;
  logic                     b_valid;  // always accepted
  dma_tag_t                 b_tag;
  logic                     b_error;

  modport client(
      output aw_valid,
      input aw_ready,
      output aw_addr,
      output aw_len,
      output aw_tag,
      output w_valid,
      input w_ready,
      output w_data,
      output w_strb,
      output w_last,
      input b_valid,
      input b_tag,
      input b_error
  );

  modport dma(
      input aw_valid,
      output aw_ready,
      input aw_addr,
      input aw_len,
      input aw_tag,
      input w_valid,
      output w_ready,
      input w_data,
      input w_strb,
      input w_last,
      output b_valid,
      output b_tag,
      output b_error
  );

  modport monitor(
      input aw_valid,
      input aw_ready,
      input aw_addr,
      input aw_len,
      input aw_tag,
      input w_valid,
      input w_ready,
      input w_data,
      input w_strb,
      input w_last,
      input b_valid,
      input b_tag,
      input b_error
  );
endinterface
