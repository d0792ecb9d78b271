# =============================================================================
# crn_act_account.sby : count and ceiling proofs of the activation accounting
# =============================================================================

[tasks]
free000 free
free127 free
held000 held
held127 held
raise
cover

[options]
free: mode prove
free: depth 6
held: mode prove
held: depth 6
raise: mode prove
raise: depth 8
cover: mode cover
cover: depth 12

[engines]
free: smtbmc yices
held: smtbmc boolector
raise: smtbmc yices
cover: smtbmc yices

[script]
free000: read_slang --no-implicit-memories -G TRACKED=0 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_act_account.sv crn_act_account_formal.sv --top crn_act_account_formal
free127: read_slang --no-implicit-memories -G TRACKED=127 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_act_account.sv crn_act_account_formal.sv --top crn_act_account_formal
held000: read_slang --no-implicit-memories -G MMT_HELD=1 -G TRACKED=0 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_act_account.sv crn_act_account_formal.sv --top crn_act_account_formal
held127: read_slang --no-implicit-memories -G MMT_HELD=1 -G TRACKED=127 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_act_account.sv crn_act_account_formal.sv --top crn_act_account_formal
raise: read_slang --no-implicit-memories -G MMT_LOADED=1 -G SPEC_RAISE=1 -G TRACKED=45 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_act_account.sv crn_act_account_formal.sv --top crn_act_account_formal
cover: read_slang --no-implicit-memories -G TRACKED=45 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_act_account.sv crn_act_account_formal.sv --top crn_act_account_formal
prep -top crn_act_account_formal

[files]
../rtl/crn_pkg.sv
../rtl/crn_cfg_if.sv
../rtl/crn_act_if.sv
../rtl/crn_issue_if.sv
../rtl/crn_cand_if.sv
../rtl/crn_rank_if.sv
../rtl/crn_block_if.sv
../rtl/crn_act_account.sv
crn_act_account_formal.sv
