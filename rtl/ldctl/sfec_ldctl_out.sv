// Hard-decision output buffer of one engine, streamed 64 bits a beat.
module sfec_ldctl_out
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // COLUMN WRITE
    input  logic                           column_valid,
    input  logic     [InfoColumnWidth-1:0] column_index,
    input  logic     [          Lanes-1:0] column_bits,
    // OWNERSHIP
    output logic                           free,
    input  logic                           claim,
    input  logic                           commit,
    input  logic                           discard,
    input  logic     [         ZWidth-1:0] z,
    input  logic     [         KWidth-1:0] k_prime,
    input  job_tag_t                       job,
    input  logic     [   CbIndexWidth-1:0] index,
    input  logic     [      IterWidth-1:0] iterations,
    input  logic                           converged,
    // HARD-DECISION STREAM
    output logic                           hd_valid,
    input  logic                           hd_ready,
    output logic                           hd_sop,
    output logic                           hd_eop,
    output logic     [               63:0] hd_data,
    output job_tag_t                       hd_job,
    output logic     [   CbIndexWidth-1:0] hd_index,
    output logic     [      IterWidth-1:0] hd_iterations,
    output logic                           hd_converged
);

  localparam int unsigned BeatBits = 64;
  localparam int unsigned AccBits = Lanes + BeatBits;
  localparam int unsigned CountWidth = ZWidth + 1;  // holds AccBits for every lane count

  typedef enum logic [1:0] {
    OUT_FREE,
    OUT_HELD,
    OUT_STREAM
  } out_state_e;

  out_state_e state;

  assign free = (state == OUT_FREE);

  // BUFFER
  logic                       fetch;
  logic [InfoColumnWidth-1:0] fetch_column;
  logic [          Lanes-1:0] fetch_data;

  sfec_ram_1r1w #(
      .Width(Lanes),
      .Depth(Bg1InfoColumns)
  ) u_buffer (
      .clk  (clk),
      .we   (column_valid),
      .waddr(column_index),
      .wdata(column_bits),
      .re   (fetch),
      .raddr(fetch_column),
      .rdata(fetch_data)
  );

  // FETCH
  logic [    KWidth-1:0] fetch_left;
  logic                  in_flight;
  logic [CountWidth-1:0] in_flight_bits;
  logic [CountWidth-1:0] fetch_bits;
  logic [CountWidth-1:0] count;
  logic                  stream_start;
  logic [    ZWidth-1:0] stream_z;

  assign stream_start = (state == OUT_HELD) && commit;
  assign fetch_bits = (fetch_left < KWidth'(stream_z)) ? CountWidth'(fetch_left) :
      CountWidth'(stream_z);
  assign fetch = (state == OUT_STREAM) && (fetch_left != '0) &&
      ((count + (in_flight ? in_flight_bits : '0)) <= CountWidth'(BeatBits));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_left     <= '0;
      fetch_column   <= '0;
      in_flight      <= 1'b0;
      in_flight_bits <= '0;
      stream_z       <= '0;
    end else begin
      in_flight <= fetch;
      if (stream_start) begin
        fetch_left   <= k_prime;
        fetch_column <= '0;
        stream_z     <= z;
      end else if (fetch) begin
        fetch_left     <= fetch_left - KWidth'(fetch_bits);
        fetch_column   <= fetch_column + 1'b1;
        in_flight_bits <= fetch_bits;
      end
    end
  end

  // PACKING
  logic [AccBits-1:0] acc;
  logic [AccBits-1:0] acc_shifted;
  logic [AccBits-1:0] incoming;
  logic [CountWidth-1:0] count_shifted;
  logic beat_available;
  logic beat_valid;
  logic final_beat;
  logic emit;
  logic first_beat;

  assign final_beat = (fetch_left == '0) && !in_flight && (count <= CountWidth'(BeatBits));
  assign beat_available = (state == OUT_STREAM) &&
      ((count >= CountWidth'(BeatBits)) || (final_beat && (count != '0)));
  assign emit = beat_available && (!beat_valid || hd_ready);

  always_comb begin
    acc_shifted   = emit ? (acc << BeatBits) : acc;
    count_shifted = emit ? (final_beat ? '0 : count - CountWidth'(BeatBits)) : count;
    incoming      = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      incoming[AccBits-1-lane] = fetch_data[lane];
    end
    incoming = incoming >> count_shifted;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc   <= '0;
      count <= '0;
    end else if (stream_start) begin
      acc   <= '0;
      count <= '0;
    end else if (in_flight) begin
      acc   <= acc_shifted | incoming;
      count <= count_shifted + in_flight_bits;
    end else begin
      acc   <= acc_shifted;
      count <= count_shifted;
    end
  end

  // BEAT REGISTER
  assign hd_valid = rst_n && beat_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      hd_sop     <= 1'b0;
      hd_eop     <= 1'b0;
      hd_data    <= '0;
      first_beat <= 1'b0;
    end else begin
      if (stream_start) begin
        first_beat <= 1'b1;
      end
      if (emit) begin
        beat_valid <= 1'b1;
        hd_sop     <= first_beat;
        hd_eop     <= final_beat;
        hd_data    <= acc[AccBits-1-:BeatBits];
        first_beat <= 1'b0;
      end else if (hd_ready) begin
        beat_valid <= 1'b0;
      end
    end
  end

  // OWNERSHIP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= OUT_FREE;
      hd_job        <= '0;
      hd_index      <= '0;
      hd_iterations <= '0;
      hd_converged  <= 1'b0;
    end else begin
      case (state)
        OUT_FREE: begin
          if (claim) begin
            state <= OUT_HELD;
          end
        end
        OUT_HELD: begin
          if (commit) begin
            state         <= OUT_STREAM;
            hd_job        <= job;
            hd_index      <= index;
            hd_iterations <= iterations;
            hd_converged  <= converged;
          end else if (discard) begin
            state <= OUT_FREE;
          end
        end
        OUT_STREAM: begin
          if (beat_valid && hd_ready && hd_eop) begin
            state <= OUT_FREE;
          end
        end
        default: state <= OUT_FREE;
      endcase
    end
  end

endmodule
