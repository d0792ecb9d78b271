# =============================================================================
# crn_bank_guard.sby : window proofs of the bank guard in four-bank tasks
# =============================================================================

[tasks]
banks000 prove
banks004 prove
banks008 prove
banks012 prove
banks016 prove
banks020 prove
banks024 prove
banks028 prove
banks032 prove
banks036 prove
banks040 prove
banks044 prove
banks048 prove
banks052 prove
banks056 prove
banks060 prove
banks064 prove
banks068 prove
banks072 prove
banks076 prove
banks080 prove
banks084 prove
banks088 prove
banks092 prove
banks096 prove
banks100 prove
banks104 prove
banks108 prove
banks112 prove
banks116 prove
banks120 prove
banks124 prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
banks000: read_slang --no-implicit-memories -G FIRST_BANK=0 -G LAST_BANK=3 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks004: read_slang --no-implicit-memories -G FIRST_BANK=4 -G LAST_BANK=7 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks008: read_slang --no-implicit-memories -G FIRST_BANK=8 -G LAST_BANK=11 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks012: read_slang --no-implicit-memories -G FIRST_BANK=12 -G LAST_BANK=15 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks016: read_slang --no-implicit-memories -G FIRST_BANK=16 -G LAST_BANK=19 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks020: read_slang --no-implicit-memories -G FIRST_BANK=20 -G LAST_BANK=23 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks024: read_slang --no-implicit-memories -G FIRST_BANK=24 -G LAST_BANK=27 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks028: read_slang --no-implicit-memories -G FIRST_BANK=28 -G LAST_BANK=31 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks032: read_slang --no-implicit-memories -G FIRST_BANK=32 -G LAST_BANK=35 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks036: read_slang --no-implicit-memories -G FIRST_BANK=36 -G LAST_BANK=39 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks040: read_slang --no-implicit-memories -G FIRST_BANK=40 -G LAST_BANK=43 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks044: read_slang --no-implicit-memories -G FIRST_BANK=44 -G LAST_BANK=47 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks048: read_slang --no-implicit-memories -G FIRST_BANK=48 -G LAST_BANK=51 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks052: read_slang --no-implicit-memories -G FIRST_BANK=52 -G LAST_BANK=55 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks056: read_slang --no-implicit-memories -G FIRST_BANK=56 -G LAST_BANK=59 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks060: read_slang --no-implicit-memories -G FIRST_BANK=60 -G LAST_BANK=63 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks064: read_slang --no-implicit-memories -G FIRST_BANK=64 -G LAST_BANK=67 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks068: read_slang --no-implicit-memories -G FIRST_BANK=68 -G LAST_BANK=71 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks072: read_slang --no-implicit-memories -G FIRST_BANK=72 -G LAST_BANK=75 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks076: read_slang --no-implicit-memories -G FIRST_BANK=76 -G LAST_BANK=79 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks080: read_slang --no-implicit-memories -G FIRST_BANK=80 -G LAST_BANK=83 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks084: read_slang --no-implicit-memories -G FIRST_BANK=84 -G LAST_BANK=87 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks088: read_slang --no-implicit-memories -G FIRST_BANK=88 -G LAST_BANK=91 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks092: read_slang --no-implicit-memories -G FIRST_BANK=92 -G LAST_BANK=95 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks096: read_slang --no-implicit-memories -G FIRST_BANK=96 -G LAST_BANK=99 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks100: read_slang --no-implicit-memories -G FIRST_BANK=100 -G LAST_BANK=103 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks104: read_slang --no-implicit-memories -G FIRST_BANK=104 -G LAST_BANK=107 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks108: read_slang --no-implicit-memories -G FIRST_BANK=108 -G LAST_BANK=111 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks112: read_slang --no-implicit-memories -G FIRST_BANK=112 -G LAST_BANK=115 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks116: read_slang --no-implicit-memories -G FIRST_BANK=116 -G LAST_BANK=119 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks120: read_slang --no-implicit-memories -G FIRST_BANK=120 -G LAST_BANK=123 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
banks124: read_slang --no-implicit-memories -G FIRST_BANK=124 -G LAST_BANK=127 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
cover: read_slang --no-implicit-memories -G FIRST_BANK=36 -G LAST_BANK=39 crn_pkg.sv crn_cfg_if.sv crn_act_if.sv crn_issue_if.sv crn_rank_if.sv crn_block_if.sv crn_err_if.sv crn_bank_guard.sv crn_bank_guard_formal.sv --top crn_bank_guard_formal
prep -top crn_bank_guard_formal

[files]
../rtl/crn_pkg.sv
../rtl/crn_cfg_if.sv
../rtl/crn_act_if.sv
../rtl/crn_issue_if.sv
../rtl/crn_rank_if.sv
../rtl/crn_block_if.sv
../rtl/crn_err_if.sv
../rtl/crn_bank_guard.sv
crn_bank_guard_formal.sv
