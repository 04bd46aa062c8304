[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top alf_enc_table_formal alf_pkg.sv alf_fifo.sv alf_stream_match.sv alf_ram_1r1w.sv alf_enc_pkg.sv alf_enc_jump.sv alf_enc_buf.sv alf_enc_ilv_read.sv alf_enc_setup.sv alf_enc_pass1.sv alf_enc_pass2.sv alf_enc_match.sv alf_enc_repeat.sv alf_encoder.sv alf_enc_table_props.sv alf_enc_table_formal.sv
hierarchy -top alf_enc_table_formal
prep -top alf_enc_table_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/common/alf_fifo.sv
../../../rtl/common/alf_stream_match.sv
../../../rtl/common/alf_ram_1r1w.sv
../../../rtl/enc/alf_enc_pkg.sv
../../../rtl/enc/alf_enc_jump.sv
../../../rtl/enc/alf_enc_buf.sv
../../../rtl/enc/alf_enc_ilv_read.sv
../../../rtl/enc/alf_enc_setup.sv
../../../rtl/enc/alf_enc_pass1.sv
../../../rtl/enc/alf_enc_pass2.sv
../../../rtl/enc/alf_enc_match.sv
../../../rtl/enc/alf_enc_repeat.sv
../../../rtl/enc/alf_encoder.sv
alf_enc_table_props.sv
alf_enc_table_formal.sv
