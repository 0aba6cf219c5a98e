[options]
mode prove
# Unbounded, by k-induction over 4 steps
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL clm_pkg.sv clm_fe.sv clm_shot_track.sv clm_fe_gate_proof.sv --top clm_fe_gate_proof
prep -flatten -top clm_fe_gate_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_fe.sv
../common/clm_check.svh
../common/clm_shot_track.sv
clm_fe_gate_proof.sv
