// Parity of one code block, core rows through the dual diagonal and then the extension rows.
module sfec_ldenc_code
  import sfec_pkg::*;
  import sfec_ld_pkg::ShiftWidth;
  import sfec_ld_pkg::PACK_ONE;
  import sfec_ldenc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      base_graph,
    input  logic [        ZWidth-1:0] z,
    input  logic [     ZSetWidth-1:0] z_set,
    input  logic [      RowWidth-1:0] rows,
    output logic                      done,
    // BANK
    output logic                      bank_en,
    output logic                      bank_we,
    output logic [EncColumnWidth-1:0] bank_column,
    output logic [      NumLanes-1:0] bank_wdata,
    input  logic [      NumLanes-1:0] bank_rdata
);

  localparam int unsigned EntryWidth = sfec_tables_pkg::EntryIndexWidth;
  localparam int unsigned Bg2EntryWidth = $clog2(sfec_tables_pkg::Bg2Entries);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned ReduceStages = 3;
  localparam int unsigned QuotientBits = 8;  // shifts are below 384 and Z at least 2
  localparam int unsigned GenStages = ReduceStages + 3;
  localparam int unsigned CoreRows = 4;
  localparam logic [ShiftWidth-1:0] LaneCount = ShiftWidth'(NumLanes);
  localparam logic [EncColumnWidth-1:0] TwoColumns = 2;
  localparam logic [EncColumnWidth-1:0] ThreeColumns = 3;

  // Entries of the first core parity column: row 0 carries the shift a of rows 0 and 3,
  // and the odd row (1 in BG1, 2 in BG2) carries the shift b.
  localparam logic [EntryWidth-1:0] Bg1EntryA = sfec_tables_pkg::Bg1RowStart[1] - 2;
  localparam logic [EntryWidth-1:0] Bg1EntryB = sfec_tables_pkg::Bg1RowStart[2] - 3;
  localparam logic [EntryWidth-1:0] Bg2EntryA = sfec_tables_pkg::Bg2RowStart[1] - 2;
  localparam logic [EntryWidth-1:0] Bg2EntryB = sfec_tables_pkg::Bg2RowStart[3] - 3;

  if (sfec_tables_pkg::Bg1Entry[Bg1EntryA].column != ColumnWidth'(Bg1InfoColumns) ||
      sfec_tables_pkg::Bg1Entry[Bg1EntryB].column != ColumnWidth'(Bg1InfoColumns) ||
      sfec_tables_pkg::Bg2Entry[Bg2EntryWidth'(Bg2EntryA)].column != ColumnWidth'(Bg2InfoColumns) ||
      sfec_tables_pkg::Bg2Entry[Bg2EntryWidth'(Bg2EntryB)].column != ColumnWidth'(Bg2InfoColumns))
  begin : g_core_check
    $error("sfec_ldenc_code: core parity entries are not where the dual diagonal expects");
  end

  localparam logic [sfec_tables_pkg::EntryIndexWidth-1:0] TwoEntries = 2;

  typedef enum logic [2:0] {
    OP_CORE,
    OP_SOLVE0,
    OP_SOLVE1,
    OP_SOLVE2,
    OP_SOLVE3,
    OP_EXT
  } op_kind_e;

  typedef struct packed {
    op_kind_e                  kind;
    logic [1:0]                core_row;
    logic                      row_last;
    logic                      drain;     // waits until earlier results are written
    logic                      negate;    // the inverse rotation of the solve step
    logic                      no_shift;
    logic [EncColumnWidth-1:0] column;    // column read
    logic [EncColumnWidth-1:0] target;    // column written by an extension row
    logic [ShiftWidth-1:0]     shift;
  } op_t;

  typedef struct packed {
    op_kind_e                  kind;
    logic [1:0]                core_row;
    logic                      row_last;
    logic [EncColumnWidth-1:0] target;
  } pipe_op_t;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_CORE,
    GEN_SOLVE,
    GEN_EXT,
    GEN_END
  } gen_state_e;

  // WALK
  gen_state_e                       gen_q;
  logic       [     EntryWidth-1:0] entry_q;
  logic       [       RowWidth-1:0] row_q;
  logic       [                1:0] solve_q;
  logic                             first_ext_q;
  logic       [     EntryWidth-1:0] row_end;  // first entry of the next row
  logic       [    ColumnWidth-1:0] entry_column;
  logic       [    ColumnWidth-1:0] info_columns;
  logic                             produce;
  logic                             walk;
  op_t                              walk_op;
  logic       [QueueCountWidth+1:0] in_flight;
  logic       [      GenStages-1:0] stage_valid;
  logic       [QueueCountWidth-1:0] queue_count;

  assign info_columns = base_graph ? ColumnWidth'(Bg2InfoColumns) : ColumnWidth'(Bg1InfoColumns);
  assign row_end = base_graph ? sfec_tables_pkg::Bg2RowStart[row_q+1'b1] :
      sfec_tables_pkg::Bg1RowStart[row_q+1'b1];
  assign entry_column = base_graph ? sfec_tables_pkg::Bg2Entry[Bg2EntryWidth'(entry_q)].column :
      sfec_tables_pkg::Bg1Entry[entry_q].column;

  always_comb begin
    in_flight = (QueueCountWidth + 2)'(queue_count);
    for (int unsigned stage = 0; stage < GenStages; stage++) begin
      in_flight = in_flight + (QueueCountWidth + 2)'(stage_valid[stage]);
    end
  end

  assign walk = (gen_q == GEN_CORE) || (gen_q == GEN_SOLVE) || (gen_q == GEN_EXT);
  assign produce = walk && (in_flight < (QueueCountWidth + 2)'(QueueDepth)) &&
      !((gen_q == GEN_CORE) && (entry_column >= info_columns));

  always_comb begin
    walk_op = '0;
    walk_op.column = entry_column;
    walk_op.target = info_columns + EncColumnWidth'(row_q);
    walk_op.core_row = row_q[1:0];
    case (gen_q)
      GEN_IDLE, GEN_END: walk_op.kind = OP_EXT;
      GEN_CORE: walk_op.kind = OP_CORE;
      GEN_SOLVE: begin
        walk_op.drain = (solve_q == 2'd0) || (solve_q == 2'd1);
        walk_op.negate = (solve_q == 2'd0);
        walk_op.no_shift = (solve_q == 2'd2) || (solve_q == 2'd3);
        case (solve_q)
          2'd0: walk_op.kind = OP_SOLVE0;
          2'd1: walk_op.kind = OP_SOLVE1;
          2'd2: walk_op.kind = OP_SOLVE2;
          default: walk_op.kind = OP_SOLVE3;
        endcase
      end
      GEN_EXT: begin
        walk_op.kind = OP_EXT;
        walk_op.drain = first_ext_q;
        walk_op.row_last = (entry_q == row_end - TwoEntries);
      end
      default: walk_op.kind = OP_EXT;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_q <= GEN_IDLE;
    end else if (start) begin
      gen_q <= GEN_CORE;
    end else begin
      case (gen_q)
        GEN_CORE: begin
          if (entry_q == row_end - 1'b1 && row_q == RowWidth'(CoreRows - 1) &&
              (produce || entry_column >= info_columns)) begin
            gen_q <= GEN_SOLVE;
          end
        end
        GEN_SOLVE: begin
          if (produce && solve_q == 2'd3)
            gen_q <= (rows == RowWidth'(CoreRows)) ? GEN_END : GEN_EXT;
        end
        GEN_EXT: begin
          if (produce && walk_op.row_last && row_q == rows - 1'b1) gen_q <= GEN_END;
        end
        GEN_END: begin
          if (done) gen_q <= GEN_IDLE;
        end
        GEN_IDLE: ;
        default:  gen_q <= GEN_IDLE;
      endcase
    end
  end

  // A core entry in a parity column is skipped without producing, one cycle each
  logic advance;

  assign advance = produce || ((gen_q == GEN_CORE) && (entry_column >= info_columns));

  always_ff @(posedge clk) begin
    if (start) begin
      entry_q     <= '0;
      row_q       <= '0;
      solve_q     <= '0;
      first_ext_q <= 1'b1;
    end else if (advance) begin
      case (gen_q)
        GEN_CORE: begin
          if (entry_q == row_end - 1'b1) row_q <= row_q + 1'b1;
          if (entry_q == row_end - 1'b1 && row_q == RowWidth'(CoreRows - 1)) begin
            entry_q <= base_graph ? Bg2EntryB : Bg1EntryB;
          end else begin
            entry_q <= entry_q + 1'b1;
          end
        end
        GEN_SOLVE: begin
          solve_q <= solve_q + 1'b1;
          if (solve_q == 2'd0) entry_q <= base_graph ? Bg2EntryA : Bg1EntryA;
          if (solve_q == 2'd3) begin
            entry_q <= base_graph ? sfec_tables_pkg::Bg2RowStart[CoreRows] :
                sfec_tables_pkg::Bg1RowStart[CoreRows];
          end
        end
        GEN_EXT: begin
          first_ext_q <= 1'b0;
          if (walk_op.row_last) begin
            entry_q <= row_end;
            row_q   <= row_q + 1'b1;
          end else begin
            entry_q <= entry_q + 1'b1;
          end
        end
        GEN_IDLE, GEN_END: ;
        default: ;
      endcase
    end
  end

  // SHIFT LOOKUP AND MODULO Z
  op_t [1:0] stage_op;
  logic [EntryWidth-1:0] stage_entry;
  op_t fetched;
  op_t reduced_payload;
  op_t reduced;
  op_t final_op_q;
  logic [ShiftWidth-1:0] reduced_shift;
  logic [ShiftWidth-1:0] table_shift;

  assign table_shift = base_graph ?
      sfec_tables_pkg::Bg2Entry[Bg2EntryWidth'(stage_entry)].shift[z_set] :
      sfec_tables_pkg::Bg1Entry[stage_entry].shift[z_set];

  always_comb begin
    fetched = stage_op[0];
    fetched.shift = fetched.no_shift ? '0 : table_shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[GenStages-2:0], produce};
    end
  end

  always_ff @(posedge clk) begin
    stage_op[0] <= walk_op;
    stage_entry <= entry_q;
    stage_op[1] <= fetched;
  end

  sfec_shift_modulo #(
      .ShiftWidth  (ShiftWidth),
      .ZWidth      (ZWidth),
      .PayloadWidth($bits(op_t)),
      .QuotientBits(QuotientBits),
      .Stages      (ReduceStages)
  ) u_modulo (
      .clk        (clk),
      .z          (z),
      .shift_in   (stage_op[1].shift),
      .payload_in (stage_op[1]),
      .shift_out  (reduced_shift),
      .payload_out(reduced_payload)
  );

  always_comb begin
    reduced = reduced_payload;
    reduced.shift = reduced_shift;
  end

  always_ff @(posedge clk) begin
    final_op_q <= reduced;
    if (reduced.negate && reduced.shift != '0) begin
      final_op_q.shift <= z - reduced.shift;
    end
  end

  // OP QUEUE
  logic queue_valid;
  logic queue_ready;
  // The rotation flags are spent before the queue
  /* verilator lint_off UNUSEDSIGNAL */
  op_t  head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pop;
  // The credit count keeps the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  sfec_fifo #(
      .Width($bits(op_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[GenStages-1]),
      .in_ready (queue_in_ready),
      .in_data  (final_op_q),
      .out_valid(queue_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queue_count)
  );

  // ISSUE
  // A pending result write takes the bank port ahead of any read.
  logic                          write_valid_q;
  logic     [EncColumnWidth-1:0] write_column_q;
  logic     [      NumLanes-1:0] write_data_q;
  logic     [               2:0] pipe_valid_q;
  pipe_op_t [               2:0] pipe_op_q;
  logic                          pipe_empty;
  logic                          reads;

  assign pipe_empty = (pipe_valid_q == '0) && !write_valid_q;
  assign queue_ready = !write_valid_q && (!head.drain || pipe_empty);
  assign pop = queue_valid && queue_ready;
  assign reads = (head.kind == OP_CORE) || (head.kind == OP_EXT);

  assign bank_en = write_valid_q || (pop && reads);
  assign bank_we = write_valid_q;
  assign bank_column = write_valid_q ? write_column_q : head.column;
  assign bank_wdata = write_data_q;

  // ROTATION
  logic [  NumLanes-1:0] lambda_q  [CoreRows];
  logic [  NumLanes-1:0] p0_q;
  logic [  NumLanes-1:0] p1_q;
  logic [  NumLanes-1:0] p3_q;
  logic [  NumLanes-1:0] acc_q;
  logic [  NumLanes-1:0] rotate_in;
  logic [  NumLanes-1:0] rotated;
  logic [ShiftWidth-1:0] shift_q;
  logic [ShiftWidth-1:0] shift_far;
  logic [ShiftWidth-1:0] limit;

  always_ff @(posedge clk) begin
    if (pop) shift_q <= head.shift;
  end

  assign shift_far = shift_q + LaneCount - z;
  assign limit = z - shift_q;

  always_comb begin
    case (pipe_op_q[0].kind)
      OP_SOLVE0: rotate_in = lambda_q[0] ^ lambda_q[1] ^ lambda_q[2] ^ lambda_q[3];
      OP_SOLVE1: rotate_in = p0_q;
      OP_CORE, OP_SOLVE2, OP_SOLVE3, OP_EXT: rotate_in = bank_rdata;
      default: rotate_in = bank_rdata;
    endcase
  end

  sfec_ldcore_shifter #(
      .Lanes(NumLanes),
      .Width(1)
  ) u_shifter (
      .clk       (clk),
      .data_in   (rotate_in),
      .pack      (PACK_ONE),
      .shift_near(shift_q),
      .shift_far (shift_far),
      .limit     (limit),
      .data_out  (rotated)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], pop};
    end
  end

  always_ff @(posedge clk) begin
    pipe_op_q[0] <= '{
        kind: head.kind,
        core_row: head.core_row,
        row_last: head.row_last,
        target: head.target
    };
    pipe_op_q[1] <= pipe_op_q[0];
    pipe_op_q[2] <= pipe_op_q[1];
  end

  // RESULTS
  pipe_op_t                result_op;
  logic                    result_valid;
  logic     [NumLanes-1:0] p1_new;
  logic     [NumLanes-1:0] p2_new;
  logic     [NumLanes-1:0] ext_new;

  assign result_op = pipe_op_q[2];
  assign result_valid = pipe_valid_q[2];
  assign p1_new = lambda_q[0] ^ rotated;
  assign p2_new = base_graph ? (lambda_q[1] ^ p1_q) : (lambda_q[2] ^ p3_q);
  assign ext_new = acc_q ^ rotated;

  always_ff @(posedge clk) begin
    if (start) begin
      for (int unsigned row = 0; row < CoreRows; row++) lambda_q[row] <= '0;
      acc_q <= '0;
    end else if (result_valid) begin
      case (result_op.kind)
        OP_CORE: lambda_q[result_op.core_row] <= lambda_q[result_op.core_row] ^ rotated;
        OP_SOLVE0: p0_q <= rotated;
        OP_SOLVE1: begin
          p1_q <= p1_new;
          p3_q <= lambda_q[3] ^ rotated;
        end
        OP_EXT: acc_q <= result_op.row_last ? '0 : ext_new;
        OP_SOLVE2, OP_SOLVE3: ;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= result_valid && ((result_op.kind != OP_CORE) &&
          ((result_op.kind != OP_EXT) || result_op.row_last));
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      case (result_op.kind)
        OP_SOLVE0: begin
          write_column_q <= info_columns;
          write_data_q   <= rotated;
        end
        OP_SOLVE1: begin
          write_column_q <= info_columns + 1'b1;
          write_data_q   <= p1_new;
        end
        OP_SOLVE2: begin
          write_column_q <= info_columns + TwoColumns;
          write_data_q   <= p2_new;
        end
        OP_SOLVE3: begin
          write_column_q <= info_columns + ThreeColumns;
          write_data_q   <= p3_q;
        end
        OP_CORE, OP_EXT: begin
          write_column_q <= result_op.target;
          write_data_q   <= ext_new;
        end
        default: begin
          write_column_q <= result_op.target;
          write_data_q   <= ext_new;
        end
      endcase
    end
  end

  // END OF BLOCK
  assign done = (gen_q == GEN_END) && (stage_valid == '0) && !queue_valid && pipe_empty;

endmodule
