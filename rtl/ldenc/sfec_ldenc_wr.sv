// Coded-bit writer with burst building, B tracking and in-order job ends.
module sfec_ldenc_wr
  import sfec_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 beat_valid,
    output logic                 beat_ready,
    input  beat_t                beat_data,
    input  strb_t                beat_strb,
    input  beat_addr_t           beat_addr,
    input  logic                 beat_job_last,
    input  logic                 beat_abort,
           sfec_dma_wr_if.client coded_wr,
    output logic                 done_valid,
    input  logic                 done_ready,
    output logic                 done_error
);

  localparam int unsigned BufferBeats = 32;
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned RetireDepth = 32;
  localparam int unsigned PageBeatsLog2 = 6;
  localparam int unsigned LenWidth = BurstLenWidth;
  localparam int unsigned BufferGroupBits = (DataWidth + StrbWidth) / 4;  // four tiles each

  typedef struct packed {
    beat_addr_t          addr;
    logic [LenWidth-1:0] len;
    logic                drop;  // the job's payload read failed, the beats are discarded
  } burst_t;

  typedef struct packed {
    logic issued;
    logic job_last;
    logic error;
  } retire_t;

  // BEAT BUFFER
  logic                                   buffer_ready;
  logic                                   stored_valid;
  logic       [  DataWidth+StrbWidth-1:0] stored;
  logic                                   stored_pop;
  // The burst rule keeps the count implicit
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(BufferBeats+4)-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // BURST BUILD
  // A burst closes at 16 beats, at the last beat of a 4 KB page or at the job's last beat,
  // so every beat of a queued burst is already in the buffer.
  logic                                   burst_open_q;
  beat_addr_t                             burst_addr_q;
  logic       [             LenWidth-1:0] burst_len_q;
  logic                                   burst_drop_q;
  logic                                   burst_close;
  logic                                   queue_ready;
  logic                                   retire_ready;
  logic                                   take;
  burst_t                                 closed;
  retire_t                                closed_retire;

  assign take = beat_valid && beat_ready;
  assign beat_ready = buffer_ready && queue_ready && retire_ready;
  assign burst_close = take && (beat_job_last || (closed.len == LenWidth'(MaxBurstBeats - 1)) ||
      (beat_addr[PageBeatsLog2-1:0] == '1));

  always_comb begin
    closed.addr = burst_open_q ? burst_addr_q : beat_addr;
    closed.len = burst_open_q ? burst_len_q + 1'b1 : '0;
    closed.drop = (burst_open_q && burst_drop_q) || beat_abort;
    closed_retire.issued = !closed.drop;
    closed_retire.job_last = beat_job_last;
    closed_retire.error = closed.drop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
    end else if (take) begin
      burst_open_q <= !burst_close;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      burst_addr_q <= closed.addr;
      burst_len_q  <= closed.len;
      burst_drop_q <= closed.drop;
    end
  end

  // Four groups of four tiles with their own input registers. The beats and the ready terms
  // come from registers, so the writes reach the falling edge without a write-behind stage.
  sfec_ram_fifo #(
      .Width     (DataWidth + StrbWidth),
      .Depth     (BufferBeats),
      .GroupWidth(BufferGroupBits)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (buffer_ready),
      .in_data  ({beat_strb, beat_data}),
      .out_valid(stored_valid),
      .out_ready(stored_pop),
      .out_data (stored),
      .count    (buffer_count)
  );

  // BURST QUEUE
  logic head_valid;
  burst_t head;
  logic head_pop;
  // Depth only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BurstQueueDepth+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstQueueDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_close),
      .in_ready (queue_ready),
      .in_data  (closed),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  // ADDRESS AND DATA
  // The address of a burst goes out first and its beats follow before the next address.
  logic                aw_done_q;
  logic [LenWidth-1:0] beat_q;
  logic                data_phase;
  logic                beat_move;
  logic                burst_end;

  assign coded_wr.aw_valid = head_valid && !head.drop && !aw_done_q;
  assign coded_wr.aw_addr = head.addr;
  assign coded_wr.aw_len = head.len;
  assign coded_wr.aw_tag = '0;

  assign data_phase = head_valid && (head.drop || aw_done_q);
  assign coded_wr.w_valid = data_phase && !head.drop && stored_valid;
  assign coded_wr.w_data = stored[DataWidth-1:0];
  assign coded_wr.w_strb = stored[DataWidth+:StrbWidth];
  assign coded_wr.w_last = (beat_q == head.len);

  assign beat_move = data_phase && stored_valid && (head.drop || coded_wr.w_ready);
  assign stored_pop = beat_move;
  assign burst_end = beat_move && (beat_q == head.len);
  assign head_pop = burst_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_done_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      if (coded_wr.aw_valid && coded_wr.aw_ready) begin
        aw_done_q <= 1'b1;
      end else if (burst_end) begin
        aw_done_q <= 1'b0;
      end
      if (beat_move) beat_q <= burst_end ? '0 : beat_q + 1'b1;
    end
  end

  // RETIRE
  // Responses come back in issue order, so each one answers the oldest issued burst.
  logic    retire_valid;
  retire_t retire_head;
  logic    retire_pop;
  logic    response_valid;
  logic    response_error;
  logic    response_pop;
  logic    error_q;
  logic    done_valid_q;
  logic    done_free;
  // Depth only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    response_ready;
  logic [$clog2(RetireDepth+1)-1:0] retire_count;
  logic [$clog2(RetireDepth+1)-1:0] response_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(retire_t)),
      .Depth(RetireDepth)
  ) u_retire (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_close),
      .in_ready (retire_ready),
      .in_data  (closed_retire),
      .out_valid(retire_valid),
      .out_ready(retire_pop),
      .out_data (retire_head),
      .count    (retire_count)
  );

  sfec_fifo #(
      .Width(1),
      .Depth(RetireDepth)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (coded_wr.b_valid),
      .in_ready (response_ready),
      .in_data  (coded_wr.b_error),
      .out_valid(response_valid),
      .out_ready(response_pop),
      .out_data (response_error),
      .count    (response_count)
  );

  assign done_free = !done_valid_q || done_ready;
  assign retire_pop = retire_valid && (!retire_head.issued || response_valid) &&
      (!retire_head.job_last || done_free);
  assign response_pop = retire_pop && retire_head.issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      if (retire_pop) begin
        error_q <= retire_head.job_last ? 1'b0 :
            (error_q || retire_head.error || (retire_head.issued && response_error));
      end
      if (retire_pop && retire_head.job_last) begin
        done_valid_q <= 1'b1;
      end else if (done_ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retire_pop && retire_head.job_last) begin
      done_error <= error_q || retire_head.error || (retire_head.issued && response_error);
    end
  end

  assign done_valid = done_valid_q;

endmodule
