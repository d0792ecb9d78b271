# =============================================================================
# crn_refresh_seq.sby : round and forced-set proofs of the refresh sequencer
# =============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories crn_pkg.sv crn_cfg_if.sv crn_issue_if.sv crn_cand_if.sv crn_rank_if.sv crn_block_if.sv crn_refresh_seq.sv crn_refresh_seq_formal.sv --top crn_refresh_seq_formal
prep -top crn_refresh_seq_formal

[files]
../rtl/crn_pkg.sv
../rtl/crn_cfg_if.sv
../rtl/crn_issue_if.sv
../rtl/crn_cand_if.sv
../rtl/crn_rank_if.sv
../rtl/crn_block_if.sv
../rtl/crn_refresh_seq.sv
crn_refresh_seq_formal.sv
