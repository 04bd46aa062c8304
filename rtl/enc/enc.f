rtl/enc/alf_enc_pkg.sv
rtl/enc/alf_enc_jump.sv
rtl/enc/alf_enc_buf.sv
rtl/enc/alf_enc_setup.sv
rtl/enc/alf_enc_ilv_read.sv
rtl/enc/alf_enc_pass1.sv
rtl/enc/alf_enc_pass2.sv
rtl/enc/alf_enc_match.sv
rtl/enc/alf_enc_repeat.sv
rtl/enc/alf_encoder.sv
