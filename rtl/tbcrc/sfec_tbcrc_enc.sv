// Encode side of the TB unit, from ring 1 descriptors to in-order completions.
module sfec_tbcrc_enc
  import sfec_pkg::*;
  import sfec_tbcrc_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sfec_desc_if.sink     desc,
          sfec_cpl_if.source    cpl,
          sfec_dma_rd_if.client payload_rd,
          sfec_enc_if.source    enc
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned PayloadBytesWidth = TbsWidth - 3;

  typedef enum logic [1:0] {
    JOB_RUN,
    JOB_INVALID,
    JOB_FETCH_ERROR
  } job_kind_e;

  typedef struct packed {
    logic [CookieWidth-1:0]  cookie;
    ring_index_t             index;
    job_kind_e               kind;
    logic [CbIndexWidth-1:0] num_cb;
  } job_entry_t;

  // DESCRIPTOR FOR THE PLANNER
  // Ring 1 shares words 0 to 4 and the address words with ring 0. The fields that ring 1
  // reserves are replaced by values that pass the decode checks and ask for no HARQ.
  sfec_desc_if plan_desc ();
  ldpc_dec_desc_t fields;

  always_comb begin
    fields = ldpc_dec_desc_t'(desc.desc);
    fields.max_iter = IterWidth'(1);
    fields.early_term = 1'b0;
    fields.harq_combine = 1'b0;
    fields.harq_writeback = 1'b0;
    fields.harq_span = '0;
    fields.harq_addr_hi = '0;
    fields.harq_addr_lo = '0;
  end

  assign plan_desc.valid = desc.valid;
  assign plan_desc.desc = beat_t'(fields);
  assign plan_desc.index = desc.index;
  assign plan_desc.fetch_error = desc.fetch_error;
  assign desc.ready = plan_desc.ready;

  // PLANNER
  logic                          alloc_ready;
  logic                          alloc_valid;
  logic        [CookieWidth-1:0] alloc_cookie;
  ring_index_t                   alloc_index;
  logic                          alloc_fetch_error;
  logic                          record_valid;
  // The table-side job tag and HARQ span have no use on the encode side
  /* verilator lint_off UNUSEDSIGNAL */
  job_tag_t                      record_job;
  logic        [  SpanWidth-1:0] record_span;
  tb_plan_t                      plan;
  tb_job_t                       record_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          record_reject;
  logic                          plan_valid;
  logic                          plan_ready;

  sfec_tbcrc_plan u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc             (plan_desc),
      .alloc_ready      (alloc_ready),
      .alloc_job        ('0),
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

  // JOB FACTS HELD WHILE PLANNING
  logic        [PayloadBytesWidth-1:0] payload_bytes_q;
  logic        [      CookieWidth-1:0] cookie_q;
  ring_index_t                         index_q;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      payload_bytes_q <= fields.tbs[TbsWidth-1:3];
      cookie_q        <= alloc_cookie;
      index_q         <= alloc_index;
    end
  end

  // PAYLOAD READ AND SEGMENTATION
  logic                         read_ready;
  logic                         seg_ready;
  logic                         take_plan;
  enc_tb_t                      tb;
  logic                         word_valid;
  logic                         word_ready;
  logic    [      WordBits-1:0] word;
  logic    [ByteCountWidth-1:0] word_bytes;
  logic                         word_last;
  logic                         word_error;

  assign plan_ready    = read_ready && seg_ready;
  assign take_plan     = plan_valid && plan_ready;

  assign tb.num_cb     = plan.num_cb;
  assign tb.last_short = plan.last_short;
  assign tb.crc_long   = (record_info.crc_sel == CRC_SEL_TB24A);
  assign tb.base_graph = plan.base_graph;
  assign tb.z          = plan.z;
  assign tb.z_set      = plan.z_set;
  assign tb.k_prime    = plan.k_prime;
  assign tb.ncb        = plan.ncb;
  assign tb.k0         = plan.k0;
  assign tb.e_short    = plan.e_short;
  assign tb.e_long     = plan.e_long;
  assign tb.qm         = plan.qm;
  assign tb.rows       = plan.rows;
  assign tb.out_addr   = record_info.out_addr;

  sfec_tbcrc_enc_read u_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (take_plan),
      .job_ready (read_ready),
      .job_addr  (plan.llr_addr),
      .job_bytes (payload_bytes_q),
      .payload_rd(payload_rd),
      .word_valid(word_valid),
      .word_ready(word_ready),
      .word      (word),
      .word_bytes(word_bytes),
      .word_last (word_last),
      .word_error(word_error)
  );

  sfec_tbcrc_enc_seg u_seg (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(take_plan),
      .job_ready(seg_ready),
      .job      (tb),
      .in_valid (word_valid),
      .in_ready (word_ready),
      .in_word  (word),
      .in_bytes (word_bytes),
      .in_last  (word_last),
      .in_error (word_error),
      .cmd_valid(enc.cmd_valid),
      .cmd_ready(enc.cmd_ready),
      .cmd      (enc.cmd),
      .out_valid(enc.word_valid),
      .out_ready(enc.word_ready),
      .out_word (enc.word),
      .out_last (enc.word_last),
      .out_error(enc.word_error)
  );

  // JOB QUEUE
  // Jobs enter at their planning outcome and leave in order at their completion. The planner
  // takes one descriptor at a time, so a free entry at intake is still free at the record.
  logic                             push;
  job_entry_t                       push_entry;
  logic                             queue_ready;
  logic                             head_valid;
  job_entry_t                       head;
  logic                             pop;
  // Depth only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [QueueCountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_ready = queue_ready;

  always_comb begin
    push = 1'b0;
    push_entry = '0;
    if (alloc_valid && alloc_fetch_error) begin
      push = 1'b1;
      push_entry.kind = JOB_FETCH_ERROR;
      push_entry.index = alloc_index;
    end else if (record_valid) begin
      push = 1'b1;
      push_entry.cookie = cookie_q;
      push_entry.index = index_q;
      push_entry.kind = record_reject ? JOB_INVALID : JOB_RUN;
      push_entry.num_cb = record_reject ? '0 : record_info.num_cb;
    end
  end

  sfec_fifo #(
      .Width($bits(job_entry_t)),
      .Depth(QueueDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queue_count)
  );

  // COMPLETION
  logic        cpl_valid_q;
  cpl_record_t record_q;
  logic        head_done;
  logic        load;

  assign head_done = head_valid && ((head.kind != JOB_RUN) || enc.done_valid);
  assign load = head_done && (!cpl_valid_q || cpl.ready);
  assign pop = load;
  assign enc.done_ready = load && (head.kind == JOB_RUN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
    end else if (load) begin
      cpl_valid_q <= 1'b1;
    end else if (cpl.ready) begin
      cpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      record_q            <= '0;
      record_q.cookie     <= head.cookie;
      record_q.desc_index <= head.index;
      case (head.kind)
        JOB_FETCH_ERROR: record_q.status <= STATUS_FETCH_ERROR;
        JOB_INVALID:     record_q.status <= STATUS_INVALID_PARAM;
        JOB_RUN: begin
          record_q.status <= enc.done_error ? STATUS_AXI_ERROR : STATUS_OK;
          record_q.result <= 256'(ldpc_enc_result_t'{num_cb: head.num_cb, default: '0});
        end
        default: begin
          record_q.status <= enc.done_error ? STATUS_AXI_ERROR : STATUS_OK;
          record_q.result <= 256'(ldpc_enc_result_t'{num_cb: head.num_cb, default: '0});
        end
      endcase
    end
  end

  assign cpl.valid  = cpl_valid_q;
  assign cpl.record = record_q;

endmodule
