// =============================================================================
// crn_tb.vlt : Verilator controls of the top-level testbench build
// =============================================================================

`verilator_config

// The tracker tests stay a class of their own, so that crn_tb_opt.mk finds
// the file of their device model
no_inline -module "crn_tb_tests_trk"
