[options]
mode prove
# Unbounded, by k-induction over 12 steps, the least that passes
depth 12

[engines]
smtbmc bitwuzla

[script]
# The unit's own properties use implications, which read_slang does not
# take, so the unit is read without them and the harness on its own. The
# banks are the one-word RAM model of the proofs, not the SRAM wrapper.
read_slang --ignore-assertions -D SYNTHESIS clm_pkg.sv clm_ram_1rw_track.sv clm_chist.sv clm_chist_probe.sv --top clm_chist_probe
read_slang -D SYNTHESIS -D FORMAL clm_pkg.sv clm_chist_incr_proof.sv --top clm_chist_incr_proof
prep -flatten -top clm_chist_incr_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_chist.sv
../common/clm_ram_1rw_track.sv
clm_chist_probe.sv
clm_chist_incr_proof.sv
