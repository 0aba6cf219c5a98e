[options]
# Bounded, 14 steps: the first beat can leave at step 8, the first TLAST at
# step 11 and the first beat of the second line at step 12, also after a
# BL_MODE change. A run to depth 16 was stopped in step 14 after more than
# four CPU-minutes of the solver.
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
# The packer's own properties use implications, which read_slang does not
# take, so the unit is read without them and the harness on its own.
read_slang --ignore-assertions -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D SYNTHESIS clm_pkg.sv clm_ram_1r1w.sv clm_out.sv --top clm_out
read_slang -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D SYNTHESIS -D FORMAL -D ORDER_CHECKS clm_pkg.sv clm_out_order_model.sv clm_out_stream_proof.sv --top clm_out_stream_proof
prep -top clm_out_stream_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_ram_1r1w.sv
../../../rtl/clm_out.sv
../../sva/clm_out_order_model.sv
clm_out_stream_proof.sv
