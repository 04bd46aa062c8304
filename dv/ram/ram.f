+define+ALF_RAM_MACROS
dv/ram/alf_macro_sp_model.sv
dv/ram/alf_macro_1r1w_model.sv
dv/ram/fakeram7_64x256.sv
dv/ram/fakeram7_128x64.sv
dv/ram/fakeram7_256x32.sv
dv/ram/fakeram7_2048x39.sv
dv/ram/fakeregfile_32x46.sv
dv/ram/fakeregfile_64x64.sv
dv/ram/fakeregfile_128x64.sv
