// Layer and circulant sequencing of one engine, with the pending-write scoreboard and early stop.
module sfec_ldctl_sched
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // BLOCK HANDOFF
    input  logic                           block_valid,
    input  logic                           block_bank,
    input  cb_cmd_t                        block_cmd,
    output logic                           block_take,
    output logic                           release_valid,
    output logic                           release_bank,
    // ENGINE SET-UP
    output logic                           decode_bank,
    output logic          [   ZWidth-1:0]  z,
    output pack_e                          pack,
    // CIRCULANT READ
    output logic                           rd_valid,
    output logic          [ColumnWidth-1:0] rd_column,
    output logic          [ ShiftWidth-1:0] rd_shift,
    output logic          [  SlotWidth-1:0] rd_slot,
    output logic          [DegreeWidth-1:0] rd_index,
    output logic          [   RowWidth-1:0] rd_row,
    output logic                           rd_first,
    output logic                           rd_last,
    output logic                           rd_fresh,
    output logic                           rd_readout,
    // CIRCULANT WRITE-BACK
    output logic                           wr_valid,
    output logic          [ColumnWidth-1:0] wr_column,
    output logic          [ ShiftWidth-1:0] wr_shift,
    output logic          [  SlotWidth-1:0] wr_slot,
    output logic          [DegreeWidth-1:0] wr_index,
    output logic                           wr_first,
    output logic                           wr_last,
    output logic          [MaxSegments-1:0] wr_segments,
    // LAYER CHECKS
    input  logic                           et_valid,
    input  logic          [MaxSegments-1:0] et_ok,
    // READ-OUT AND RESULT
    output logic                           crc_setup,
    output crc_sel_e                       crc_sel,
    output logic          [   KWidth-1:0]  k_prime,
    output logic                           readout_start,
    input  logic                           crc_done,
    input  logic                           crc_pass,
    input  logic                           out_free,
    output logic                           commit,
    output logic                           discard,
    output job_tag_t                       result_job,
    output logic          [CbIndexWidth-1:0] result_index,
    output logic          [  IterWidth-1:0] result_iterations,
    output logic                           result_converged,
    output logic                           busy
);

  localparam int unsigned WriteToReadStages = 4;
  localparam int unsigned ReadToWriteStages = 4;

  typedef enum logic [2:0] {
    SCHED_IDLE,
    SCHED_DECODE,
    SCHED_DRAIN,
    SCHED_READOUT,
    SCHED_VERDICT
  } sched_state_e;

  typedef struct packed {
    logic [ColumnWidth-1:0] column;
    logic [ShiftWidth-1:0]  shift;
    logic [DegreeWidth-1:0] index;
  } side_entry_t;

  sched_state_e state;

  // BLOCK CONTEXT
  logic                    base_graph;
  logic [   ZSetWidth-1:0] z_set;
  logic [    RowWidth-1:0] rows;
  logic [   IterWidth-1:0] max_iter;
  logic                    early_term;

  assign block_take = (state == SCHED_IDLE) && block_valid;
  assign busy = (state != SCHED_IDLE);
  assign pack = PACK_ONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_bank  <= 1'b0;
      z            <= '0;
      base_graph   <= 1'b0;
      z_set        <= '0;
      rows         <= '0;
      max_iter     <= '0;
      early_term   <= 1'b0;
      crc_sel      <= CRC_SEL_CB24B;
      k_prime      <= '0;
      result_job   <= '0;
      result_index <= '0;
    end else if (block_take) begin
      decode_bank  <= block_bank;
      z            <= block_cmd.z;
      base_graph   <= block_cmd.base_graph;
      z_set        <= block_cmd.z_set;
      rows         <= block_cmd.rows;
      max_iter     <= block_cmd.max_iter;
      early_term   <= block_cmd.early_term;
      crc_sel      <= block_cmd.crc_sel;
      k_prime      <= block_cmd.k_prime;
      result_job   <= block_cmd.job;
      result_index <= block_cmd.index;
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

  // The generator starts the cycle after the take, once the context registers hold the block.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_start <= 1'b0;
    end else begin
      gen_start <= block_take;
    end
  end

  // SCOREBOARD AND SLOTS
  logic [MaxColumns-1:0] pending;
  logic [NumSlots-1:0] slot_busy;
  logic [NumSlots-1:0] slot_writable;
  logic [NumSlots-1:0][DegreeWidth-1:0] slot_degree;
  side_entry_t [NumSlots-1:0][MaxDegree-1:0] side;

  logic issue;
  logic write;
  logic [ColumnWidth-1:0] cleared_column;
  logic cleared_valid;
  logic [SlotWidth-1:0] ready_slot;
  logic ready_valid;

  assign issue = (state == SCHED_DECODE) && gen_valid && !pending[head.column] &&
      !(head.first && slot_busy[head.slot]);
  assign gen_ready = issue;

  // WRITE SEQUENCE
  logic [SlotWidth-1:0] write_slot;
  logic [DegreeWidth-1:0] write_position;
  side_entry_t write_entry;
  logic write_last;

  assign write_entry = side[write_slot][write_position];
  assign write_last = (write_position == slot_degree[write_slot] - 1'b1);
  assign write = slot_writable[write_slot];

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

  // Each delay line holds one entry per cycle of the write pipeline of the core, so that a
  // column is released only when a read issued next will see the written value.
  logic [WriteToReadStages-1:0] clear_valid_line;
  logic [WriteToReadStages-1:0][ColumnWidth-1:0] clear_column_line;
  logic [ReadToWriteStages-1:0] ready_valid_line;
  logic [ReadToWriteStages-1:0][SlotWidth-1:0] ready_slot_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_valid_line <= '0;
      ready_valid_line <= '0;
    end else begin
      clear_valid_line <= {clear_valid_line[WriteToReadStages-2:0], write};
      ready_valid_line <= {ready_valid_line[ReadToWriteStages-2:0], issue && head.last};
    end
  end

  always_ff @(posedge clk) begin
    clear_column_line <= {clear_column_line[WriteToReadStages-2:0], write_entry.column};
    ready_slot_line   <= {ready_slot_line[ReadToWriteStages-2:0], head.slot};
  end

  assign cleared_valid  = clear_valid_line[WriteToReadStages-1];
  assign cleared_column = clear_column_line[WriteToReadStages-1];
  assign ready_valid    = ready_valid_line[ReadToWriteStages-1];
  assign ready_slot     = ready_slot_line[ReadToWriteStages-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending       <= '0;
      slot_busy     <= '0;
      slot_writable <= '0;
    end else begin
      if (cleared_valid) begin
        pending[cleared_column] <= 1'b0;
      end
      if (issue) begin
        pending[head.column] <= 1'b1;
      end
      if (ready_valid) begin
        slot_writable[ready_slot] <= 1'b1;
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
      side[head.slot][head.write_position].shift <= (head.shift == '0) ? '0 :
          ShiftWidth'(z) - head.shift;
      side[head.slot][head.write_position].index <= head.index;
      if (head.first) begin
        slot_degree[head.slot] <= head.degree;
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
    rd_shift    <= head.shift;
    rd_slot     <= head.slot;
    rd_index    <= head.index;
    rd_row      <= head.row;
    rd_first    <= head.first;
    rd_last     <= head.last;
    rd_fresh    <= (head.iteration == IterWidth'(1));
    rd_readout  <= readout_issue;
    wr_column   <= write_entry.column;
    wr_shift    <= write_entry.shift;
    wr_slot     <= write_slot;
    wr_index    <= write_entry.index;
    wr_first    <= (write_position == '0);
    wr_last     <= write_last;
    wr_segments <= MaxSegments'(1);
  end

  // LAYER CHECK TALLY
  // Verdicts arrive in layer order; each iteration's verdict is kept with its number.
  logic [RowWidth-1:0] et_count;
  logic [IterWidth-1:0] et_iteration;
  logic et_running;
  logic [IterWidth-1:0] verdict_iteration;
  logic verdict_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      et_count          <= '0;
      et_iteration      <= IterWidth'(1);
      et_running        <= 1'b1;
      verdict_iteration <= '0;
      verdict_ok        <= 1'b0;
    end else if (block_take) begin
      et_count          <= '0;
      et_iteration      <= IterWidth'(1);
      et_running        <= 1'b1;
      verdict_iteration <= '0;
      verdict_ok        <= 1'b0;
    end else if (et_valid) begin
      if (et_count == rows - 1'b1) begin
        et_count          <= '0;
        et_iteration      <= et_iteration + 1'b1;
        et_running        <= 1'b1;
        verdict_iteration <= et_iteration;
        verdict_ok        <= et_running && et_ok[0];
      end else begin
        et_count   <= et_count + 1'b1;
        et_running <= et_running && et_ok[0];
      end
    end
  end

  // ITERATION END
  // The output buffer is claimed before the read-out starts, so the read-out never waits on it.
  // The engine pauses after the last read of an iteration unless a row of that iteration is
  // already known to fail, so that a converged block is read out before the next iteration
  // writes to it.
  logic [IterWidth-1:0] drain_iteration;
  logic pause;
  logic drained;
  logic check_mode;
  logic [ColumnWidth-1:0] readout_next;
  logic [KWidth-1:0] readout_left;
  logic readout_last;
  logic readout_needed;

  assign pause = issue && head.iteration_last &&
      ((head.iteration == max_iter) ||
       (early_term && !((et_iteration == head.iteration) && !et_running)));
  assign drained = (pending == '0) && (slot_busy == '0) &&
      (verdict_iteration == drain_iteration);
  assign readout_needed = (early_term && verdict_ok) || (drain_iteration == max_iter);
  assign readout_last = (readout_left <= KWidth'(z));
  assign readout_issue = (state == SCHED_READOUT);
  assign readout_column = readout_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= SCHED_IDLE;
      drain_iteration   <= '0;
      check_mode        <= 1'b0;
      readout_next      <= '0;
      readout_left      <= '0;
      readout_start     <= 1'b0;
      commit            <= 1'b0;
      discard           <= 1'b0;
      release_valid     <= 1'b0;
      release_bank      <= 1'b0;
      gen_flush         <= 1'b0;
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
            state <= SCHED_DECODE;
          end
        end
        SCHED_DECODE: begin
          if (pause) begin
            state           <= SCHED_DRAIN;
            drain_iteration <= head.iteration;
          end
        end
        SCHED_DRAIN: begin
          if (drained && !readout_needed) begin
            state <= SCHED_DECODE;
          end else if (drained && out_free) begin
            state        <= SCHED_READOUT;
            check_mode   <= early_term && verdict_ok;
            readout_next <= '0;
            readout_left <= k_prime;
          end
        end
        SCHED_READOUT: begin
          if (readout_issue) begin
            readout_start <= (readout_next == '0);
            readout_next  <= readout_next + 1'b1;
            readout_left  <= readout_left - KWidth'(z);
            if (readout_last) begin
              state <= SCHED_VERDICT;
            end
          end
        end
        SCHED_VERDICT: begin
          if (crc_done) begin
            if ((check_mode && crc_pass) || (drain_iteration == max_iter)) begin
              state             <= SCHED_IDLE;
              commit            <= 1'b1;
              result_iterations <= drain_iteration;
              result_converged  <= check_mode && crc_pass;
              release_valid     <= 1'b1;
              release_bank      <= decode_bank;
              gen_flush         <= 1'b1;
            end else begin
              state   <= SCHED_DECODE;
              discard <= 1'b1;
            end
          end
        end
        default: state <= SCHED_IDLE;
      endcase
    end
  end

endmodule
