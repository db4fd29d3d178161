// Control of one LDPC engine: schedule, CRC check and output buffer.
module sfec_ldctl_engine
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // BLOCK HANDOFF
    input  logic                               block_valid,
    input  logic                               block_bank,
    input  group_cmd_t                         block_cmd,
    output logic                               block_take,
    output logic                               release_valid,
    output logic                               release_bank,
    // BANK LOAD
    input  logic                               load_valid,
    input  logic                               load_bank,
    input  logic             [ColumnWidth-1:0] load_column,
    input  logic             [ GroupWidth-1:0] load_group,
    input  llr_group_t                         load_llr,
    // ENGINE AND OUTPUT
           sfec_eng_if.ctl                     eng,
           sfec_hd_if.source                   hd,
    output logic                               busy,
    output logic                               working,
    output logic                               done
);

  assign eng.load_valid  = load_valid;
  assign eng.load_bank   = load_bank;
  assign eng.load_column = load_column;
  assign eng.load_group  = load_group;
  assign eng.load_llr    = load_llr;

  // SCHEDULE
  logic                        crc_setup;
  crc_sel_e                    crc_sel;
  logic     [      KWidth-1:0] k_prime;
  logic                        readout_start;
  logic     [SegmentWidth-1:0] readout_segment;
  logic     [ MaxSegments-1:0] segment_room;
  logic                        crc_done;
  logic                        crc_pass;
  logic                        commit;
  logic                        discard;
  job_tag_t                    result_job;
  logic     [CbIndexWidth-1:0] result_index;
  logic     [   IterWidth-1:0] result_iterations;
  logic                        result_converged;

  sfec_ldctl_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .block_valid      (block_valid),
      .block_bank       (block_bank),
      .block_cmd        (block_cmd),
      .block_take       (block_take),
      .release_valid    (release_valid),
      .release_bank     (release_bank),
      .decode_bank      (eng.decode_bank),
      .z                (eng.z),
      .pack             (eng.pack),
      .rd_valid         (eng.rd_valid),
      .rd_column        (eng.rd_column),
      .rd_shift         (eng.rd_shift),
      .rd_slot          (eng.rd_slot),
      .rd_index         (eng.rd_index),
      .rd_row           (eng.rd_row),
      .rd_first         (eng.rd_first),
      .rd_last          (eng.rd_last),
      .rd_fresh         (eng.rd_fresh),
      .rd_readout       (eng.rd_readout),
      .rd_bypass        (eng.rd_bypass),
      .rd_source        (eng.rd_source),
      .wr_valid         (eng.wr_valid),
      .wr_column        (eng.wr_column),
      .wr_shift         (eng.wr_shift),
      .wr_slot          (eng.wr_slot),
      .wr_index         (eng.wr_index),
      .wr_first         (eng.wr_first),
      .wr_last          (eng.wr_last),
      .wr_segments      (eng.wr_segments),
      .et_valid         (eng.et_valid),
      .et_ok            (eng.et_ok),
      .crc_setup        (crc_setup),
      .crc_sel          (crc_sel),
      .k_prime          (k_prime),
      .readout_segment  (readout_segment),
      .readout_start    (readout_start),
      .crc_done         (crc_done),
      .crc_pass         (crc_pass),
      .segment_room     (segment_room),
      .commit           (commit),
      .discard          (discard),
      .result_job       (result_job),
      .result_index     (result_index),
      .result_iterations(result_iterations),
      .result_converged (result_converged),
      .busy             (busy),
      .working          (working)
  );

  // CRC CHECK
  logic                       column_valid;
  logic [InfoColumnWidth-1:0] column_index;
  logic [          Lanes-1:0] column_bits;

  sfec_ldctl_crc #(
      .Lanes(Lanes)
  ) u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .setup        (crc_setup),
      .z            (eng.z),
      .crc_sel      (crc_sel),
      .k_prime      (k_prime),
      .pack         (eng.pack),
      .segment      (readout_segment),
      .readout_start(readout_start),
      .hd_valid     (eng.hd_valid),
      .hd           (eng.hd),
      .column_valid (column_valid),
      .column_index (column_index),
      .column_bits  (column_bits),
      .done         (crc_done),
      .pass         (crc_pass)
  );

  // OUTPUT BUFFER
  sfec_ldctl_out #(
      .Lanes(Lanes)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .column_valid (column_valid),
      .column_index (column_index),
      .column_bits  (column_bits),
      .pack         (eng.pack),
      .segment_room (segment_room),
      .claim        (readout_start),
      .claim_segment(readout_segment),
      .commit       (commit),
      .discard      (discard),
      .z            (eng.z),
      .k_prime      (k_prime),
      .job          (result_job),
      .index        (result_index),
      .iterations   (result_iterations),
      .converged    (result_converged),
      .hd_valid     (hd.valid),
      .hd_ready     (hd.ready),
      .hd_sop       (hd.sop),
      .hd_eop       (hd.eop),
      .hd_data      (hd.data),
      .hd_job       (hd.job),
      .hd_index     (hd.index),
      .hd_iterations(hd.iterations),
      .hd_converged (hd.converged)
  );

  assign done = hd.valid && hd.ready && hd.eop;

endmodule
