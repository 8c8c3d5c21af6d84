`verilator_config

// The disable iff of every concurrent assertion reads its reset net at the
// clock edge, which this rule reports as a synchronous use of a reset. No
// logic of the design samples a reset as data.
lint_off -rule SYNCASYNCNET

// The package names every domain, clock and reset index and keeps table
// constants whole, including entries no unit refers to by name.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/shp_pkg.sv"
