// =============================================================================
// coverage.vlt : Verilator controls of the coverage builds
// =============================================================================

`verilator_config

// The report reads the lines and branches of rtl/ and the cover points of
// dv/cover/ alone. The line and branch points of the testbench files only
// slow the build and the runs, so they are left out. Cover points stay,
// because coverage_off leaves user coverage in place.
coverage_off -file "dv/*"
