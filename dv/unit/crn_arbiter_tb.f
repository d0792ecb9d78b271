rtl/crn_pkg.sv
rtl/crn_cfg_if.sv
rtl/crn_issue_if.sv
rtl/crn_cand_if.sv
rtl/crn_rank_if.sv
rtl/crn_block_if.sv
rtl/crn_err_if.sv
rtl/crn_cmd_arbiter.sv
dv/sva/crn_cmd_arbiter_sva.sv
dv/unit/crn_arbiter_tb.sv
