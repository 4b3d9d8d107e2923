`verilator_config

// Every reset named in the disable iff clause of an assertion is reported as a
// synchronous use of that reset. All resets are asynchronous in the RTL.
lint_off -rule SYNCASYNCNET

// The package also serves the testbenches, so some of its constants are not
// used by the RTL.
lint_off -rule UNUSEDPARAM -file "*/flm_pkg.sv"

// Status outputs that the top does not use are left open on purpose.
lint_off -rule PINCONNECTEMPTY -file "*rtl/flm_top.sv"
