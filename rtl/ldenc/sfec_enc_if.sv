// Code blocks from the encode side of the TB unit to the LDPC encoder, and job ends back.
interface sfec_enc_if
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
();
  logic                    cmd_valid;
  logic                    cmd_ready;
  enc_cmd_t                cmd;
  logic                    word_valid;
  logic                    word_ready;
  logic     [WordBits-1:0] word;  // MSB first, zero after the block's last bit
  logic                    word_last;  // last word of the block
  logic                    word_error;  // the word holds payload of an errored beat
  logic                    done_valid;  // one per job, in job order
  logic                    done_ready;
  logic                    done_error;

  modport source(
      output cmd_valid,
      input cmd_ready,
      output cmd,
      output word_valid,
      input word_ready,
      output word,
      output word_last,
      output word_error,
      input done_valid,
      output done_ready,
      input done_error
  );

  modport sink(
      input cmd_valid,
      output cmd_ready,
      input cmd,
      input word_valid,
      output word_ready,
      input word,
      input word_last,
      input word_error,
      output done_valid,
      input done_ready,
      output done_error
  );

  modport monitor(
      input cmd_valid,
      input cmd_ready,
      input cmd,
      input word_valid,
      input word_ready,
      input word,
      input word_last,
      input word_error,
      input done_valid,
      input done_ready,
      input done_error
  );
endinterface
