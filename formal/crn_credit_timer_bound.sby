# =============================================================================
# crn_credit_timer_bound.sby : balance bound of the credit timer, reduced scale
# =============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 40

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -G RESPONSIVE=1 -G TREFI_LOW=4096 -G TREFI_SPAN=256 -G DEADLINE=6 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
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
