rtl/ldrr/sfec_ldrr_pkg.sv
rtl/ldrr/sfec_ldrr_fetch.sv
rtl/ldrr/sfec_ldrr_setup.sv
rtl/ldrr/sfec_ldrr_align.sv
rtl/ldrr/sfec_ldrr_transpose.sv
rtl/ldrr/sfec_ldrr_walk.sv
rtl/ldrr/sfec_ldrr_accum.sv
rtl/ldrr/sfec_ldrr_store.sv
rtl/ldrr/sfec_ldrr_readout.sv
rtl/ldrr/sfec_ldrr.sv
rtl/ldrr/sfec_ldrr_chk.sv
