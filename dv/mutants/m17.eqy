# =============================================================================
# m17.eqy : credit timer with late flag reset high
# =============================================================================
# run.sh runs this in the copy that holds the mutant, with the original
# sources under gold/.

[gold]
read_slang --no-implicit-memories gold/rtl/crn_pkg.sv gold/rtl/crn_cfg_if.sv gold/rtl/crn_issue_if.sv gold/rtl/crn_rank_if.sv gold/rtl/crn_block_if.sv gold/rtl/crn_err_if.sv gold/rtl/crn_credit_timer.sv gold/dv/mutants/crn_credit_timer_flat.sv --top crn_credit_timer_flat
prep -flatten -top crn_credit_timer_flat

[gate]
read_slang --no-implicit-memories rtl/crn_pkg.sv rtl/crn_cfg_if.sv rtl/crn_issue_if.sv rtl/crn_rank_if.sv rtl/crn_block_if.sv rtl/crn_err_if.sv rtl/crn_credit_timer.sv dv/mutants/crn_credit_timer_flat.sv --top crn_credit_timer_flat
prep -flatten -top crn_credit_timer_flat

# The mutated register is compared through the outputs only
[match crn_credit_timer_flat]
gold-nomatch *.over
gate-nomatch *.over
gold-nomatch *.over_q
gate-nomatch *.over_q

# One partition, so that every other register is compared as well
[partition crn_credit_timer_flat]
merge *

[strategy induction]
use sat
depth 2
