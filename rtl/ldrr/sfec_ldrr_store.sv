// Double-buffered accumulation store, even and odd words in separate 1R1W banks.
module sfec_ldrr_store
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic clear_half,

    // ACCUMULATION PORT
    input  logic                            acc_read_half,
    input  logic   [1:0]                    acc_re,
    input  logic   [1:0][BankAddrWidth-1:0] acc_raddr,
    output logic   [1:0]                    acc_written,
    output lanes_t [1:0]                    acc_rdata,
    input  logic                            acc_write_half,
    input  logic   [1:0]                    acc_we,
    input  logic   [1:0][BankAddrWidth-1:0] acc_waddr,
    input  lanes_t [1:0]                    acc_wdata,

    // READ-OUT PORT
    input  logic                            out_half,
    input  logic   [1:0]                    out_re,
    input  logic   [1:0][BankAddrWidth-1:0] out_raddr,
    output logic   [1:0]                    out_written,
    output lanes_t [1:0]                    out_rdata
);

  localparam int unsigned WordBits = WordLanes * LlrWidth;
  localparam int unsigned GroupBits = 64;  // one column of macros

  // WRITTEN FLAGS
  // One flag per word replaces a clearing pass, so a word read before its first write in the
  // current block counts as zero.
  logic [1:0][1:0][BankWords-1:0] written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (clear && clear_half == (half != 0)) begin
            written_q[half][bank] <= '0;
          end else if (acc_we[bank] && acc_write_half == (half != 0)) begin
            written_q[half][bank][acc_waddr[bank]] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_flag
    assign acc_written[bank] = written_q[acc_read_half][bank][acc_raddr[bank]];
    assign out_written[bank] = written_q[out_half][bank][out_raddr[bank]];
  end

  // BANKS
  logic              acc_read_half_q;
  logic              out_half_q;
  lanes_t [1:0][1:0] bank_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_read_half_q <= 1'b0;
      out_half_q <= 1'b0;
    end else begin
      if (|acc_re) begin
        acc_read_half_q <= acc_read_half;
      end
      if (|out_re) begin
        out_half_q <= out_half;
      end
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic                     acc_read;
      logic                     out_read;
      logic [BankAddrWidth-1:0] read_address;
      logic [     WordBits-1:0] read_data;

      assign acc_read = acc_re[bank] && (acc_read_half == (half != 0));
      assign out_read = out_re[bank] && (out_half == (half != 0));
      assign read_address = acc_read ? acc_raddr[bank] : out_raddr[bank];
      assign bank_rdata[half][bank] = lanes_t'(read_data);

      // One group per column of tiles, each with its own input registers, so no flop
      // drives more than four macro pins
      sfec_ram_1r1w_grouped #(
          .Width     (WordBits),
          .Depth     (BankWords),
          .GroupWidth(GroupBits)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (acc_we[bank] && (acc_write_half == (half != 0))),
          .waddr(acc_waddr[bank]),
          .wdata(WordBits'(acc_wdata[bank])),
          .re   (acc_read || out_read),
          .raddr(read_address),
          .rdata(read_data)
      );
    end
  end

  assign acc_rdata = bank_rdata[acc_read_half_q];
  assign out_rdata = bank_rdata[out_half_q];

endmodule
