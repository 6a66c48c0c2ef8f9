`verilator_config

// The package holds the constants of the whole chip, and a build of one unit
// or of a reduced top leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*/ngp_pkg.sv"
