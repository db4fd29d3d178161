// Gate-level reset from an unknown state, for Icarus with the ASAP7 cell models.
`timescale 1ns / 10ps

module sfec_gate_reset_tb;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;
  localparam logic [11:0] IdAddress = 12'h000;
  localparam logic [31:0] IdValue = 32'h5FEC0001;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  logic [ 11:0] s_axil_awaddr = '0;
  logic         s_axil_awvalid = 1'b0;
  wire          s_axil_awready;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  wire          s_axil_wready;
  wire  [  1:0] s_axil_bresp;
  wire          s_axil_bvalid;
  logic         s_axil_bready = 1'b1;
  logic [ 11:0] s_axil_araddr = '0;
  logic         s_axil_arvalid = 1'b0;
  wire          s_axil_arready;
  wire  [ 31:0] s_axil_rdata;
  wire  [  1:0] s_axil_rresp;
  wire          s_axil_rvalid;
  logic         s_axil_rready = 1'b1;

  wire  [  3:0] m_axi_awid;
  wire  [ 39:0] m_axi_awaddr;
  wire  [  7:0] m_axi_awlen;
  wire  [  2:0] m_axi_awsize;
  wire  [  1:0] m_axi_awburst;
  wire          m_axi_awvalid;
  logic         m_axi_awready = 1'b1;
  wire  [511:0] m_axi_wdata;
  wire  [ 63:0] m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  logic         m_axi_wready = 1'b1;
  logic [  3:0] m_axi_bid = '0;
  logic [  1:0] m_axi_bresp = '0;
  logic         m_axi_bvalid = 1'b0;
  wire          m_axi_bready;
  wire  [  3:0] m_axi_arid;
  wire  [ 39:0] m_axi_araddr;
  wire  [  7:0] m_axi_arlen;
  wire  [  2:0] m_axi_arsize;
  wire  [  1:0] m_axi_arburst;
  wire          m_axi_arvalid;
  logic         m_axi_arready = 1'b1;
  logic [  3:0] m_axi_rid = '0;
  logic [511:0] m_axi_rdata = '0;
  logic [  1:0] m_axi_rresp = '0;
  logic         m_axi_rlast = 1'b0;
  logic         m_axi_rvalid = 1'b0;
  wire          m_axi_rready;

  wire  [  3:0] irq;

  int           errors = 0;
  int           cycle = 0;

  sfec_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  always #1.5 clk = ~clk;

  // CHECKS
  // The valids that the interface specification holds low in reset, then every control output
  wire [ 4:0] held_low = {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, s_axil_bvalid, s_axil_rvalid};
  wire [ 2:0] lite_ready = {s_axil_awready, s_axil_wready, s_axil_arready};
  wire [13:0] control = {held_low, lite_ready, m_axi_bready, m_axi_rready, irq};

  task automatic expect_known(input string when);
    if ($isunknown(control)) begin
      $display("FAIL cycle %0d %s: valids %b, AXI4-Lite readies %b, BREADY %b, RREADY %b, irq %b",
               cycle, when, held_low, lite_ready, m_axi_bready, m_axi_rready, irq);
      errors++;
    end
  endtask

  task automatic expect_value(input string what, input logic [31:0] seen,
                              input logic [31:0] wanted);
    if (seen !== wanted) begin
      $display("FAIL cycle %0d: %s is %h, expected %h", cycle, what, seen, wanted);
      errors++;
    end
  endtask

  // Sample just before the rising edge, when the outputs have settled.
  task automatic next_cycle();
    @(posedge clk);
    cycle++;
    #1.4;
  endtask

  // SEQUENCE
  initial begin
    int waited;
    next_cycle();
    repeat (ResetCycles) begin
      next_cycle();
      expect_known("in reset");
      expect_value("valids in reset", 32'(held_low), 0);
      expect_value("AXI4-Lite readies in reset", 32'(lite_ready), 0);
    end
    $display("reset held for %0d cycles from an unknown state", ResetCycles);

    rst_n = 1'b1;
    repeat (IdleCycles) begin
      next_cycle();
      expect_known("after reset");
      expect_value("valids after reset", 32'(held_low), 0);
      expect_value("BREADY and RREADY after reset", 32'({m_axi_bready, m_axi_rready}), 3);
      expect_value("irq after reset", 32'(irq), 0);
    end

    // The address is taken on the edge after ARREADY is seen, and ARVALID drops after it.
    s_axil_araddr = IdAddress;
    s_axil_arvalid = 1'b1;
    waited = 0;
    do begin
      next_cycle();
      expect_known("in the ID read");
      waited++;
    end while (s_axil_arready !== 1'b1 && waited < 100);
    @(posedge clk);
    #0.1 s_axil_arvalid = 1'b0;
    #1.3;
    cycle++;
    while (s_axil_rvalid !== 1'b1 && waited < 100) begin
      next_cycle();
      expect_known("in the ID read");
      waited++;
    end
    expect_value("ID register", s_axil_rdata, IdValue);
    expect_value("ID read response", 32'(s_axil_rresp), 0);
    next_cycle();
    expect_known("after the ID read");

    if (errors == 0)
      $display("PASS gate-level reset: every control output known after %0d cycles", cycle);
    else $display("FAIL gate-level reset: %0d errors", errors);
    $finish;
  end

endmodule
