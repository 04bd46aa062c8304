[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top alf_harq_wr_formal alf_pkg.sv alf_fifo.sv alf_ram_1r1w.sv alf_harq_buf.sv alf_harq_wr.sv alf_harq_wr_props.sv alf_harq_wr_formal.sv
hierarchy -top alf_harq_wr_formal
cutpoint w:u_dut.u_sums.read_data
prep -top alf_harq_wr_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/common/alf_fifo.sv
../../../rtl/common/alf_ram_1r1w.sv
../../../rtl/harq/alf_harq_buf.sv
../../../rtl/harq/alf_harq_wr.sv
alf_harq_wr_props.sv
alf_harq_wr_formal.sv
