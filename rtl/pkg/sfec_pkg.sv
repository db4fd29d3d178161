// Shared parameters, memory formats and job types of the Soltau-FEC block.
package sfec_pkg;

  // BUS AND ADDRESS
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned DataWidth = 512;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned BeatBytesLog2 = 6;
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatBytesLog2;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned BurstLenWidth = 4;  // beats minus one, at most 16 beats
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned RegAddrWidth = 12;
  localparam int unsigned RegDataWidth = 32;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BeatAddrWidth-1:0] beat_addr_t;
  typedef logic [DataWidth-1:0] beat_t;
  typedef logic [StrbWidth-1:0] strb_t;

  // AXI RESPONSES
  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd6;

  // DMA CLIENTS
  // The AXI ID of a transfer is its client number.
  localparam int unsigned NumReadClients = 5;
  localparam int unsigned RdClientHost = 0;
  localparam int unsigned RdClientLlr = 1;
  localparam int unsigned RdClientHarq = 2;
  localparam int unsigned RdClientEncode = 3;
  localparam int unsigned RdClientPolar = 4;

  localparam int unsigned NumWriteClients = 6;
  localparam int unsigned WrClientHost = 0;
  localparam int unsigned WrClientHarq = 1;
  localparam int unsigned WrClientPayload = 2;
  localparam int unsigned WrClientEncode = 3;
  localparam int unsigned WrClientPolarDec = 4;
  localparam int unsigned WrClientPolarEnc = 5;

  localparam int unsigned DmaTagWidth = 8;
  typedef logic [DmaTagWidth-1:0] dma_tag_t;

  // RINGS
  localparam int unsigned NumRings = 4;
  localparam int unsigned RingLdpcDecode = 0;
  localparam int unsigned RingLdpcEncode = 1;
  localparam int unsigned RingPolarDecode = 2;
  localparam int unsigned RingPolarEncode = 3;
  localparam int unsigned RingIndexWidth = 16;
  localparam int unsigned RingSizeLog2Min = 1;
  localparam int unsigned RingSizeLog2Max = 12;
  localparam int unsigned RingWeightWidth = 4;

  typedef logic [RingIndexWidth-1:0] ring_index_t;

  // COMPLETION STATUS
  typedef enum logic [7:0] {
    STATUS_OK            = 8'd0,
    STATUS_CRC_FAIL      = 8'd1,
    STATUS_INVALID_PARAM = 8'd2,
    STATUS_AXI_ERROR     = 8'd3,
    STATUS_FETCH_ERROR   = 8'd4,
    STATUS_HARQ_DEP      = 8'd5
  } status_e;

  // LDPC LIMITS AND WIDTHS
  localparam int unsigned NumLanes = 384;
  localparam int unsigned GroupLanes = 32;
  localparam int unsigned ChannelLlrWidth = 8;
  localparam int unsigned LlrWidth = 6;
  localparam int unsigned AppWidth = 8;
  localparam int unsigned MsgWidth = 6;
  localparam int signed LlrMax = 31;
  localparam int signed AppMax = 127;
  localparam int signed MsgMax = 31;

  localparam int unsigned TbsWidth = 21;
  localparam int unsigned TbsMax = 1277992;
  localparam int unsigned CodedBitsWidth = 24;
  localparam int unsigned MaxCodeBlocks = 152;
  localparam int unsigned CbIndexWidth = 8;
  localparam int unsigned ZWidth = 9;
  localparam int unsigned ZSetWidth = 3;
  localparam int unsigned KWidth = 14;
  localparam int unsigned NcbWidth = 15;
  localparam int unsigned ColumnWidth = 7;
  localparam int unsigned RowWidth = 6;
  localparam int unsigned GroupWidth = 4;
  localparam int unsigned IterWidth = 5;
  localparam int unsigned MaxIterations = 20;
  localparam int unsigned Bg1Columns = 68;
  localparam int unsigned Bg1Rows = 46;
  localparam int unsigned Bg1InfoColumns = 22;
  localparam int unsigned Bg2Columns = 52;
  localparam int unsigned Bg2Rows = 42;
  localparam int unsigned Bg2InfoColumns = 10;
  localparam int unsigned NcbMax = 25344;
  localparam int unsigned HarqLlrsPerBeat = 85;  // 512 bits hold 85 whole 6-bit values

  localparam int unsigned JobTagWidth = 4;
  localparam int unsigned NumJobs = 1 << JobTagWidth;
  localparam int unsigned NumEngines = 2;

  typedef logic [JobTagWidth-1:0] job_tag_t;
  typedef logic signed [LlrWidth-1:0] llr_t;

  typedef enum logic [1:0] {
    CRC_SEL_CB24B = 2'd0,
    CRC_SEL_TB24A = 2'd1,
    CRC_SEL_TB16  = 2'd2
  } crc_sel_e;

  // LDPC DECODE DESCRIPTOR (RING 0)
  // Word w of the 64-byte descriptor is bits [32w+31:32w] of the beat.
  typedef struct packed {
    logic [127:0] reserved_w12;
    logic [23:0]  reserved_w11;
    logic [7:0]   harq_addr_hi;
    logic [31:0]  harq_addr_lo;
    logic [23:0]  reserved_w9;
    logic [7:0]   out_addr_hi;
    logic [31:0]  out_addr_lo;
    logic [23:0]  reserved_w7;
    logic [7:0]   llr_addr_hi;
    logic [31:0]  llr_addr_lo;
    logic [15:0]  reserved_w5;
    logic [15:0]  harq_span;
    logic [31:0]  tbs_lbrm;
    logic [31:0]  coded_bits;
    logic [3:0]   reserved_w2_28;
    logic         lbrm_enable;
    logic         harq_writeback;
    logic         harq_combine;
    logic         early_term;
    logic [2:0]   reserved_w2_21;
    logic [4:0]   max_iter;
    logic [1:0]   reserved_w2_14;
    logic [1:0]   rv;
    logic         reserved_w2_11;
    logic [2:0]   layers;
    logic [3:0]   qm;
    logic [2:0]   reserved_w2_1;
    logic         base_graph;
    logic [10:0]  reserved_w1;
    logic [20:0]  tbs;
    logic [15:0]  reserved_w0;
    logic [15:0]  cookie;
  } ldpc_dec_desc_t;

  // LDPC ENCODE DESCRIPTOR (RING 1)
  typedef struct packed {
    logic [191:0] reserved_w10;
    logic [23:0]  reserved_w9;
    logic [7:0]   out_addr_hi;
    logic [31:0]  out_addr_lo;
    logic [23:0]  reserved_w7;
    logic [7:0]   in_addr_hi;
    logic [31:0]  in_addr_lo;
    logic [31:0]  reserved_w5;
    logic [31:0]  tbs_lbrm;
    logic [31:0]  coded_bits;
    logic [3:0]   reserved_w2_28;
    logic         lbrm_enable;
    logic [10:0]  reserved_w2_14;
    logic [1:0]   rv;
    logic         reserved_w2_11;
    logic [2:0]   layers;
    logic [3:0]   qm;
    logic [2:0]   reserved_w2_1;
    logic         base_graph;
    logic [10:0]  reserved_w1;
    logic [20:0]  tbs;
    logic [15:0]  reserved_w0;
    logic [15:0]  cookie;
  } ldpc_enc_desc_t;

  // POLAR DECODE DESCRIPTOR (RING 2, UCI)
  typedef struct packed {
    logic [287:0] reserved_w7;
    logic [23:0]  reserved_w6;
    logic [7:0]   out_addr_hi;
    logic [31:0]  out_addr_lo;
    logic [23:0]  reserved_w4;
    logic [7:0]   llr_addr_hi;
    logic [31:0]  llr_addr_lo;
    logic [16:0]  reserved_w2;
    logic [14:0]  coded_bits;
    logic [20:0]  reserved_w1;
    logic [10:0]  payload_bits;
    logic [15:0]  reserved_w0;
    logic [15:0]  cookie;
  } polar_dec_desc_t;

  // POLAR ENCODE DESCRIPTOR (RING 3, DCI AND PBCH)
  // The payload occupies bytes 12 to 31, MSB first from byte 12.
  typedef struct packed {
    logic [191:0] reserved_w10;
    logic [23:0]  reserved_w9;
    logic [7:0]   out_addr_hi;
    logic [31:0]  out_addr_lo;
    logic [159:0] payload;
    logic [20:0]  reserved_w2;
    logic [10:0]  coded_bits;
    logic [15:0]  rnti;
    logic [6:0]   reserved_w1;
    logic         pbch;
    logic [7:0]   payload_bits;
    logic [15:0]  reserved_w0;
    logic [15:0]  cookie;
  } polar_enc_desc_t;

  // COMPLETION RECORD
  // Words 2 to 9 depend on the ring, and unused words are written as zero.
  typedef struct packed {
    logic [191:0] reserved_w10;
    logic [255:0] result;
    logic [15:0]  reserved_w1;
    logic [15:0]  desc_index;
    logic [7:0]   reserved_w0;
    logic [7:0]   status;
    logic [15:0]  cookie;
  } cpl_record_t;

  // LDPC decode result, words 2 to 9
  typedef struct packed {
    logic [159:0] cb_crc_ok;
    logic [16:0]  reserved_w4;
    logic [14:0]  harq_span;
    logic [31:0]  iter_sum;
    logic [10:0]  reserved_w2_21;
    logic [4:0]   iter_max;
    logic [7:0]   num_cb;
    logic [6:0]   reserved_w2_1;
    logic         tb_crc_ok;
  } ldpc_dec_result_t;

  // CODE-BLOCK COMMAND
  // One per code block, in job order, from the planner through rate recovery and HARQ to
  // dispatch. Addresses are byte addresses. The planner sets skip and abort together when
  // the job's error is known before the command leaves, and gives stored_span as zero when
  // the job does not combine.
  typedef struct packed {
    job_tag_t                  job;
    logic [CbIndexWidth-1:0]   index;
    logic                      first;
    logic                      last;
    logic                      skip;             // no memory access for this block
    logic                      abort;            // the job has seen an error response
    logic                      base_graph;
    logic [ZWidth-1:0]         z;
    logic [ZSetWidth-1:0]      z_set;
    logic [KWidth-1:0]         k_prime;          // CRC-protected bits, fillers start here
    logic [KWidth-1:0]         k;                // Kb-column width of the block, 22Z or 10Z
    logic [NcbWidth-1:0]       ncb;
    logic [NcbWidth-1:0]       k0;
    logic [CodedBitsWidth-1:0] e;
    logic [3:0]                qm;
    logic [RowWidth-1:0]       rows;
    logic [IterWidth-1:0]      max_iter;
    logic                      early_term;
    crc_sel_e                  crc_sel;
    logic                      harq_combine;
    logic                      harq_writeback;
    logic [NcbWidth-1:0]       stored_span;
    logic [NcbWidth-1:0]       new_span;
    addr_t                     llr_addr;         // first LLR byte of this block
    addr_t                     harq_addr;        // 64-byte aligned base of this block
    addr_t                     harq_region_end;  // one past the job's last HARQ byte
  } cb_cmd_t;

  // LLR BEAT
  // One group of 32 lanes of one column in 6-bit values. Lanes at or past Z are zero.
  typedef logic [GroupLanes-1:0][LlrWidth-1:0] llr_group_t;

  // JOB EVENTS
  typedef enum logic [2:0] {
    EVT_LLR_READ_ERROR   = 3'd0,
    EVT_HARQ_READ_ERROR  = 3'd1,
    EVT_HARQ_WRITE_ERROR = 3'd2,
    EVT_HARQ_DEP_FAIL    = 3'd3,
    EVT_HARQ_DONE        = 3'd4
  } job_event_e;

  // POLAR LIMITS AND WIDTHS
  localparam int unsigned PolarMaxLog2N = 10;
  localparam int unsigned PolarLog2NWidth = 4;
  localparam int unsigned PolarPosWidth = 11;  // 0 to 1,024 positions
  localparam int unsigned PolarBeatPositions = 32;
  localparam int unsigned PolarResultBits = 64;
  localparam int unsigned PolarTreeLlrWidth = 8;
  localparam int signed PolarTreeLlrMax = 127;
  localparam int unsigned PathMetricWidth = 10;
  localparam int unsigned PolarListSize = 8;
  localparam int unsigned PolarPayloadMax = 1706;
  localparam int unsigned PolarEncodePayloadMax = 140;

  typedef enum logic [1:0] {
    POLAR_FROZEN = 2'd0,
    POLAR_INFO   = 2'd1,
    POLAR_PC     = 2'd2
  } polar_kind_e;

  // One codeword for the list decoder. Fields are constant over the codeword's beats.
  typedef struct packed {
    logic [PolarLog2NWidth-1:0] log2_n;
    logic [PolarPosWidth-1:0]   info_bits;  // K, payload and CRC bits, PC bits excluded
    logic                       crc11;      // CRC11, else CRC6
    logic                       has_pc;
  } polar_cw_t;

  // Polar decode result, words 2 to 9
  typedef struct packed {
    logic [159:0] reserved_w5;
    logic         reserved_w4_31;
    logic [10:0]  seg1_k;
    logic [3:0]   seg1_crc_paths;
    logic [5:0]   reserved_w4_10;
    logic [9:0]   seg1_metric;
    logic         reserved_w3_31;
    logic [10:0]  seg0_k;
    logic [3:0]   seg0_crc_paths;
    logic [5:0]   reserved_w3_10;
    logic [9:0]   seg0_metric;
    logic [19:0]  reserved_w2_12;
    logic [3:0]   log2_n;
    logic [1:0]   reserved_w2_6;
    logic         seg1_crc_ok;
    logic         seg0_crc_ok;
    logic [1:0]   reserved_w2_2;
    logic [1:0]   num_seg;
  } polar_dec_result_t;

  // Polar encode result, words 2 to 9
  typedef struct packed {
    logic [223:0] reserved_w3;
    logic [7:0]   reserved_w2_24;
    logic [7:0]   k;
    logic [11:0]  reserved_w2_4;
    logic [3:0]   log2_n;
  } polar_enc_result_t;

  // LDPC encode result, words 2 to 9
  typedef struct packed {
    logic [223:0] reserved_w3;
    logic [15:0]  reserved_w2_16;
    logic [7:0]   num_cb;
    logic [7:0]   reserved_w2_0;
  } ldpc_enc_result_t;

endpackage
