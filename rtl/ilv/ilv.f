rtl/ilv/alf_bank_net.sv
rtl/ilv/alf_ilv_agen.sv
