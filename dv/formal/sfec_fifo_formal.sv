// Order, loss and duplication of one FIFO against a scoreboard that follows one chosen word.
module sfec_fifo_formal #(
    parameter string Design = "fifo",
    parameter int unsigned Width = 2,
    parameter int unsigned Depth = 3,
    parameter int unsigned Capacity = Depth,
    parameter int unsigned MaxWait = 0,
    parameter bit WriteBehind = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] free,
    input logic [31:0] choice
);

  localparam int unsigned SeqWidth = 4;
  localparam int unsigned WaitWidth = 4;

  typedef logic [SeqWidth-1:0] seq_t;

  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;

  assign in_valid  = free[0];
  assign out_ready = free[1];
  assign in_data   = free[2+:Width];

  // DESIGN
  if (Design == "fifo") begin : g_fifo
    logic [$clog2(Depth+1)-1:0] count;

    sfec_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else if (Design == "ram_fifo") begin : g_ram_fifo
    logic [$clog2(Depth+4)-1:0] count;

    sfec_ram_fifo #(
        .Width      (Width),
        .Depth      (Depth),
        .WriteBehind(WriteBehind)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_skid
    sfec_skid #(
        .Width(Width)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
  end

  // SCOREBOARD
  // Words are numbered as they enter and leave. The word numbered watch is kept, and
  // whatever leaves under that number must equal it.
  logic                 push;
  logic                 pop;
  seq_t                 watch;
  seq_t                 in_seq_q;
  seq_t                 out_seq_q;
  seq_t                 pending;
  logic [    Width-1:0] watch_data_q;
  logic [WaitWidth-1:0] wait_q;
  logic                 start_q = 1'b1;

  assign push    = in_valid && in_ready;
  assign pop     = out_valid && out_ready;
  assign watch   = choice[SeqWidth-1:0];
  assign pending = in_seq_q - out_seq_q;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    if (!rst_n) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
      wait_q    <= '0;
    end else begin
      in_seq_q  <= in_seq_q + seq_t'(push);
      out_seq_q <= out_seq_q + seq_t'(pop);
      wait_q    <= (pending != '0 && !out_valid) ? wait_q + 1'b1 : '0;
    end
    if (push && in_seq_q == watch) watch_data_q <= in_data;
  end

  // ENVIRONMENT
  logic [31:0] choice_q;

  always_ff @(posedge clk) choice_q <= choice;

  always_comb begin
    if (start_q) assume (!rst_n);
    if (!start_q && rst_n) assume (choice == choice_q);
  end

  // PROPERTIES
  // Pops never pass pushes, the word popped under the watched number is the one pushed
  // under it, and a held word is offered after at most MaxWait cycles.
  always_ff @(posedge clk) begin
    if (rst_n && !start_q) begin
      assert (!pop || pending != '0);
      assert (!(pop && out_seq_q == watch) || out_data == watch_data_q);
      assert (pending <= seq_t'(Capacity));
      assert (wait_q <= WaitWidth'(MaxWait));
    end
  end

`ifndef FORMAL
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pending != '0)
  else $error("word popped that was never pushed");

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && out_seq_q == watch |->
      out_data == watch_data_q)
  else $error("popped word differs from the word pushed under its number");

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= seq_t'(Capacity))
  else $error("more words held than the depth");

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) (pending != '0 && !out_valid)
      [* MaxWait + 1] |-> 1'b0)
  else $error("held word not offered in time");
`endif

endmodule
