rtl/ldenc/sfec_ldenc_pkg.sv
rtl/ldenc/sfec_enc_if.sv
rtl/ldenc/sfec_ldenc_load.sv
rtl/ldenc/sfec_ldenc_code.sv
rtl/ldenc/sfec_ldenc_ser.sv
rtl/ldenc/sfec_ldenc_out.sv
rtl/ldenc/sfec_ldenc_wr.sv
rtl/ldenc/sfec_ldenc.sv
rtl/ldenc/sfec_ldenc_chk.sv
