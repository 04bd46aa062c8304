[tasks]
ports
write_order

[options]
mode prove
ports: depth 2
write_order: depth 2

[engines]
ports: smtbmc yices
write_order: smtbmc yices

[script]
ports: read_slang -D SYNTHESIS --top alf_axi_master_formal -G CHECK_ORDER=0 -G CHECK_PORTS=1 alf_pkg.sv alf_fifo.sv alf_axi_slice.sv alf_axi_rr_arb.sv alf_axi_splitter.sv alf_axi_master.sv alf_axi_master_props.sv alf_axi_master_formal.sv
write_order: read_slang -D SYNTHESIS --top alf_axi_master_formal -G CHECK_ORDER=1 -G CHECK_PORTS=0 alf_pkg.sv alf_fifo.sv alf_axi_slice.sv alf_axi_rr_arb.sv alf_axi_splitter.sv alf_axi_master.sv alf_axi_master_props.sv alf_axi_master_formal.sv
prep -top alf_axi_master_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/common/alf_fifo.sv
../../../rtl/axi/alf_axi_slice.sv
../../../rtl/axi/alf_axi_rr_arb.sv
../../../rtl/axi/alf_axi_splitter.sv
../../../rtl/axi/alf_axi_master.sv
alf_axi_master_props.sv
alf_axi_master_formal.sv
