// Payload buffer that gathers beats into bursts and writes them through the DMA.
module sfec_tbcrc_wbuf
  import sfec_pkg::*;
  import sfec_tbcrc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               beat_valid,
    input  payload_beat_t                      beat,
    output logic                               room,
    input  logic                 [NumJobs-1:0] job_error,
           sfec_dma_wr_if.client               payload_wr,
    // TB TABLE
    output logic                               burst_open_valid,
    output job_tag_t                           burst_open_job,
    output logic                               burst_drop_valid,
    output job_tag_t                           burst_drop_job,
    output logic                               burst_done_valid,
    output job_tag_t                           burst_done_job,
    output logic                               burst_error,
    output logic                               block_written_valid,
    output job_tag_t                           block_written_job
);

  localparam int unsigned Depth = 2 * MaxBurstBeats;
  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned BurstQueueDepth = 16;
  localparam int unsigned BurstCountWidth = $clog2(BurstQueueDepth + 1);
  localparam int unsigned WriteQueueDepth = 4;
  localparam int unsigned WriteCountWidth = $clog2(WriteQueueDepth + 1);
  localparam logic [WriteCountWidth-1:0] WriteQueueFull = WriteCountWidth'(WriteQueueDepth);
  localparam int unsigned OutputDepth = 3;
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1);
  localparam int unsigned PageBeatsLog2 = 12 - BeatBytesLog2;
  // Beats that can still arrive after room drops, from three pipeline stages, one flush word
  // and the registered room flag
  localparam int unsigned InFlight = 6;
  localparam logic [BeatBytesLog2-1:0] LastByte = '1;

  typedef struct packed {
    job_tag_t                 job;
    beat_addr_t               addr;
    logic [BurstLenWidth-1:0] len;
    logic [BeatBytesLog2-1:0] first_byte;
    logic [BeatBytesLog2-1:0] last_byte;
  } burst_t;

  typedef struct packed {
    logic [BurstLenWidth-1:0] len;
    logic [BeatBytesLog2-1:0] first_byte;
    logic [BeatBytesLog2-1:0] last_byte;
    logic                     drop;
  } write_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } output_t;

  // BEAT STORE
  logic  [PointerWidth:0] write_pointer_q;
  logic  [PointerWidth:0] read_pointer_q;
  logic  [PointerWidth:0] used;
  logic                   ram_read;
  beat_t                  ram_data;

  assign used = write_pointer_q - read_pointer_q;

  // Two RAM groups of four tiles, so that the macro inputs are registered beside their
  // tiles and no flop drives the tiles of more than one group.
  sfec_ram_1r1w_grouped #(
      .Width     (DataWidth),
      .Depth     (Depth),
      .GroupWidth(DataWidth / 2)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (beat_valid),
      .waddr(write_pointer_q[PointerWidth-1:0]),
      .wdata(beat.data),
      .re   (ram_read),
      .raddr(read_pointer_q[PointerWidth-1:0]),
      .rdata(ram_data)
  );

  // BURST FORMING
  logic                             open_q;
  beat_addr_t                       start_q;
  logic       [    BurstLenWidth:0] beats_q;
  logic       [  BeatBytesLog2-1:0] first_byte_q;
  logic       [    BurstLenWidth:0] beats_next;
  logic                             close;
  burst_t                           closing;
  logic                             burst_push_ready;
  logic       [BurstCountWidth-1:0] burst_count;

  assign beats_next = open_q ? (beats_q + 1'b1) : (BurstLenWidth + 1)'(1);
  assign close = beat_valid && ((beats_next == (BurstLenWidth + 1)'(MaxBurstBeats)) ||
      (beat.addr[PageBeatsLog2-1:0] == '1) || beat.block_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (beat_valid) begin
      open_q <= !close;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (beat_valid) begin
      beats_q <= beats_next;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      if (!open_q) begin
        start_q <= beat.addr;
        first_byte_q <= beat.block_first ? beat.first_byte : '0;
      end
    end
  end

  assign closing.job = beat.job;
  assign closing.addr = open_q ? start_q : beat.addr;
  assign closing.len = BurstLenWidth'(beats_next - 1'b1);
  assign closing.first_byte = open_q ? first_byte_q : (beat.block_first ? beat.first_byte : '0);
  assign closing.last_byte = beat.block_last ? beat.last_byte : LastByte;

  assign burst_open_valid = close;
  assign burst_open_job = beat.job;
  assign block_written_valid = beat_valid && beat.block_last;
  assign block_written_job = beat.job;

  // BURST QUEUE
  logic   burst_valid;
  logic   burst_pop;
  burst_t burst_head;

  sfec_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstQueueDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (close),
      .in_ready (burst_push_ready),
      .in_data  (closing),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_head),
      .count    (burst_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      room <= 1'b0;
    end else begin
      if (beat_valid) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      room <= (used <= (PointerWidth + 1)'(Depth - InFlight)) &&
          (burst_count <= BurstCountWidth'(BurstQueueDepth - InFlight));
    end
  end

  // ADDRESS ISSUE
  // The error flag is sampled when a burst leaves the queue. An address once presented is held.
  logic aw_valid_q;
  burst_t aw_q;
  logic write_push;
  logic [WriteCountWidth-1:0] write_count;
  logic write_push_ready;
  write_t write_in;
  logic drop;

  assign drop = burst_valid && job_error[burst_head.job];
  assign burst_pop = burst_valid && !aw_valid_q && (write_count != WriteQueueFull);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (burst_pop && !drop) begin
      aw_valid_q <= 1'b1;
    end else if (payload_wr.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_pop) begin
      aw_q <= burst_head;
    end
  end

  assign payload_wr.aw_valid = aw_valid_q;
  assign payload_wr.aw_addr = aw_q.addr;
  assign payload_wr.aw_len = aw_q.len;
  assign payload_wr.aw_tag = dma_tag_t'(aw_q.job);

  assign burst_drop_valid = burst_pop && drop;
  assign burst_drop_job = burst_head.job;

  // Dropped bursts enter the write queue at once so their beats leave the store in order
  assign write_push = (burst_pop && drop) || (payload_wr.aw_valid && payload_wr.aw_ready);
  assign write_in.len = (burst_pop && drop) ? burst_head.len : aw_q.len;
  assign write_in.first_byte = (burst_pop && drop) ? burst_head.first_byte : aw_q.first_byte;
  assign write_in.last_byte = (burst_pop && drop) ? burst_head.last_byte : aw_q.last_byte;
  assign write_in.drop = burst_pop && drop;

  // WRITE QUEUE
  logic   write_valid;
  logic   write_pop;
  write_t write_head;

  sfec_fifo #(
      .Width($bits(write_t)),
      .Depth(WriteQueueDepth)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_push_ready),
      .in_data  (write_in),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data (write_head),
      .count    (write_count)
  );

  // DATA READ-OUT
  logic    [   BurstLenWidth-1:0] beat_index_q;
  logic                           read_pending_q;
  logic                           read_last_q;
  logic    [   BeatBytesLog2-1:0] read_low_q;
  logic    [   BeatBytesLog2-1:0] read_high_q;
  logic    [OutputCountWidth-1:0] output_count;
  logic                           output_valid;
  logic                           output_ready;
  output_t                        output_in;
  output_t                        output_head;
  logic                           read_last;
  logic                           skip;
  logic                           output_in_ready;

  assign read_last = (beat_index_q == write_head.len);
  assign skip = write_valid && write_head.drop;
  assign ram_read = write_valid && !write_head.drop &&
      ((OutputCountWidth + 1)'(output_count) + (OutputCountWidth + 1)'(read_pending_q) <
       (OutputCountWidth + 1)'(OutputDepth));
  assign write_pop = skip || (ram_read && read_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
      beat_index_q   <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_read;
      if (skip) begin
        read_pointer_q <= read_pointer_q + (PointerWidth + 1)'(write_head.len) + 1'b1;
      end else if (ram_read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
        beat_index_q   <= read_last ? '0 : (beat_index_q + 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      read_last_q <= read_last;
      read_low_q  <= (beat_index_q == '0) ? write_head.first_byte : '0;
      read_high_q <= read_last ? write_head.last_byte : LastByte;
    end
  end

  always_comb begin
    output_in.data = ram_data;
    output_in.last = read_last_q;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      output_in.strb[lane] = (BeatBytesLog2'(lane) >= read_low_q)
          && (BeatBytesLog2'(lane) <= read_high_q);
    end
  end

  sfec_fifo #(
      .Width($bits(output_t)),
      .Depth(OutputDepth)
  ) u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      .in_ready (output_in_ready),
      .in_data  (output_in),
      .out_valid(output_valid),
      .out_ready(output_ready),
      .out_data (output_head),
      .count    (output_count)
  );

  assign payload_wr.w_valid = output_valid;
  assign payload_wr.w_data = output_head.data;
  assign payload_wr.w_strb = output_head.strb;
  assign payload_wr.w_last = output_head.last;
  assign output_ready = payload_wr.w_ready;

  // WRITE RESPONSES
  assign burst_done_valid = payload_wr.b_valid;
  assign burst_done_job = payload_wr.b_tag[JobTagWidth-1:0];
  assign burst_error = payload_wr.b_error;

endmodule
