rtl/pscl/sfec_pscl_pkg.sv
rtl/pscl/sfec_pscl_load.sv
rtl/pscl/sfec_pscl_llr_path.sv
rtl/pscl/sfec_pscl_llr.sv
rtl/pscl/sfec_pscl_sort.sv
rtl/pscl/sfec_pscl_order.sv
rtl/pscl/sfec_pscl_paths.sv
rtl/pscl/sfec_pscl_beta.sv
rtl/pscl/sfec_pscl_out.sv
rtl/pscl/sfec_pscl_walk.sv
rtl/pscl/sfec_pscl.sv
rtl/pscl/sfec_pscl_chk.sv
