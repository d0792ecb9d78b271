rtl/sched/crn_sched_pkg.sv
rtl/sched/crn_sched_cfg_if.sv
rtl/sched/crn_sched_stat_if.sv
rtl/sched/crn_sched_event_if.sv
rtl/sched/crn_sched_issue_if.sv
rtl/sched/crn_sched_bank_if.sv
rtl/sched/crn_sched_maint_if.sv
rtl/sched/crn_sched_slot_if.sv
rtl/sched/crn_sched_alloc_if.sv
rtl/sched/crn_sched_cand_if.sv
rtl/sched/crn_sched_events.sv
rtl/sched/crn_sched_regs.sv
rtl/sched/crn_sched_queue.sv
rtl/sched/crn_sched_hazard.sv
rtl/sched/crn_sched_bank_table.sv
rtl/sched/crn_sched_pick.sv
rtl/sched/crn_sched_maint.sv
rtl/sched/crn_sched_issue.sv
rtl/sched/crn_sched.sv
