// Ordering, handshake and write-suppression rules of the transport-block unit.
module sfec_tbcrc_chk
  import sfec_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    // PORTS
    input logic                            desc_valid,
    input logic                            desc_ready,
    input ring_index_t                     desc_index,
    input logic                            desc_fetch_error,
    input logic                            cpl_valid,
    input logic                            cpl_ready,
    input cpl_record_t                     cpl_record,
    input logic                            cb_valid,
    input logic                            cb_ready,
    input cb_cmd_t                         cb_cmd,
    input logic                            hd0_valid,
    input logic                            hd0_ready,
    input logic                            hd0_sop,
    input logic                            hd0_eop,
    input logic                            hd1_valid,
    input logic                            hd1_ready,
    input logic                            hd1_sop,
    input logic                            hd1_eop,
    input logic                            aw_valid,
    input logic                            aw_ready,
    input job_tag_t                        aw_job,
    input logic                            w_valid,
    input logic                            evt_llr_valid,
    input job_tag_t                        evt_llr_job,
    input logic                            evt_harq_valid,
    input job_tag_t                        evt_harq_job,
    // INTERNAL STATE
    input logic        [      NumJobs-1:0] job_error,
    input logic        [      NumJobs-1:0] job_busy,
    input logic                            burst_push,
    input logic                            burst_push_ready,
    input logic                            write_push,
    input logic                            write_push_ready,
    input logic                            output_push,
    input logic                            output_push_ready
);

  localparam int unsigned QueueDepth = NumJobs;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width($bits(cb_cmd_t))
  ) u_cb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cb_valid),
      .ready  (cb_ready),
      .payload(cb_cmd)
  );

  sfec_chk_handshake #(
      .Width($bits(cpl_record_t))
  ) u_cpl_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cpl_valid),
      .ready  (cpl_ready),
      .payload(cpl_record)
  );

  // RESET
  // Only the block's ports are gated with rst_n, so a unit's valids are low from the
  // cycle after a reset cycle, once the flops behind them have cleared.
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !cb_valid && !cpl_valid && !aw_valid && !w_valid)
  else $error("an output is valid after a reset cycle");

  // COMPLETION ORDER
  // Every accepted descriptor completes once, in the order it arrived.
  ring_index_t                  queue_index       [QueueDepth];
  logic        [QueueDepth-1:0] queue_fetch_error;
  logic        [QueueWidth-1:0] queue_head;
  logic        [QueueWidth-1:0] queue_tail;
  logic        [  QueueWidth:0] queue_count;
  logic                         desc_take;
  logic                         cpl_take;

  assign desc_take = desc_valid && desc_ready;
  assign cpl_take  = cpl_valid && cpl_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (desc_take) begin
        queue_index[queue_tail]       <= desc_index;
        queue_fetch_error[queue_tail] <= desc_fetch_error;
        queue_tail                    <= queue_tail + 1'b1;
      end
      if (cpl_take) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (QueueWidth + 1)'(desc_take) - (QueueWidth + 1)'(cpl_take);
    end
  end

  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_take |-> queue_count < (QueueWidth + 1)'(QueueDepth))
  else $error("more decode jobs accepted than the TB table holds");

  a_completion_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> queue_count != '0)
  else $error("completion without an outstanding descriptor");

  a_completion_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (queue_count != '0) |-> cpl_record.desc_index == queue_index[queue_head])
  else $error("completion out of ring order");

  a_fetch_error_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (queue_count != '0) && queue_fetch_error[queue_head] |->
      (cpl_record.status == STATUS_FETCH_ERROR) && (cpl_record.cookie == '0))
  else $error("fetch error not completed as such");

  a_fetch_error_only_when_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (queue_count != '0) && !queue_fetch_error[queue_head] |->
      cpl_record.status != STATUS_FETCH_ERROR)
  else $error("fetch error status on a fetched descriptor");

  // COMMAND ORDER
  logic                        command_open;
  job_tag_t                    command_job;
  logic     [CbIndexWidth-1:0] command_index;
  logic                        cb_take;

  assign cb_take = cb_valid && cb_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_open <= 1'b0;
    end else if (cb_take) begin
      command_open  <= !cb_cmd.last;
      command_job   <= cb_cmd.job;
      command_index <= cb_cmd.index;
    end
  end

  a_first_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_valid && !command_open |-> cb_cmd.first && (cb_cmd.index == '0))
  else $error("a TB starts without block 0");

  a_next_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_valid && command_open |-> !cb_cmd.first && (cb_cmd.job == command_job) &&
      (cb_cmd.index == command_index + 1'b1))
  else $error("blocks of a TB out of order");

  a_command_job_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cb_valid |-> job_busy[cb_cmd.job])
  else $error("command for a job not in the TB table");

  // EVENTS
  a_llr_event_job_busy :
  assert property (@(posedge clk) disable iff (!rst_n) evt_llr_valid |-> job_busy[evt_llr_job])
  else $error("LLR event for a job not in the TB table");

  a_harq_event_job_busy :
  assert property (@(posedge clk) disable iff (!rst_n) evt_harq_valid |-> job_busy[evt_harq_job])
  else $error("HARQ event for a job not in the TB table");

  // HARD DECISIONS
  logic hd0_inside;
  logic hd1_inside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hd0_inside <= 1'b0;
      hd1_inside <= 1'b0;
    end else begin
      if (hd0_valid && hd0_ready) begin
        hd0_inside <= !hd0_eop;
      end
      if (hd1_valid && hd1_ready) begin
        hd1_inside <= !hd1_eop;
      end
    end
  end

  a_hd0_framing :
  assert property (@(posedge clk) disable iff (!rst_n) hd0_valid |-> (hd0_sop == !hd0_inside))
  else $error("hd0 block framing broken");

  a_hd1_framing :
  assert property (@(posedge clk) disable iff (!rst_n) hd1_valid |-> (hd1_sop == !hd1_inside))
  else $error("hd1 block framing broken");

  // PAYLOAD WRITES
  logic aw_fresh;
  logic aw_pending;

  logic [NumJobs-1:0] job_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending  <= 1'b0;
      job_error_q <= '0;
    end else begin
      aw_pending  <= aw_valid && !aw_ready;
      job_error_q <= job_error;
    end
  end

  assign aw_fresh = aw_valid && !aw_pending;

  a_no_write_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fresh |-> !job_error_q[aw_job])
  else $error("payload write issued for a job already in error");

  a_write_job_busy :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> job_busy[aw_job])
  else $error("payload write for a job not in the TB table");

  // BUFFER LIMITS
  a_burst_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_push |-> burst_push_ready)
  else $error("payload burst queue overflow");

  a_write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_push_ready)
  else $error("payload write queue overflow");

  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) output_push |-> output_push_ready)
  else $error("payload output buffer overflow");

