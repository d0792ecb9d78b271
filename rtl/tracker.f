rtl/crn_pkg.sv
rtl/crn_cfg_if.sv
rtl/crn_act_if.sv
rtl/crn_issue_if.sv
rtl/crn_cand_if.sv
rtl/crn_rank_if.sv
rtl/crn_block_if.sv
rtl/crn_err_if.sv
rtl/crn_sync.sv
rtl/crn_regs.sv
rtl/crn_credit_timer.sv
rtl/crn_refresh_seq.sv
rtl/crn_act_account.sv
rtl/crn_cmd_arbiter.sv
rtl/crn_bank_guard.sv
rtl/crn_ram_1r1w.sv
rtl/crn_trk_pipe.sv
rtl/crn_vrr_gen.sv
rtl/crn_hot_row_tracker.sv
rtl/crn_rfm_engine.sv
