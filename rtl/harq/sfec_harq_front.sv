// Sets up each block of the HARQ unit and plans the lanes of every llr beat.
module sfec_harq_front
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          sfec_llr_if.sink llr_in,

    // INTERLOCK AND POISON STATE
    output job_tag_t                 query_job,
    output beat_addr_t               query_start,
    output beat_addr_t               query_end,
    input  logic                     older_overlap,
    input  logic                     poison_hit,
    input  logic                     poison_sticky,
    input  logic       [NumJobs-1:0] job_writes_busy,
    input  logic       [NumJobs-1:0] job_read_error,

    // BLOCK SET-UP
    output logic      block_valid,
    output job_tag_t  block_job,
    output logic      block_first,
    output logic      block_abort,
    output logic      dep_valid,
    output logic      alloc_valid,
    output logic      alloc_combine,
    output logic      write_run_valid,
    input  logic      write_run_ready,
    output harq_run_t write_run,
    output logic      read_run_valid,
    input  logic      read_run_ready,
    output harq_run_t read_run,

    // PLANNED BEATS
    output logic       plan_valid,
    input  logic       plan_ready,
    output harq_plan_t plan
);

  typedef enum logic [1:0] {
    FRONT_STREAM,
    FRONT_WAIT,
    FRONT_GO
  } front_state_e;

  typedef logic signed [PositionWidth-1:0] position_t;

  localparam lane_count_t FullGroup = lane_count_t'(GroupLanes);
  localparam int unsigned GroupLanesLog2 = $clog2(GroupLanes);
  localparam logic [ColumnWidth-1:0] FirstDataColumn = 2;

  // Lanes of a beat that lie below a bound, given the room left up to it
  function automatic lane_count_t lane_clamp(position_t room, lane_count_t limit);
    if (room <= 0) begin
      return '0;
    end else if (room >= position_t'(limit)) begin
      return limit;
    end
    return lane_count_t'(room);
  endfunction

  front_state_e               state_q;
  cb_cmd_t                    cmd;
  logic                       at_sop;
  logic                       take;
  logic         [NumJobs-1:0] dep_job_q;

  logic                       combine_request;
  logic                       dep_now;
  run_beats_t                 read_beats;
  run_beats_t                 write_beats;
  logic                       combine_now;
  logic                       write_now;
  logic                       set_up;
  logic                       dep_q;
  logic                       combine_q;
  logic                       write_q;
  run_beats_t                 read_beats_q;
  run_beats_t                 write_beats_q;

  assign cmd = llr_in.cmd;
  assign at_sop = llr_in.valid && llr_in.sop;

  // REGION QUERY
  assign query_job = cmd.job;
  assign query_start = cmd.harq_addr[AddrWidth-1:BeatBytesLog2];
  assign query_end = cmd.harq_region_end[AddrWidth-1:BeatBytesLog2];

  // BLOCK DECISION
  // The first block of a combining job waits for every older overlapping entry to be
  // released, so the poison check sees the outcome of the writes it would read. A later
  // block waits for the writes of the job's earlier blocks to be acknowledged.
  assign combine_request = cmd.harq_combine && !cmd.skip;
  assign dep_now = cmd.first ? (combine_request && (poison_sticky || poison_hit)) :
      dep_job_q[cmd.job];
  assign read_beats = span_beats(cmd.stored_span);
  assign write_beats = span_beats(cmd.new_span);
  assign combine_now = combine_request && !dep_now && (read_beats != '0);
  assign write_now = cmd.harq_writeback && !cmd.skip && !dep_now && (write_beats != '0);
  assign set_up = !(cmd.first && combine_request && older_overlap) &&
      (!combine_now || (!job_writes_busy[cmd.job] && read_run_ready)) &&
      (!write_now || write_run_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FRONT_STREAM;
    end else begin
      case (state_q)
        FRONT_STREAM: begin
          if (at_sop) begin
            state_q <= FRONT_WAIT;
          end
        end
        FRONT_WAIT: begin
          if (set_up) begin
            state_q <= FRONT_GO;
          end
        end
        FRONT_GO: begin
          if (take) begin
            state_q <= FRONT_STREAM;
          end
        end
        default: state_q <= FRONT_STREAM;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FRONT_WAIT) begin
      dep_q <= dep_now;
      combine_q <= combine_now;
      write_q <= write_now;
      read_beats_q <= read_beats;
      write_beats_q <= write_beats;
    end
  end

  // The start of packet is taken only into an empty plan register
  always_comb begin
    case (state_q)
      FRONT_STREAM: llr_in.ready = rst_n && !at_sop && (!plan_valid || plan_ready);
      FRONT_WAIT: llr_in.ready = 1'b0;
      FRONT_GO: llr_in.ready = rst_n && !plan_valid;
      default: llr_in.ready = 1'b0;
    endcase
  end

  assign take = llr_in.valid && llr_in.ready;

  // SET-UP ACTIONS
  logic go;
  assign go = take && (state_q == FRONT_GO);

  assign block_valid = go;
  assign block_job = cmd.job;
  assign block_first = cmd.first;
  assign block_abort = cmd.abort;
  assign dep_valid = cmd.first && dep_q;
  assign alloc_valid = cmd.first && cmd.harq_writeback && !cmd.skip && !dep_q;
  assign alloc_combine = combine_request;

  assign write_run_valid = go && write_q;
  assign write_run = '{
          addr: query_start,
          beats: write_beats_q,
          job: cmd.job,
          paired: combine_q
      };
  assign read_run_valid = go && combine_q;
  assign read_run = '{addr: query_start, beats: read_beats_q, job: cmd.job, paired: write_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dep_job_q <= '0;
    end else if (go && cmd.first) begin
      dep_job_q[cmd.job] <= dep_q;
    end
  end

  // BLOCK GEOMETRY
  logic      [ZWidth-1:0] z_q;
  position_t              stored_span_q;
  position_t              new_span_q;
  position_t              filler_low_q;
  position_t              filler_high_q;
  position_t              column_pos_q;
  position_t              next_column_pos_q;

  always_ff @(posedge clk) begin
    if (go) begin
      z_q <= cmd.z;
      stored_span_q <= position_t'(cmd.stored_span);
      new_span_q <= position_t'(cmd.new_span);
      filler_low_q <= position_t'(cmd.k_prime) - position_t'({cmd.z, 1'b0});
      filler_high_q <= position_t'(cmd.k) - position_t'({cmd.z, 1'b0});
    end
  end

  // LANE PLAN
  // Position p = (column - 2) * Z + lane, tracked column by column without a multiply
  logic        data_column;
  position_t   group_base;
  position_t   column_pos;
  position_t   position;
  lane_count_t lanes_valid;
  lane_count_t filler_low;
  lane_count_t filler_high;
  position_t   combine_room;
  harq_plan_t  next_plan;

  assign data_column = (llr_in.column >= FirstDataColumn);
  assign group_base = position_t'({llr_in.group, {GroupLanesLog2{1'b0}}});
  assign column_pos = (llr_in.group != '0) ? column_pos_q :
      (llr_in.column == FirstDataColumn) ? position_t'(0) : next_column_pos_q;
  assign position = column_pos + group_base;
  assign lanes_valid = lane_clamp(position_t'(z_q) - group_base, FullGroup);
  assign combine_room = stored_span_q - position;
  assign filler_low = lane_clamp(filler_low_q - position, FullGroup);
  assign filler_high = lane_clamp(filler_high_q - position, lanes_valid);

  always_ff @(posedge clk) begin
    if (take && data_column && (llr_in.group == '0)) begin
      column_pos_q <= column_pos;
      next_column_pos_q <= column_pos + position_t'(z_q);
    end
  end

  always_comb begin
    next_plan = '0;
    next_plan.beat.sop = llr_in.sop;
    next_plan.beat.eop = llr_in.eop;
    next_plan.beat.cmd = cmd;
    next_plan.beat.cmd.abort = cmd.abort || (!cmd.first && job_read_error[cmd.job]);
    next_plan.beat.column = llr_in.column;
    next_plan.beat.group = llr_in.group;
    next_plan.beat.llr = llr_in.llr;
    next_plan.combine_active = combine_q;
    next_plan.writeback_active = write_q;
    next_plan.read_beats = read_beats_q;
    next_plan.write_beats = write_beats_q;
    if (data_column && !llr_in.sop) begin
      if (combine_q) begin
        next_plan.combine_lanes = lane_clamp(combine_room, lanes_valid);
        next_plan.combine_last  = (combine_room > 0) && (combine_room <= position_t'(lanes_valid));
      end
      if (write_q) begin
        next_plan.writeback_lanes = lane_clamp(new_span_q - position, lanes_valid);
      end
      for (int unsigned lane = 0; lane < GroupLanes; lane++) begin
        next_plan.filler[lane] = (lane_count_t'(lane) >= filler_low) &&
            (lane_count_t'(lane) < filler_high);
      end
    end
  end

  // PLAN REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
    end else if (take) begin
      plan_valid <= 1'b1;
    end else if (plan_ready) begin
      plan_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      plan <= next_plan;
    end
  end

endmodule
