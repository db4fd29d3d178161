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

[strategy pdr]
use sby
engine abc pdr

[collect sfec_ldenc_load]
group column_setup_q column_numerator
