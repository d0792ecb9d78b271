rtl/crn_pkg.sv
rtl/crn_cfg_if.sv
rtl/crn_act_if.sv
rtl/crn_issue_if.sv
rtl/crn_cand_if.sv
rtl/crn_rank_if.sv
rtl/crn_block_if.sv
rtl/crn_act_account.sv
dv/sva/crn_act_account_sva.sv
dv/unit/crn_account_tb.sv
