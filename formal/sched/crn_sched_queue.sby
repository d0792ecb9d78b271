# =============================================================================
# crn_sched_queue.sby : age order, ownership and choice proofs of the queues
# =============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 12

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-implicit-memories crn_sched_pkg.sv crn_sched_cfg_if.sv crn_sched_bank_if.sv crn_sched_issue_if.sv crn_sched_stat_if.sv crn_sched_alloc_if.sv crn_sched_cand_if.sv crn_sched_hazard.sv crn_sched_queue.sv crn_sched_queue_formal.sv --top crn_sched_queue_formal
hierarchy -top crn_sched_queue_formal
proc
setundef -undriven -anyseq
prep -top crn_sched_queue_formal

[files]
../../rtl/sched/crn_sched_pkg.sv
../../rtl/sched/crn_sched_cfg_if.sv
../../rtl/sched/crn_sched_bank_if.sv
../../rtl/sched/crn_sched_issue_if.sv
../../rtl/sched/crn_sched_stat_if.sv
../../rtl/sched/crn_sched_alloc_if.sv
../../rtl/sched/crn_sched_cand_if.sv
../../rtl/sched/crn_sched_hazard.sv
../../rtl/sched/crn_sched_queue.sv
crn_sched_queue_formal.sv
