// HARQ soft combining and write-back between rate recovery and the decoder dispatch.
module sfec_harq
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sfec_cb_if.sink       cb_next,
          sfec_llr_if.sink      llr_in,
          sfec_llr_if.source    llr_out,
          sfec_dma_rd_if.client harq_rd,
          sfec_dma_wr_if.client harq_wr,
          sfec_evt_if.source    evt,
          sfec_status_if.harq   status
);

  // FRONT TO TRACK
  job_tag_t                   query_job;
  beat_addr_t                 query_start;
  beat_addr_t                 query_end;
  logic                       older_overlap;
  logic                       poison_hit;
  logic                       poison_sticky;
  logic         [NumJobs-1:0] job_writes_busy;
  logic         [NumJobs-1:0] job_read_error;
  logic         [NumJobs-1:0] job_error;
  logic                       start_valid;
  job_tag_t                   start_job;
  logic                       start_abort;
  logic                       block_valid;
  job_tag_t                   block_job;
  logic                       block_abort;
  logic                       dep_valid;
  logic                       alloc_valid;
  logic                       alloc_combine;
  logic         [NumJobs-1:0] batch_held;
  logic                       batch_start_valid;
  job_tag_t                   batch_start_job;
  logic                       batch_close_valid;
  job_tag_t                   batch_close_job;
  batch_count_t               batch_close_blocks;

  // RUNS AND BEATS
  logic                       write_run_valid;
  logic                       write_run_ready;
  harq_run_t                  write_run;
  logic                       read_run_valid;
  logic                       read_run_ready;
  harq_run_t                  read_run;
  logic                       plan_valid;
  logic                       plan_ready;
  harq_plan_t                 plan;
  logic                       stored_valid;
  logic                       stored_ready;
  beat_t                      stored_data;
  logic                       pack_valid;
  logic                       pack_ready;
  beat_t                      pack_data;
  logic                       last_valid;
  job_tag_t                   last_job;

  // MEMORY EVENTS
  logic                       read_error_valid;
  job_tag_t                   read_error_job;
  logic                       reads_done_valid;
  logic                       burst_issue_valid;
  job_tag_t                   burst_issue_job;
  logic                       run_done_valid;
  job_tag_t                   run_done_job;
  logic                       response_valid;
  job_tag_t                   response_job;
  logic                       response_error;

  sfec_harq_front u_front (
      .clk               (clk),
      .rst_n             (rst_n),
      .cb_next           (cb_next),
      .llr_in            (llr_in),
      .query_job         (query_job),
      .query_start       (query_start),
      .query_end         (query_end),
      .older_overlap     (older_overlap),
      .poison_hit        (poison_hit),
      .poison_sticky     (poison_sticky),
      .job_writes_busy   (job_writes_busy),
      .job_read_error    (job_read_error),
      .job_error         (job_error),
      .batch_held        (batch_held),
      .start_valid       (start_valid),
      .start_job         (start_job),
      .start_abort       (start_abort),
      .alloc_valid       (alloc_valid),
      .alloc_combine     (alloc_combine),
      .block_valid       (block_valid),
      .block_job         (block_job),
      .block_abort       (block_abort),
      .dep_valid         (dep_valid),
      .batch_start_valid (batch_start_valid),
      .batch_start_job   (batch_start_job),
      .batch_close_valid (batch_close_valid),
      .batch_close_job   (batch_close_job),
      .batch_close_blocks(batch_close_blocks),
      .write_run_valid   (write_run_valid),
      .write_run_ready   (write_run_ready),
      .write_run         (write_run),
      .read_run_valid    (read_run_valid),
      .read_run_ready    (read_run_ready),
      .read_run          (read_run),
      .plan_valid        (plan_valid),
      .plan_ready        (plan_ready),
      .plan              (plan)
  );

  sfec_harq_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .plan_valid  (plan_valid),
      .plan_ready  (plan_ready),
      .plan        (plan),
      .stored_valid(stored_valid),
      .stored_ready(stored_ready),
      .stored_data (stored_data),
      .pack_valid  (pack_valid),
      .pack_ready  (pack_ready),
      .pack_data   (pack_data),
      .last_valid  (last_valid),
      .last_job    (last_job),
      .llr_out     (llr_out)
  );

  sfec_harq_reader u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_valid       (read_run_valid),
      .run_ready       (read_run_ready),
      .run             (read_run),
      .harq_rd         (harq_rd),
      .beat_valid      (stored_valid),
      .beat_ready      (stored_ready),
      .beat_data       (stored_data),
      .read_error_valid(read_error_valid),
      .read_error_job  (read_error_job),
      .reads_done_valid(reads_done_valid)
  );

  sfec_harq_writer u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_valid         (write_run_valid),
      .run_ready         (write_run_ready),
      .run               (write_run),
      .beat_valid        (pack_valid),
      .beat_ready        (pack_ready),
      .beat_data         (pack_data),
      .reads_done_valid  (reads_done_valid),
      .batch_start_valid (batch_start_valid),
      .batch_start_job   (batch_start_job),
      .batch_close_valid (batch_close_valid),
      .batch_close_job   (batch_close_job),
      .batch_close_blocks(batch_close_blocks),
      .batch_held        (batch_held),
      .job_error         (job_error),
      .harq_wr           (harq_wr),
      .burst_issue_valid (burst_issue_valid),
      .burst_issue_job   (burst_issue_job),
      .run_done_valid    (run_done_valid),
      .run_done_job      (run_done_job),
      .response_valid    (response_valid),
      .response_job      (response_job),
      .response_error    (response_error)
  );

  sfec_harq_track u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .query_job        (query_job),
      .query_start      (query_start),
      .query_end        (query_end),
      .older_overlap    (older_overlap),
      .poison_hit       (poison_hit),
      .poison_sticky    (poison_sticky),
      .job_writes_busy  (job_writes_busy),
      .job_read_error   (job_read_error),
      .job_error        (job_error),
      .start_valid      (start_valid),
      .start_job        (start_job),
      .start_abort      (start_abort),
      .alloc_valid      (alloc_valid),
      .alloc_combine    (alloc_combine),
      .block_valid      (block_valid),
      .block_job        (block_job),
      .block_abort      (block_abort),
      .dep_valid        (dep_valid),
      .write_run_valid  (write_run_valid),
      .last_valid       (last_valid),
      .last_job         (last_job),
      .read_error_valid (read_error_valid),
      .read_error_job   (read_error_job),
      .burst_issue_valid(burst_issue_valid),
      .burst_issue_job  (burst_issue_job),
      .run_done_valid   (run_done_valid),
      .run_done_job     (run_done_job),
      .response_valid   (response_valid),
      .response_job     (response_job),
      .response_error   (response_error),
      .poison_clear     (status.poison_clear),
      .evt              (evt)
  );

  assign status.poison_sticky = poison_sticky;

endmodule
