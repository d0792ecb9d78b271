# =============================================================================
# crn_credit_timer.sby : phase and credit proofs of the credit timer
# =============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -G RESPONSIVE=0 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
prep -top crn_credit_timer_formal

[files]
../rtl/crn_pkg.sv
../rtl/crn_cfg_if.sv
../rtl/crn_issue_if.sv
../rtl/crn_rank_if.sv
../rtl/crn_block_if.sv
../rtl/crn_err_if.sv
../rtl/crn_credit_timer.sv
crn_credit_timer_formal.sv
