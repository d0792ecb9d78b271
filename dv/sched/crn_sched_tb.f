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
+incdir+dv/sched/tb
dv/sched/tb/crn_sched_tb.vlt
dv/sched/sva/crn_sched_sva.sv
dv/sched/sva/crn_sched_bank_table_sva.sv
dv/sched/sva/crn_sched_maint_sva.sv
dv/sched/sva/crn_sched_regs_sva.sv
dv/sched/sva/crn_sched_queue_sva.sv
dv/sched/sva/crn_sched_hazard_sva.sv
dv/sched/sva/crn_sched_pick_sva.sv
dv/sched/sva/crn_sched_issue_sva.sv
dv/tb/crn_tb_pkg.sv
dv/tb/crn_tb_apb.sv
dv/sched/tb/crn_sched_tb_pkg.sv
dv/sched/tb/crn_sched_tb_front.sv
dv/sched/tb/crn_sched_tb_maint.sv
dv/sched/tb/crn_sched_tb_dram.sv
dv/sched/tb/crn_sched_tb_ref.sv
dv/sched/tb/crn_sched_tb_tests.sv
dv/sched/tb/crn_sched_tb.sv
