// Transport-block unit of the decode path with the planner, TB table and desegmentation.
module sfec_tbcrc
  import sfec_pkg::*;
  import sfec_tbcrc_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic                 clk,
    input logic                 rst_n,
          sfec_desc_if.sink     desc,
          sfec_cpl_if.source    cpl,
          sfec_cb_if.source     cb,
          sfec_hd_if.sink       hd0,
          sfec_hd_if.sink       hd1,
          sfec_dma_wr_if.client payload_wr,
          sfec_evt_if.sink      evt_llr,
          sfec_evt_if.sink      evt_harq
);

  // PLANNER TO TABLE
  logic                              alloc_ready;
  job_tag_t                          alloc_job;
  logic                              alloc_valid;
  logic          [  CookieWidth-1:0] alloc_cookie;
  ring_index_t                       alloc_index;
  logic                              alloc_fetch_error;
  logic                              record_valid;
  job_tag_t                          record_job;
  logic                              record_reject;
  tb_job_t                           record_info;
  logic          [    SpanWidth-1:0] record_span;
  logic                              plan_valid;
  logic                              plan_ready;
  tb_plan_t                          plan;
  logic                              sent_valid;
  job_tag_t                          sent_job;
  logic          [      NumJobs-1:0] job_error;

  // DESEGMENTATION TO TABLE
  job_tag_t                          lookup_job;
  tb_job_t                           lookup_info;
  logic                              block_valid;
  block_result_t                     block_result;
  logic          [ExponentWidth-1:0] block_exponent;
  logic                              result_valid;
  block_result_t                     result;
  logic                              room;
  logic                              beat_valid;
  payload_beat_t                     beat;
  logic                              burst_open_valid;
  job_tag_t                          burst_open_job;
  logic                              burst_drop_valid;
  job_tag_t                          burst_drop_job;
  logic                              burst_done_valid;
  job_tag_t                          burst_done_job;
  logic                              burst_error;
  logic                              block_written_valid;
  job_tag_t                          block_written_job;

  // PLANNER
  sfec_tbcrc_plan #(
      .Lanes(Lanes)
  ) u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc             (desc),
      .alloc_ready      (alloc_ready),
      .alloc_job        (alloc_job),
      .alloc_valid      (alloc_valid),
      .alloc_cookie     (alloc_cookie),
      .alloc_index      (alloc_index),
      .alloc_fetch_error(alloc_fetch_error),
      .record_valid     (record_valid),
      .record_job       (record_job),
      .record_reject    (record_reject),
      .record_info      (record_info),
      .record_span      (record_span),
      .plan_valid       (plan_valid),
      .plan_ready       (plan_ready),
      .plan             (plan)
  );

  sfec_tbcrc_emit u_emit (
      .clk       (clk),
      .rst_n     (rst_n),
      .plan_valid(plan_valid),
      .plan_ready(plan_ready),
      .plan      (plan),
      .job_error (job_error),
      .cb        (cb),
      .sent_valid(sent_valid),
      .sent_job  (sent_job)
  );

  // TB TABLE
  sfec_tbcrc_table u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_ready        (alloc_ready),
      .alloc_job          (alloc_job),
      .alloc_valid        (alloc_valid),
      .alloc_cookie       (alloc_cookie),
      .alloc_index        (alloc_index),
      .alloc_fetch_error  (alloc_fetch_error),
      .record_valid       (record_valid),
      .record_job         (record_job),
      .record_reject      (record_reject),
      .record_info        (record_info),
      .record_span        (record_span),
      .sent_valid         (sent_valid),
      .sent_job           (sent_job),
      .evt_llr            (evt_llr),
      .evt_harq           (evt_harq),
      .lookup_job         (lookup_job),
      .lookup_info        (lookup_info),
      .result_valid       (result_valid),
      .result             (result),
      .burst_open_valid   (burst_open_valid),
      .burst_open_job     (burst_open_job),
      .burst_drop_valid   (burst_drop_valid),
      .burst_drop_job     (burst_drop_job),
      .burst_done_valid   (burst_done_valid),
      .burst_done_job     (burst_done_job),
      .burst_error        (burst_error),
      .block_written_valid(block_written_valid),
      .block_written_job  (block_written_job),
      .job_error          (job_error),
      .cpl                (cpl)
  );

  // DESEGMENTATION
  sfec_tbcrc_deseg u_deseg (
      .clk            (clk),
      .rst_n          (rst_n),
      .hd0            (hd0),
      .hd1            (hd1),
      .lookup_job     (lookup_job),
      .lookup_info    (lookup_info),
      .result_valid   (block_valid),
      .result         (block_result),
      .result_exponent(block_exponent),
      .room           (room),
      .beat_valid     (beat_valid),
      .beat           (beat)
  );

  sfec_tbcrc_combine u_combine (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (block_valid),
      .in_result  (block_result),
      .in_exponent(block_exponent),
      .out_valid  (result_valid),
      .out_result (result)
  );

  sfec_tbcrc_wbuf u_wbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_valid         (beat_valid),
      .beat               (beat),
      .room               (room),
      .job_error          (job_error),
      .payload_wr         (payload_wr),
      .burst_open_valid   (burst_open_valid),
      .burst_open_job     (burst_open_job),
      .burst_drop_valid   (burst_drop_valid),
      .burst_drop_job     (burst_drop_job),
      .burst_done_valid   (burst_done_valid),
      .burst_done_job     (burst_done_job),
      .burst_error        (burst_error),
      .block_written_valid(block_written_valid),
      .block_written_job  (block_written_job)
  );

endmodule
