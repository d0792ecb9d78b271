# =============================================================================
# crn_trk_pipe.sby : VRR queue proofs of the tracker table pipeline
# =============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories crn_pkg.sv crn_ram_1r1w_free.sv crn_trk_pipe.sv crn_trk_pipe_formal.sv --top crn_trk_pipe_formal
hierarchy -top crn_trk_pipe_formal
proc
setundef -undriven -anyseq
prep -top crn_trk_pipe_formal

[files]
../rtl/crn_pkg.sv
crn_ram_1r1w_free.sv
../rtl/crn_trk_pipe.sv
crn_trk_pipe_formal.sv
