rtl/common/alf_pkg.sv
rtl/common/alf_fifo.sv
rtl/common/alf_stream_match.sv
rtl/common/alf_ram_sp.sv
rtl/common/alf_ram_1r1w.sv
rtl/common/alf_reset_sync.sv
rtl/common/alf_reset_stage.sv
rtl/common/alf_crc_par.sv
