# =============================================================================
# crn_sched_bank_table.sby : per-bank timing and tFAW proofs of the bank table
# =============================================================================

[tasks]
bank000 proof
bank127 proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 24

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
bank000: read_slang --no-implicit-memories -G BANK=0 crn_sched_pkg.sv crn_sched_cfg_if.sv crn_sched_bank_if.sv crn_sched_issue_if.sv crn_sched_bank_table.sv crn_sched_bank_table_formal.sv --top crn_sched_bank_table_formal
bank127: read_slang --no-implicit-memories -G BANK=127 crn_sched_pkg.sv crn_sched_cfg_if.sv crn_sched_bank_if.sv crn_sched_issue_if.sv crn_sched_bank_table.sv crn_sched_bank_table_formal.sv --top crn_sched_bank_table_formal
cover: read_slang --no-implicit-memories -G BANK=0 crn_sched_pkg.sv crn_sched_cfg_if.sv crn_sched_bank_if.sv crn_sched_issue_if.sv crn_sched_bank_table.sv crn_sched_bank_table_formal.sv --top crn_sched_bank_table_formal
hierarchy -top crn_sched_bank_table_formal
proc
setundef -undriven -anyseq
prep -top crn_sched_bank_table_formal

[files]
../../rtl/sched/crn_sched_pkg.sv
../../rtl/sched/crn_sched_cfg_if.sv
../../rtl/sched/crn_sched_bank_if.sv
../../rtl/sched/crn_sched_issue_if.sv
../../rtl/sched/crn_sched_bank_table.sv
crn_sched_bank_table_formal.sv
