// Flat-port wrapper of sfec_pscl for the C++ testbench.
module tb_pscl
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter int unsigned Lanes    = DefaultLanes,
    parameter int unsigned MaxLog2N = DefaultMaxLog2N
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    output logic                                   in_ready,
    input  logic [          $bits(polar_cw_t)-1:0] in_cw,
    input  logic [PolarBeatPositions*LlrWidth-1:0] in_llr,
    input  logic [       PolarBeatPositions*2-1:0] in_kind,
    input  logic                                   in_last,
    output logic                                   out_valid,
    input  logic                                   out_ready,
    output logic [            PolarResultBits-1:0] out_bits,
    output logic                                   out_last,
    output logic                                   out_crc_ok,
    output logic [            PathMetricWidth-1:0] out_metric,
    output logic [                            3:0] out_crc_paths
);

  sfec_polar_if pol ();

  assign pol.in_valid = in_valid;
  assign in_ready = pol.in_ready;
  assign pol.in_cw = polar_cw_t'(in_cw);
  assign pol.in_llr = in_llr;
  assign pol.in_kind = in_kind;
  assign pol.in_last = in_last;

  assign out_valid = pol.out_valid;
  assign pol.out_ready = out_ready;
  assign out_bits = pol.out_bits;
  assign out_last = pol.out_last;
  assign out_crc_ok = pol.out_crc_ok;
  assign out_metric = pol.out_metric;
  assign out_crc_paths = pol.out_crc_paths;

  sfec_pscl #(
      .Lanes   (Lanes),
      .MaxLog2N(MaxLog2N)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .pol  (pol)
  );

endmodule
