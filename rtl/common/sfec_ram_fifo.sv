// First-word fall-through FIFO in a RAM wrapper with a three-entry flop head.
module sfec_ram_fifo #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    parameter int unsigned GroupWidth = 0,  // zero for one plain RAM
    parameter int unsigned GroupDepth = Depth,
    parameter bit WriteBehind = 1'b0,  // registers the write a cycle before the RAM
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
  logic                      ram_we;
  logic [  PointerWidth-1:0] ram_waddr;
  logic [         Width-1:0] ram_wdata;
  logic [         Width-1:0] ram_rdata;
  logic [         Width-1:0] read_data;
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

  // WRITE-BEHIND REGISTER
  // A grouped RAM registers its inputs on the falling edge, which leaves half a cycle to
  // a writer whose data come from deep logic. The write-behind register gives that path a
  // whole cycle, and the entry reaches the RAM a cycle after its push. A read issued in
  // the cycle after the push meets that write at the same edge, so it takes the entry
  // from a bypass register instead and the FIFO keeps its cycle counts.
  if (WriteBehind) begin : g_write_behind
    logic                    write_pending_q;
    logic [PointerWidth-1:0] write_address_q;
    logic [       Width-1:0] write_data_q;
    logic                    bypass_q;
    logic [       Width-1:0] bypass_data_q;
    logic                    bypass;

    assign bypass = read_issue && write_pending_q && (read_pointer_q == write_address_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pending_q <= 1'b0;
        bypass_q <= 1'b0;
      end else begin
        write_pending_q <= push;
        bypass_q <= bypass;
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        write_address_q <= write_pointer_q;
        write_data_q <= in_data;
      end
      if (bypass) begin
        bypass_data_q <= write_data_q;
      end
    end

    assign ram_we    = write_pending_q;
    assign ram_waddr = write_address_q;
    assign ram_wdata = write_data_q;
    assign read_data = bypass_q ? bypass_data_q : ram_rdata;

  end else begin : g_direct_write
    assign ram_we    = push;
    assign ram_waddr = write_pointer_q;
    assign ram_wdata = in_data;
    assign read_data = ram_rdata;
  end

  // STORAGE
  // The read enable and both addresses come from registers, which a grouped RAM needs for
  // its half-cycle input paths
  if (GroupWidth == 0) begin : g_plain
    sfec_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk  (clk),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(ram_wdata),
        .re   (read_issue),
        .raddr(read_pointer_q),
        .rdata(ram_rdata)
    );
  end else begin : g_grouped
    sfec_ram_1r1w_grouped #(
        .Width     (Width),
        .Depth     (Depth),
        .GroupWidth(GroupWidth),
        .GroupDepth(GroupDepth)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(ram_wdata),
        .re   (read_issue),
        .raddr(read_pointer_q),
        .rdata(ram_rdata)
    );
  end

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
      .in_data  (read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (head_count)
  );

  assign count = stored_q + CountWidth'(read_pending_q) + CountWidth'(head_count);

endmodule
