rtl/lane/alf_siso_lane.sv
