[options]
# Unbounded, by k-induction, with two channels and the settings free. The
# lemmas of MARK_LEMMAS tie the harness's copy of the row to the unit's
# queue, table, pair results, marks and pointer, which makes the checks
# inductive in three steps.
mode prove
depth 3

[engines]
smtbmc yices

[script]
# The unit's own properties use implications, which read_slang does not
# take, so the unit is read without them and the harness on its own.
read_slang --ignore-assertions -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D CLM_ROWS=2 -D SYNTHESIS clm_pkg.sv clm_bloom.sv clm_bloom_probe.sv --top clm_bloom_probe
read_slang -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D CLM_ROWS=2 -D SYNTHESIS -D FORMAL -D MARK_CHECKS -D HAND_CHECKS -D MARK_LEMMAS -D BL_GAP=2 -D BL_BOUND=9 clm_pkg.sv clm_bloom_proof.sv --top clm_bloom_proof
prep -flatten -top clm_bloom_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_bloom.sv
clm_bloom_probe.sv
clm_bloom_proof.sv
