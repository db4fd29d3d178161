// Types shared by the blocks of the transport-block unit.
package sfec_tbcrc_pkg;
  import sfec_pkg::*;

  localparam int unsigned ByteOffsetWidth = 18;  // byte offset of a block inside its TB
  localparam int unsigned ExponentWidth = 21;  // TB bits after a block, at most 151 * 8424
  localparam int unsigned TbCrcWidth = 24;
  localparam int unsigned SpanWidth = NcbWidth;
  localparam int unsigned StrideBytesWidth = 15;  // ceil(Ncb * 6 / 512) beats of 64 bytes
  localparam int unsigned PendingWidth = 10;
  localparam int unsigned IterSumWidth = 12;
  localparam int unsigned BitmapWidth = 160;
  localparam int unsigned CookieWidth = 16;

  // SYSTEMATIC COLUMNS OF THE BASE GRAPH
  typedef enum logic [2:0] {
    INFO_COLUMNS_22,
    INFO_COLUMNS_10,
    INFO_COLUMNS_9,
    INFO_COLUMNS_8,
    INFO_COLUMNS_6
  } info_columns_e;

  // JOB FACTS FOR DESEGMENTATION
  typedef struct packed {
    logic [CbIndexWidth-1:0] num_cb;
    logic [KWidth-1:0]       tb_bits;   // TB bits per block, K' - 24 or K' when C = 1
    crc_sel_e                crc_sel;
    addr_t                   out_addr;
  } tb_job_t;

  // PLAN OF ONE TB
  typedef struct packed {
    job_tag_t                    job;
    logic [CbIndexWidth-1:0]     num_cb;
    logic [CbIndexWidth-1:0]     last_short;         // blocks up to this index take the short E
    logic                        base_graph;
    logic [ZWidth-1:0]           z;
    logic [ZSetWidth-1:0]        z_set;
    logic [KWidth-1:0]           k_prime;
    logic [KWidth-1:0]           k;
    logic [NcbWidth-1:0]         ncb;
    logic [NcbWidth-1:0]         k0;
    logic [CodedBitsWidth-1:0]   e_short;
    logic [CodedBitsWidth-1:0]   e_long;
    logic [3:0]                  qm;
    logic [RowWidth-1:0]         rows;
    logic [IterWidth-1:0]        max_iter;
    logic                        early_term;
    crc_sel_e                    crc_sel;
    logic                        harq_combine;
    logic                        harq_writeback;
    logic [NcbWidth-1:0]         stored_span;
    logic [NcbWidth-1:0]         new_span;
    addr_t                       llr_addr;
    addr_t                       harq_addr;
    addr_t                       harq_region_end;
    logic [StrideBytesWidth-1:0] harq_stride_bytes;
  } tb_plan_t;

  // BLOCK RESULT
  typedef struct packed {
    job_tag_t                job;
    logic [CbIndexWidth-1:0] index;
    logic                    crc_ok;
    logic [IterWidth-1:0]    iterations;
    logic [TbCrcWidth-1:0]   remainder;   // partial TB CRC, later shifted to the TB end
  } block_result_t;

  // PAYLOAD BEAT
  typedef struct packed {
    job_tag_t                 job;
    beat_addr_t               addr;
    logic                     block_first;
    logic                     block_last;
    logic [BeatBytesLog2-1:0] first_byte;   // valid with block_first
    logic [BeatBytesLog2-1:0] last_byte;    // valid with block_last
    beat_t                    data;
  } payload_beat_t;

endpackage
