[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL sfec_pkg.sv sfec_llr_if.sv sfec_harq_pkg.sv sfec_skid.sv sfec_harq_merge.sv mutant.sv sfec_harq_merge_miter.sv --top sfec_harq_merge_miter
prep -flatten -top sfec_harq_merge_miter

[files]
../../dv/formal/sfec_harq_merge_miter.sv
mutant.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/intf/sfec_llr_if.sv
../../rtl/harq/sfec_harq_pkg.sv
../../rtl/common/sfec_skid.sv
../../rtl/harq/sfec_harq_merge.sv
