// =============================================================================
// crn_sys_tb_tracker.f : system testbench, engine tracker build with the scheduler
// =============================================================================

-f rtl/tracker.f
-f rtl/sched.f
dv/models/fakeregfile_32x46.sv
+incdir+dv/sys
dv/sched/tb/crn_sched_tb.vlt
dv/sys/crn_sys_tb.vlt
dv/sva/crn_act_account_sva.sv
dv/sva/crn_bank_guard_sva.sv
dv/sva/crn_cmd_arbiter_sva.sv
dv/sva/crn_credit_timer_sva.sv
dv/sva/crn_refresh_seq_sva.sv
dv/sva/crn_regs_sva.sv
dv/sva/crn_hot_row_tracker_sva.sv
dv/sva/crn_trk_pipe_sva.sv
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
dv/tb/crn_tb_model.sv
dv/tb/crn_tb_rank_chk.sv
dv/sched/tb/crn_sched_tb_pkg.sv
dv/sched/tb/crn_sched_tb_front.sv
dv/sched/tb/crn_sched_tb_dram.sv
dv/sched/tb/crn_sched_tb_ref.sv
dv/sys/crn_sys_tb_engine.sv
dv/sys/crn_sys_tb_sched.sv
dv/sys/crn_sys_tb_power.sv
dv/sys/crn_sys_tb_figures.sv
dv/sys/crn_sys_tb_tests.sv
dv/sys/crn_sys_tb.sv
dv/sys/crn_sys_tb_tracker.sv
