[tasks]
gold
planted

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# The pack register feeds only itself and pack_data, in the design and in the copy
read_slang sfec_pkg.sv sfec_harq_pkg.sv sfec_llr_if.sv sfec_skid.sv sfec_harq_merge.sv --top sfec_harq_merge --allow-toplevel-iface-ports
proc
flatten
opt_clean
select -set cone w:pack_q %co*:-$dff[Q]
select -assert-count 1 @cone t:$dff %i
select -assert-none @cone o:* %i o:pack_data %d
design -reset
read_slang sfec_pkg.sv sfec_harq_pkg.sv sfec_llr_if.sv sfec_skid.sv sfec_harq_merge_m33.sv --top sfec_harq_merge_m33 --allow-toplevel-iface-ports
proc
flatten
opt_clean
select -set cone w:pack_q %co*:-$dff[Q]
select -assert-count 1 @cone t:$dff %i
select -assert-none @cone o:* %i o:pack_data %d
design -reset

gold: read_slang -DFORMAL sfec_pkg.sv sfec_harq_pkg.sv sfec_llr_if.sv sfec_skid.sv sfec_harq_merge.sv sfec_harq_merge_m33_formal.sv --top sfec_harq_merge_m33_formal
planted: read_slang -DFORMAL -DPLANTED sfec_pkg.sv sfec_harq_pkg.sv sfec_llr_if.sv sfec_skid.sv sfec_harq_merge_m33.sv sfec_harq_merge_m33_formal.sv --top sfec_harq_merge_m33_formal
prep -flatten -top sfec_harq_merge_m33_formal
opt -full
opt_clean -purge

[files]
sfec_harq_merge_m33_formal.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/harq/sfec_harq_pkg.sv
../../rtl/intf/sfec_llr_if.sv
../../rtl/common/sfec_skid.sv
../../rtl/harq/sfec_harq_merge.sv
sfec_harq_merge_m33.sv $M33_SOURCE
