rtl/crn_pkg.sv
dv/models/fakeregfile_32x46.sv
rtl/crn_ram_1r1w.sv
rtl/crn_trk_pipe.sv
dv/unit/crn_trk_pipe_tb.sv
dv/sva/crn_trk_pipe_sva.sv
dv/cover/crn_trk_pipe_cover.sv
