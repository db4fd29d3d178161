// LDPC rate recovery at 32 LLRs a cycle, from channel LLRs in memory to engine layout.
module sfec_ldrr
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
#(
    parameter int unsigned BufferBeats = 128
) (
    input logic                 clk,
    input logic                 rst_n,
          sfec_cb_if.sink       cb,
          sfec_cb_if.source     cb_next,
          sfec_dma_rd_if.client llr_rd,
          sfec_llr_if.source    llr_out,
          sfec_evt_if.source    evt
);

  localparam int unsigned JobQueueDepth = 4;
  localparam int unsigned RecordQueueDepth = 32;
  localparam int unsigned JobCountWidth = $clog2(JobQueueDepth + 1);
  localparam int unsigned RecordCountWidth = $clog2(RecordQueueDepth + 1);
  localparam int unsigned BufferCountWidth = $clog2(BufferBeats + 4);
  localparam int unsigned BeatGroupBits = 128;

  // BURST ISSUE
  logic         job_valid;
  logic         job_ready;
  ldrr_job_t    job;
  logic         record_in_valid;
  logic         record_in_ready;
  ldrr_record_t record_in;
  logic         beat_in_valid;
  ldrr_beat_t   beat_in;
  logic         beat_valid;
  logic         beat_ready;
  ldrr_beat_t   beat;

  // A copy of each command goes to the HARQ unit as its llr reads start, several blocks
  // ahead of its read-out, so that the stored values can be fetched in time
  logic         job_room;
  logic         job_push;

  assign job_room = job_ready && cb_next.ready;
  assign job_push = job_valid && cb_next.ready;
  assign cb_next.valid = job_valid && job_ready;
  assign cb_next.cmd = job.cmd;

  sfec_ldrr_fetch #(
      .BufferBeats(BufferBeats)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .cb          (cb),
      .llr_rd      (llr_rd),
      .evt         (evt),
      .job_valid   (job_valid),
      .job_ready   (job_room),
      .job         (job),
      .record_valid(record_in_valid),
      .record_ready(record_in_ready),
      .record      (record_in),
      .beat_valid  (beat_in_valid),
      .beat        (beat_in),
      .beat_release(beat_valid && beat_ready)
  );

  // Bursts are issued against credits for this buffer, so it always has room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        beat_room;
  logic [BufferCountWidth-1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Four groups (three of two tiles, one of one) with their own input registers. The
  // beats come from the fetch's registers, so the writes reach the falling edge without
  // a write-behind stage.
  sfec_ram_fifo #(
      .Width     ($bits(ldrr_beat_t)),
      .Depth     (BufferBeats),
      .GroupWidth(BeatGroupBits)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_in_valid),
      .in_ready (beat_room),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      .count    (beat_count)
  );

  logic                                record_valid;
  logic                                record_ready;
  ldrr_record_t                        record;

  // Both queues hold back their writers through in_ready alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [RecordCountWidth-1:0] record_count;
  logic         [   JobCountWidth-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(ldrr_record_t)),
      .Depth(RecordQueueDepth)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_in_valid),
      .in_ready (record_in_ready),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(record_ready),
      .out_data (record),
      .count    (record_count)
  );

  // BLOCK SET-UP
  logic      queued_valid;
  logic      queued_ready;
  ldrr_job_t queued_job;
  logic      ctx_valid;
  logic      ctx_ready;
  ldrr_ctx_t ctx;

  sfec_fifo #(
      .Width($bits(ldrr_job_t)),
      .Depth(JobQueueDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_ready),
      .in_data  (job),
      .out_valid(queued_valid),
      .out_ready(queued_ready),
      .out_data (queued_job),
      .count    (job_count)
  );

  sfec_ldrr_setup u_setup (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queued_valid),
      .in_ready (queued_ready),
      .in_job   (queued_job),
      .out_valid(ctx_valid),
      .out_ready(ctx_ready),
      .out_ctx  (ctx)
  );

  // HALF CONTROL
  // A half is busy from the start of its block's accumulation to the end of its read-out.
  logic          stream_idle_q;
  logic          acc_half_q;
  logic    [1:0] busy_q;
  logic    [1:0] filled_q;
  cb_cmd_t [1:0] half_cmd_q;
  logic          job_error_q;
  logic          stream_start;
  logic          walk_done;
  logic          read_error;
  logic          filled;
  logic          filled_half;
  logic          readout_start;
  logic          readout_half;
  logic          released;
  logic          released_half;

  assign stream_start = ctx_valid && stream_idle_q && !busy_q[acc_half_q];
  assign ctx_ready = stream_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_idle_q <= 1'b1;
      acc_half_q <= 1'b0;
      busy_q <= '0;
      filled_q <= '0;
      job_error_q <= 1'b0;
    end else begin
      if (stream_start) begin
        stream_idle_q <= 1'b0;
      end else if (walk_done) begin
        stream_idle_q <= 1'b1;
        acc_half_q <= !acc_half_q;
      end

      if (stream_start && ctx.cmd.first) begin
        job_error_q <= 1'b0;
      end else if (read_error) begin
        job_error_q <= 1'b1;
      end

      for (int unsigned half = 0; half < 2; half++) begin
        if (stream_start && acc_half_q == 1'(half)) begin
          busy_q[half] <= 1'b1;
        end else if (released && released_half == 1'(half)) begin
          busy_q[half] <= 1'b0;
        end
        if (filled && filled_half == 1'(half)) begin
          filled_q[half] <= 1'b1;
        end else if (readout_start && readout_half == 1'(half)) begin
          filled_q[half] <= 1'b0;
        end
      end
    end
  end

  // The forwarded abort covers every read error of the job up to the end of this block
  always_ff @(posedge clk) begin
    if (stream_start) begin
      half_cmd_q[acc_half_q] <= ctx.cmd;
    end else if (walk_done) begin
      half_cmd_q[acc_half_q].abort <= half_cmd_q[acc_half_q].abort || job_error_q;
    end
  end

  // STREAM
  logic        chunk_valid;
  logic        chunk_ready;
  chunk_t      chunk;
  logic        chunk_last;
  logic        run_valid;
  logic        run_ready;
  ldrr_run_t   run;
  logic        piece_valid;
  ldrr_piece_t piece;

  sfec_ldrr_align u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (stream_start && !ctx.nodata),
      .start_beats (ctx.beats),
      .start_chunks(ctx.chunks),
      .start_offset(ctx.offset),
      .record_valid(record_valid),
      .record_ready(record_ready),
      .record      (record),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat        (beat),
      .chunk_valid (chunk_valid),
      .chunk_ready (chunk_ready),
      .chunk       (chunk),
      .chunk_last  (chunk_last),
      .read_error  (read_error)
  );

  sfec_ldrr_transpose u_transpose (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (stream_start && !ctx.nodata),
      .start_qm        (ctx.cmd.qm),
      .start_row_length(ctx.row_length),
      .chunk_valid     (chunk_valid),
      .chunk_ready     (chunk_ready),
      .chunk           (chunk),
      .chunk_last      (chunk_last),
      .run_valid       (run_valid),
      .run_ready       (run_ready),
      .run             (run)
  );

  sfec_ldrr_walk u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (stream_start),
      .start_nodata      (ctx.nodata),
      .start_positions   (ctx.start),
      .start_filler_start(ctx.filler_start),
      .start_filler_end  (ctx.filler_end),
      .start_has_fillers (ctx.has_fillers),
      .start_wrap_target (ctx.wrap_target),
      .start_ncb         (ctx.cmd.ncb),
      .run_valid         (run_valid),
      .run_ready         (run_ready),
      .run               (run),
      .piece_valid       (piece_valid),
      .piece             (piece),
      .block_done        (walk_done)
  );

  // ACCUMULATION
  logic                            acc_read_half;
  logic   [1:0]                    acc_re;
  logic   [1:0][BankAddrWidth-1:0] acc_raddr;
  logic   [1:0]                    acc_written;
  lanes_t [1:0]                    acc_rdata;
  logic                            acc_write_half;
  logic   [1:0]                    acc_we;
  logic   [1:0][BankAddrWidth-1:0] acc_waddr;
  lanes_t [1:0]                    acc_wdata;
  logic                            out_half;
  logic   [1:0]                    out_re;
  logic   [1:0][BankAddrWidth-1:0] out_raddr;
  logic   [1:0]                    out_written;
  lanes_t [1:0]                    out_rdata;

  sfec_ldrr_accum u_accum (
      .clk             (clk),
      .rst_n           (rst_n),
      .piece_valid     (piece_valid),
      .piece           (piece),
      .piece_half      (acc_half_q),
      .store_read_half (acc_read_half),
      .store_re        (acc_re),
      .store_raddr     (acc_raddr),
      .store_written   (acc_written),
      .store_rdata     (acc_rdata),
      .store_write_half(acc_write_half),
      .store_we        (acc_we),
      .store_waddr     (acc_waddr),
      .store_wdata     (acc_wdata),
      .filled          (filled),
      .filled_half     (filled_half)
  );

  sfec_ldrr_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (stream_start),
      .clear_half    (acc_half_q),
      .acc_read_half (acc_read_half),
      .acc_re        (acc_re),
      .acc_raddr     (acc_raddr),
      .acc_written   (acc_written),
      .acc_rdata     (acc_rdata),
      .acc_write_half(acc_write_half),
      .acc_we        (acc_we),
      .acc_waddr     (acc_waddr),
      .acc_wdata     (acc_wdata),
      .out_half      (out_half),
      .out_re        (out_re),
      .out_raddr     (out_raddr),
      .out_written   (out_written),
      .out_rdata     (out_rdata)
  );

  // READ-OUT
  sfec_ldrr_readout u_readout (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_valid  (filled_q[readout_half]),
      .block_start  (readout_start),
      .block_cmd    (half_cmd_q[readout_half]),
      .next_half    (readout_half),
      .released     (released),
      .released_half(released_half),
      .store_half   (out_half),
      .store_re     (out_re),
      .store_raddr  (out_raddr),
      .store_written(out_written),
      .store_rdata  (out_rdata),
      .llr_out      (llr_out)
  );

endmodule
