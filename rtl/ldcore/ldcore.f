rtl/ldcore/sfec_ldcore_shifter.sv
rtl/ldcore/sfec_ldcore_bank.sv
rtl/ldcore/sfec_ldcore_store.sv
rtl/ldcore/sfec_ldcore_cnu.sv
rtl/ldcore/sfec_ldcore_update.sv
rtl/ldcore/sfec_ldcore.sv
rtl/ldcore/sfec_ldcore_chk.sv
