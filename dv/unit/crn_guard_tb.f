rtl/crn_pkg.sv
rtl/crn_cfg_if.sv
rtl/crn_act_if.sv
rtl/crn_issue_if.sv
rtl/crn_rank_if.sv
rtl/crn_block_if.sv
rtl/crn_err_if.sv
rtl/crn_bank_guard.sv
dv/sva/crn_bank_guard_sva.sv
dv/unit/crn_guard_tb.sv
