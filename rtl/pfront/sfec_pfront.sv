// Polar decode front end with UCI segmentation, code construction, rate recovery and the result write.
module sfec_pfront
  import sfec_pkg::*;
  import sfec_tables_pkg::*;
  import sfec_polar_pkg::*;
  import sfec_pfront_pkg::*;
#(
    parameter int unsigned PsclMaxLog2N = PolarMaxLog2N  // largest code of the list decoder
) (
    input logic                 clk,
    input logic                 rst_n,
          sfec_desc_if.sink     desc,
          sfec_cpl_if.source    cpl,
          sfec_dma_rd_if.client llr_rd,
          sfec_dma_wr_if.client result_wr,
          sfec_polar_if.front   pol
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned SegmentDepth = 4;
  localparam int unsigned PayloadMin = 12;
  localparam int unsigned ParityPayloadMax = 19;
  localparam int unsigned SplitPayload = 1013;
  localparam int unsigned SplitPayloadLong = 360;
  localparam int unsigned SplitCodedBits = 1088;
  localparam int unsigned ShortCrcBits = 6;
  localparam int unsigned LongCrcBits = 11;
  localparam int unsigned ParityBits = 3;
  localparam int unsigned DecoderMaxN = 1 << PsclMaxLog2N;

  if (PsclMaxLog2N > PolarMaxLog2N || PsclMaxLog2N < PolarMinLog2N) begin : g_size_check
    $error("PsclMaxLog2N must lie between %0d and %0d", PolarMinLog2N, PolarMaxLog2N);
  end

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_CHECK,
    PLAN_PUSH,
    PLAN_WAIT_FREE,
    PLAN_READY,
    PLAN_GATHER
  } plan_state_e;

  plan_state_e                        state_q;

  // DESCRIPTOR
  // Reserved words of the descriptor are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  polar_dec_desc_t                    fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               accept;
  logic            [            15:0] cookie_q;
  ring_index_t                        index_q;
  logic                               fetch_error_q;
  logic            [PayloadWidth-1:0] payload_q;
  polar_e_t                           coded_q;
  addr_t                              llr_addr_q;
  addr_t                              out_addr_q;

  assign fields = polar_dec_desc_t'(desc.desc);
  assign desc.ready = state_q == PLAN_IDLE;
  assign accept = desc.valid && desc.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      cookie_q      <= fields.cookie;
      index_q       <= desc.index;
      fetch_error_q <= desc.fetch_error;
      payload_q     <= fields.payload_bits;
      coded_q       <= fields.coded_bits;
      llr_addr_q    <= {fields.llr_addr_hi, fields.llr_addr_lo};
      out_addr_q    <= {fields.out_addr_hi, fields.out_addr_lo};
    end
  end

  // SEGMENTATION AND CHECKS
  logic                         two_segments;
  logic     [ PayloadWidth-1:0] segment_bits;
  logic                         parity;
  logic     [PolarPosWidth-1:0] k;
  polar_e_t                     segment_e;
  logic                         invalid;
  logic                         mother_too_large;

  assign two_segments = (payload_q >= PayloadWidth'(SplitPayload))
      || ((payload_q >= PayloadWidth'(SplitPayloadLong)) && (coded_q >= polar_e_t'(SplitCodedBits)));
  assign segment_bits = two_segments ? ((payload_q + 1'b1) >> 1) : payload_q;
  assign parity = (payload_q <= PayloadWidth'(ParityPayloadMax));
  assign k = segment_bits + PolarPosWidth'(parity ? ShortCrcBits : LongCrcBits);
  assign segment_e = two_segments ? (coded_q >> 1) : coded_q;
  assign invalid = (payload_q < PayloadWidth'(PayloadMin))
      || (payload_q > PayloadWidth'(PolarPayloadMax))
      || ((PolarEWidth + 1)'(segment_e) <
          (PolarEWidth + 1)'(k) + (PolarEWidth + 1)'(parity ? ParityBits : 0))
      || mother_too_large;

  // LIST DECODER SIZE
  // N of TS 38.212 section 5.3.1 exceeds the decoder's largest code when n1 and n2 both do.
  // n2 does for K above an eighth of that size, and n1 for E above it, unless E is within
  // 9/8 of it and K/E is below 9/16.
  if (PsclMaxLog2N < PolarMaxLog2N) begin : g_size_limit
    localparam int unsigned ProductWidth = PolarEWidth + 4;

    logic [ProductWidth-1:0] k_times16;
    logic [ProductWidth-1:0] e_times9;

    assign k_times16 = ProductWidth'(k) << 4;
    assign e_times9 = (ProductWidth'(segment_e) << 3) + ProductWidth'(segment_e);
    assign mother_too_large = (k > PolarPosWidth'(DecoderMaxN / 8))
        && (segment_e > polar_e_t'(DecoderMaxN))
        && !((segment_e <= polar_e_t'(9 * DecoderMaxN / 8)) && (k_times16 < e_times9));
  end else begin : g_size_full
    assign mother_too_large = 1'b0;
  end

  pfront_job_t job_q;
  logic        parity_q;
  polar_e_t    segment_e_q;

  always_ff @(posedge clk) begin
    if (state_q == PLAN_CHECK) begin
      job_q.cookie       <= cookie_q;
      job_q.index        <= index_q;
      job_q.fetch_error  <= fetch_error_q;
      job_q.invalid      <= invalid;
      job_q.two_segments <= two_segments;
      job_q.leading_zero <= two_segments && payload_q[0];
      job_q.payload_bits <= payload_q;
      job_q.segment_bits <= segment_bits;
      job_q.k            <= k;
      job_q.out_addr     <= out_addr_q;
      parity_q           <= parity;
      segment_e_q        <= segment_e;
    end
  end

  // JOB QUEUE
  logic                                 job_push_ready;
  logic                                 job_valid;
  logic                                 job_ready;
  pfront_job_t                          job_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(JobDepth+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(pfront_job_t)),
      .Depth(JobDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_q == PLAN_PUSH),
      .in_ready (job_push_ready),
      .in_data  (job_q),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data (job_head),
      .count    (job_count)
  );

  // CODE CONSTRUCTION
  logic                              job_start;
  logic                              build_done;
  logic                              build_ready_q;
  logic        [PolarLog2NWidth-1:0] log2_n;
  polar_mode_e                       mode;
  polar_kind_e [      PolarMaxN-1:0] kind;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              build_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              recover_idle;

  assign job_start = (state_q == PLAN_WAIT_FREE) && recover_idle;

  sfec_polar_build #(
      .MaxLog2N(PolarMaxLog2N),
      .Lanes   (8)
  ) u_build (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (job_start),
      .k           (job_q.k),
      .e           (segment_e_q),
      .parity_check(parity_q),
      .busy        (build_busy),
      .done        (build_done),
      .log2_n      (log2_n),
      .mode        (mode),
      .kind        (kind)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_ready_q <= 1'b0;
    end else if (job_start) begin
      build_ready_q <= 1'b0;
    end else if (build_done) begin
      build_ready_q <= 1'b1;
    end
  end

  // SEGMENT FETCH
  logic        segment_q;
  addr_t       segment_addr_q;
  logic        fetch_start;
  logic        fetch_done;
  logic        fetch_error;
  logic        store_read;
  store_addr_t store_addr;
  store_word_t store_data;
  logic        gathered;

  assign fetch_start = job_start || ((state_q == PLAN_GATHER) && gathered && (segment_q != job_q.two_segments));

  always_ff @(posedge clk) begin
    if (job_start) begin
      segment_q      <= 1'b0;
      segment_addr_q <= llr_addr_q;
    end else if (fetch_start) begin
      segment_q      <= 1'b1;
      segment_addr_q <= segment_addr_q + addr_t'(segment_e_q);
    end
  end

  sfec_pfront_fetch u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (fetch_start),
      .addr     (job_start ? llr_addr_q : segment_addr_q + addr_t'(segment_e_q)),
      .bytes    (segment_e_q),
      .done     (fetch_done),
      .error    (fetch_error),
      .llr_rd   (llr_rd),
      .read     (store_read),
      .read_addr(store_addr),
      .read_data(store_data)
  );

  // RATE RECOVERY
  logic            setup_ready;
  logic            recover_start;
  logic            segment_valid;
  logic            segment_ready;
  pfront_segment_t segment_record;
  logic            record_valid;
  logic            record_ready;
  pfront_segment_t record;
  polar_cw_t       cw;

  assign recover_start = (state_q == PLAN_READY) && fetch_done && build_ready_q && setup_ready
      && recover_idle;

  always_comb begin
    cw.log2_n    = log2_n;
    cw.info_bits = job_q.k;
    cw.crc11     = !parity_q;
    cw.has_pc    = parity_q;
  end

  sfec_pfront_recover u_recover (
      .clk         (clk),
      .rst_n       (rst_n),
      .setup_start (job_start),
      .setup_e     (segment_e_q),
      .setup_ready (setup_ready),
      .start       (recover_start),
      .log2_n      (log2_n),
      .mode        (mode),
      .e           (segment_e_q),
      .first_byte  (segment_addr_q[BeatBytesLog2-1:0]),
      .read_error  (fetch_error),
      .cw          (cw),
      .kind        (kind),
      .idle        (recover_idle),
      .gathered    (gathered),
      .store_read  (store_read),
      .store_addr  (store_addr),
      .store_data  (store_data),
      .record_valid(record_valid),
      .record_ready(record_ready),
      .record      (record),
      .in_valid    (pol.in_valid),
      .in_ready    (pol.in_ready),
      .in_cw       (pol.in_cw),
      .in_llr      (pol.in_llr),
      .in_kind     (pol.in_kind),
      .in_last     (pol.in_last)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SegmentDepth+1)-1:0] segment_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(pfront_segment_t)),
      .Depth(SegmentDepth)
  ) u_segments (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_valid),
      .in_ready (record_ready),
      .in_data  (record),
      .out_valid(segment_valid),
      .out_ready(segment_ready),
      .out_data (segment_record),
      .count    (segment_count)
  );

  // PLAN SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PLAN_IDLE;
    end else begin
      case (state_q)
        PLAN_IDLE: begin
          if (accept) state_q <= PLAN_CHECK;
        end
        PLAN_CHECK: state_q <= PLAN_PUSH;
        PLAN_PUSH: begin
          if (job_push_ready) begin
            state_q <= (job_q.fetch_error || job_q.invalid) ? PLAN_IDLE : PLAN_WAIT_FREE;
          end
        end
        PLAN_WAIT_FREE: begin
          if (recover_idle) state_q <= PLAN_READY;
        end
        PLAN_READY: begin
          if (recover_start) state_q <= PLAN_GATHER;
        end
        PLAN_GATHER: begin
          if (gathered) state_q <= (segment_q != job_q.two_segments) ? PLAN_READY : PLAN_IDLE;
        end
        default: state_q <= PLAN_IDLE;
      endcase
    end
  end

  // RESULTS
  sfec_pfront_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job_head),
      .segment_valid(segment_valid),
      .segment_ready(segment_ready),
      .segment      (segment_record),
      .out_valid    (pol.out_valid),
      .out_ready    (pol.out_ready),
      .out_bits     (pol.out_bits),
      .out_last     (pol.out_last),
      .out_crc_ok   (pol.out_crc_ok),
      .out_metric   (pol.out_metric),
      .out_crc_paths(pol.out_crc_paths),
      .result_wr    (result_wr),
      .cpl          (cpl)
  );

endmodule
