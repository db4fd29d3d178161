// Decode span of each engine, from its first decode read to its last write decision.
module sfec_probe_span
  import sfec_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic [NumEngines-1:0]             read,     // decode read
    input logic [NumEngines-1:0]             write,    // write decision
    input logic [NumEngines-1:0]             readout,  // hard-decision read
    input logic [NumEngines-1:0]             single,   // one unpacked block in the bank
    input logic [NumEngines-1:0][ZWidth-1:0] z
);

  import "DPI-C" function void sfec_decode_span(
    input int engine,
    input int cycles,
    input int z,
    input int single
  );

  logic [31:0] cycle_q;
  logic [NumEngines-1:0] active_q;
  logic [NumEngines-1:0] single_q;
  logic [NumEngines-1:0][ZWidth-1:0] z_q;
  logic [NumEngines-1:0][31:0] first_q;
  logic [NumEngines-1:0][31:0] last_q;

  // The first read-out of a decode closes its span
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      active_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      for (int engine = 0; engine < int'(NumEngines); engine++) begin
        if (read[engine] && !active_q[engine]) begin
          active_q[engine] <= 1'b1;
          first_q[engine]  <= cycle_q;
          single_q[engine] <= single[engine];
          z_q[engine]      <= z[engine];
        end
        if (write[engine]) last_q[engine] <= cycle_q;
        if (readout[engine] && active_q[engine]) begin
          active_q[engine] <= 1'b0;
          sfec_decode_span(engine, int'(last_q[engine] - first_q[engine] + 32'd1),
                           int'(z_q[engine]), int'(single_q[engine]));
        end
      end
    end
  end

endmodule

bind sfec_ldctl sfec_probe_span u_probe_span (
    .clk    (clk),
    .rst_n  (rst_n),
    .read   ({eng1.rd_valid && !eng1.rd_readout, eng0.rd_valid && !eng0.rd_readout}),
    .write  ({eng1.wr_valid, eng0.wr_valid}),
    .readout({eng1.rd_valid && eng1.rd_readout, eng0.rd_valid && eng0.rd_readout}),
    .single ({eng1.pack == sfec_ld_pkg::PACK_ONE, eng0.pack == sfec_ld_pkg::PACK_ONE}),
    .z      ({eng1.z, eng0.z})
);
