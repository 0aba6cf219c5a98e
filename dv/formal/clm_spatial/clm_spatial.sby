[options]
mode prove
depth 9

[engines]
smtbmc yices

[script]
# The stage's own properties use implications, which read_slang does not
# take, so the stage is read without them and the harness on its own.
read_slang --ignore-assertions -D CLM_SPADS=4 -D CLM_WIN_MAX=8 -D SYNTHESIS clm_pkg.sv clm_spatial.sv --top clm_spatial
read_slang -D CLM_SPADS=4 -D CLM_WIN_MAX=8 -D SYNTHESIS -D FORMAL clm_pkg.sv clm_gate_env.sv clm_spatial_proof.sv --top clm_spatial_proof
prep -flatten -top clm_spatial_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_spatial.sv
../common/clm_gate_env.sv
clm_spatial_proof.sv
