# =============================================================================
# m11.eqy : registers loading write data outside a write setup phase
# =============================================================================
# run.sh runs this in the copy that holds the mutant, with the original
# sources under gold/.

[gold]
read_slang --no-implicit-memories gold/rtl/sched/crn_sched_pkg.sv gold/rtl/sched/crn_sched_cfg_if.sv gold/rtl/sched/crn_sched_stat_if.sv gold/rtl/sched/crn_sched_event_if.sv gold/rtl/sched/crn_sched_issue_if.sv gold/rtl/sched/crn_sched_events.sv gold/rtl/sched/crn_sched_regs.sv gold/dv/sched/mutants/crn_sched_regs_flat.sv --top crn_sched_regs_flat
prep -flatten -top crn_sched_regs_flat

[gate]
read_slang --no-implicit-memories rtl/sched/crn_sched_pkg.sv rtl/sched/crn_sched_cfg_if.sv rtl/sched/crn_sched_stat_if.sv rtl/sched/crn_sched_event_if.sv rtl/sched/crn_sched_issue_if.sv rtl/sched/crn_sched_events.sv rtl/sched/crn_sched_regs.sv dv/sched/mutants/crn_sched_regs_flat.sv --top crn_sched_regs_flat
prep -flatten -top crn_sched_regs_flat

# The mutated register is compared through the outputs only
[match crn_sched_regs_flat]
gold-nomatch *.write_data_q
gate-nomatch *.write_data_q

# One partition, so that every other register is compared as well
[partition crn_sched_regs_flat]
merge *

[strategy induction]
use sat
depth 2
