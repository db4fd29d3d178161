rtl/common/sfec_polar_pkg.sv
rtl/common/sfec_polar_build.sv
rtl/common/sfec_polar_writer.sv
rtl/common/sfec_polar_writer_chk.sv
rtl/penc/sfec_penc_code.sv
rtl/penc/sfec_penc.sv
rtl/penc/sfec_penc_chk.sv
