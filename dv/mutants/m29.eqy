# =============================================================================
# m29.eqy : refresh sequencer with all-bank valid reset high
# =============================================================================
# run.sh runs this in the copy that holds the mutant, with the original
# sources under gold/.

[gold]
read_slang --no-implicit-memories gold/rtl/crn_pkg.sv gold/rtl/crn_cfg_if.sv gold/rtl/crn_issue_if.sv gold/rtl/crn_rank_if.sv gold/rtl/crn_block_if.sv gold/rtl/crn_cand_if.sv gold/rtl/crn_refresh_seq.sv gold/dv/mutants/crn_refresh_seq_flat.sv --top crn_refresh_seq_flat
prep -flatten -top crn_refresh_seq_flat

[gate]
read_slang --no-implicit-memories rtl/crn_pkg.sv rtl/crn_cfg_if.sv rtl/crn_issue_if.sv rtl/crn_rank_if.sv rtl/crn_block_if.sv rtl/crn_cand_if.sv rtl/crn_refresh_seq.sv dv/mutants/crn_refresh_seq_flat.sv --top crn_refresh_seq_flat
prep -flatten -top crn_refresh_seq_flat

# The mutated register is compared through the outputs only
[match crn_refresh_seq_flat]
gold-nomatch *.ab_valid_q
gate-nomatch *.ab_valid_q

# One partition, so that every other register is compared as well
[partition crn_refresh_seq_flat]
merge *

[strategy pdr]
use sby
engine abc pdr
