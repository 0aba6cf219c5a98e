[options]
# Bounded, 13 steps. Rows with many invalid echoes pass quickly, so this
# reaches the second row: clm_bloom_reach shows the last pixel of the first
# row handed over at step 8 and a marked echo of the second row at step 10.
# Each further step about doubles the run time.
mode bmc
depth 13

[engines]
abc bmc3

[script]
# The unit's own properties use implications, which read_slang does not
# take, so the unit is read without them and the harness on its own.
read_slang --ignore-assertions -D CLM_NUM_CH=4 -D CLM_ZONES=2 -D CLM_ROWS=2 -D SYNTHESIS clm_pkg.sv clm_bloom.sv clm_bloom_probe.sv --top clm_bloom_probe
read_slang -D CLM_NUM_CH=4 -D CLM_ZONES=2 -D CLM_ROWS=2 -D SYNTHESIS -D FORMAL -D MARK_CHECKS -D HAND_CHECKS -D BL_GAP=2 -D BL_BOUND=9 clm_pkg.sv clm_bloom_proof.sv --top clm_bloom_proof
prep -flatten -top clm_bloom_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_bloom.sv
clm_bloom_probe.sv
clm_bloom_proof.sv
