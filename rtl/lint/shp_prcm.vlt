`verilator_config

// The disable iff of every concurrent assertion reads its reset net at the
// clock edge, which this rule reports as a synchronous use of a reset. No
// logic of the design samples a reset as data.
lint_off -rule SYNCASYNCNET

// The package names every domain, clock and reset index and keeps table
// constants whole, including entries no unit refers to by name.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/shp_pkg.sv"

// A reset synchronizer whose reset input starts at 0 clears its flops once at time 0 through a
// simulation-only force, because a simulation that starts in reset has no edge to do it. This
// rule reports the force as a second writer of those flops.
lint_off -rule MULTIDRIVEN -file "*/rtl/cells/shp_rst_sync*.sv"
