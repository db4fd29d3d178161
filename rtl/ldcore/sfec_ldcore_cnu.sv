// Check-node units of all lanes: variable messages, two minima, index and signs per row.
module sfec_ldcore_cnu
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    localparam int unsigned QAddrWidth = $clog2(NumSlots * MaxDegree),
    localparam int unsigned RowAddrWidth = $clog2(MaxRows)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // ROTATED APP VALUES
    input  logic                          valid,
    input  logic       [   SlotWidth-1:0] slot,
    input  logic       [ DegreeWidth-1:0] index,
    input  logic       [    RowWidth-1:0] row,
    input  logic                          first,
    input  logic                          last,
    input  logic                          fresh,
    input  app_t       [       Lanes-1:0] app,
    input  cn_record_t [       Lanes-1:0] record,       // old messages of the row
    // Q BUFFER WRITE
    output logic                          q_we,
    output logic       [  QAddrWidth-1:0] q_addr,
    output q_entry_t   [       Lanes-1:0] q_data,
    // CHECK-NODE STORE WRITE
    output logic                          cn_we,
    output logic       [RowAddrWidth-1:0] cn_addr,
    output cn_record_t [       Lanes-1:0] cn_data,
    // FINALIZED LAYER
    output logic                          final_valid,
    output logic       [   SlotWidth-1:0] final_slot,
    output cn_final_t  [       Lanes-1:0] final_data
);

  typedef struct packed {
    app_mag_t               min1;
    app_mag_t               min2;
    logic [DegreeWidth-1:0] index;
    logic                   parity;
    logic [MaxDegree-1:0]   signs;
  } running_t;

  // VARIABLE MESSAGES
  q_entry_t [Lanes-1:0] q_next;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      msg_mag_t magnitude;
      sum_t old_message;
      magnitude = (index == record[lane].index) ? record[lane].mag2 : record[lane].mag1;
      if (fresh) begin
        old_message = '0;
      end else begin
        old_message = message_value(record[lane].signs[index], magnitude);
      end
      q_next[lane].q = sat_app(widen(app[lane]) - old_message);
      q_next[lane].old_sign = negative(app[lane]);
    end
  end

  logic                   valid_q;
  logic [  SlotWidth-1:0] slot_q;
  logic [DegreeWidth-1:0] index_q;
  logic [   RowWidth-1:0] row_q;
  logic                   first_q;
  logic                   last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_q  <= slot;
    index_q <= index;
    row_q   <= row;
    first_q <= first;
    last_q  <= last;
    q_data  <= q_next;
  end

  // Q BUFFER
  assign q_we   = valid_q;
  assign q_addr = QAddrWidth'(slot_q) * QAddrWidth'(MaxDegree) + QAddrWidth'(index_q);

  // MINIMA, INDEX AND SIGNS
  running_t [Lanes-1:0] running;
  running_t [Lanes-1:0] running_next;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      running_t start;
      app_mag_t magnitude;
      logic     sign;
      if (first_q) begin
        start.min1   = app_mag_t'(AppMax);
        start.min2   = app_mag_t'(AppMax);
        start.index  = '0;
        start.parity = 1'b0;
        start.signs  = '0;
      end else begin
        start = running[lane];
      end
      sign = negative(q_data[lane].q);
      magnitude = magnitude_of(q_data[lane].q);
      running_next[lane] = start;
      running_next[lane].parity = start.parity ^ sign;
      running_next[lane].signs[index_q] = sign;
      if (magnitude < start.min1) begin
        running_next[lane].min1  = magnitude;
        running_next[lane].min2  = start.min1;
        running_next[lane].index = index_q;
      end else if (magnitude < start.min2) begin
        running_next[lane].min2 = magnitude;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      running <= running_next;
    end
  end

  // FINALIZE
  logic                 finalize_q;
  logic [SlotWidth-1:0] final_slot_q;
  logic [ RowWidth-1:0] final_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finalize_q <= 1'b0;
    end else begin
      finalize_q <= valid_q && last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q && last_q) begin
      final_slot_q <= slot_q;
      final_row_q  <= row_q;
    end
  end

  // The running state still holds the finished row in this cycle; a following layer's first
  // circulant overwrites it only at the end of the cycle.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      cn_data[lane].mag1 = normalize(running[lane].min1);
      cn_data[lane].mag2 = normalize(running[lane].min2);
      cn_data[lane].index = running[lane].index;
      cn_data[lane].signs = running[lane].signs ^ {MaxDegree{running[lane].parity}};
      final_data[lane].mag1 = cn_data[lane].mag1;
      final_data[lane].mag2 = cn_data[lane].mag2;
      final_data[lane].index = running[lane].index;
      final_data[lane].parity = running[lane].parity;
    end
  end

  assign cn_we       = finalize_q;
  assign cn_addr     = final_row_q;
  assign final_valid = finalize_q;
  assign final_slot  = final_slot_q;

endmodule
