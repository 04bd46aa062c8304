`verilator_config
// Lane coverage off in the hierarchical engine builds, because this Verilator leaves the counters of
// a hierarchical block at random values. The lane's own tests and the 32-lane engine test count it.
coverage_off -file "*rtl/lane/*"
// Count nothing in the lane wrapper either, which is generated in the build folder
coverage_off -file "*/Valf_siso_lane/alf_siso_lane.sv"
