// Sets up each block of the HARQ unit and plans the lanes of every llr beat.
module sfec_harq_front
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          sfec_cb_if.sink  cb_next,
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
    input  logic       [NumJobs-1:0] job_error,
    input  logic       [NumJobs-1:0] batch_held,

    // BLOCK SET-UP
    output logic         start_valid,
    output job_tag_t     start_job,
    output logic         start_abort,
    output logic         alloc_valid,
    output logic         alloc_combine,
    output logic         block_valid,
    output job_tag_t     block_job,
    output logic         block_abort,
    output logic         dep_valid,
    output logic         batch_start_valid,
    output job_tag_t     batch_start_job,
    output logic         batch_close_valid,
    output job_tag_t     batch_close_job,
    output batch_count_t batch_close_blocks,
    output logic         write_run_valid,
    input  logic         write_run_ready,
    output harq_run_t    write_run,
    output logic         read_run_valid,
    input  logic         read_run_ready,
    output harq_run_t    read_run,

    // PLANNED BEATS
    output logic       plan_valid,
    input  logic       plan_ready,
    output harq_plan_t plan
);

  typedef enum logic {
    SETUP_LOOK,
    SETUP_DECIDE
  } setup_state_e;

  typedef enum logic [1:0] {
    FRONT_STREAM,
    FRONT_WAIT,
    FRONT_GO
  } front_state_e;

  typedef logic signed [PositionWidth-1:0] position_t;

  // Decision on one block, made from its early command
  typedef struct packed {
    job_tag_t   job;
    logic       dep;
    logic       combine;
    logic       write;
    run_beats_t read_beats;
    run_beats_t write_beats;
  } decision_t;

  localparam int unsigned DecisionDepth = 8;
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

  setup_state_e               setup_q;
  // The decision reads only the HARQ fields of the early command
  /* verilator lint_off UNUSEDSIGNAL */
  cb_cmd_t                    cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NumJobs-1:0] dep_job_q;

  logic                       combine_request;
  logic                       dep_now;
  run_beats_t                 read_beats;
  run_beats_t                 write_beats;
  logic                       combine_now;
  logic                       write_now;
  logic                       decide;
  logic                       decision_ready;
  logic                       decision_valid;
  logic                       decision_pop;
  decision_t                  decision;
  decision_t                  decision_head;
  logic                       decisions_empty;

  // EARLY COMMANDS
  // Rate recovery hands over each command as it starts the block's llr reads. The queue
  // keeps the decision logic off the path back into rate recovery.
  localparam int unsigned CommandDepth = 4;

  logic                              command_valid;
  // The queue holds rate recovery back through its in_ready alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CommandDepth+1)-1:0] command_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(cb_cmd_t)),
      .Depth(CommandDepth)
  ) u_commands (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cb_next.valid),
      .in_ready (cb_next.ready),
      .in_data  (cb_next.cmd),
      .out_valid(command_valid),
      .out_ready(decide),
      .out_data (cmd),
      .count    (command_count)
  );

  // REGION QUERY
  assign query_job   = cmd.job;
  assign query_start = cmd.harq_addr[AddrWidth-1:BeatBytesLog2];
  assign query_end   = cmd.harq_region_end[AddrWidth-1:BeatBytesLog2];

  // READ-AHEAD STATE
  // A job that both combines and writes back is read in batches. The block that opens a
  // batch requests its own stored beats, and those of the job's following blocks are then
  // requested ahead of their commands until the batch is full. The writes of a batch are
  // held until its last read has been answered.
  logic         ahead_valid_q;  // ahead_job_q is read in batches
  logic         ahead_open_q;  // the batch still takes reads
  job_tag_t     ahead_job_q;
  beat_addr_t   ahead_addr_q;  // stored beats of the next block
  beat_addr_t   ahead_end_q;
  beat_addr_t   ahead_stride_q;
  run_beats_t   ahead_read_beats_q;
  run_beats_t   ahead_write_beats_q;
  batch_count_t batch_blocks_q;
  batch_beats_t batch_beats_q;
  batch_count_t prefetched_q;  // blocks read ahead and not yet decided
  logic         ahead_issue;
  logic         ahead_stop;
  logic         managed;
  logic         prefetched;
  logic         wait_ahead;
  logic         own_read;
  logic         batch_read;

  // BLOCK DECISION
  // The first block of a combining job waits for every older overlapping entry to take
  // effect, so the poison check sees the outcome of the writes it would read. A block
  // whose stored beats were read ahead needs nothing more. A block that opens a later
  // batch of its job also waits until the job's earlier blocks have streamed and every
  // one of their writes is acknowledged.
  assign combine_request = cmd.harq_combine && !cmd.skip;
  assign dep_now = cmd.first ? (combine_request && (poison_sticky || poison_hit)) :
      dep_job_q[cmd.job];
  assign read_beats = span_beats(cmd.stored_span);
  assign write_beats = span_beats(cmd.new_span);
  assign combine_now = combine_request && !dep_now && (read_beats != '0);
  assign write_now = cmd.harq_writeback && !cmd.skip && !dep_now && (write_beats != '0);

  assign managed = ahead_valid_q && !cmd.first && (cmd.job == ahead_job_q);
  assign prefetched = managed && (prefetched_q != '0);
  assign wait_ahead = managed && (prefetched_q == '0) && ahead_open_q;
  assign own_read = combine_now && !prefetched;
  assign batch_read = own_read && write_now && !cmd.first;
  assign decide = command_valid && (setup_q == SETUP_DECIDE) && decision_ready &&
      !wait_ahead && !(cmd.first && combine_request && older_overlap) &&
      (!own_read || (!job_writes_busy[cmd.job] && !batch_held[cmd.job] && read_run_ready &&
      !ahead_open_q)) && (!batch_read || decisions_empty);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= SETUP_LOOK;
    end else if (decide) begin
      setup_q <= SETUP_LOOK;
    end else if (command_valid) begin
      setup_q <= SETUP_DECIDE;
    end
  end

  assign decision = '{
          job: cmd.job,
          dep: dep_now,
          combine: combine_now || prefetched,
          write: write_now,
          read_beats: read_beats,
          write_beats: write_beats
      };

  logic [$clog2(DecisionDepth+1)-1:0] decision_count;

  sfec_fifo #(
      .Width($bits(decision_t)),
      .Depth(DecisionDepth)
  ) u_decisions (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decide),
      .in_ready (decision_ready),
      .in_data  (decision),
      .out_valid(decision_valid),
      .out_ready(decision_pop),
      .out_data (decision_head),
      .count    (decision_count)
  );

  assign decisions_empty = (decision_count == '0);

  assign start_valid = decide && cmd.first;
  assign start_job = cmd.job;
  assign start_abort = cmd.abort;
  assign alloc_valid = start_valid && cmd.harq_writeback && !dep_now;
  assign alloc_combine = combine_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dep_job_q <= '0;
    end else if (start_valid) begin
      dep_job_q[cmd.job] <= dep_now;
    end
  end

  // READ RUNS
  // The block's own read and the read-ahead never meet, since a block reads for itself
  // only while no batch is open
  assign read_run_valid = (decide && own_read) || ahead_issue;
  assign read_run = ahead_issue ?
      '{addr: ahead_addr_q, beats: ahead_read_beats_q, job: ahead_job_q, paired: 1'b1} :
      '{addr: query_start, beats: read_beats, job: cmd.job, paired: write_now};

  // BATCHES
  // A batch closes after the block that leaves no room for another, so its writes can
  // start while its last blocks are still merged. A job in error reads no further ahead.
  logic         open_go;
  logic         open_full;
  beat_addr_t   stride;
  batch_count_t blocks_after;
  batch_beats_t beats_after;
  beat_addr_t   addr_after;
  logic         ahead_full;

  assign stride = beat_addr_t'(span_beats(cmd.ncb));
  assign open_go = decide && own_read && write_now;
  assign open_full = cmd.last || (MaxBatchBlocks == 1) ||
      (batch_beats_t'({write_beats, 1'b0}) > batch_beats_t'(WriteBufferBeats));

  assign ahead_stop = ahead_open_q && job_error[ahead_job_q];
  assign ahead_issue = ahead_open_q && !ahead_stop && read_run_ready && !(decide && own_read);
  assign blocks_after = batch_blocks_q + 1'b1;
  assign beats_after = batch_beats_q + batch_beats_t'(ahead_write_beats_q);
  assign addr_after = ahead_addr_q + ahead_stride_q;
  assign ahead_full = (addr_after >= ahead_end_q) ||
      (blocks_after == batch_count_t'(MaxBatchBlocks)) ||
      (beats_after + batch_beats_t'(ahead_write_beats_q) > batch_beats_t'(WriteBufferBeats));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_valid_q <= 1'b0;
      ahead_open_q  <= 1'b0;
      prefetched_q  <= '0;
    end else begin
      if (open_go) begin
        ahead_valid_q <= 1'b1;
      end else if (start_valid) begin
        ahead_valid_q <= 1'b0;
      end
      if (open_go) begin
        ahead_open_q <= !open_full;
      end else if (ahead_stop || (ahead_issue && ahead_full)) begin
        ahead_open_q <= 1'b0;
      end
      prefetched_q <= prefetched_q + batch_count_t'(ahead_issue) -
          batch_count_t'(decide && prefetched);
    end
  end

  always_ff @(posedge clk) begin
    if (open_go) begin
      ahead_job_q <= cmd.job;
      ahead_addr_q <= query_start + stride;
      ahead_end_q <= query_end;
      ahead_stride_q <= stride;
      ahead_read_beats_q <= read_beats;
      ahead_write_beats_q <= write_beats;
      batch_blocks_q <= batch_count_t'(1);
      batch_beats_q <= batch_beats_t'(write_beats);
    end else if (ahead_issue) begin
      ahead_addr_q   <= addr_after;
      batch_blocks_q <= blocks_after;
      batch_beats_q  <= beats_after;
    end
  end

  assign batch_start_valid = open_go;
  assign batch_start_job = cmd.job;
  assign batch_close_valid = (open_go && open_full) || ahead_stop || (ahead_issue && ahead_full);
  assign batch_close_job = open_go ? cmd.job : ahead_job_q;
  assign batch_close_blocks = open_go ? batch_count_t'(1) : ahead_issue ? blocks_after :
      batch_blocks_q;

  // STREAM
  // The start of packet waits for its block's decision and, when it writes back, for a
  // slot in the write run queue
  front_state_e state_q;
  logic         at_sop;
  logic         take;
  logic         go;
  logic         dep_q;
  logic         combine_q;
  logic         write_q;
  run_beats_t   read_beats_q;
  run_beats_t   write_beats_q;

  assign at_sop = llr_in.valid && llr_in.sop;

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
          if (decision_valid && (!decision_head.write || write_run_ready)) begin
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
      dep_q <= decision_head.dep;
      combine_q <= decision_head.combine;
      write_q <= decision_head.write;
      read_beats_q <= decision_head.read_beats;
      write_beats_q <= decision_head.write_beats;
    end
  end

  // The start of packet is taken only into an empty plan register
  always_comb begin
    case (state_q)
      FRONT_STREAM: llr_in.ready = !at_sop && (!plan_valid || plan_ready);
      FRONT_WAIT: llr_in.ready = 1'b0;
      FRONT_GO: llr_in.ready = !plan_valid;
      default: llr_in.ready = 1'b0;
    endcase
  end

  assign take = llr_in.valid && llr_in.ready;
  assign go = take && (state_q == FRONT_GO);
  assign decision_pop = go;

  assign block_valid = go;
  assign block_job = llr_in.cmd.job;
  assign block_abort = llr_in.cmd.abort;
  assign dep_valid = llr_in.cmd.first && dep_q;

  assign write_run_valid = go && write_q;
  assign write_run = '{
          addr: llr_in.cmd.harq_addr[AddrWidth-1:BeatBytesLog2],
          beats: write_beats_q,
          job: llr_in.cmd.job,
          paired: combine_q
      };

  // BLOCK GEOMETRY
  logic      [ZWidth-1:0] z_q;
  position_t              stored_span_q;
  position_t              new_span_q;
  position_t              filler_low_q;
  position_t              filler_high_q;
  position_t              column_pos_q;
  position_t              next_column_pos_q;

  cb_cmd_t                beat_cmd;

  assign beat_cmd = llr_in.cmd;

  always_ff @(posedge clk) begin
    if (go) begin
      z_q <= beat_cmd.z;
      stored_span_q <= position_t'(beat_cmd.stored_span);
      new_span_q <= position_t'(beat_cmd.new_span);
      filler_low_q <= position_t'(beat_cmd.k_prime) - position_t'({beat_cmd.z, 1'b0});
      filler_high_q <= position_t'(beat_cmd.k) - position_t'({beat_cmd.z, 1'b0});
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
    next_plan.beat.cmd = beat_cmd;
    next_plan.beat.cmd.abort = beat_cmd.abort || (!beat_cmd.first && job_read_error[beat_cmd.job]);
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
