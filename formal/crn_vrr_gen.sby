# =============================================================================
# crn_vrr_gen.sby : victim order proofs of the victim generator
# =============================================================================

[tasks]
bank00 proof
bank21 proof
cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
bank00: read_slang --no-implicit-memories -G TRACKED=0 crn_pkg.sv crn_vrr_gen.sv crn_vrr_gen_formal.sv --top crn_vrr_gen_formal
bank21: read_slang --no-implicit-memories -G TRACKED=21 crn_pkg.sv crn_vrr_gen.sv crn_vrr_gen_formal.sv --top crn_vrr_gen_formal
cover: read_slang --no-implicit-memories -G TRACKED=21 crn_pkg.sv crn_vrr_gen.sv crn_vrr_gen_formal.sv --top crn_vrr_gen_formal
prep -top crn_vrr_gen_formal

[files]
../rtl/crn_pkg.sv
../rtl/crn_vrr_gen.sv
crn_vrr_gen_formal.sv
