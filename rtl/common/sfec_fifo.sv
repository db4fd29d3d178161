// First-word fall-through FIFO built from flops.
module sfec_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     Width-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     Width-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned PointerWidth = unsigned'((Depth > 1) ? $clog2(Depth) : 1);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  // Packed storage keeps synthesis from treating the entries as a memory
  logic [Depth-1:0][Width-1:0] storage_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready = (count_q != FullCount);
  assign out_valid = (count_q != '0);
  assign out_data = storage_q[read_pointer_q];
  assign count = count_q;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_pointer_q] <= in_data;
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

endmodule
