[options]
mode prove
# Unbounded, by k-induction over 4 steps
depth 4

[engines]
smtbmc yices

[script]
# The units' own properties use implications, which read_slang does not
# take, so the units are read without them and the harness on its own. The
# banks are the one-word RAM model of the proofs, since no bank data reaches
# the tap timing.
read_slang --ignore-assertions --unroll-limit=100000 -D SYNTHESIS clm_pkg.sv clm_ram_1rw_track.sv clm_fe.sv clm_spatial.sv clm_coinc.sv clm_chist.sv clm_tap_chain.sv --top clm_tap_chain
read_slang -D SYNTHESIS -D FORMAL clm_pkg.sv clm_shot_track.sv clm_tap_timing_proof.sv --top clm_tap_timing_proof
prep -flatten -top clm_tap_timing_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_fe.sv
../../../rtl/clm_spatial.sv
../../../rtl/clm_coinc.sv
../../../rtl/clm_chist.sv
../common/clm_ram_1rw_track.sv
../common/clm_check.svh
../common/clm_shot_track.sv
clm_tap_chain.sv
clm_tap_timing_proof.sv
