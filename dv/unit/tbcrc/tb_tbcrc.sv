// Flat-port wrapper of sfec_tbcrc for the C++ unit testbench.
module tb_tbcrc
  import sfec_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // DESCRIPTORS
    input  logic                             desc_valid,
    output logic                             desc_ready,
    input  beat_t                            desc_data,
    input  ring_index_t                      desc_index,
    input  logic                             desc_fetch_error,
    // COMPLETIONS
    output logic                             cpl_valid,
    input  logic                             cpl_ready,
    output logic        [     DataWidth-1:0] cpl_record,
    // COMMANDS
    output logic                             cb_valid,
    input  logic                             cb_ready,
    output logic        [   JobTagWidth-1:0] cmd_job,
    output logic        [  CbIndexWidth-1:0] cmd_index,
    output logic                             cmd_first,
    output logic                             cmd_last,
    output logic                             cmd_skip,
    output logic                             cmd_abort,
    output logic                             cmd_base_graph,
    output logic        [        ZWidth-1:0] cmd_z,
    output logic        [     ZSetWidth-1:0] cmd_z_set,
    output logic        [        KWidth-1:0] cmd_k_prime,
    output logic        [        KWidth-1:0] cmd_k,
    output logic        [      NcbWidth-1:0] cmd_ncb,
    output logic        [      NcbWidth-1:0] cmd_k0,
    output logic        [CodedBitsWidth-1:0] cmd_e,
    output logic        [               3:0] cmd_qm,
    output logic        [      RowWidth-1:0] cmd_rows,
    output logic        [     IterWidth-1:0] cmd_max_iter,
    output logic                             cmd_early_term,
    output logic        [               1:0] cmd_crc_sel,
    output logic                             cmd_harq_combine,
    output logic                             cmd_harq_writeback,
    output logic        [      NcbWidth-1:0] cmd_stored_span,
    output logic        [      NcbWidth-1:0] cmd_new_span,
    output addr_t                            cmd_llr_addr,
    output addr_t                            cmd_harq_addr,
    output addr_t                            cmd_harq_region_end,
    // HARD DECISIONS
    input  logic        [               1:0] hd_valid,
    output logic        [               1:0] hd_ready,
    input  logic        [               1:0] hd_sop,
    input  logic        [               1:0] hd_eop,
    input  logic        [             127:0] hd_data,
    input  logic        [               7:0] hd_job,
    input  logic        [              15:0] hd_index,
    input  logic        [               9:0] hd_iterations,
    // PAYLOAD WRITES
    output logic                             aw_valid,
    input  logic                             aw_ready,
    output beat_addr_t                       aw_addr,
    output logic        [ BurstLenWidth-1:0] aw_len,
    output dma_tag_t                         aw_tag,
    output logic                             w_valid,
    input  logic                             w_ready,
    output beat_t                            w_data,
    output strb_t                            w_strb,
    output logic                             w_last,
    input  logic                             b_valid,
    input  dma_tag_t                         b_tag,
    input  logic                             b_error,
    // EVENTS
    input  logic                             evt_llr_valid,
    input  logic        [   JobTagWidth-1:0] evt_llr_job,
    input  logic        [               2:0] evt_llr_code,
    input  logic                             evt_harq_valid,
    input  logic        [   JobTagWidth-1:0] evt_harq_job,
    input  logic        [               2:0] evt_harq_code
);

  sfec_desc_if desc ();
  sfec_cpl_if cpl ();
  sfec_cb_if cb ();
  sfec_hd_if hd0 ();
  sfec_hd_if hd1 ();
  sfec_dma_wr_if payload_wr ();
  sfec_evt_if evt_llr ();
  sfec_evt_if evt_harq ();

  assign desc.valid = desc_valid;
  assign desc_ready = desc.ready;
  assign desc.desc = desc_data;
  assign desc.index = desc_index;
  assign desc.fetch_error = desc_fetch_error;

  assign cpl_valid = cpl.valid;
  assign cpl.ready = cpl_ready;
  assign cpl_record = cpl.record;

  assign cb_valid = cb.valid;
  assign cb.ready = cb_ready;
  assign cmd_job = cb.cmd.job;
  assign cmd_index = cb.cmd.index;
  assign cmd_first = cb.cmd.first;
  assign cmd_last = cb.cmd.last;
  assign cmd_skip = cb.cmd.skip;
  assign cmd_abort = cb.cmd.abort;
  assign cmd_base_graph = cb.cmd.base_graph;
  assign cmd_z = cb.cmd.z;
  assign cmd_z_set = cb.cmd.z_set;
  assign cmd_k_prime = cb.cmd.k_prime;
  assign cmd_k = cb.cmd.k;
  assign cmd_ncb = cb.cmd.ncb;
  assign cmd_k0 = cb.cmd.k0;
  assign cmd_e = cb.cmd.e;
  assign cmd_qm = cb.cmd.qm;
  assign cmd_rows = cb.cmd.rows;
  assign cmd_max_iter = cb.cmd.max_iter;
  assign cmd_early_term = cb.cmd.early_term;
  assign cmd_crc_sel = cb.cmd.crc_sel;
  assign cmd_harq_combine = cb.cmd.harq_combine;
  assign cmd_harq_writeback = cb.cmd.harq_writeback;
  assign cmd_stored_span = cb.cmd.stored_span;
  assign cmd_new_span = cb.cmd.new_span;
  assign cmd_llr_addr = cb.cmd.llr_addr;
  assign cmd_harq_addr = cb.cmd.harq_addr;
  assign cmd_harq_region_end = cb.cmd.harq_region_end;

  assign hd0.valid = hd_valid[0];
  assign hd1.valid = hd_valid[1];
  assign hd_ready = {hd1.ready, hd0.ready};
  assign hd0.sop = hd_sop[0];
  assign hd1.sop = hd_sop[1];
  assign hd0.eop = hd_eop[0];
  assign hd1.eop = hd_eop[1];
  assign hd0.data = hd_data[63:0];
  assign hd1.data = hd_data[127:64];
  assign hd0.job = hd_job[3:0];
  assign hd1.job = hd_job[7:4];
  assign hd0.index = hd_index[7:0];
  assign hd1.index = hd_index[15:8];
  assign hd0.iterations = hd_iterations[4:0];
  assign hd1.iterations = hd_iterations[9:5];
  assign hd0.converged = 1'b0;
  assign hd1.converged = 1'b0;

  assign aw_valid = payload_wr.aw_valid;
  assign payload_wr.aw_ready = aw_ready;
  assign aw_addr = payload_wr.aw_addr;
  assign aw_len = payload_wr.aw_len;
  assign aw_tag = payload_wr.aw_tag;
  assign w_valid = payload_wr.w_valid;
  assign payload_wr.w_ready = w_ready;
  assign w_data = payload_wr.w_data;
  assign w_strb = payload_wr.w_strb;
  assign w_last = payload_wr.w_last;
  assign payload_wr.b_valid = b_valid;
  assign payload_wr.b_tag = b_tag;
  assign payload_wr.b_error = b_error;

  assign evt_llr.valid = evt_llr_valid;
  assign evt_llr.job = evt_llr_job;
  assign evt_llr.code = job_event_e'(evt_llr_code);
  assign evt_harq.valid = evt_harq_valid;
  assign evt_harq.job = evt_harq_job;
  assign evt_harq.code = job_event_e'(evt_harq_code);

  sfec_tbcrc u_tbcrc (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc      (desc),
      .cpl       (cpl),
      .cb        (cb),
      .hd0       (hd0),
      .hd1       (hd1),
      .payload_wr(payload_wr),
      .evt_llr   (evt_llr),
      .evt_harq  (evt_harq)
  );

endmodule
