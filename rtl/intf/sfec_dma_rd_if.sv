// One read client of the DMA. Bursts are requested whole; data returns in request order.
interface sfec_dma_rd_if
  import sfec_pkg::*;
();
  logic                     req_valid;
  logic                     req_ready;
  beat_addr_t               req_addr;
  logic [BurstLenWidth-1:0] req_len;  // beats minus one
  logic                     rsp_valid;
  logic                     rsp_ready;
  beat_t                    rsp_data;
  logic                     rsp_last;
  logic                     rsp_error;  // SLVERR or DECERR on this beat, data is zero

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_len,
      input rsp_valid,
      output rsp_ready,
      input rsp_data,
      input rsp_last,
      input rsp_error
  );

  modport dma(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_len,
      output rsp_valid,
      input rsp_ready,
      output rsp_data,
      output rsp_last,
      output rsp_error
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_len,
      input rsp_valid,
      input rsp_ready,
      input rsp_data,
      input rsp_last,
      input rsp_error
  );
endinterface
