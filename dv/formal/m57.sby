[options]
mode prove
depth 6

[engines]
# Yices took four times as long and ran past the time limit on two cores
smtbmc bitwuzla

[script]
read_slang -DFORMAL sfec_pkg.sv sfec_tables_pkg.sv sfec_shift_modulo.sv sfec_ld_pkg.sv sfec_order_pkg.sv sfec_ldctl_gen.sv sfec_ldctl_sched.sv sfec_ldctl_sched_m57.sv sfec_ldctl_sched_m57_formal.sv --top sfec_ldctl_sched_m57_formal
prep -flatten -top sfec_ldctl_sched_m57_formal
# A table read past its end is undefined, and the two copies, alike in that logic, must read
# the same value there
setundef -zero
opt -full
opt_clean -purge

[files]
sfec_ldctl_sched_m57_formal.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/pkg/sfec_tables_pkg.sv
../../rtl/common/sfec_shift_modulo.sv
../../rtl/ldctl/sfec_ld_pkg.sv
../../rtl/ldctl/sfec_order_pkg.sv
../../rtl/ldctl/sfec_ldctl_gen.sv
../../rtl/ldctl/sfec_ldctl_sched.sv
sfec_ldctl_sched_m57.sv $M57_SOURCE
