`verilator_config
// Assertions use rst_ni in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
// The package holds constants and types for every unit and every
// configuration, so a build does not use all of them.
lint_off -rule UNUSEDPARAM -file "*/imd_pkg.sv"
