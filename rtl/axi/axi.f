rtl/axi/alf_axi_slice.sv
rtl/axi/alf_axi_rr_arb.sv
rtl/axi/alf_axi_splitter.sv
rtl/axi/alf_axi_master.sv
