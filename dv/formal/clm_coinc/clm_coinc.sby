[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D CLM_SPADS=4 -D CLM_WIN_MAX=8 -D SYNTHESIS -D FORMAL clm_pkg.sv clm_coinc.sv clm_coinc_model.sv clm_gate_env.sv clm_coinc_proof.sv --top clm_coinc_proof
prep -top clm_coinc_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_coinc.sv
../../sva/clm_coinc_model.sv
../common/clm_gate_env.sv
clm_coinc_proof.sv
