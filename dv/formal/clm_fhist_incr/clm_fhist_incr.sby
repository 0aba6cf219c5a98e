[options]
mode prove
# Unbounded, by k-induction over 3 steps
depth 3

[engines]
smtbmc bitwuzla

[script]
# The unit's own properties use implications, which read_slang does not
# take, so the unit is read without them and the harness on its own.
read_slang --ignore-assertions -D SYNTHESIS clm_pkg.sv clm_fhist.sv clm_fhist_probe.sv --top clm_fhist_probe
read_slang -D SYNTHESIS -D FORMAL clm_pkg.sv clm_fhist_proof.sv --top clm_fhist_proof
prep -flatten -top clm_fhist_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_fhist.sv
clm_fhist_probe.sv
clm_fhist_proof.sv
