// Reset value of the write window's valid bits of sfec_ldctl_sched, against its copy with planted fault M57.
module sfec_ldctl_sched_m57_formal
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         block_valid,
    input logic                         block_bank,
    input group_cmd_t                   block_cmd,
    input logic                         et_valid,
    input logic       [MaxSegments-1:0] et_ok,
    input logic                         crc_done,
    input logic                         crc_pass,
    input logic       [MaxSegments-1:0] segment_room
);

  // DESIGN AND PLANTED COPY
  // Both take the same inputs. Their outputs are registers of the state compared below.
  sfec_ldctl_sched u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .block_valid      (block_valid),
      .block_bank       (block_bank),
      .block_cmd        (block_cmd),
      .block_take       (),
      .release_valid    (),
      .release_bank     (),
      .decode_bank      (),
      .z                (),
      .pack             (),
      .rd_valid         (),
      .rd_column        (),
      .rd_shift         (),
      .rd_slot          (),
      .rd_index         (),
      .rd_row           (),
      .rd_first         (),
      .rd_last          (),
      .rd_fresh         (),
      .rd_readout       (),
      .rd_bypass        (),
      .rd_source        (),
      .wr_valid         (),
      .wr_column        (),
      .wr_shift         (),
      .wr_slot          (),
      .wr_index         (),
      .wr_first         (),
      .wr_last          (),
      .wr_segments      (),
      .et_valid         (et_valid),
      .et_ok            (et_ok),
      .crc_setup        (),
      .crc_sel          (),
      .k_prime          (),
      .readout_segment  (),
      .readout_start    (),
      .crc_done         (crc_done),
      .crc_pass         (crc_pass),
      .segment_room     (segment_room),
      .commit           (),
      .discard          (),
      .result_job       (),
      .result_index     (),
      .result_iterations(),
      .result_converged (),
      .busy             (),
      .working          ()
  );

  sfec_ldctl_sched_m57 u_planted (
      .clk              (clk),
      .rst_n            (rst_n),
      .block_valid      (block_valid),
      .block_bank       (block_bank),
      .block_cmd        (block_cmd),
      .block_take       (),
      .release_valid    (),
      .release_bank     (),
      .decode_bank      (),
      .z                (),
      .pack             (),
      .rd_valid         (),
      .rd_column        (),
      .rd_shift         (),
      .rd_slot          (),
      .rd_index         (),
      .rd_row           (),
      .rd_first         (),
      .rd_last          (),
      .rd_fresh         (),
      .rd_readout       (),
      .rd_bypass        (),
      .rd_source        (),
      .wr_valid         (),
      .wr_column        (),
      .wr_shift         (),
      .wr_slot          (),
      .wr_index         (),
      .wr_first         (),
      .wr_last          (),
      .wr_segments      (),
      .et_valid         (et_valid),
      .et_ok            (et_ok),
      .crc_setup        (),
      .crc_sel          (),
      .k_prime          (),
      .readout_segment  (),
      .readout_start    (),
      .crc_done         (crc_done),
      .crc_pass         (crc_pass),
      .segment_room     (segment_room),
      .commit           (),
      .discard          (),
      .result_job       (),
      .result_index     (),
      .result_iterations(),
      .result_converged (),
      .busy             (),
      .working          ()
  );

  // REGISTER STATE
  // Every register of the scheduler and its generator, but the window's valid bits
  `define SFEC_SCHED_STATE(u) { \
    u.state, u.decode_bank, u.z, u.pack, u.base_graph, u.z_set, u.rows, u.max_iter, \
    u.segment, u.active, u.crc_setup, u.gen_start, u.pending, u.slot_busy, u.slot_writable, \
    u.slot_degree, u.slot_row, u.side, u.recent, u.write_slot, u.write_position, \
    u.ready_valid_line, u.ready_slot_line, u.rd_valid, u.wr_valid, u.rd_column, u.rd_slot, \
    u.rd_index, u.rd_row, u.rd_first, u.rd_last, u.rd_fresh, u.rd_readout, u.rd_bypass, \
    u.wr_column, u.wr_shift, u.wr_slot, u.wr_index, u.wr_first, u.wr_last, u.wr_segments, \
    u.rd_shift, u.rd_source, u.et_row, u.et_iteration, u.et_running, u.verdict_iteration, \
    u.verdict_ok, u.drain_iteration, u.candidates, u.checked, u.readout_segment, \
    u.readout_next, u.readout_left, u.readout_start, u.commit, u.discard, u.release_valid, \
    u.release_bank, u.gen_flush, u.result_job, u.result_index, u.result_iterations, \
    u.result_converged, u.u_gen.active, u.u_gen.iteration, u.u_gen.row, u.u_gen.position, \
    u.u_gen.slot, u.u_gen.stage_valid, u.u_gen.stage_data, u.u_gen.stage_entry, \
    u.u_gen.queue, u.u_gen.head, u.u_gen.tail, u.u_gen.queue_count, \
    u.u_gen.u_modulo.shift_q[1], u.u_gen.u_modulo.shift_q[2], u.u_gen.u_modulo.shift_q[3], \
    u.u_gen.u_modulo.payload_q[1], u.u_gen.u_modulo.payload_q[2], \
    u.u_gen.u_modulo.payload_q[3] \
  }

  logic same_state;
  logic same_window;

  assign same_state  = (`SFEC_SCHED_STATE(u_gold) == `SFEC_SCHED_STATE(u_planted));
  assign same_window = (u_gold.recent_valid == u_planted.recent_valid);

  `undef SFEC_SCHED_STATE

  // ENVIRONMENT
  // Both copies start in one state, valid bits included, in reset. They differ only in what
  // the reset writes.
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
      assume (same_state);
      assume (same_window);
    end
  end

  // PROPERTIES
  // The valid bits differ only in the four cycles after a reset, in which no read is issued
  // and no drain is checked, so every other register agrees in every cycle.
  logic [2:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != 3'(BypassDepth)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  always_comb begin
    if (!start_q) begin
      assert (same_state);
      if (since_reset == 3'(BypassDepth)) begin
        assert (same_window);
      end
    end
  end

endmodule
