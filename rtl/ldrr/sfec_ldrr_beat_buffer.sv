// Buffer for returned LLR beats, sized by the read credits of the burst issue stage.
module sfec_ldrr_beat_buffer #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  localparam int unsigned OutputDepth = 3;
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1);

  logic [ AddrWidth-1:0] write_pointer_q;
  logic [ AddrWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] stored_q;
  logic                  read_pending_q;
  logic                  read;
  logic [     Width-1:0] read_data;
  logic [OutputCountWidth-1:0] output_count;

  // STORAGE
  sfec_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .we   (in_valid),
      .waddr(write_pointer_q),
      .wdata(in_data),
      .re   (read),
      .raddr(read_pointer_q),
      .rdata(read_data)
  );

  // The output queue absorbs the read latency, so a read is issued only with room for it
  assign read = (stored_q != '0) &&
                (output_count + OutputCountWidth'(read_pending_q) < OutputCountWidth'(OutputDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
    end else begin
      if (in_valid) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      stored_q <= stored_q + CountWidth'(in_valid) - CountWidth'(read);
      read_pending_q <= read;
    end
  end

  // OUTPUT QUEUE
  // Reads are issued only with room, so the queue is never full
  /* verilator lint_off PINCONNECTEMPTY */
  sfec_fifo #(
      .Width(Width),
      .Depth(OutputDepth)
  ) u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      .in_ready (),
      .in_data  (read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (output_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
