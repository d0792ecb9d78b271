rtl/crn_pkg.sv
rtl/crn_cfg_if.sv
rtl/crn_rank_if.sv
rtl/crn_issue_if.sv
rtl/crn_err_if.sv
rtl/crn_regs.sv
dv/sva/crn_regs_sva.sv
dv/unit/crn_regs_header_tb.sv
dv/unit/crn_regs_header.c
