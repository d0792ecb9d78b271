# =============================================================================
# crn_cmd_arbiter.sby : arbiter port and issue proofs with the guard
# =============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 1
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_cmd_arbiter.sv crn_cmd_arbiter_formal.sv --top crn_cmd_arbiter_formal
prep -top crn_cmd_arbiter_formal

[files]
../rtl/crn_pkg.sv
../rtl/crn_cfg_if.sv
../rtl/crn_act_if.sv
../rtl/crn_issue_if.sv
../rtl/crn_cand_if.sv
../rtl/crn_rank_if.sv
../rtl/crn_block_if.sv
../rtl/crn_err_if.sv
../rtl/crn_bank_guard.sv
../rtl/crn_cmd_arbiter.sv
crn_cmd_arbiter_formal.sv
