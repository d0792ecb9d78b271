# =============================================================================
# crn_credit_timer_bound.sby : balance bound of the credit timer, reduced scale
# =============================================================================

[tasks]
proof
sr
pb
cover
sr_cover
pb_cover

[options]
proof: mode prove
sr: mode prove
pb: mode prove
cover: mode cover
cover: depth 40
sr_cover: mode cover
sr_cover: depth 40
pb_cover: mode cover
pb_cover: depth 40

[engines]
proof: abc pdr
sr: abc pdr
pb: abc pdr
cover: smtbmc yices
sr_cover: smtbmc yices
pb_cover: smtbmc yices

[script]
proof: read_slang --no-implicit-memories -G RESPONSIVE=1 -G TREFI_LOW=4096 -G TREFI_SPAN=256 -G DEADLINE=6 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
cover: read_slang --no-implicit-memories -G RESPONSIVE=1 -G TREFI_LOW=4096 -G TREFI_SPAN=256 -G DEADLINE=6 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
sr: read_slang --no-implicit-memories -G RESPONSIVE=1 -G SELF_REFRESH=1 -G TREFI_LOW=4096 -G TREFI_SPAN=0 -G DEADLINE=6 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
sr_cover: read_slang --no-implicit-memories -G RESPONSIVE=1 -G SELF_REFRESH=1 -G TREFI_LOW=4096 -G TREFI_SPAN=0 -G DEADLINE=6 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
pb: read_slang --no-implicit-memories -G RESPONSIVE=1 -G PER_BANK=1 -G TREFI_LOW=8192 -G TREFI_SPAN=0 -G DEADLINE=3 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
pb_cover: read_slang --no-implicit-memories -G RESPONSIVE=1 -G PER_BANK=1 -G TREFI_LOW=8192 -G TREFI_SPAN=0 -G DEADLINE=3 crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_credit_timer.sv crn_credit_timer_formal.sv --top crn_credit_timer_formal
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
