// Circulant generator of one engine: row order, shift lookup and reduction modulo Z.
module sfec_ldctl_gen
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // BLOCK
    input  logic                      start,
    input  logic                      flush,
    input  logic                      base_graph,
    input  logic       [ZSetWidth-1:0] z_set,
    input  logic       [   ZWidth-1:0] z,
    input  logic       [ RowWidth-1:0] rows,
    input  logic       [IterWidth-1:0] max_iter,
    // SCHEDULE
    output logic                      out_valid,
    input  logic                      out_ready,
    output circulant_t                out_data
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  localparam int unsigned ReduceStages = 3;
  localparam int unsigned QuotientBits = 8;  // shifts are below 384 and Z at least 2
  localparam int unsigned WideWidth = ShiftWidth + QuotientBits;

  // SHIFT TABLE ACCESS
  function automatic logic [ShiftWidth-1:0] shift_value(logic graph, logic [ZSetWidth-1:0] set,
                                                        logic [RowWidth-1:0] row,
                                                        logic [ColumnWidth-1:0] column);
    if (graph) begin
      return sfec_tables_pkg::Bg2Shift[set][row][column];
    end
    return sfec_tables_pkg::Bg1Shift[set][row][column];
  endfunction

  // ROW WALK
  logic                   active;
  logic [IterWidth-1:0]   iteration;
  logic [RowWidth-1:0]    row;
  logic [DegreeWidth-1:0] position;
  logic [SlotWidth-1:0]   slot;
  logic [DegreeWidth-1:0] degree;
  logic                   row_end;
  logic                   iteration_end;
  logic                   produce;
  logic [QueueWidth:0]    queue_count;
  logic [ReduceStages:0]  stage_valid;
  logic [QueueWidth:0]    in_flight;

  assign degree = base_graph ? sfec_order_pkg::Bg2Degree[row] : sfec_order_pkg::Bg1Degree[row];
  assign row_end = (position == degree - 1'b1);
  assign iteration_end = row_end && (row == rows - 1'b1);

  always_comb begin
    in_flight = queue_count;
    for (int unsigned stage = 0; stage <= ReduceStages; stage++) begin
      in_flight = in_flight + (QueueWidth + 1)'(stage_valid[stage]);
    end
  end

  assign produce = active && !flush && (in_flight < (QueueWidth + 1)'(QueueDepth));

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

  always_comb begin
    lookup = '0;
    if (base_graph) begin
      lookup.column = sfec_order_pkg::Bg2ReadColumn[row][position];
      lookup.write_position = sfec_order_pkg::Bg2WritePosition[row][position];
    end else begin
      lookup.column = sfec_order_pkg::Bg1ReadColumn[row][position];
      lookup.write_position = sfec_order_pkg::Bg1WritePosition[row][position];
    end
    lookup.shift = shift_value(base_graph, z_set, row, lookup.column);
    lookup.index = position;
    lookup.degree = degree;
    lookup.row = row;
    lookup.slot = slot;
    lookup.iteration = iteration;
    lookup.first = (position == '0);
    lookup.last = row_end;
    lookup.iteration_last = iteration_end;
  end

  // MODULO Z
  // Restoring reduction by Z times 128 down to Z, three steps per stage.
  circulant_t [ReduceStages:0] stage_data;
  circulant_t [ReduceStages:0] reduced;

  always_comb begin
    for (int unsigned stage = 0; stage <= ReduceStages; stage++) begin
      reduced[stage] = stage_data[stage];
    end
    for (int unsigned step = 0; step < QuotientBits; step++) begin
      int unsigned stage;
      logic [WideWidth-1:0] multiple;
      stage = step / 3;
      multiple = WideWidth'(z) << (QuotientBits - 1 - step);
      if (WideWidth'(reduced[stage].shift) >= multiple) begin
        reduced[stage].shift = ShiftWidth'(WideWidth'(reduced[stage].shift) - multiple);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[ReduceStages-1:0], produce};
    end
  end

  always_ff @(posedge clk) begin
    stage_data[0] <= lookup;
    for (int unsigned stage = 1; stage <= ReduceStages; stage++) begin
      stage_data[stage] <= reduced[stage-1];
    end
  end

  // QUEUE
  circulant_t [QueueDepth-1:0] queue;
  logic [QueueWidth-1:0] head;
  logic [QueueWidth-1:0] tail;
  logic push;
  logic pop;

  assign push = stage_valid[ReduceStages];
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
      queue[tail] <= stage_data[ReduceStages];
    end
  end

endmodule
