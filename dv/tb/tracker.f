dv/models/fakeregfile_32x46.sv
dv/sva/crn_hot_row_tracker_sva.sv
dv/sva/crn_trk_pipe_sva.sv
dv/cover/crn_trk_pipe_cover.sv
dv/cover/crn_vrr_gen_cover.sv
dv/tb/crn_tb_trk_lane_rules.sv
