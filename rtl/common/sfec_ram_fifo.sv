// First-word fall-through FIFO in an sfec_ram_1r1w with a three-entry flop head.
module sfec_ram_fifo #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned CountWidth = $clog2(Depth + 4)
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
  localparam int unsigned HeadDepth = 3;
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);

  logic [  PointerWidth-1:0] write_pointer_q;
  logic [  PointerWidth-1:0] read_pointer_q;
  logic [    CountWidth-1:0] stored_q;  // entries in the RAM not yet read out
  logic                      read_pending_q;
  logic                      push;
  logic                      read_issue;
  logic [         Width-1:0] ram_rdata;
  // The read rule below leaves room in the head for every read result
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      head_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HeadCountWidth-1:0] head_count;

  assign in_ready = (stored_q != FullCount);
  assign push = in_valid && in_ready;

  // A RAM read is issued only when its result has a place in the head. Three head entries
  // let reads stream at one a cycle without looking at out_ready.
  assign read_issue = (stored_q != '0)
      && ((HeadCountWidth + 1)'(head_count) + (HeadCountWidth + 1)'(read_pending_q)
      < (HeadCountWidth + 1)'(HeadDepth));

  // STORAGE
  sfec_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(write_pointer_q),
      .wdata(in_data),
      .re   (read_issue),
      .raddr(read_pointer_q),
      .rdata(ram_rdata)
  );

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !read_issue) begin
        stored_q <= stored_q + 1'b1;
      end else if (read_issue && !push) begin
        stored_q <= stored_q - 1'b1;
      end
      read_pending_q <= read_issue;
    end
  end

  // HEAD
  sfec_fifo #(
      .Width(Width),
      .Depth(HeadDepth)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      .in_ready (head_ready),
      .in_data  (ram_rdata),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (head_count)
  );

  assign count = stored_q + CountWidth'(read_pending_q) + CountWidth'(head_count);

endmodule
