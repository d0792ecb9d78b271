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
dv/gate/crn_rfm_engine.sv
