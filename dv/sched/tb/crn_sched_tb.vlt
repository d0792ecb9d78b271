// =============================================================================
// crn_sched_tb.vlt : Verilator controls of the scheduler testbench
// =============================================================================

`verilator_config

// The models compare the 3-bit command codes of the package with int
// arguments and loop indices, which widens every such compare
lint_off -rule WIDTHEXPAND -file "*dv/sched/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/sched/tb/*"

// The test sequences stay a class of their own, so that crn_sched_tb.mk
// finds their files
no_inline -module "crn_sched_tb_tests"
