[options]
# Covers of the marks check's reach at NUM_CH 2 and its depth: the last
# pixel of the first row, a marked tracked echo, and the second row's
# compare and marked hand-over
mode cover
depth 15

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D CLM_ROWS=2 -D SYNTHESIS clm_pkg.sv clm_bloom.sv clm_bloom_probe.sv --top clm_bloom_probe
read_slang -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D CLM_ROWS=2 -D SYNTHESIS -D FORMAL -D MARK_CHECKS -D HAND_CHECKS -D REACH_COVERS -D BL_GAP=2 -D BL_BOUND=9 clm_pkg.sv clm_bloom_proof.sv --top clm_bloom_proof
prep -flatten -top clm_bloom_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_bloom.sv
clm_bloom_probe.sv
clm_bloom_proof.sv
