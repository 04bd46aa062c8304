rtl/axi/alf_axi_master.sv
