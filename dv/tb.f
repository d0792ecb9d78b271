dv/sva/crn_act_account_sva.sv
dv/sva/crn_bank_guard_sva.sv
dv/sva/crn_cmd_arbiter_sva.sv
dv/sva/crn_credit_timer_sva.sv
dv/sva/crn_refresh_seq_sva.sv
dv/sva/crn_regs_sva.sv
dv/cover/crn_act_account_cover.sv
dv/cover/crn_bank_guard_cover.sv
dv/cover/crn_cmd_arbiter_cover.sv
dv/cover/crn_credit_timer_cover.sv
dv/cover/crn_refresh_seq_cover.sv
dv/cover/crn_regs_cover.sv
dv/cover/crn_rfm_engine_cover.sv
dv/tb/crn_tb_pkg.sv
dv/tb/crn_tb_apb.sv
dv/tb/crn_tb_sched.sv
dv/tb/crn_tb_model.sv
dv/tb/crn_tb_rank_chk.sv
dv/tb/crn_tb_tests.sv
dv/tb/crn_tb_tests_acc.sv
dv/tb/crn_tb_tests_trk.sv
dv/tb/crn_tb_tests_cov.sv
dv/tb/crn_tb_tests_ref.sv
dv/tb/crn_tb_tests_rep.sv
dv/tb/crn_tb_tests_keep.sv
dv/tb/crn_tb.sv
