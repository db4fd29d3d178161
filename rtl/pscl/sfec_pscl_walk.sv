// Depth-first walk of the decoding tree, issuing the f and g operations and path updates.
module sfec_pscl_walk
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes            = DefaultLanes,
    parameter  int unsigned MaxLog2N         = DefaultMaxLog2N,
    localparam int unsigned NodeWidth        = MaxLog2N,
    localparam int unsigned ChannelWordWidth = MaxLog2N - unsigned'($clog2(Lanes)),
    localparam int unsigned LlrRamAddrWidth  = MaxLog2N - unsigned'($clog2(Lanes)),
    localparam int unsigned ReadWordWidth    = MaxLog2N - unsigned'($clog2(Lanes)) - 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                decode_ready,
    input  logic         [      StageWidth-1:0] decode_log2_n,
    input  logic                                decode_has_pc,
    output logic                                decode_release,
    output logic         [      StageWidth-1:0] class_stage,
    output logic         [       NodeWidth-1:0] class_node,
    input  logic                                class_frozen,
    input  logic                                class_info,
    output logic                                begin_decode,
    output logic                                flop_op,
    output logic                                read_valid,
    output logic                                read_channel,
    output logic                                read_hold,
    output logic         [ LlrRamAddrWidth-1:0] read_address_next,
    output logic                                memory_read_next,
    output logic         [ChannelWordWidth-1:0] channel_word,
    output logic         [   ReadWordWidth-1:0] read_word,
    output logic         [      StageWidth-1:0] op_stage,
    output pe_mode_e                            op_mode,
    output logic                                cost_clear,
    output logic                                llr_own,
    output logic                                update,
    output update_kind_e                        update_kind,
    output logic         [                 1:0] update_rotation,
    output logic         [       StepWidth-1:0] update_step,
    input  logic                                update_busy,
    input  logic                                update_commit,
    output logic                                rate1_start,
    input  logic         [         StepWidth:0] order_count,
    output logic                                rate1_end,
    output logic                                beta_zero,
    output logic                                store_left,
    output logic                                combine,
    output logic         [      StageWidth-1:0] node_stage,
    output logic                                append,
    output logic         [      StageWidth-1:0] append_stage,
    output logic                                flush,
    output logic                                end_start,
    input  logic                                end_done
);

  localparam int unsigned FlopStages = $clog2(Lanes);  // nodes of fewer than Lanes LLRs
  localparam int unsigned LlrRamDepth = 1 << LlrRamAddrWidth;

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_ROOT,
    WALK_ISSUE,
    WALK_WAIT,
    WALK_ENTER,
    WALK_FORK,
    WALK_STEP,
    WALK_RATE1_END,
    WALK_COMPLETE,
    WALK_FINISH,
    WALK_END_START,
    WALK_END
  } walk_state_e;

  typedef enum logic [1:0] {
    SOURCE_FLOP,
    SOURCE_RAM,
    SOURCE_CHANNEL
  } source_e;

  // CODEWORD AND NODE
  walk_state_e                  state;
  logic        [StageWidth-1:0] log2_n;
  logic                         has_pc;
  logic        [StageWidth-1:0] stage;
  logic        [ NodeWidth-1:0] node;
  logic                         node_frozen;
  logic                         node_info;
  logic                         node_rate1;
  logic                         node_split;

  assign node_rate1 = !node_frozen && node_info && !has_pc && (stage != '0) &&
      (stage <= StageWidth'(FlopStages));
  assign node_split = !node_frozen && !node_rate1 && (stage != '0);
  assign node_stage = stage;

  // NODE MOVES
  // The class of the node moved to is looked up and registered with the move.
  logic                  move;
  logic [StageWidth-1:0] move_stage;
  logic [ NodeWidth-1:0] move_node;

  assign class_stage = move_stage;
  assign class_node  = move_node;

  // OPERATION
  localparam logic [ChannelWordWidth:0] OneWord = 1;
  localparam logic [ChannelWordWidth-1:0] OneHalf = 1;
  source_e                         op_source;
  logic                            op_pair;
  logic     [  ChannelWordWidth:0] op_words;
  logic     [ChannelWordWidth-1:0] op_half;
  logic     [ChannelWordWidth-1:0] op_index;
  logic                            op_second;
  logic     [                 2:0] op_delay;
  logic     [      StageWidth-1:0] setup_stage;
  pe_mode_e                        setup_mode;
  logic                            setup;
  logic     [                 2:0] wait_count;
  logic     [                 2:0] step;
  logic     [                 2:0] step_total;
  logic                            append_pending;

  always_comb begin
    logic last_read;
    last_read = (op_source == SOURCE_FLOP) ||
        (({1'b0, op_index} == op_words - 1'b1) && (!op_pair || op_second));
    flop_op = (state == WALK_ISSUE) && (op_source == SOURCE_FLOP);
    read_valid = (state == WALK_ISSUE) && (op_source != SOURCE_FLOP);
    read_channel = op_source == SOURCE_CHANNEL;
    read_hold = op_pair && !op_second;
    read_word = op_index[ReadWordWidth-1:0];
    channel_word = op_index + (op_second ? op_half : '0);
    op_delay = (op_source == SOURCE_FLOP) ? 3'd1 : (op_stage >= StageWidth'(FlopStages)) ? 3'd3 :
        3'd2;
    if (node_frozen) begin
      op_delay = (op_source == SOURCE_FLOP) ? 3'd3 : 3'd4;
    end
    if (!last_read) begin
      op_delay = '0;
    end
  end

  // Operation that produces the node at (setup_stage) from its parent.
  source_e setup_source;

  always_comb begin
    if (setup_mode == PE_PASS) begin
      setup_source = SOURCE_CHANNEL;
    end else if (setup_stage + 1'b1 == log2_n) begin
      setup_source = SOURCE_CHANNEL;
    end else if (setup_stage + 1'b1 >= StageWidth'(FlopStages)) begin
      setup_source = SOURCE_RAM;
    end else begin
      setup_source = SOURCE_FLOP;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      op_stage  <= setup_stage;
      op_mode   <= setup_mode;
      op_source <= setup_source;
      if (setup_mode == PE_PASS) begin
        op_pair <= 1'b0;
        op_words  <= (setup_stage > StageWidth'(FlopStages)) ?
            OneWord << (setup_stage - StageWidth'(FlopStages)) : OneWord;
        op_half <= '0;
      end else begin
        op_pair <= setup_stage >= StageWidth'(FlopStages);
        op_words  <= (setup_stage >= StageWidth'(FlopStages)) ?
            OneWord << (setup_stage - StageWidth'(FlopStages)) : OneWord;
        op_half   <= (setup_stage >= StageWidth'(FlopStages)) ?
            OneHalf << (setup_stage - StageWidth'(FlopStages)) : '0;
      end
    end
  end

  // CONTROL
  always_comb begin
    decode_release = 1'b0;
    begin_decode = 1'b0;
    move = 1'b0;
    move_stage = stage;
    move_node = node;
    setup = 1'b0;
    setup_stage = stage;
    setup_mode = PE_F;
    cost_clear = 1'b0;
    llr_own = 1'b0;
    update = 1'b0;
    update_kind = UPDATE_RATE0;
    update_rotation = stage[1:0];
    update_step = step;
    rate1_start = 1'b0;
    rate1_end = 1'b0;
    beta_zero = 1'b0;
    store_left = 1'b0;
    combine = 1'b0;
    append = 1'b0;
    append_stage = stage;
    flush = 1'b0;
    end_start = 1'b0;
    case (state)
      WALK_IDLE: begin
        if (decode_ready) begin
          begin_decode = 1'b1;
          move = 1'b1;
          move_stage = decode_log2_n;
          move_node = '0;
        end
      end
      WALK_ROOT: begin
        setup = 1'b1;
        if (node_split) begin
          move = 1'b1;
          move_stage = stage - 1'b1;
          move_node = '0;
          setup_stage = stage - 1'b1;
        end else begin
          setup_mode = PE_PASS;
        end
      end
      WALK_ISSUE: begin
        cost_clear = (op_index == '0) && !op_second;
        llr_own = (op_index == '0) && !op_second && (op_mode != PE_PASS);
      end
      WALK_ENTER: begin
        if (node_frozen) begin
          if (!update_busy) begin
            update = 1'b1;
            update_kind = UPDATE_RATE0;
            beta_zero = 1'b1;
          end
        end else if (node_rate1) begin
          rate1_start = 1'b1;
        end else if (node_split) begin
          move = 1'b1;
          move_stage = stage - 1'b1;
          move_node = {node[NodeWidth-2:0], 1'b0};
          setup = 1'b1;
          setup_stage = stage - 1'b1;
        end else if (!update_busy) begin
          update = 1'b1;
          update_kind = node_info ? UPDATE_INFO : UPDATE_PC;
        end
      end
      WALK_STEP: begin
        update_kind = UPDATE_RATE1;
        if ((step != step_total) && (order_count > {1'b0, step}) && !update_busy) begin
          update = 1'b1;
        end
        if ((step == step_total) && !update_busy) begin
          rate1_end = 1'b1;
        end
      end
      WALK_COMPLETE: begin
        append = append_pending;
        append_stage = append_pending ? stage : '0;
        if ((stage != log2_n) && !node[0]) begin
          store_left = 1'b1;
          move = 1'b1;
          move_node = node + 1'b1;
          setup = 1'b1;
          setup_mode = PE_G;
        end else if ((stage != log2_n) && (stage + 1'b1 != log2_n)) begin
          combine = 1'b1;
        end
      end
      WALK_FINISH: begin
        flush = !update_busy;
      end
      WALK_END_START: begin
        end_start = 1'b1;
      end
      WALK_END: begin
        decode_release = end_done;
      end
      WALK_WAIT, WALK_FORK, WALK_RATE1_END: begin
      end
      default: begin
      end
    endcase
  end

  // NEXT MEMORY READ
  // Every set-up moves to WALK_ISSUE with the first word of its first half, and only
  // WALK_ISSUE stays there, so the memory read of the next cycle and its address are known a
  // cycle early for the registers beside the memory.
  always_comb begin
    if (setup) begin
      memory_read_next = setup_source == SOURCE_RAM;
    end else begin
      memory_read_next = (state == WALK_ISSUE) && (op_delay == '0) && (op_source == SOURCE_RAM);
    end
  end

  always_comb begin
    logic [StageWidth-1:0] next_parent;
    logic [ReadWordWidth-1:0] next_word;
    logic next_second;
    next_parent = op_stage + 1'b1;
    next_word   = read_word + 1'b1;
    next_second = 1'b0;
    if (setup) begin
      next_parent = setup_stage + 1'b1;
      next_word   = '0;
    end else if (op_pair && !op_second) begin
      next_word   = read_word;
      next_second = 1'b1;
    end
    read_address_next = LlrRamAddrWidth'(llr_ram_base(next_parent, FlopStages, LlrRamDepth)) +
        LlrRamAddrWidth'(next_word) + (next_second ? op_half : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= WALK_IDLE;
      op_index       <= '0;
      op_second      <= 1'b0;
      wait_count     <= '0;
      step           <= '0;
      append_pending <= 1'b0;
    end else begin
      case (state)
        WALK_IDLE: begin
          if (decode_ready) begin
            log2_n <= decode_log2_n;
            has_pc <= decode_has_pc;
            state  <= WALK_ROOT;
          end
        end
        WALK_ROOT: begin
          state <= WALK_ISSUE;
        end
        WALK_ISSUE: begin
          if (op_delay != '0) begin
            op_index   <= '0;
            op_second  <= 1'b0;
            wait_count <= op_delay - 3'd2;
            state      <= (op_delay == 3'd1) ? WALK_ENTER : WALK_WAIT;
          end else if (op_pair && !op_second) begin
            op_second <= 1'b1;
          end else begin
            op_second <= 1'b0;
            op_index  <= op_index + 1'b1;
          end
        end
        WALK_WAIT: begin
          if (wait_count == '0) begin
            state <= WALK_ENTER;
          end else begin
            wait_count <= wait_count - 1'b1;
          end
        end
        WALK_ENTER: begin
          if (node_frozen) begin
            if (!update_busy) begin
              state <= WALK_COMPLETE;
            end
          end else if (node_rate1) begin
            step <= '0;
            step_total <= (stage == 4'd1) ? 3'd2 : (stage == 4'd2) ? 3'd4 : 3'(FlipSteps);
            state <= WALK_STEP;
          end else if (node_split) begin
            state <= WALK_ISSUE;
          end else if (!update_busy) begin
            state <= node_info ? WALK_FORK : WALK_COMPLETE;
          end
        end
        WALK_FORK: begin
          if (update_commit) begin
            append_pending <= 1'b1;
            state <= WALK_COMPLETE;
          end
        end
        WALK_STEP: begin
          if (update) begin
            step <= step + 1'b1;
          end
          if (rate1_end) begin
            state <= WALK_RATE1_END;
          end
        end
        WALK_RATE1_END: begin
          append_pending <= 1'b1;
          state <= WALK_COMPLETE;
        end
        WALK_COMPLETE: begin
          append_pending <= 1'b0;
          if (store_left) begin
            state <= WALK_ISSUE;
          end else if (!combine) begin
            state <= WALK_FINISH;
          end
        end
        WALK_FINISH: begin
          if (flush) begin
            state <= WALK_END_START;
          end
        end
        WALK_END_START: begin
          state <= WALK_END;
        end
        WALK_END: begin
          if (end_done) begin
            state <= WALK_IDLE;
          end
        end
        default: begin
          state <= WALK_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage       <= '0;
      node        <= '0;
      node_frozen <= 1'b0;
      node_info   <= 1'b0;
    end else if (move) begin
      stage       <= move_stage;
      node        <= move_node;
      node_frozen <= class_frozen;
      node_info   <= class_info;
    end else if (combine) begin
      stage <= stage + 1'b1;
      node  <= node >> 1;
    end
  end

endmodule
