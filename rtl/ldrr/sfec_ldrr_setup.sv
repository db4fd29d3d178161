// Per-block set-up of the interleaver row length and the start position of every row.
module sfec_ldrr_setup
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      in_valid,
    output logic      in_ready,
    input  ldrr_job_t in_job,

    output logic      out_valid,
    input  logic      out_ready,
    output ldrr_ctx_t out_ctx
);

  localparam int unsigned SumWidth = PosWidth + 1;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_PREPARE,
    SETUP_ROW_DIVIDE,
    SETUP_WRAP_CHECK,
    SETUP_WRAP_DIVIDE,
    SETUP_STARTS,
    SETUP_DONE
  } setup_state_e;

  setup_state_e                      state_q;
  ldrr_ctx_t                         ctx_q;
  logic         [      PosWidth-1:0] fillers_q;
  logic         [      PosWidth-1:0] buffer_length_q;  // non-filler positions below Ncb
  logic         [      PosWidth-1:0] step_q;
  logic         [      PosWidth-1:0] compressed_q;
  logic         [ RowIndexWidth-1:0] row_q;

  // DIVIDER
  logic                              divide_start;
  logic                              divide_ready;  // checked, never low at a start
  logic         [CodedBitsWidth-1:0] divide_numerator;
  logic         [      PosWidth-1:0] divide_denominator;
  logic                              divide_done;
  logic         [CodedBitsWidth-1:0] divide_quotient;
  logic         [      PosWidth-1:0] divide_remainder;

  sfec_divider #(
      .NumWidth(CodedBitsWidth),
      .DenWidth(PosWidth)
  ) u_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (divide_start),
      .ready      (divide_ready),
      .numerator  (divide_numerator),
      .denominator(divide_denominator),
      .done       (divide_done),
      .quotient   (divide_quotient),
      .remainder  (divide_remainder)
  );

  assign divide_start = (state_q == SETUP_PREPARE && !ctx_q.nodata && ctx_q.cmd.qm == 4'd6) ||
                        (state_q == SETUP_WRAP_CHECK &&
                         ctx_q.row_length >= CodedBitsWidth'(buffer_length_q));
  assign divide_numerator = (state_q == SETUP_PREPARE) ? ctx_q.cmd.e : ctx_q.row_length;
  assign divide_denominator = (state_q == SETUP_PREPARE) ? PosWidth'(6) : buffer_length_q;

  // ROW START POSITIONS
  logic [SumWidth-1:0] next_sum;
  logic [SumWidth-1:0] next_wrapped;
  logic [PosWidth-1:0] next_compressed;
  logic [PosWidth-1:0] start_position;
  logic [PosWidth-1:0] k0_compressed;

  assign next_sum = SumWidth'(compressed_q) + SumWidth'(step_q);
  assign next_wrapped = next_sum - SumWidth'(buffer_length_q);
  assign next_compressed = next_wrapped[SumWidth-1] ? next_sum[PosWidth-1:0] :
                                                      next_wrapped[PosWidth-1:0];
  assign start_position = (compressed_q < ctx_q.filler_start) ? compressed_q :
                                                                compressed_q + fillers_q;

  // A k0 inside the filler range selects the first position after it
  assign k0_compressed = (ctx_q.cmd.k0 < ctx_q.filler_start) ? ctx_q.cmd.k0 :
                         (ctx_q.cmd.k0 < ctx_q.filler_end) ? ctx_q.filler_start :
                                                             ctx_q.cmd.k0 - fillers_q;

  // CONTROL
  assign in_ready = (state_q == SETUP_IDLE);
  assign out_valid = (state_q == SETUP_DONE);
  assign out_ctx = ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SETUP_IDLE;
    end else begin
      case (state_q)
        SETUP_IDLE: begin
          if (in_valid) begin
            state_q <= SETUP_PREPARE;
          end
        end
        SETUP_PREPARE: begin
          if (ctx_q.nodata) begin
            state_q <= SETUP_DONE;
          end else if (ctx_q.cmd.qm == 4'd6) begin
            state_q <= SETUP_ROW_DIVIDE;
          end else begin
            state_q <= SETUP_WRAP_CHECK;
          end
        end
        SETUP_ROW_DIVIDE: begin
          if (divide_done) begin
            state_q <= SETUP_WRAP_CHECK;
          end
        end
        SETUP_WRAP_CHECK: begin
          if (divide_start) begin
            state_q <= SETUP_WRAP_DIVIDE;
          end else begin
            state_q <= SETUP_STARTS;
          end
        end
        SETUP_WRAP_DIVIDE: begin
          if (divide_done) begin
            state_q <= SETUP_STARTS;
          end
        end
        SETUP_STARTS: begin
          if (row_q == RowIndexWidth'(ctx_q.cmd.qm - 1'b1)) begin
            state_q <= SETUP_DONE;
          end
        end
        SETUP_DONE: begin
          if (out_ready) begin
            state_q <= SETUP_IDLE;
          end
        end
        default: state_q <= SETUP_IDLE;
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    case (state_q)
      SETUP_IDLE: begin
        if (in_valid) begin
          ctx_q.cmd <= in_job.cmd;
          ctx_q.nodata <= in_job.nodata;
          ctx_q.beats <= in_job.beats;
          ctx_q.chunks <= ChunkCountWidth'((in_job.cmd.e + CodedBitsWidth'(BeatBytes - 1)) >>
                                           BeatBytesLog2);
          ctx_q.offset <= in_job.cmd.llr_addr[BeatBytesLog2-1:0];
          ctx_q.filler_start <= PosWidth'(in_job.cmd.k_prime) - PosWidth'({in_job.cmd.z, 1'b0});
          ctx_q.filler_end <= PosWidth'(in_job.cmd.k) - PosWidth'({in_job.cmd.z, 1'b0});
          ctx_q.has_fillers <= (in_job.cmd.k != in_job.cmd.k_prime);
          fillers_q <= PosWidth'(in_job.cmd.k - in_job.cmd.k_prime);
        end
      end
      SETUP_PREPARE: begin
        buffer_length_q <= ctx_q.cmd.ncb - fillers_q;
        ctx_q.wrap_target <= (ctx_q.has_fillers && ctx_q.filler_start == '0) ?
            ctx_q.filler_end : '0;
        case (ctx_q.cmd.qm)
          4'd2: ctx_q.row_length <= ctx_q.cmd.e >> 1;
          4'd4: ctx_q.row_length <= ctx_q.cmd.e >> 2;
          4'd8: ctx_q.row_length <= ctx_q.cmd.e >> 3;
          default: ctx_q.row_length <= ctx_q.cmd.e;
        endcase
      end
      SETUP_ROW_DIVIDE: begin
        if (divide_done) begin
          ctx_q.row_length <= divide_quotient;
        end
      end
      SETUP_WRAP_CHECK: begin
        step_q <= PosWidth'(ctx_q.row_length);
        compressed_q <= k0_compressed;
        row_q <= '0;
      end
      SETUP_WRAP_DIVIDE: begin
        if (divide_done) begin
          step_q <= divide_remainder;
        end
      end
      SETUP_STARTS: begin
        ctx_q.start[row_q] <= start_position;
        compressed_q <= next_compressed;
        row_q <= row_q + 1'b1;
      end
      SETUP_DONE: ;
      default: ;
    endcase
  end

endmodule
