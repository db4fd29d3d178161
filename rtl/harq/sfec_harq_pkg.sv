// Types and sizes shared by the HARQ submodules.
package sfec_harq_pkg;
  import sfec_pkg::*;

  // BUFFERS AND LIMITS
  // Two blocks of 113 beats at Z = 384, so the next block's stored values are in flight
  // while the current block is merged
  localparam int unsigned ReadBufferBeats = 256;
  // The write-back of a batch of combining blocks is held until the last read of the
  // batch is answered, so the buffer holds a whole batch. 1,024 beats take the eight
  // 113-beat blocks of a 9,600-position TB at Z = 384 as one batch, and three blocks of
  // the 297-beat maximum.
  localparam int unsigned WriteBufferBeats = 1024;
  localparam int unsigned MaxWriteBursts = 32;
  localparam int unsigned WriteRunSlots = 16;
  localparam int unsigned PoisonEntries = 8;

  // A batch never holds more runs than the writer queues, so the next block of an open
  // batch always finds a run slot
  localparam int unsigned MaxBatchBlocks = WriteRunSlots;
  localparam int unsigned BatchCountWidth = $clog2(MaxBatchBlocks + 1);
  localparam int unsigned BatchBeatsWidth = $clog2(WriteBufferBeats + 1) + 1;

  // One block's stride holds at most ceil(25,344 * 6 / 512) = 297 beats
  localparam int unsigned RunBeatsWidth = 9;
  localparam int unsigned LaneCountWidth = $clog2(GroupLanes + 1);
  localparam int unsigned PositionWidth = NcbWidth + 2;  // signed, columns 0 and 1 are negative
  localparam int unsigned WindowBits = 2 * DataWidth;
  localparam int unsigned GroupBits = GroupLanes * LlrWidth;
  localparam int unsigned PackBits = DataWidth + GroupBits;
  localparam int unsigned BitOffsetWidth = $clog2(DataWidth);

  typedef logic [RunBeatsWidth-1:0] run_beats_t;
  typedef logic [BatchCountWidth-1:0] batch_count_t;
  typedef logic [BatchBeatsWidth-1:0] batch_beats_t;
  typedef logic [LaneCountWidth-1:0] lane_count_t;

  // Beats of one block read or written at consecutive addresses
  typedef struct packed {
    beat_addr_t addr;
    run_beats_t beats;
    job_tag_t   job;
    logic       paired;  // the block both reads and writes back
  } harq_run_t;

  // One llr beat as it leaves the unit
  typedef struct packed {
    logic                   sop;
    logic                   eop;
    cb_cmd_t                cmd;
    logic [ColumnWidth-1:0] column;
    logic [GroupWidth-1:0]  group;
    llr_group_t             llr;
  } harq_beat_t;

  // A beat with its lane plan. The block fields are meaningful on the sop beat.
  typedef struct packed {
    harq_beat_t            beat;
    lane_count_t           combine_lanes;     // lanes below this add a stored value
    lane_count_t           writeback_lanes;   // lanes below this go to the write-back stream
    logic                  combine_last;      // the block's last stored position is in this beat
    logic [GroupLanes-1:0] filler;
    logic                  combine_active;
    logic                  writeback_active;
    run_beats_t            read_beats;
    run_beats_t            write_beats;
  } harq_plan_t;

  // Beats needed for a span of 6-bit values, ceil(span * 6 / 512)
  function automatic run_beats_t span_beats(logic [NcbWidth-1:0] span);
    logic [NcbWidth+1:0] triple;
    triple = {2'b00, span} + {1'b0, span, 1'b0};
    return run_beats_t'((triple + (NcbWidth + 2)'(8'd255)) >> 8);
  endfunction

endpackage
