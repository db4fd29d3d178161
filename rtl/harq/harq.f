rtl/harq/sfec_harq_pkg.sv
rtl/harq/sfec_harq_front.sv
rtl/harq/sfec_harq_merge.sv
rtl/harq/sfec_harq_reader.sv
rtl/harq/sfec_harq_writer.sv
rtl/harq/sfec_harq_track.sv
rtl/harq/sfec_harq.sv
rtl/harq/sfec_harq_chk.sv
