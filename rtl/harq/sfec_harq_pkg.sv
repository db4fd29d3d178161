// Types and sizes shared by the HARQ submodules.
package sfec_harq_pkg;
  import sfec_pkg::*;

  // BUFFERS AND LIMITS
  localparam int unsigned ReadBufferBeats = 128;
  // A combining block's write-back is held until its last read is answered. A 297-beat
  // block packs up to 167 write beats before that read can even be requested, and the
  // buffer holds them all. If it fills while the read is in flight only the merge waits,
  // because every requested read beat already has room in the read buffer.
  localparam int unsigned WriteBufferBeats = 256;
  localparam int unsigned MaxWriteBursts = 32;
  localparam int unsigned WriteRunSlots = 4;
  localparam int unsigned PoisonEntries = 8;

  // One block's stride holds at most ceil(25,344 * 6 / 512) = 297 beats
  localparam int unsigned RunBeatsWidth = 9;
  localparam int unsigned LaneCountWidth = $clog2(GroupLanes + 1);
  localparam int unsigned PositionWidth = NcbWidth + 2;  // signed, columns 0 and 1 are negative
  localparam int unsigned WindowBits = 2 * DataWidth;
  localparam int unsigned GroupBits = GroupLanes * LlrWidth;
  localparam int unsigned PackBits = DataWidth + GroupBits;
  localparam int unsigned BitOffsetWidth = $clog2(DataWidth);

  typedef logic [RunBeatsWidth-1:0] run_beats_t;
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
