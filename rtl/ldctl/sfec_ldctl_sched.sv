// Layer and circulant sequencing of one engine, with the pending-write scoreboard and early stop.
module sfec_ldctl_sched
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // BLOCK HANDOFF
    input  logic                          block_valid,
    input  logic                          block_bank,
    input  group_cmd_t                    block_cmd,
    output logic                          block_take,
    output logic                          release_valid,
    output logic                          release_bank,
    // ENGINE SET-UP
    output logic                          decode_bank,
    output logic       [      ZWidth-1:0] z,
    output pack_e                         pack,
    // CIRCULANT READ
    output logic                          rd_valid,
    output logic       [ ColumnWidth-1:0] rd_column,
    output logic       [  ShiftWidth-1:0] rd_shift,
    output logic       [   SlotWidth-1:0] rd_slot,
    output logic       [ DegreeWidth-1:0] rd_index,
    output logic       [    RowWidth-1:0] rd_row,
    output logic                          rd_first,
    output logic                          rd_last,
    output logic                          rd_fresh,
    output logic                          rd_readout,
    output logic                          rd_bypass,
    output logic       [ BypassWidth-1:0] rd_source,
    // CIRCULANT WRITE-BACK
    output logic                          wr_valid,
    output logic       [ ColumnWidth-1:0] wr_column,
    output logic       [  ShiftWidth-1:0] wr_shift,
    output logic       [   SlotWidth-1:0] wr_slot,
    output logic       [ DegreeWidth-1:0] wr_index,
    output logic                          wr_first,
    output logic                          wr_last,
    output logic       [ MaxSegments-1:0] wr_segments,
    // LAYER CHECKS
    input  logic                          et_valid,
    input  logic       [ MaxSegments-1:0] et_ok,
    // READ-OUT AND RESULT
    output logic                          crc_setup,
    output crc_sel_e                      crc_sel,
    output logic       [      KWidth-1:0] k_prime,
    output logic       [SegmentWidth-1:0] readout_segment,
    output logic                          readout_start,
    input  logic                          crc_done,
    input  logic                          crc_pass,
    input  logic       [ MaxSegments-1:0] segment_room,
    output logic                          commit,
    output logic                          discard,
    output job_tag_t                      result_job,
    output logic       [CbIndexWidth-1:0] result_index,
    output logic       [   IterWidth-1:0] result_iterations,
    output logic                          result_converged,
    output logic                          busy,
    output logic                          working
);

  localparam int unsigned ReadToWriteStages = 4;
  localparam logic [IterWidth-1:0] FirstIteration = 1;

  typedef enum logic [2:0] {
    SCHED_IDLE,
    SCHED_DECODE,
    SCHED_DRAIN,
    SCHED_SELECT,
    SCHED_READOUT,
    SCHED_VERDICT
  } sched_state_e;

  typedef struct packed {
    logic [ColumnWidth-1:0] column;
    logic [ShiftWidth-1:0]  shift;
    logic [DegreeWidth-1:0] index;
  } side_entry_t;

  typedef struct packed {
    logic                   whole;   // every running segment takes the row
    logic [ColumnWidth-1:0] column;
    logic [ShiftWidth-1:0]  shift;   // Z - s of the writing row
  } recent_t;

  sched_state_e                   state;

  // GROUP CONTEXT
  logic                           base_graph;
  logic         [  ZSetWidth-1:0] z_set;
  logic         [   RowWidth-1:0] rows;
  logic         [  IterWidth-1:0] max_iter;
  segment_cmd_t [MaxSegments-1:0] segment;
  logic         [MaxSegments-1:0] active;
  logic                           selecting;
  logic                           out_free;

  assign block_take = (state == SCHED_IDLE) && block_valid;
  assign busy = (state != SCHED_IDLE);
  assign selecting = (state == SCHED_SELECT);
  assign working = busy && !(selecting && !out_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_bank <= 1'b0;
      z           <= '0;
      pack        <= PACK_ONE;
      base_graph  <= 1'b0;
      z_set       <= '0;
      rows        <= '0;
      max_iter    <= '0;
      segment     <= '0;
    end else if (block_take) begin
      decode_bank <= block_bank;
      z           <= block_cmd.z;
      pack        <= block_cmd.pack;
      base_graph  <= block_cmd.base_graph;
      z_set       <= block_cmd.z_set;
      rows        <= block_cmd.rows;
      max_iter    <= block_cmd.max_iter;
      segment     <= block_cmd.segment;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_setup <= 1'b0;
    end else begin
      crc_setup <= block_take;
    end
  end

  // CIRCULANT SCHEDULE
  logic       gen_valid;
  logic       gen_ready;
  logic       gen_flush;
  logic       gen_start;
  circulant_t head;

  sfec_ldctl_gen u_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (gen_start),
      .flush     (gen_flush),
      .base_graph(base_graph),
      .z_set     (z_set),
      .z         (z),
      .rows      (rows),
      .max_iter  (max_iter),
      .out_valid (gen_valid),
      .out_ready (gen_ready),
      .out_data  (head)
  );

  // The generator starts the cycle after the take, once the context registers hold the group.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_start <= 1'b0;
    end else begin
      gen_start <= block_take;
    end
  end

  // SCOREBOARD AND SLOTS
  // A column is pending from its read to its write decision. For the next four cycles the
  // bank still holds the old value, and a read of the column takes the new one from the core
  // or waits.
  logic [MaxColumns-1:0] pending;
  logic [NumSlots-1:0] slot_busy;
  logic [NumSlots-1:0] slot_writable;
  logic [NumSlots-1:0][DegreeWidth-1:0] slot_degree;
  logic [NumSlots-1:0][RowWidth-1:0] slot_row;
  side_entry_t [NumSlots-1:0][MaxDegree-1:0] side;
  recent_t [BypassDepth-1:0] recent;
  logic [BypassDepth-1:0] recent_hit;
  logic [BypassDepth-1:0] recent_valid;
  logic window_hit;
  logic bypass;
  logic [BypassWidth-1:0] bypass_source;
  logic [ShiftWidth:0] bypass_sum;
  logic [ShiftWidth-1:0] bypass_shift;
  logic issue;

  // Window lookup
  // A column has at most one write in the window, because its next read waits for that write
  // and the row of that read writes at least five cycles later.
  always_comb begin
    window_hit    = 1'b0;
    bypass        = 1'b0;
    bypass_source = '0;
    bypass_sum    = '0;
    for (int unsigned age = 0; age < BypassDepth; age++) begin
      recent_hit[age] = recent_valid[age] && (recent[age].column == head.column);
      if (recent_hit[age]) begin
        window_hit    = 1'b1;
        bypass        = recent[age].whole;
        bypass_source = BypassWidth'(age);
        bypass_sum    = {1'b0, head.shift} + {1'b0, recent[age].shift};
      end
    end
  end

  // Rotation from the writing row's frame to the reading row's, (s_read - s_write) mod Z
  assign bypass_shift = (bypass_sum >= {1'b0, z}) ? ShiftWidth'(bypass_sum - {1'b0, z}) :
      ShiftWidth'(bypass_sum);

  assign issue = (state == SCHED_DECODE) && gen_valid && !pending[head.column] &&
      !(window_hit && !bypass) && !(head.first && slot_busy[head.slot]);
  assign gen_ready = issue;

  // WRITE SEQUENCE
  logic [SlotWidth-1:0] write_slot;
  logic [DegreeWidth-1:0] write_position;
  side_entry_t write_entry;
  logic write_last;
  logic write;
  logic [MaxSegments-1:0] write_segments;

  assign write_entry = side[write_slot][write_position];
  assign write_last = (write_position == slot_degree[write_slot] - 1'b1);
  assign write = slot_writable[write_slot];

  // A row updates only the blocks that still run and that have the row.
  always_comb begin
    for (int unsigned index = 0; index < MaxSegments; index++) begin
      write_segments[index] = active[index] && (slot_row[write_slot] < segment[index].rows);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot     <= '0;
      write_position <= '0;
    end else if (block_take) begin
      write_slot     <= '0;
      write_position <= '0;
    end else if (write) begin
      write_position <= write_last ? '0 : write_position + 1'b1;
      if (write_last) begin
        write_slot <= (write_slot == SlotWidth'(NumSlots - 1)) ? '0 : write_slot + 1'b1;
      end
    end
  end

  // The delay line covers the read pipeline of the core, so that a layer's writes start only
  // when its finalized row is in the core.
  logic [ReadToWriteStages-1:0] ready_valid_line;
  logic [ReadToWriteStages-1:0][SlotWidth-1:0] ready_slot_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_valid_line <= '0;
    end else begin
      ready_valid_line <= {ready_valid_line[ReadToWriteStages-2:0], issue && head.last};
    end
  end

  always_ff @(posedge clk) begin
    ready_slot_line[0] <= head.slot;
    for (int unsigned stage = 1; stage < ReadToWriteStages; stage++) begin
      ready_slot_line[stage] <= ready_slot_line[stage-1];
    end
  end

  // Write window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[BypassDepth-2:0], write};
    end
  end

  always_ff @(posedge clk) begin
    recent[0].whole  <= (write_segments == active);
    recent[0].column <= write_entry.column;
    recent[0].shift  <= write_entry.shift;
    for (int unsigned age = 1; age < BypassDepth; age++) begin
      recent[age] <= recent[age-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending       <= '0;
      slot_busy     <= '0;
      slot_writable <= '0;
    end else begin
      if (write) begin
        pending[write_entry.column] <= 1'b0;
      end
      if (issue) begin
        pending[head.column] <= 1'b1;
      end
      if (ready_valid_line[ReadToWriteStages-1]) begin
        slot_writable[ready_slot_line[ReadToWriteStages-1]] <= 1'b1;
      end
      if (write && write_last) begin
        slot_busy[write_slot]     <= 1'b0;
        slot_writable[write_slot] <= 1'b0;
      end
      if (issue && head.first) begin
        slot_busy[head.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      side[head.slot][head.write_position].column <= head.column;
      side[head.slot][head.write_position].shift  <= (head.shift == '0) ? '0 : z - head.shift;
      side[head.slot][head.write_position].index  <= head.index;
      if (head.first) begin
        slot_degree[head.slot] <= head.degree;
        slot_row[head.slot]    <= head.row;
      end
    end
  end

  // ENGINE COMMANDS
  logic readout_issue;
  logic [ColumnWidth-1:0] readout_column;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      wr_valid <= 1'b0;
    end else begin
      rd_valid <= issue || readout_issue;
      wr_valid <= write;
    end
  end

  always_ff @(posedge clk) begin
    rd_column   <= readout_issue ? readout_column : head.column;
    rd_slot     <= head.slot;
    rd_index    <= head.index;
    rd_row      <= head.row;
    rd_first    <= head.first;
    rd_last     <= head.last;
    rd_fresh    <= (head.iteration == FirstIteration);
    rd_readout  <= readout_issue;
    rd_bypass   <= issue && bypass;
    wr_column   <= write_entry.column;
    wr_shift    <= write_entry.shift;
    wr_slot     <= write_slot;
    wr_index    <= write_entry.index;
    wr_first    <= (write_position == '0);
    wr_last     <= write_last;
    wr_segments <= write_segments;
  end

  // Read-outs leave the shift alone, as hard decisions are taken before the shifter.
  always_ff @(posedge clk) begin
    if (issue) begin
      rd_shift  <= bypass ? bypass_shift : head.shift;
      rd_source <= bypass_source;
    end
  end

  // LAYER CHECK TALLY
  // Verdicts arrive in layer order, so their count within the iteration is the row. A block
  // counts only its own rows.
  logic [RowWidth-1:0] et_row;
  logic [IterWidth-1:0] et_iteration;
  logic [MaxSegments-1:0] et_running;
  logic [MaxSegments-1:0] et_running_next;
  logic [IterWidth-1:0] verdict_iteration;
  logic [MaxSegments-1:0] verdict_ok;

  always_comb begin
    for (int unsigned index = 0; index < MaxSegments; index++) begin
      et_running_next[index] = et_running[index] &&
          (et_ok[index] || (et_row >= segment[index].rows));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      et_row            <= '0;
      et_iteration      <= FirstIteration;
      et_running        <= '1;
      verdict_iteration <= '0;
      verdict_ok        <= '0;
    end else if (block_take) begin
      et_row            <= '0;
      et_iteration      <= FirstIteration;
      et_running        <= '1;
      verdict_iteration <= '0;
      verdict_ok        <= '0;
    end else if (et_valid) begin
      if (et_row == rows - 1'b1) begin
        et_row            <= '0;
        et_iteration      <= et_iteration + 1'b1;
        et_running        <= '1;
        verdict_iteration <= et_iteration;
        verdict_ok        <= et_running_next;
      end else begin
        et_row     <= et_row + 1'b1;
        et_running <= et_running_next;
      end
    end
  end

  // ITERATION END
  // After the last read of an iteration the engine pauses unless every running block with
  // early termination already has a failing row in it, so that a converged block is read out
  // before the next iteration writes to it. The segment's lanes of the output buffer are
  // claimed before a read-out starts, so the read-out never waits on them.
  logic [IterWidth-1:0] drain_iteration;
  logic [MaxSegments-1:0] may_stop;
  logic [MaxSegments-1:0] early_term;
  logic pause;
  logic drained;
  logic final_iteration;
  logic [MaxSegments-1:0] candidates;
  logic [MaxSegments-1:0] checked;
  logic [MaxSegments-1:0] free_candidates;
  logic [MaxSegments-1:0] candidate_first;
  logic [MaxSegments-1:0] readout_mask;
  logic [SegmentWidth-1:0] candidate_index;
  logic [ColumnWidth-1:0] readout_next;
  logic [KWidth-1:0] readout_left;
  logic readout_last;
  logic verdict_commit;

  always_comb begin
    for (int unsigned index = 0; index < MaxSegments; index++) begin
      early_term[index] = segment[index].early_term;
      may_stop[index] = active[index] && early_term[index] &&
          !((et_iteration == head.iteration) && !et_running[index]);
    end
  end

  // Lowest candidate with free quarters
  // A segment whose quarters still drain is passed over, so the rest of its group need
  // not wait behind it. Blocks still leave the engine in commit order.
  always_comb begin
    free_candidates = candidates & segment_room;
    candidate_first = free_candidates & ~(free_candidates - 1'b1);
    candidate_index = '0;
    for (int unsigned index = 0; index < MaxSegments; index++) begin
      if (candidate_first[index]) begin
        candidate_index = SegmentWidth'(index);
      end
    end
  end

  assign pause = issue && head.iteration_last && ((head.iteration == max_iter) || (|may_stop));
  assign drained = (pending == '0) && (recent_valid == '0) && (slot_busy == '0) &&
      (verdict_iteration == drain_iteration);
  assign final_iteration = (drain_iteration == max_iter);
  assign readout_last = (readout_left <= KWidth'(z));
  assign readout_issue = (state == SCHED_READOUT);
  assign out_free = (free_candidates != '0);
  assign readout_mask = MaxSegments'(1'b1) << readout_segment;
  assign readout_column = readout_next;
  assign verdict_commit = (checked[readout_segment] && crc_pass) || final_iteration;

  assign crc_sel = segment[readout_segment].crc_sel;
  assign k_prime = segment[readout_segment].k_prime;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= SCHED_IDLE;
      active            <= '0;
      drain_iteration   <= '0;
      candidates        <= '0;
      checked           <= '0;
      readout_segment   <= '0;
      readout_next      <= '0;
      readout_left      <= '0;
      readout_start     <= 1'b0;
      commit            <= 1'b0;
      discard           <= 1'b0;
      release_valid     <= 1'b0;
      release_bank      <= 1'b0;
      gen_flush         <= 1'b0;
      result_job        <= '0;
      result_index      <= '0;
      result_iterations <= '0;
      result_converged  <= 1'b0;
    end else begin
      readout_start <= 1'b0;
      commit        <= 1'b0;
      discard       <= 1'b0;
      release_valid <= 1'b0;
      gen_flush     <= 1'b0;
      case (state)
        SCHED_IDLE: begin
          if (block_take) begin
            state  <= SCHED_DECODE;
            active <= block_cmd.present;
          end
        end
        SCHED_DECODE: begin
          if (pause) begin
            state           <= SCHED_DRAIN;
            drain_iteration <= head.iteration;
          end
        end
        SCHED_DRAIN: begin
          if (drained) begin
            checked <= active & early_term & verdict_ok;
            if (final_iteration) begin
              candidates <= active;
              state      <= SCHED_SELECT;
            end else if ((active & early_term & verdict_ok) != '0) begin
              candidates <= active & early_term & verdict_ok;
              state      <= SCHED_SELECT;
            end else begin
              state <= SCHED_DECODE;
            end
          end
        end
        SCHED_SELECT: begin
          readout_segment <= candidate_index;
          if (out_free) begin
            state        <= SCHED_READOUT;
            readout_next <= '0;
            readout_left <= segment[candidate_index].k_prime;
          end
        end
        SCHED_READOUT: begin
          readout_start <= (readout_next == '0);
          readout_next  <= readout_next + 1'b1;
          readout_left  <= readout_left - KWidth'(z);
          if (readout_last) begin
            state <= SCHED_VERDICT;
          end
        end
        SCHED_VERDICT: begin
          if (crc_done) begin
            candidates[readout_segment] <= 1'b0;
            if (verdict_commit) begin
              commit                  <= 1'b1;
              active[readout_segment] <= 1'b0;
              result_job              <= segment[readout_segment].job;
              result_index            <= segment[readout_segment].index;
              result_iterations       <= drain_iteration;
              result_converged        <= checked[readout_segment] && crc_pass;
            end else begin
              discard <= 1'b1;
            end
            if ((candidates & ~readout_mask) != '0) begin
              state <= SCHED_SELECT;
            end else if ((active & ~(verdict_commit ? readout_mask : '0)) == '0) begin
              state         <= SCHED_IDLE;
              release_valid <= 1'b1;
              release_bank  <= decode_bank;
              gen_flush     <= 1'b1;
            end else begin
              state <= SCHED_DECODE;
            end
          end
        end
        default: state <= SCHED_IDLE;
      endcase
    end
  end

endmodule
