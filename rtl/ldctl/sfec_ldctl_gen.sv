// Circulant generator of one engine: row order, shift lookup and reduction modulo Z.
module sfec_ldctl_gen
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // GROUP
    input  logic                       start,
    input  logic                       flush,
    input  logic                       base_graph,
    input  logic       [ZSetWidth-1:0] z_set,
    input  logic       [   ZWidth-1:0] z,
    input  logic       [ RowWidth-1:0] rows,
    input  logic       [IterWidth-1:0] max_iter,
    // SCHEDULE
    output logic                       out_valid,
    input  logic                       out_ready,
    output circulant_t                 out_data
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  localparam int unsigned ReduceStages = 3;
  localparam int unsigned Stages = ReduceStages + 2;
  localparam int unsigned QuotientBits = 8;  // shifts are below 384 and Z at least 2
  localparam int unsigned EntryWidth = sfec_tables_pkg::EntryIndexWidth;
  localparam int unsigned Bg2EntryWidth = $clog2(sfec_tables_pkg::Bg2Entries);

  // ROW WALK
  logic                   active;
  logic [  IterWidth-1:0] iteration;
  logic [   RowWidth-1:0] row;
  logic [DegreeWidth-1:0] position;
  logic [  SlotWidth-1:0] slot;
  logic [DegreeWidth-1:0] degree;
  logic                   row_end;
  logic                   iteration_end;
  logic                   produce;
  logic [   QueueWidth:0] queue_count;
  logic [     Stages-1:0] stage_valid;
  logic [ QueueWidth+1:0] in_flight;

  assign degree = base_graph ? sfec_tables_pkg::Bg2RowDegree[row] :
      sfec_tables_pkg::Bg1RowDegree[row];
  assign row_end = (position == degree - 1'b1);
  assign iteration_end = row_end && (row == rows - 1'b1);

  always_comb begin
    in_flight = (QueueWidth + 2)'(queue_count);
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      in_flight = in_flight + (QueueWidth + 2)'(stage_valid[stage]);
    end
  end

  assign produce = active && !flush && (in_flight < (QueueWidth + 2)'(QueueDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active    <= 1'b0;
      iteration <= '0;
      row       <= '0;
      position  <= '0;
      slot      <= '0;
    end else if (start) begin
      active    <= 1'b1;
      iteration <= IterWidth'(1);
      row       <= '0;
      position  <= '0;
      slot      <= '0;
    end else if (flush) begin
      active <= 1'b0;
    end else if (produce) begin
      position <= row_end ? '0 : position + 1'b1;
      if (row_end) begin
        slot <= (slot == SlotWidth'(NumSlots - 1)) ? '0 : slot + 1'b1;
        row  <= iteration_end ? '0 : row + 1'b1;
      end
      if (iteration_end) begin
        iteration <= iteration + 1'b1;
        if (iteration == max_iter) begin
          active <= 1'b0;
        end
      end
    end
  end

  // ORDER LOOKUP
  circulant_t lookup;
  logic [EntryWidth-1:0] entry_index;

  always_comb begin
    lookup = '0;
    if (base_graph) begin
      entry_index = sfec_tables_pkg::Bg2RowStart[row] +
          EntryWidth'(sfec_order_pkg::Bg2ReadEntry[row][position]);
      lookup.write_position = sfec_order_pkg::Bg2WritePosition[row][position];
    end else begin
      entry_index = sfec_tables_pkg::Bg1RowStart[row] +
          EntryWidth'(sfec_order_pkg::Bg1ReadEntry[row][position]);
      lookup.write_position = sfec_order_pkg::Bg1WritePosition[row][position];
    end
    lookup.index = position;
    lookup.degree = degree;
    lookup.row = row;
    lookup.slot = slot;
    lookup.iteration = iteration;
    lookup.first = (position == '0);
    lookup.last = row_end;
    lookup.iteration_last = iteration_end;
  end

  // SHIFT LOOKUP AND MODULO Z
  circulant_t [1:0] stage_data;
  logic [EntryWidth-1:0] stage_entry;
  circulant_t fetched;
  circulant_t reduced_payload;
  circulant_t reduced;
  logic [ShiftWidth-1:0] reduced_shift;
  sfec_tables_pkg::bg_entry_t entry;

  always_comb begin
    entry = base_graph ? sfec_tables_pkg::Bg2Entry[Bg2EntryWidth'(stage_entry)] :
        sfec_tables_pkg::Bg1Entry[stage_entry];
    fetched = stage_data[0];
    fetched.column = entry.column;
    fetched.shift = entry.shift[z_set];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], produce};
    end
  end

  always_ff @(posedge clk) begin
    stage_data[0] <= lookup;
    stage_entry   <= entry_index;
    stage_data[1] <= fetched;
  end

  sfec_shift_modulo #(
      .ShiftWidth  (ShiftWidth),
      .ZWidth      (ZWidth),
      .PayloadWidth($bits(circulant_t)),
      .QuotientBits(QuotientBits),
      .Stages      (ReduceStages)
  ) u_modulo (
      .clk        (clk),
      .z          (z),
      .shift_in   (stage_data[1].shift),
      .payload_in (stage_data[1]),
      .shift_out  (reduced_shift),
      .payload_out(reduced_payload)
  );

  always_comb begin
    reduced = reduced_payload;
    reduced.shift = reduced_shift;
  end

  // QUEUE
  circulant_t [QueueDepth-1:0] queue;
  logic [QueueWidth-1:0] head;
  logic [QueueWidth-1:0] tail;
  logic push;
  logic pop;

  assign push = stage_valid[Stages-1];
  assign pop = out_valid && out_ready;
  assign out_valid = (queue_count != '0);
  assign out_data = queue[head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head        <= '0;
      tail        <= '0;
      queue_count <= '0;
    end else if (flush) begin
      head        <= '0;
      tail        <= '0;
      queue_count <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      queue_count <= queue_count + (QueueWidth + 1)'(push) - (QueueWidth + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[tail] <= reduced;
    end
  end

endmodule
