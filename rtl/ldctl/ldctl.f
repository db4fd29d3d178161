rtl/ldctl/sfec_ld_pkg.sv
rtl/ldctl/sfec_order_pkg.sv
rtl/ldctl/sfec_eng_if.sv
rtl/ldctl/sfec_ldctl_gen.sv
rtl/ldctl/sfec_ldctl_sched.sv
rtl/ldctl/sfec_ldctl_crc.sv
rtl/ldctl/sfec_ldctl_out.sv
rtl/ldctl/sfec_ldctl_dispatch.sv
rtl/ldctl/sfec_ldctl_engine.sv
rtl/ldctl/sfec_ldctl.sv
rtl/ldctl/sfec_ldctl_chk.sv
