`verilator_config

// The line and branch goals count the RTL only, so the testbench carries no counters. The cover
// modules keep theirs, because their cover points count.
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/model/*"
coverage_off -file "*/dv/models/*"
coverage_off -file "*/dv/tests/*"
