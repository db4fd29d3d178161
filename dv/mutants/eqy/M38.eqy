[gold]
read_slang --best-effort-hierarchy --top sfec_ldenc_load gold/rtl/pkg/sfec_pkg.sv gold/rtl/common/sfec_divider.sv gold/rtl/ldenc/sfec_ldenc_pkg.sv gold/rtl/ldenc/sfec_ldenc_load.sv
blackbox sfec_divider*
prep -top sfec_ldenc_load

[gate]
read_slang --best-effort-hierarchy --top sfec_ldenc_load rtl/pkg/sfec_pkg.sv rtl/common/sfec_divider.sv rtl/ldenc/sfec_ldenc_pkg.sv rtl/ldenc/sfec_ldenc_load.sv
blackbox sfec_divider*
prep -top sfec_ldenc_load

[strategy sat]
use sat
depth 2
timeout 60

# The accumulator's variable shifts ran SAT into its time-out and then took PDR over a
# minute, while k-induction in Bitwuzla proves the partition in about half a minute.
[strategy induction]
use sby
engine smtbmc bitwuzla
depth 2
pin sfec_ldenc_load.acc_q

[strategy pdr]
use sby
engine abc pdr

# One partition per bus rather than one per bit, which saves a solver start for each
[collect sfec_ldenc_load]
group column_setup_q column_numerator
group loaded_ctx
group reversed
