[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL sfec_pkg.sv sfec_ld_pkg.sv sfec_ldctl_dispatch.sv sfec_ldctl_dispatch_m62.sv sfec_ldctl_dispatch_m62_formal.sv --top sfec_ldctl_dispatch_m62_formal
prep -flatten -top sfec_ldctl_dispatch_m62_formal
opt -full
opt_clean -purge

[files]
sfec_ldctl_dispatch_m62_formal.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/ldctl/sfec_ld_pkg.sv
../../rtl/ldctl/sfec_ldctl_dispatch.sv
sfec_ldctl_dispatch_m62.sv $M62_SOURCE
