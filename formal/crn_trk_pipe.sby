# =============================================================================
# crn_trk_pipe.sby : VRR queue and period-end proofs of the table pipeline
# =============================================================================

[tasks]
proof
period_end
cover

[options]
proof: mode prove
proof: depth 8
period_end: mode prove
period_end: depth 8
cover: mode cover
cover: depth 16

[engines]
proof: smtbmc yices
period_end: smtbmc bitwuzla
cover: smtbmc yices

[script]
proof: read_slang --no-implicit-memories crn_pkg.sv crn_ram_1r1w_free.sv crn_trk_pipe.sv crn_trk_pipe_formal.sv --top crn_trk_pipe_formal
period_end: read_slang --no-implicit-memories -D CRN_PERIOD_END crn_pkg.sv crn_ram_1r1w_free.sv crn_trk_pipe.sv crn_trk_pipe_formal.sv --top crn_trk_pipe_formal
cover: read_slang --no-implicit-memories crn_pkg.sv crn_ram_1r1w_free.sv crn_trk_pipe.sv crn_trk_pipe_formal.sv --top crn_trk_pipe_formal
hierarchy -top crn_trk_pipe_formal
proc
setundef -undriven -anyseq
prep -top crn_trk_pipe_formal

[files]
../rtl/crn_pkg.sv
crn_ram_1r1w_free.sv
../rtl/crn_trk_pipe.sv
crn_trk_pipe_formal.sv
