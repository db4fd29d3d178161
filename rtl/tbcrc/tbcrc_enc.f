rtl/tbcrc/sfec_tbcrc_enc_read.sv
rtl/tbcrc/sfec_tbcrc_enc_seg.sv
rtl/tbcrc/sfec_tbcrc_enc.sv
rtl/tbcrc/sfec_tbcrc_enc_chk.sv
