rtl/common/sfec_polar_pkg.sv
rtl/common/sfec_polar_build.sv
rtl/common/sfec_polar_writer.sv
rtl/common/sfec_polar_writer_chk.sv
rtl/pfront/sfec_pfront_pkg.sv
rtl/pfront/sfec_pfront_fetch.sv
rtl/pfront/sfec_pfront_recover.sv
rtl/pfront/sfec_pfront_out.sv
rtl/pfront/sfec_pfront.sv
rtl/pfront/sfec_pfront_chk.sv
