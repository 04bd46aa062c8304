rtl/top/alf_top.sv