endmodule

bind sfec_tbcrc sfec_tbcrc_chk u_tbcrc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .desc_valid       (desc.valid),
    .desc_ready       (desc.ready),
    .desc_index       (desc.index),
    .desc_fetch_error (desc.fetch_error),
    .cpl_valid        (cpl.valid),
    .cpl_ready        (cpl.ready),
    .cpl_record       (cpl.record),
    .cb_valid         (cb.valid),
    .cb_ready         (cb.ready),
    .cb_cmd           (cb.cmd),
    .hd0_valid        (hd0.valid),
    .hd0_ready        (hd0.ready),
    .hd0_sop          (hd0.sop),
    .hd0_eop          (hd0.eop),
    .hd1_valid        (hd1.valid),
    .hd1_ready        (hd1.ready),
    .hd1_sop          (hd1.sop),
    .hd1_eop          (hd1.eop),
    .aw_valid         (payload_wr.aw_valid),
    .aw_ready         (payload_wr.aw_ready),
    .aw_job           (payload_wr.aw_tag[sfec_pkg::JobTagWidth-1:0]),
    .w_valid          (payload_wr.w_valid),
    .evt_llr_valid    (evt_llr.valid),
    .evt_llr_job      (evt_llr.job),
    .evt_harq_valid   (evt_harq.valid),
    .evt_harq_job     (evt_harq.job),
    .job_error        (job_error),
    .job_busy         (u_table.busy_q),
    .burst_push       (u_wbuf.close),
    .burst_push_ready (u_wbuf.burst_push_ready),
    .write_push       (u_wbuf.write_push),
    .write_push_ready (u_wbuf.write_push_ready),
    .output_push      (u_wbuf.read_pending_q),
    .output_push_ready(u_wbuf.output_in_ready)
);

bind sfec_tbcrc sfec_dma_client_wr_chk u_payload_wr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_valid(payload_wr.aw_valid),
    .aw_ready(payload_wr.aw_ready),
    .aw_addr (payload_wr.aw_addr),
    .aw_len  (payload_wr.aw_len),
    .aw_tag  (payload_wr.aw_tag),
    .w_valid (payload_wr.w_valid),
    .w_ready (payload_wr.w_ready),
    .w_data  (payload_wr.w_data),
    .w_strb  (payload_wr.w_strb),
    .w_last  (payload_wr.w_last),
    .b_valid (payload_wr.b_valid)
);
