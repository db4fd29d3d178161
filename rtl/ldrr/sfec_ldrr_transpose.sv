// Collects 32 symbols and undoes the bit interleaver, one interleaver row of 32 LLRs a cycle.
module sfec_ldrr_transpose
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input logic [               3:0] start_qm,
    input logic [CodedBitsWidth-1:0] start_row_length,

    input  logic   chunk_valid,
    output logic   chunk_ready,
    input  chunk_t chunk,
    input  logic   chunk_last,

    output logic      run_valid,
    input  logic      run_ready,
    output ldrr_run_t run
);

  localparam int unsigned FillChunks = GroupBytes / BeatBytes;
  localparam int unsigned FillChunkWidth = $clog2(FillChunks);

  typedef logic [GroupBytes-1:0][LlrWidth-1:0] group_buffer_t;

  logic                               active_q;
  logic          [               3:0] qm_q;
  group_buffer_t [               1:0] buffer_q;
  logic          [               1:0] full_q;
  logic                               fill_select_q;
  logic          [FillChunkWidth-1:0] fill_chunk_q;
  logic                               emit_select_q;
  logic          [ RowIndexWidth-1:0] emit_run_q;
  logic          [CodedBitsWidth-1:0] group_left_q;  // symbols from the emitted group on
  logic                               run_valid_q;
  ldrr_run_t                          run_q;

  // FILL
  logic          [FillChunkWidth-1:0] fill_chunks_last;
  logic                               fill;
  logic                               fill_done;

  assign fill_chunks_last = (qm_q == 4'd1) ? '0 : FillChunkWidth'((qm_q >> 1) - 1'b1);
  assign chunk_ready = active_q && !full_q[fill_select_q];
  assign fill = chunk_valid && chunk_ready;
  assign fill_done = fill && (chunk_last || fill_chunk_q == fill_chunks_last);

  // EMIT
  logic                        emit;
  logic                        group_last;
  logic                        run_last;
  logic                        buffer_done;
  logic   [ RowIndexWidth-1:0] emit_runs_last;
  lanes_t                      emit_data;
  logic   [LaneCountWidth-1:0] emit_lanes;

  assign emit = active_q && full_q[emit_select_q] && (!run_valid_q || run_ready);
  assign group_last = (group_left_q <= CodedBitsWidth'(WordLanes));
  assign emit_runs_last = (qm_q == 4'd1) ? RowIndexWidth'(1) : RowIndexWidth'(qm_q - 1'b1);
  assign run_last = group_last && ((qm_q == 4'd1) || emit_run_q == emit_runs_last);
  assign buffer_done = run_last || (emit_run_q == emit_runs_last);
  assign emit_lanes = group_last ? LaneCountWidth'(group_left_q) : LaneCountWidth'(WordLanes);

  // Lane j of run e reads symbol j, bit e of the group (byte j * Qm + e). At Qm = 1 a fill
  // holds two groups, one run each.
  always_comb begin
    for (int unsigned lane = 0; lane < WordLanes; lane++) begin
      case (qm_q)
        4'd2: emit_data[lane] = buffer_q[emit_select_q][2*lane+32'(emit_run_q)];
        4'd4: emit_data[lane] = buffer_q[emit_select_q][4*lane+32'(emit_run_q)];
        4'd6: emit_data[lane] = buffer_q[emit_select_q][6*lane+32'(emit_run_q)];
        4'd8: emit_data[lane] = buffer_q[emit_select_q][8*lane+32'(emit_run_q)];
        default: emit_data[lane] = buffer_q[emit_select_q][WordLanes*32'(emit_run_q)+lane];
      endcase
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      qm_q <= 4'd1;
      full_q <= '0;
      fill_select_q <= 1'b0;
      fill_chunk_q <= '0;
      emit_select_q <= 1'b0;
      emit_run_q <= '0;
      group_left_q <= '0;
      run_valid_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        qm_q <= start_qm;
        full_q <= '0;
        fill_select_q <= 1'b0;
        fill_chunk_q <= '0;
        emit_select_q <= 1'b0;
        emit_run_q <= '0;
        group_left_q <= start_row_length;
      end else begin
        if (fill) begin
          fill_chunk_q <= fill_done ? '0 : fill_chunk_q + 1'b1;
          if (fill_done) begin
            fill_select_q <= !fill_select_q;
          end
        end

        if (emit) begin
          emit_run_q <= buffer_done ? '0 : emit_run_q + 1'b1;
          if (qm_q == 4'd1 || emit_run_q == emit_runs_last) begin
            group_left_q <= group_left_q - CodedBitsWidth'(WordLanes);
          end
          if (buffer_done) begin
            emit_select_q <= !emit_select_q;
          end
          if (run_last) begin
            active_q <= 1'b0;
          end
        end

        for (int unsigned side = 0; side < 2; side++) begin
          if (fill_done && fill_select_q == side[0]) begin
            full_q[side] <= 1'b1;
          end else if (emit && buffer_done && emit_select_q == side[0]) begin
            full_q[side] <= 1'b0;
          end
        end
      end

      if (emit) begin
        run_valid_q <= 1'b1;
      end else if (run_ready) begin
        run_valid_q <= 1'b0;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (fill) begin
      buffer_q[fill_select_q][32'(fill_chunk_q)*BeatBytes+:BeatBytes] <= chunk;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      run_q.row   <= (qm_q == 4'd1) ? '0 : emit_run_q;
      run_q.lanes <= emit_lanes;
      run_q.last  <= run_last;
      run_q.data  <= emit_data;
    end
  end

  assign run_valid = run_valid_q;
  assign run = run_q;

endmodule
