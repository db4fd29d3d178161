// TB table of decode jobs in flight, event flags and in-order completion.
module sfec_tbcrc_table
  import sfec_pkg::*;
  import sfec_tbcrc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // ALLOCATION AND PLAN
    output logic                                alloc_ready,
    output job_tag_t                            alloc_job,
    input  logic                                alloc_valid,
    input  logic              [CookieWidth-1:0] alloc_cookie,
    input  ring_index_t                         alloc_index,
    input  logic                                alloc_fetch_error,
    input  logic                                record_valid,
    input  job_tag_t                            record_job,
    input  logic                                record_reject,
    input  tb_job_t                             record_info,
    input  logic              [  SpanWidth-1:0] record_span,
    input  logic                                sent_valid,
    input  job_tag_t                            sent_job,
    // EVENTS
           sfec_evt_if.sink                     evt_llr,
           sfec_evt_if.sink                     evt_harq,
    // DESEGMENTATION
    input  job_tag_t                            lookup_job,
    output tb_job_t                             lookup_info,
    input  logic                                result_valid,
    input  block_result_t                       result,
    input  logic                                burst_open_valid,
    input  job_tag_t                            burst_open_job,
    input  logic                                burst_drop_valid,
    input  job_tag_t                            burst_drop_job,
    input  logic                                burst_done_valid,
    input  job_tag_t                            burst_done_job,
    input  logic                                burst_error,
    input  logic                                block_written_valid,
    input  job_tag_t                            block_written_job,
    output logic              [    NumJobs-1:0] job_error,
    // COMPLETION
           sfec_cpl_if.source                   cpl
);

  localparam int unsigned CountWidth = JobTagWidth + 1;

  // ENTRY STATE
  logic        [   NumJobs-1:0]                   busy_q;
  logic        [   NumJobs-1:0]                   recorded_q;
  logic        [   NumJobs-1:0]                   fetch_error_q;
  logic        [   NumJobs-1:0]                   reject_q;
  logic        [   NumJobs-1:0]                   sent_q;
  logic        [   NumJobs-1:0]                   axi_error_q;
  logic        [   NumJobs-1:0]                   harq_dep_q;
  logic        [   NumJobs-1:0]                   harq_done_q;
  logic        [   NumJobs-1:0][ CookieWidth-1:0] cookie_q;
  ring_index_t [   NumJobs-1:0]                   index_q;
  tb_job_t     [   NumJobs-1:0]                   info_q;
  logic        [   NumJobs-1:0][   SpanWidth-1:0] span_q;
  logic        [   NumJobs-1:0][CbIndexWidth-1:0] combined_q;
  logic        [   NumJobs-1:0][CbIndexWidth-1:0] written_q;
  logic        [   NumJobs-1:0][CbIndexWidth-1:0] passed_q;
  logic        [   NumJobs-1:0][PendingWidth-1:0] pending_q;
  logic        [   NumJobs-1:0][  TbCrcWidth-1:0] tb_crc_q;
  logic        [   NumJobs-1:0][ BitmapWidth-1:0] cb_ok_q;
  logic        [   NumJobs-1:0][IterSumWidth-1:0] iter_sum_q;
  logic        [   NumJobs-1:0][   IterWidth-1:0] iter_max_q;
  logic        [   NumJobs-1:0]                   finished;

  job_tag_t                                       head_q;
  job_tag_t                                       tail_q;
  logic        [CountWidth-1:0]                   count_q;
  logic                                           retire;

  // ALLOCATION
  assign alloc_ready = count_q != CountWidth'(NumJobs);
  assign alloc_job   = tail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (alloc_valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
      end
      if (alloc_valid && !retire) begin
        count_q <= count_q + 1'b1;
      end else if (retire && !alloc_valid) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // PER-ENTRY UPDATE
  logic [NumJobs-1:0] llr_error_hit;
  logic [NumJobs-1:0] harq_error_hit;
  logic [NumJobs-1:0] harq_dep_hit;
  logic [NumJobs-1:0] harq_done_hit;

  always_comb begin
    for (int unsigned entry = 0; entry < NumJobs; entry++) begin
      llr_error_hit[entry] = evt_llr.valid && (evt_llr.job == JobTagWidth'(entry)) &&
          (evt_llr.code != EVT_HARQ_DONE) && (evt_llr.code != EVT_HARQ_DEP_FAIL);
      harq_error_hit[entry] = evt_harq.valid && (evt_harq.job == JobTagWidth'(entry)) &&
          ((evt_harq.code == EVT_LLR_READ_ERROR) || (evt_harq.code == EVT_HARQ_READ_ERROR) ||
           (evt_harq.code == EVT_HARQ_WRITE_ERROR));
      harq_dep_hit[entry] =
          (evt_harq.valid && (evt_harq.job == JobTagWidth'(entry)) &&
           (evt_harq.code == EVT_HARQ_DEP_FAIL)) ||
          (evt_llr.valid && (evt_llr.job == JobTagWidth'(entry)) &&
           (evt_llr.code == EVT_HARQ_DEP_FAIL));
      harq_done_hit[entry] =
          (evt_harq.valid && (evt_harq.job == JobTagWidth'(entry)) &&
           (evt_harq.code == EVT_HARQ_DONE)) ||
          (evt_llr.valid && (evt_llr.job == JobTagWidth'(entry)) &&
           (evt_llr.code == EVT_HARQ_DONE));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= '0;
      recorded_q    <= '0;
      fetch_error_q <= '0;
      reject_q      <= '0;
      sent_q        <= '0;
      axi_error_q   <= '0;
      harq_dep_q    <= '0;
      harq_done_q   <= '0;
      combined_q    <= '0;
      written_q     <= '0;
      passed_q      <= '0;
      pending_q     <= '0;
      tb_crc_q      <= '0;
      cb_ok_q       <= '0;
      iter_sum_q    <= '0;
      iter_max_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NumJobs; entry++) begin
        if (alloc_valid && (tail_q == JobTagWidth'(entry))) begin
          busy_q[entry]        <= 1'b1;
          recorded_q[entry]    <= alloc_fetch_error;
          fetch_error_q[entry] <= alloc_fetch_error;
          reject_q[entry]      <= 1'b0;
          sent_q[entry]        <= 1'b0;
          axi_error_q[entry]   <= 1'b0;
          harq_dep_q[entry]    <= 1'b0;
          harq_done_q[entry]   <= 1'b0;
          combined_q[entry]    <= '0;
          written_q[entry]     <= '0;
          passed_q[entry]      <= '0;
          pending_q[entry]     <= '0;
          tb_crc_q[entry]      <= '0;
          cb_ok_q[entry]       <= '0;
          iter_sum_q[entry]    <= '0;
          iter_max_q[entry]    <= '0;
        end else begin
          if (retire && (head_q == JobTagWidth'(entry))) begin
            busy_q[entry] <= 1'b0;
          end
          if (record_valid && (record_job == JobTagWidth'(entry))) begin
            recorded_q[entry] <= 1'b1;
            reject_q[entry]   <= record_reject;
          end
          if (sent_valid && (sent_job == JobTagWidth'(entry))) begin
            sent_q[entry] <= 1'b1;
          end

          // ERROR AND HARQ EVENTS
          if (llr_error_hit[entry] || harq_error_hit[entry] ||
              (burst_done_valid && burst_error && (burst_done_job == JobTagWidth'(entry)))) begin
            axi_error_q[entry] <= 1'b1;
          end
          if (harq_dep_hit[entry]) begin
            harq_dep_q[entry] <= 1'b1;
          end
          if (harq_done_hit[entry]) begin
            harq_done_q[entry] <= 1'b1;
          end

          // BLOCK RESULTS
          if (result_valid && (result.job == JobTagWidth'(entry))) begin
            combined_q[entry] <= combined_q[entry] + 1'b1;
            passed_q[entry] <= passed_q[entry] + CbIndexWidth'(result.crc_ok);
            tb_crc_q[entry] <= tb_crc_q[entry] ^ result.remainder;
            cb_ok_q[entry][result.index] <= cb_ok_q[entry][result.index] | result.crc_ok;
            iter_sum_q[entry] <= iter_sum_q[entry] + IterSumWidth'(result.iterations);
            if (result.iterations > iter_max_q[entry]) begin
              iter_max_q[entry] <= result.iterations;
            end
          end
          if (block_written_valid && (block_written_job == JobTagWidth'(entry))) begin
            written_q[entry] <= written_q[entry] + 1'b1;
          end

          // OUTSTANDING PAYLOAD BURSTS
          pending_q[entry] <= pending_q[entry] +
              PendingWidth'(burst_open_valid && (burst_open_job == JobTagWidth'(entry))) -
              PendingWidth'(burst_drop_valid && (burst_drop_job == JobTagWidth'(entry))) -
              PendingWidth'(burst_done_valid && (burst_done_job == JobTagWidth'(entry)));
        end
      end
    end
  end

  // Plan facts are written once per job, so they need no reset
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < NumJobs; entry++) begin
      if (alloc_valid && (tail_q == JobTagWidth'(entry))) begin
        cookie_q[entry] <= alloc_cookie;
        index_q[entry]  <= alloc_index;
      end
      if (record_valid && (record_job == JobTagWidth'(entry))) begin
        info_q[entry] <= record_info;
        span_q[entry] <= record_span;
      end
    end
  end

  assign job_error   = axi_error_q | harq_dep_q;
  assign lookup_info = info_q[lookup_job];

  // RETIRE CONDITION
  always_comb begin
    for (int unsigned entry = 0; entry < NumJobs; entry++) begin
      finished[entry] = busy_q[entry] && recorded_q[entry] &&
          (fetch_error_q[entry] || reject_q[entry] ||
           (sent_q[entry] && harq_done_q[entry] &&
            (combined_q[entry] == info_q[entry].num_cb) &&
            (written_q[entry] == info_q[entry].num_cb) && (pending_q[entry] == '0)));
    end
  end

  // COMPLETION RECORD
  logic             cpl_valid_q;
  cpl_record_t      record_q;
  ldpc_dec_result_t result_fields;
  status_e          status;
  logic             head_blocks;

  assign head_blocks = !fetch_error_q[head_q] && !reject_q[head_q];

  always_comb begin
    if (fetch_error_q[head_q]) begin
      status = STATUS_FETCH_ERROR;
    end else if (reject_q[head_q]) begin
      status = STATUS_INVALID_PARAM;
    end else if (axi_error_q[head_q]) begin
      status = STATUS_AXI_ERROR;
    end else if (harq_dep_q[head_q]) begin
      status = STATUS_HARQ_DEP;
    end else if ((tb_crc_q[head_q] != '0) || (passed_q[head_q] != info_q[head_q].num_cb)) begin
      status = STATUS_CRC_FAIL;
    end else begin
      status = STATUS_OK;
    end
  end

  always_comb begin
    result_fields = '0;
    result_fields.tb_crc_ok = (tb_crc_q[head_q] == '0);
    result_fields.num_cb = info_q[head_q].num_cb;
    result_fields.iter_max = iter_max_q[head_q];
    result_fields.iter_sum = 32'(iter_sum_q[head_q]);
    result_fields.harq_span = span_q[head_q];
    result_fields.cb_crc_ok = cb_ok_q[head_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
    end else if (retire) begin
      cpl_valid_q <= 1'b0;
    end else if (finished[head_q]) begin
      cpl_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!cpl_valid_q) begin
      record_q            <= '0;
      record_q.cookie     <= cookie_q[head_q];
      record_q.status     <= status;
      record_q.desc_index <= index_q[head_q];
      record_q.result     <= head_blocks ? result_fields : '0;
    end
  end

  assign cpl.valid = cpl_valid_q;
  assign cpl.record = record_q;
  assign retire = cpl.valid && cpl.ready;

endmodule
