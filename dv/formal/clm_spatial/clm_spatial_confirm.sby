[options]
mode bmc
# Bounded to the first two beats of a gate after reset. Its k-induction did
# not decide, and each checked step past the second beat took several times
# as long as the one before.
depth 17

[engines]
smtbmc yices

[script]
read_slang -D CLM_SPADS=2 -D CLM_WIN_MAX=8 -D CLM_ROWS=2 -D SYNTHESIS -D FORMAL clm_pkg.sv clm_spatial.sv clm_gate_env.sv clm_spatial_confirm_proof.sv --top clm_spatial_confirm_proof
prep -flatten -top clm_spatial_confirm_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_spatial.sv
../common/clm_gate_env.sv
clm_spatial_confirm_proof.sv
