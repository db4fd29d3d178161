// Flat-port wrapper of sfec_host for the C++ unit testbench.
module sfec_host_tb
  import sfec_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // register port
    input  logic        [ RegAddrWidth-1:0] s_axil_awaddr,
    input  logic                            s_axil_awvalid,
    output logic                            s_axil_awready,
    input  logic        [ RegDataWidth-1:0] s_axil_wdata,
    input  logic        [              3:0] s_axil_wstrb,
    input  logic                            s_axil_wvalid,
    output logic                            s_axil_wready,
    output logic        [              1:0] s_axil_bresp,
    output logic                            s_axil_bvalid,
    input  logic                            s_axil_bready,
    input  logic        [ RegAddrWidth-1:0] s_axil_araddr,
    input  logic                            s_axil_arvalid,
    output logic                            s_axil_arready,
    output logic        [ RegDataWidth-1:0] s_axil_rdata,
    output logic        [              1:0] s_axil_rresp,
    output logic                            s_axil_rvalid,
    input  logic                            s_axil_rready,
    // descriptor fetch
    output logic                            fetch_req_valid,
    input  logic                            fetch_req_ready,
    output beat_addr_t                      fetch_req_addr,
    output logic        [BurstLenWidth-1:0] fetch_req_len,
    input  logic                            fetch_rsp_valid,
    output logic                            fetch_rsp_ready,
    input  beat_t                           fetch_rsp_data,
    input  logic                            fetch_rsp_last,
    input  logic                            fetch_rsp_error,
    // completion writes
    output logic                            cpl_aw_valid,
    input  logic                            cpl_aw_ready,
    output beat_addr_t                      cpl_aw_addr,
    output logic        [BurstLenWidth-1:0] cpl_aw_len,
    output dma_tag_t                        cpl_aw_tag,
    output logic                            cpl_w_valid,
    input  logic                            cpl_w_ready,
    output beat_t                           cpl_w_data,
    output strb_t                           cpl_w_strb,
    output logic                            cpl_w_last,
    input  logic                            cpl_b_valid,
    input  dma_tag_t                        cpl_b_tag,
    input  logic                            cpl_b_error,
    // descriptors to the pipelines
    output logic        [     NumRings-1:0] desc_valid,
    input  logic        [     NumRings-1:0] desc_ready,
    output beat_t       [     NumRings-1:0] desc_data,
    output ring_index_t [     NumRings-1:0] desc_index,
    output logic        [     NumRings-1:0] desc_fetch_error,
    // completions from the pipelines
    input  logic        [     NumRings-1:0] cpl_valid,
    output logic        [     NumRings-1:0] cpl_ready,
    input  beat_t       [     NumRings-1:0] cpl_record,
    // status
    input  logic        [   NumEngines-1:0] engine_busy,
    input  logic                            blocks_done,
    input  logic                            poison_sticky,
    output logic                            poison_clear,
    output logic        [              3:0] irq
);

  sfec_axil_if axil ();
  sfec_dma_rd_if fetch_rd ();
  sfec_dma_wr_if cpl_wr ();
  sfec_desc_if desc_port[NumRings] ();
  sfec_cpl_if cpl_port[NumRings] ();
  sfec_status_if status ();

  // REGISTER PORT
  assign axil.awaddr        = s_axil_awaddr;
  assign axil.awvalid       = s_axil_awvalid;
  assign s_axil_awready     = axil.awready;
  assign axil.wdata         = s_axil_wdata;
  assign axil.wstrb         = s_axil_wstrb;
  assign axil.wvalid        = s_axil_wvalid;
  assign s_axil_wready      = axil.wready;
  assign s_axil_bresp       = axil.bresp;
  assign s_axil_bvalid      = axil.bvalid;
  assign axil.bready        = s_axil_bready;
  assign axil.araddr        = s_axil_araddr;
  assign axil.arvalid       = s_axil_arvalid;
  assign s_axil_arready     = axil.arready;
  assign s_axil_rdata       = axil.rdata;
  assign s_axil_rresp       = axil.rresp;
  assign s_axil_rvalid      = axil.rvalid;
  assign axil.rready        = s_axil_rready;

  // MEMORY CLIENTS
  assign fetch_req_valid    = fetch_rd.req_valid;
  assign fetch_rd.req_ready = fetch_req_ready;
  assign fetch_req_addr     = fetch_rd.req_addr;
  assign fetch_req_len      = fetch_rd.req_len;
  assign fetch_rd.rsp_valid = fetch_rsp_valid;
  assign fetch_rsp_ready    = fetch_rd.rsp_ready;
  assign fetch_rd.rsp_data  = fetch_rsp_data;
  assign fetch_rd.rsp_last  = fetch_rsp_last;
  assign fetch_rd.rsp_error = fetch_rsp_error;

  assign cpl_aw_valid       = cpl_wr.aw_valid;
  assign cpl_wr.aw_ready    = cpl_aw_ready;
  assign cpl_aw_addr        = cpl_wr.aw_addr;
  assign cpl_aw_len         = cpl_wr.aw_len;
  assign cpl_aw_tag         = cpl_wr.aw_tag;
  assign cpl_w_valid        = cpl_wr.w_valid;
  assign cpl_wr.w_ready     = cpl_w_ready;
  assign cpl_w_data         = cpl_wr.w_data;
  assign cpl_w_strb         = cpl_wr.w_strb;
  assign cpl_w_last         = cpl_wr.w_last;
  assign cpl_wr.b_valid     = cpl_b_valid;
  assign cpl_wr.b_tag       = cpl_b_tag;
  assign cpl_wr.b_error     = cpl_b_error;

  // PIPELINES
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    assign desc_valid[ring]       = desc_port[ring].valid;
    assign desc_port[ring].ready  = desc_ready[ring];
    assign desc_data[ring]        = desc_port[ring].desc;
    assign desc_index[ring]       = desc_port[ring].index;
    assign desc_fetch_error[ring] = desc_port[ring].fetch_error;
    assign cpl_port[ring].valid   = cpl_valid[ring];
    assign cpl_ready[ring]        = cpl_port[ring].ready;
    assign cpl_port[ring].record  = cpl_record_t'(cpl_record[ring]);
  end

  // STATUS
  assign status.engine_busy   = engine_busy;
  assign status.blocks_done   = blocks_done;
  assign status.poison_sticky = poison_sticky;
  assign poison_clear         = status.poison_clear;

  sfec_host u_host (
      .clk      (clk),
      .rst_n    (rst_n),
      .axil     (axil),
      .fetch_rd (fetch_rd),
      .cpl_wr   (cpl_wr),
      .desc_dec (desc_port[RingLdpcDecode]),
      .desc_enc (desc_port[RingLdpcEncode]),
      .desc_pdec(desc_port[RingPolarDecode]),
      .desc_penc(desc_port[RingPolarEncode]),
      .cpl_dec  (cpl_port[RingLdpcDecode]),
      .cpl_enc  (cpl_port[RingLdpcEncode]),
      .cpl_pdec (cpl_port[RingPolarDecode]),
      .cpl_penc (cpl_port[RingPolarEncode]),
      .status   (status),
      .irq      (irq)
  );

endmodule
