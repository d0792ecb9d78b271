rtl/sched/crn_sched_pkg.sv
rtl/sched/crn_sched_cfg_if.sv
rtl/sched/crn_sched_stat_if.sv
rtl/sched/crn_sched_event_if.sv
rtl/sched/crn_sched_issue_if.sv
rtl/sched/crn_sched_events.sv
rtl/sched/crn_sched_regs.sv
dv/sched/sva/crn_sched_regs_sva.sv
dv/sched/unit/crn_sched_regs_header_tb.sv
dv/sched/unit/crn_sched_regs_header.c
