// Reads the stored soft values of a block into the HARQ read buffer.
module sfec_harq_reader
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 run_valid,
    output logic                 run_ready,
    input  harq_run_t            run,
           sfec_dma_rd_if.client harq_rd,
    output logic                 beat_valid,
    input  logic                 beat_ready,
    output beat_t                beat_data,
    output logic                 read_error_valid,
    output job_tag_t             read_error_job,
    output logic                 reads_done_valid
);

  localparam int unsigned CreditWidth = $clog2(ReadBufferBeats + 1);
  localparam int unsigned FifoCountWidth = $clog2(ReadBufferBeats + 4);
  localparam logic [CreditWidth-1:0] BufferBeats = CreditWidth'(ReadBufferBeats);
  localparam int unsigned BufferGroupBits = 64;  // one column of macros

  logic                            burst_valid;
  logic                            burst_ready;
  beat_addr_t                      burst_addr;
  logic       [ BurstLenWidth-1:0] burst_len;
  logic                            burst_last;
  // The credits keep the buffer from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            fifo_ready;
  logic       [FifoCountWidth-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   CreditWidth-1:0] reserved_q;  // beats requested and not yet taken from the buffer
  logic       [     CreditWidth:0] reserved_after;
  logic                            room;
  logic                            request;
  job_tag_t                        job_q;
  logic                            paired_q;
  // Every accepted burst holds at least one credit, so the tag queue never overflows
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            tag_ready;
  logic       [   CreditWidth-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            tag_valid;
  job_tag_t                        burst_job;
  logic                            burst_ends_block;

  // BURSTS
  sfec_burst_split u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_valid),
      .in_ready (run_ready),
      .in_addr  (run.addr),
      .in_beats (20'(run.beats)),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_addr (burst_addr),
      .out_len  (burst_len),
      .out_last (burst_last)
  );

  // Bursts being issued belong to the last run taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q <= '0;
      paired_q <= 1'b0;
    end else if (run_valid && run_ready) begin
      job_q <= run.job;
      paired_q <= run.paired;
    end
  end

  // CREDITS
  // A burst is requested only when the buffer has room for all of it, so the response
  // channel never waits on this client.
  assign reserved_after = {1'b0, reserved_q} + (CreditWidth + 1)'(burst_len) + 1'b1;
  assign room = (reserved_after <= {1'b0, BufferBeats});
  assign harq_rd.req_valid = burst_valid && room;
  assign harq_rd.req_addr = burst_addr;
  assign harq_rd.req_len = burst_len;
  assign request = harq_rd.req_valid && harq_rd.req_ready;
  assign burst_ready = harq_rd.req_ready && room;


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (request ? CreditWidth'(burst_len) + 1'b1 : '0) -
          CreditWidth'(beat_valid && beat_ready);
    end
  end

  // RESPONSES
  // A run is taken while the previous run's data is still in flight, so each burst keeps
  // its own job tag until its last beat returns.
  sfec_fifo #(
      .Width(JobTagWidth + 1),
      .Depth(ReadBufferBeats)
  ) u_burst_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request),
      .in_ready (tag_ready),
      .in_data  ({burst_last && paired_q, job_q}),
      .out_valid(tag_valid),
      .out_ready(harq_rd.rsp_valid && harq_rd.rsp_last),
      .out_data ({burst_ends_block, burst_job}),
      .count    (tag_count)
  );

  // The block's write-back may start once its last read has been answered. A request
  // accepted here can still wait in the DMA's AR queue while a later AW goes out, so the
  // returned data is the first proof that memory has taken the read.
  assign reads_done_valid = harq_rd.rsp_valid && harq_rd.rsp_last && tag_valid && burst_ends_block;

  assign harq_rd.rsp_ready = 1'b1;
  assign read_error_valid = harq_rd.rsp_valid && harq_rd.rsp_error && tag_valid;
  assign read_error_job = burst_job;

  // One group per column of tiles, each with its own input registers
  sfec_ram_fifo #(
      .Width     (DataWidth),
      .Depth     (ReadBufferBeats),
      .GroupWidth(BufferGroupBits)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (harq_rd.rsp_valid),
      .in_ready (fifo_ready),
      .in_data  (harq_rd.rsp_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat_data),
      .count    (fifo_count)
  );

endmodule
