// Block commands and per-block context of the LDPC encode path.
package sfec_ldenc_pkg;
  import sfec_pkg::*;

  localparam int unsigned WordBits = 64;
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned ByteCountWidth = 4;  // 1 to 8 bytes of a word
  localparam int unsigned EncColumns = Bg1Columns;
  localparam int unsigned EncColumnWidth = $clog2(EncColumns);
  localparam int unsigned LinearWidth = NcbWidth + 1;  // positions of the compacted buffer
  localparam int unsigned LinearWords = (NcbMax + 2 * WordBits) / WordBits;
  localparam int unsigned LinearHalfWords = (LinearWords + 1) / 2;
  localparam int unsigned HalfAddrWidth = $clog2(LinearHalfWords);
  localparam int unsigned RoundWidth = CodedBitsWidth - 6;  // 64-bit rounds of one row

  // BLOCK COMMAND
  // One per code block, in job order, ahead of the block's K' systematic bits.
  typedef struct packed {
    logic                      first;       // first block of the job
    logic                      last;        // last block of the job
    logic                      base_graph;
    logic [ZWidth-1:0]         z;
    logic [ZSetWidth-1:0]      z_set;
    logic [KWidth-1:0]         k_prime;
    logic [NcbWidth-1:0]       ncb;
    logic [NcbWidth-1:0]       k0;
    logic [CodedBitsWidth-1:0] e;
    logic [3:0]                qm;
    logic [RowWidth-1:0]       rows;
    addr_t                     out_addr;    // start of the job's coded bits
  } enc_cmd_t;

  // TRANSPORT BLOCK OF THE ENCODE SIDE
  typedef struct packed {
    logic [CbIndexWidth-1:0]   num_cb;
    logic [CbIndexWidth-1:0]   last_short;  // blocks up to this index take the short E
    logic                      crc_long;    // CRC24A, else CRC16
    logic                      base_graph;
    logic [ZWidth-1:0]         z;
    logic [ZSetWidth-1:0]      z_set;
    logic [KWidth-1:0]         k_prime;
    logic [NcbWidth-1:0]       ncb;
    logic [NcbWidth-1:0]       k0;
    logic [CodedBitsWidth-1:0] e_short;
    logic [CodedBitsWidth-1:0] e_long;
    logic [3:0]                qm;
    logic [RowWidth-1:0]       rows;
    addr_t                     out_addr;
  } enc_tb_t;

  // BLOCK CONTEXT
  // The command with the derived column walk and stream positions of the rate matcher.
  typedef struct packed {
    enc_cmd_t                  cmd;
    logic                      abort;         // a payload beat of the job came back errored
    logic [EncColumnWidth-1:0] fill_column;   // column holding codeword bit K'
    logic [ZWidth-1:0]         fill_lanes;    // K' mod Z
    logic [EncColumnWidth-1:0] end_column;    // column holding the last buffer position
    logic [ZWidth:0]           end_lanes;     // lanes of the end column inside Ncb, 1 to Z
    logic [EncColumnWidth-1:0] start_column;  // column holding k0
    logic [NcbWidth-1:0]       length;        // Ncb minus the fillers
    logic [CodedBitsWidth:0]   emit_bits;     // compacted bits the serializer writes
    logic [CodedBitsWidth-1:0] row_bits;      // E / Qm
    logic [NcbWidth-1:0]       row_offset;    // E / Qm modulo the compacted length
    logic [NcbWidth-1:0]       word_step;     // 64 modulo the compacted length
  } enc_ctx_t;

endpackage
