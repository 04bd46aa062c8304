`verilator_config

// Testbench classes mix int arithmetic with port-width fields, and convert on purpose
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// Constructor arguments carry the names of the members they set
lint_off -rule VARHIDDEN -file "*dv/tb/*"

// Include files keep a small base class next to the class that uses it
lint_off -rule DECLFILENAME -file "*dv/tb/*"

// The quiet-port check samples the reset that also clears its edge counter
lint_off -rule SYNCASYNCNET -file "*dv/tb/alf_tb_top.sv"

// Interface signals are driven from testbench classes through virtual interfaces
lint_off -rule UNDRIVEN -file "*dv/tb/alf_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/alf_*_if.sv"

// Class members are set and read through class handles, which the net checks do not follow
lint_off -rule UNDRIVEN -file "*dv/tb/*.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*.svh"
