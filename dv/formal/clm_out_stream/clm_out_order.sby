[options]
# Unbounded, by k-induction. The lemmas of ORDER_LEMMAS tie the stream
# head, the harness's held lines and its tracked slot to the packer's
# queue, read position, slot flags and buffer words, read through the
# probe, which makes the checks inductive in two steps.
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The packer's own properties use implications, which read_slang does not
# take, so the unit is read without them and the harness on its own.
read_slang --ignore-assertions -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D SYNTHESIS clm_pkg.sv clm_ram_1r1w.sv clm_out.sv clm_out_probe.sv --top clm_out_probe
read_slang -D CLM_NUM_CH=2 -D CLM_ZONES=2 -D SYNTHESIS -D FORMAL -D ORDER_CHECKS -D ORDER_LEMMAS clm_pkg.sv clm_out_order_model.sv clm_out_stream_proof.sv --top clm_out_stream_proof
prep -flatten -top clm_out_stream_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_ram_1r1w.sv
../../../rtl/clm_out.sv
../../sva/clm_out_order_model.sv
clm_out_probe.sv
clm_out_stream_proof.sv
