mch_rs_syndrome_chk.sv
mch_rs_decoder_chk.sv
