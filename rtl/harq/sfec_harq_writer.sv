// Buffers write-back beats and writes them in bursts once each burst is complete.
module sfec_harq_writer
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               run_valid,
    output logic                               run_ready,
    input  harq_run_t                          run,
    input  logic                               beat_valid,
    output logic                               beat_ready,
    input  beat_t                              beat_data,
    input  logic                               reads_done_valid,
    input  logic                               batch_start_valid,
    input  job_tag_t                           batch_start_job,
    input  logic                               batch_close_valid,
    input  job_tag_t                           batch_close_job,
    input  batch_count_t                       batch_close_blocks,
    output logic                 [NumJobs-1:0] batch_held,
    input  logic                 [NumJobs-1:0] job_error,
           sfec_dma_wr_if.client               harq_wr,
    output logic                               burst_issue_valid,
    output job_tag_t                           burst_issue_job,
    output logic                               run_done_valid,
    output job_tag_t                           run_done_job,
    output logic                               response_valid,
    output job_tag_t                           response_job,
    output logic                               response_error
);

  localparam int unsigned BufferCountWidth = $clog2(WriteBufferBeats + 4);
  localparam int unsigned RunCountWidth = $clog2(WriteRunSlots + 1);
  localparam int unsigned OutstandingWidth = $clog2(MaxWriteBursts + 1);
  localparam int unsigned TakenDepth = 4;
  localparam int unsigned PairedCountWidth = $clog2(WriteRunSlots + 2);
  localparam int unsigned ClosedDepth = NumJobs;
  localparam int unsigned QueueCountWidth = $clog2(TakenDepth + 1);
  localparam int unsigned BufferGroupBits = 64;  // one column of macros
  localparam int unsigned BufferGroupBeats = 512;  // four macros deep

  typedef struct packed {
    logic [BurstLenWidth-1:0] len;
    logic                     drop;
  } burst_entry_t;

  harq_run_t                           queued_run;
  logic                                queued_valid;
  logic                                queued_ready;
  // Occupancy is followed by the handshakes and counters instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [   RunCountWidth-1:0] run_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                burst_valid;
  logic                                burst_ready;
  beat_addr_t                          burst_addr;
  logic         [   BurstLenWidth-1:0] burst_len;
  logic                                burst_last;
  job_tag_t                            burst_job_q;
  logic                                burst_paired_q;
  logic         [PairedCountWidth-1:0] answered_q;  // paired blocks whose reads are answered
  logic         [         NumJobs-1:0] released_q;  // jobs whose current batch may write
  logic         [         NumJobs-1:0] held_q;  // jobs with a closed batch awaiting its reads
  logic                                burst_open;
  logic                                burst_startable;
  logic         [BufferCountWidth-1:0] unassigned_q;  // buffered beats not yet given to a burst
  logic                                complete;
  logic                                presented_q;
  logic         [ QueueCountWidth-1:0] dropped_q;  // dropped bursts still in the taken queue
  logic                                drop;
  logic                                take;
  logic         [OutstandingWidth-1:0] outstanding_q;
  logic                                aw_fire;
  logic                                queue_in_ready;
  logic                                queue_valid;
  logic                                queue_pop;
  burst_entry_t                        queue_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ QueueCountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                buffer_valid;
  logic                                buffer_pop;
  beat_t                               buffer_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [BufferCountWidth-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   BurstLenWidth-1:0] beat_index_q;
  logic                                head_last;

  // RUN QUEUE
  sfec_fifo #(
      .Width($bits(harq_run_t)),
      .Depth(WriteRunSlots)
  ) u_runs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_valid),
      .in_ready (run_ready),
      .in_data  (run),
      .out_valid(queued_valid),
      .out_ready(queued_ready),
      .out_data (queued_run),
      .count    (run_count)
  );

  sfec_burst_split u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queued_valid),
      .in_ready (queued_ready),
      .in_addr  (queued_run.addr),
      .in_beats (20'(queued_run.beats)),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_addr (burst_addr),
      .out_len  (burst_len),
      .out_last (burst_last)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_job_q <= '0;
      burst_paired_q <= 1'b0;
    end else if (queued_valid && queued_ready) begin
      burst_job_q <= queued_run.job;
      burst_paired_q <= queued_run.paired;
    end
  end

  // BATCH RELEASE
  // A block that also combines presents no burst until its batch is closed and every read
  // of the batch has been answered, so a job never reads while one of its writes is
  // outstanding. Batches close in the order of their reads, which are answered in order,
  // so a count of answered blocks releases them. A job opens its next batch only once
  // every write of the last one is acknowledged, which is when its release is withdrawn.
  typedef struct packed {
    job_tag_t     job;
    batch_count_t blocks;
  } closed_batch_t;

  logic                                      closed_valid;
  logic                                      closed_pop;
  closed_batch_t                             closed_head;
  // A job has at most one closed batch waiting for its reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      closed_ready;
  logic          [$clog2(ClosedDepth+1)-1:0] closed_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(closed_batch_t)),
      .Depth(ClosedDepth)
  ) u_batches (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (batch_close_valid),
      .in_ready (closed_ready),
      .in_data  ({batch_close_job, batch_close_blocks}),
      .out_valid(closed_valid),
      .out_ready(closed_pop),
      .out_data (closed_head),
      .count    (closed_count)
  );

  assign closed_pop = closed_valid &&
      ({1'b0, answered_q} >= (PairedCountWidth + 1)'(closed_head.blocks));
  assign burst_open = !burst_paired_q || released_q[burst_job_q];
  assign batch_held = held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered_q <= '0;
      released_q <= '0;
      held_q <= '0;
    end else begin
      answered_q <= answered_q + PairedCountWidth'(reads_done_valid) -
          (closed_pop ? PairedCountWidth'(closed_head.blocks) : '0);
      for (int unsigned job = 0; job < NumJobs; job++) begin
        if (closed_pop && (closed_head.job == job_tag_t'(job))) begin
          released_q[job] <= 1'b1;
        end else if (batch_start_valid && (batch_start_job == job_tag_t'(job))) begin
          released_q[job] <= 1'b0;
        end
        if (closed_pop && (closed_head.job == job_tag_t'(job))) begin
          held_q[job] <= 1'b0;
        end else if (batch_close_valid && (batch_close_job == job_tag_t'(job))) begin
          held_q[job] <= 1'b1;
        end
      end
    end
  end

  // BURST ISSUE
  // A burst is offered only when all its beats are buffered. The drop decision for a
  // failed job is frozen once the burst is on the AW channel.
  assign complete = ({1'b0, unassigned_q} >= (BufferCountWidth + 1)'(burst_len) + 1'b1);
  assign burst_startable = burst_valid && complete && burst_open && queue_in_ready;
  assign drop = job_error[burst_job_q] && !presented_q;
  // A burst is not presented while a dropped burst waits ahead of it in the taken queue,
  // because the DMA opens the W channel on AW and its beats would then wait behind the
  // dropped ones.
  assign harq_wr.aw_valid = burst_startable && !drop && (dropped_q == '0) &&
      (outstanding_q != OutstandingWidth'(MaxWriteBursts));
  assign harq_wr.aw_addr = burst_addr;
  assign harq_wr.aw_len = burst_len;
  assign harq_wr.aw_tag = dma_tag_t'(burst_job_q);
  assign aw_fire = harq_wr.aw_valid && harq_wr.aw_ready;
  assign take = aw_fire || (burst_startable && drop);
  assign burst_ready = take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presented_q <= 1'b0;
    end else if (aw_fire) begin
      presented_q <= 1'b0;
    end else if (harq_wr.aw_valid) begin
      presented_q <= 1'b1;
    end
  end

  assign burst_issue_valid = aw_fire;
  assign burst_issue_job = burst_job_q;
  assign run_done_valid = take && burst_last;
  assign run_done_job = burst_job_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unassigned_q  <= '0;
      outstanding_q <= '0;
    end else begin
      unassigned_q <= unassigned_q + BufferCountWidth'(beat_valid && beat_ready) -
          (take ? BufferCountWidth'(burst_len) + 1'b1 : '0);
      outstanding_q <= outstanding_q + OutstandingWidth'(aw_fire) -
          OutstandingWidth'(harq_wr.b_valid);
    end
  end

  // BEAT BUFFER
  // Groups of four tiles with their own input registers, so no flop drives more than four
  // macro pins. The beats are packed by the merge in the cycle they arrive, too late for
  // the falling edge, so they pass a write-behind register first.
  sfec_ram_fifo #(
      .Width      (DataWidth),
      .Depth      (WriteBufferBeats),
      .GroupWidth (BufferGroupBits),
      .GroupDepth (BufferGroupBeats),
      .WriteBehind(1'b1)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat_data),
      .out_valid(buffer_valid),
      .out_ready(buffer_pop),
      .out_data (buffer_data),
      .count    (buffer_count)
  );

  // W BEATS
  // Taken bursts are replayed in order, and a dropped burst's beats leave the buffer unsent
  sfec_fifo #(
      .Width($bits(burst_entry_t)),
      .Depth(TakenDepth)
  ) u_taken (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (queue_in_ready),
      .in_data  ({burst_len, !aw_fire}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  assign head_last = (beat_index_q == queue_head.len);
  assign harq_wr.w_valid = queue_valid && !queue_head.drop && buffer_valid;
  assign harq_wr.w_data = buffer_data;
  assign harq_wr.w_strb = '1;
  assign harq_wr.w_last = head_last;
  assign buffer_pop = queue_valid && buffer_valid && (queue_head.drop || harq_wr.w_ready);
  assign queue_pop = buffer_pop && head_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped_q + QueueCountWidth'(take && !aw_fire) -
          QueueCountWidth'(queue_pop && queue_head.drop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (queue_pop) begin
      beat_index_q <= '0;
    end else if (buffer_pop) begin
      beat_index_q <= beat_index_q + 1'b1;
    end
  end

  // RESPONSES
  assign response_valid = harq_wr.b_valid;
  assign response_job   = job_tag_t'(harq_wr.b_tag);
  assign response_error = harq_wr.b_error;

endmodule
