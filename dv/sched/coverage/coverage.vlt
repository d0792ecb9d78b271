// =============================================================================
// coverage.vlt : Verilator controls of the scheduler coverage builds
// =============================================================================

`verilator_config

// The report counts the lines and branches of rtl/sched/ and the cover points
// of dv/sched/sva/ alone. The testbench, models and checkers get no line or
// branch points, which would only slow the builds and the runs. Cover points
// stay, because coverage_off leaves user coverage in place.
coverage_off -file "dv/*"
