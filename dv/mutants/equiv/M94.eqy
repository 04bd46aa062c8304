# Mutant M94 against the encoder's second pass
[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @ROOT@/rtl/common/alf_fifo.sv @ROOT@/rtl/common/alf_ram_1r1w.sv @ROOT@/rtl/enc/alf_enc_pkg.sv @ROOT@/rtl/enc/alf_enc_jump.sv @ROOT@/rtl/enc/alf_enc_ilv_read.sv @ROOT@/rtl/enc/alf_enc_pass2.sv --top alf_enc_pass2 @PARAMS@
prep -top alf_enc_pass2
async2sync

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @ROOT@/rtl/common/alf_fifo.sv @ROOT@/rtl/common/alf_ram_1r1w.sv @ROOT@/rtl/enc/alf_enc_pkg.sv @ROOT@/rtl/enc/alf_enc_jump.sv @ROOT@/rtl/enc/alf_enc_ilv_read.sv @GATE@/rtl/enc/alf_enc_pass2.sv --top alf_enc_pass2 @PARAMS@
prep -top alf_enc_pass2
async2sync

[strategy sat]
use sat
depth 1
