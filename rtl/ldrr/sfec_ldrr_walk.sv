// Maps each run onto circular-buffer positions, one contiguous piece a cycle.
module sfec_ldrr_walk
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              start,
    input logic                              start_nodata,
    input logic [   MaxQm-1:0][PosWidth-1:0] start_positions,
    input logic [PosWidth-1:0]               start_filler_start,
    input logic [PosWidth-1:0]               start_filler_end,
    input logic                              start_has_fillers,
    input logic [PosWidth-1:0]               start_wrap_target,
    input logic [PosWidth-1:0]               start_ncb,

    input  logic      run_valid,
    output logic      run_ready,
    input  ldrr_run_t run,

    output logic        piece_valid,
    output ldrr_piece_t piece,
    output logic        block_done
);

  localparam int unsigned DistWidth = PosWidth + 1;

  logic   [         MaxQm-1:0][PosWidth-1:0] positions_q;
  logic   [      PosWidth-1:0]               filler_start_q;
  logic   [      PosWidth-1:0]               filler_end_q;
  logic                                      has_fillers_q;
  logic   [      PosWidth-1:0]               wrap_target_q;
  logic   [      PosWidth-1:0]               ncb_q;
  logic                                      end_pending_q;
  logic                                      active_q;
  logic   [      PosWidth-1:0]               pos_q;
  logic   [LaneIndexWidth-1:0]               first_q;
  logic   [LaneCountWidth-1:0]               lanes_q;
  logic   [ RowIndexWidth-1:0]               row_q;
  logic                                      last_q;
  lanes_t                                    data_q;

  // PIECE
  // A piece ends where the filler range begins or where the buffer wraps at Ncb. Pieces leave
  // in lane order, so a run longer than the non-filler part of the buffer still adds its
  // repeated positions symbol by symbol.
  logic                                      gap_ahead;
  logic   [     DistWidth-1:0]               to_fillers;
  logic   [     DistWidth-1:0]               to_wrap;
  logic   [     DistWidth-1:0]               distance;
  logic   [      PosWidth-1:0]               jump_target;
  logic                                      fits;
  logic                                      exact;
  logic   [      PosWidth-1:0]               next_pos;
  logic                                      finish;
  logic                                      take;

  assign to_fillers = DistWidth'(filler_start_q) - DistWidth'(pos_q);
  assign to_wrap = DistWidth'(ncb_q) - DistWidth'(pos_q);
  assign gap_ahead = has_fillers_q && !to_fillers[DistWidth-1] && (to_fillers != '0);
  assign distance = gap_ahead ? to_fillers : to_wrap;
  assign jump_target = gap_ahead ? filler_end_q : wrap_target_q;
  assign fits = (distance >= DistWidth'(lanes_q));
  assign exact = (distance == DistWidth'(lanes_q));
  assign next_pos = (!fits || exact) ? jump_target : pos_q + PosWidth'(lanes_q);
  assign finish = active_q && fits;
  assign take = run_valid && run_ready;

  assign run_ready = !end_pending_q && (!active_q || fits);

  assign piece_valid = active_q || end_pending_q;
  assign piece.end_of_block = !active_q;
  assign piece.pos = pos_q;
  assign piece.first = first_q;
  assign piece.lanes = !active_q ? '0 : fits ? lanes_q : LaneCountWidth'(distance);
  assign piece.data = data_q;
  assign block_done = !active_q && end_pending_q;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending_q <= 1'b0;
      active_q <= 1'b0;
      pos_q <= '0;
      first_q <= '0;
      lanes_q <= '0;
      row_q <= '0;
      last_q <= 1'b0;
      positions_q <= '0;
      filler_start_q <= '0;
      filler_end_q <= '0;
      has_fillers_q <= 1'b0;
      wrap_target_q <= '0;
      ncb_q <= '0;
    end else begin
      if (start) begin
        positions_q <= start_positions;
        filler_start_q <= start_filler_start;
        filler_end_q <= start_filler_end;
        has_fillers_q <= start_has_fillers;
        wrap_target_q <= start_wrap_target;
        ncb_q <= start_ncb;
        end_pending_q <= start_nodata;
      end else if (block_done) begin
        end_pending_q <= 1'b0;
      end else if (finish && last_q) begin
        end_pending_q <= 1'b1;
      end

      if (finish) begin
        positions_q[row_q] <= next_pos;
      end

      if (take) begin
        active_q <= 1'b1;
        first_q <= '0;
        lanes_q <= run.lanes;
        row_q <= run.row;
        last_q <= run.last;
        // The row just finished may be the next one (Qm = 1)
        pos_q <= (finish && run.row == row_q) ? next_pos : positions_q[run.row];
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        pos_q   <= jump_target;
        first_q <= first_q + LaneIndexWidth'(distance);
        lanes_q <= lanes_q - LaneCountWidth'(distance);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      data_q <= run.data;
    end
  end

endmodule
