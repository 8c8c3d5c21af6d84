`verilator_config

// The disable iff of every concurrent assertion reads its reset net at the
// clock edge, which this rule reports as a synchronous use of a reset. No
// logic of the design samples a reset as data.
lint_off -rule SYNCASYNCNET

// The package names every domain, clock and reset index and keeps table
// constants whole, including entries no unit refers to by name.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/shp_pkg.sv"

// A reset synchronizer or release stage clears its flops at time 0 through a simulation-only
// force when its reset input starts at 0, and pulses its output high for one time step when that
// input falls, because a simulation resets the flops behind it only on an edge. This rule reports
// the force as a second writer of the flops, and the next one the blocking half of the pulse.
lint_off -rule MULTIDRIVEN -file "*/rtl/cells/shp_rst_sync*.sv"
lint_off -rule MULTIDRIVEN -file "*/rtl/cells/shp_rst_release.sv"
lint_off -rule BLKSEQ -file "*/rtl/cells/shp_rst_sync.sv"
lint_off -rule BLKSEQ -file "*/rtl/cells/shp_rst_release.sv"
