rtl/crn_pkg.sv
rtl/crn_cfg_if.sv
rtl/crn_issue_if.sv
rtl/crn_cand_if.sv
rtl/crn_rank_if.sv
rtl/crn_block_if.sv
rtl/crn_err_if.sv
rtl/crn_credit_timer.sv
rtl/crn_refresh_seq.sv
dv/sva/crn_credit_timer_sva.sv
dv/sva/crn_refresh_seq_sva.sv
dv/unit/crn_refresh_tb.sv
