`verilator_config
// Lane coverage off in the hierarchical engine builds, because this Verilator leaves the counters of
// a hierarchical block at random values. The lane's own tests and the 32-lane engine test count it.
coverage_off -file "*rtl/lane/*"
