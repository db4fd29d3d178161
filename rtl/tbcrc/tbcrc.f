rtl/tbcrc/sfec_tbcrc_pkg.sv
rtl/tbcrc/sfec_tbcrc_lift.sv
rtl/tbcrc/sfec_tbcrc_plan.sv
rtl/tbcrc/sfec_tbcrc_emit.sv
rtl/tbcrc/sfec_tbcrc_table.sv
rtl/tbcrc/sfec_tbcrc_deseg.sv
rtl/tbcrc/sfec_tbcrc_combine.sv
rtl/tbcrc/sfec_tbcrc_wbuf.sv
rtl/tbcrc/sfec_tbcrc.sv
rtl/tbcrc/sfec_tbcrc_chk.sv
