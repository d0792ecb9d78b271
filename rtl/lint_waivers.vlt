// =============================================================================
// lint_waivers.vlt : Verilator lint waivers with their reasons
// =============================================================================

`verilator_config

// -----------------------------------------------------------------------------
// Package
// -----------------------------------------------------------------------------
// The tracker sizes in the package have no reader in the base build
lint_off -rule UNUSEDPARAM -file "*rtl/crn_pkg.sv" -match "*'TRACKER_ENTRIES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/crn_pkg.sv" -match "*'TRK_COUNT_WIDTH'*"

// bank_set takes a whole bank index and returns its set field, so the group
// bits of the argument are unread by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/crn_pkg.sv" -match "*'bank'*"

// -----------------------------------------------------------------------------
// Top level
// -----------------------------------------------------------------------------
// The VRR eligibility mask and the shadow RAA_MMT change flag from activation
// accounting are read only by the hot-row tracker, which the base build
// leaves out.
lint_off -rule UNUSEDSIGNAL -file "*rtl/crn_rfm_engine.sv" -match "*'vrr_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crn_rfm_engine.sv" -match "*'shadow_moved'*"

// The base build ties off the VRR candidate, so the arbiter's held flag
// for that source has no reader there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/crn_cand_if.sv" -match "*'held'*"
