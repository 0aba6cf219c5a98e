[options]
# Unbounded, by property-directed reachability, with one zone and BL_RADIUS 2.
# With one zone only the bound from the pixel's turn is checked, and 6 is the
# least bound that holds: a pixel whose last echo waited in the input queue
# is handed over 6 cycles after that echo arrived, so one cycle more fails.
mode prove

[engines]
abc pdr

[script]
# The unit's own properties use implications, which read_slang does not
# take, so the unit is read without them and the harness on its own.
read_slang --ignore-assertions -D CLM_NUM_CH=4 -D CLM_ZONES=1 -D CLM_ROWS=2 -D SYNTHESIS clm_pkg.sv clm_bloom.sv clm_bloom_probe.sv --top clm_bloom_probe
read_slang -D CLM_NUM_CH=4 -D CLM_ZONES=1 -D CLM_ROWS=2 -D SYNTHESIS -D FORMAL -D HAND_CHECKS -D BOUND_CHECKS -D BL_GAP=2 -D BL_BOUND=6 -D BL_RADIUS=2 clm_pkg.sv clm_bloom_proof.sv --top clm_bloom_proof
prep -flatten -top clm_bloom_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_bloom.sv
clm_bloom_probe.sv
clm_bloom_proof.sv
