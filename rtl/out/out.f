rtl/out/alf_out_packer.sv
