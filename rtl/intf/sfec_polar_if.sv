// Codewords from the polar front end to the list decoder and their decoded bits back.
interface sfec_polar_if
  import sfec_pkg::*;
();
  // CODEWORD IN
  // N/32 beats per codeword in position order. Lane j of beat b is position 32b + j:
  // llr is the decoder input of codeword bit 32b + j, kind the type of bit u_32b+j.
  logic                                               in_valid;
  logic                                               in_ready;
  polar_cw_t                                          in_cw;
  logic        [PolarBeatPositions-1:0][LlrWidth-1:0] in_llr;
  polar_kind_e [PolarBeatPositions-1:0]               in_kind;
  logic                                               in_last;

  // DECODED BITS OUT
  // ceil(K/64) beats per codeword. Bit j of beat b is information bit 64b + j of the chosen
  // path; bits past K are zero. The summary fields are valid on the last beat.
  logic                                               out_valid;
  logic                                               out_ready;
  logic        [   PolarResultBits-1:0]               out_bits;
  logic                                               out_last;
  logic                                               out_crc_ok;
  logic        [   PathMetricWidth-1:0]               out_metric;
  logic        [                   3:0]               out_crc_paths;

  modport front(
      output in_valid,
      input in_ready,
      output in_cw,
      output in_llr,
      output in_kind,
      output in_last,
      input out_valid,
      output out_ready,
      input out_bits,
      input out_last,
      input out_crc_ok,
      input out_metric,
      input out_crc_paths
  );

  modport decoder(
      input in_valid,
      output in_ready,
      input in_cw,
      input in_llr,
      input in_kind,
      input in_last,
      output out_valid,
      input out_ready,
      output out_bits,
      output out_last,
      output out_crc_ok,
      output out_metric,
      output out_crc_paths
  );

  modport monitor(
      input in_valid,
      input in_ready,
      input in_cw,
      input in_llr,
      input in_kind,
      input in_last,
      input out_valid,
      input out_ready,
      input out_bits,
      input out_last,
      input out_crc_ok,
      input out_metric,
      input out_crc_paths
  );
endinterface
