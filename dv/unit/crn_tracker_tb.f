rtl/crn_pkg.sv
rtl/crn_cfg_if.sv
rtl/crn_act_if.sv
rtl/crn_issue_if.sv
rtl/crn_cand_if.sv
rtl/crn_rank_if.sv
rtl/crn_block_if.sv
dv/models/fakeregfile_32x46.sv
rtl/crn_ram_1r1w.sv
rtl/crn_trk_pipe.sv
rtl/crn_vrr_gen.sv
rtl/crn_hot_row_tracker.sv
dv/unit/crn_tracker_tb.sv
dv/sva/crn_trk_pipe_sva.sv
dv/sva/crn_hot_row_tracker_sva.sv
dv/cover/crn_trk_pipe_cover.sv
dv/cover/crn_vrr_gen_cover.sv
