[options]
mode prove
# Unbounded, by k-induction over 4 steps on the invariants of the harness
# (2 is the least that passes)
depth 4

[engines]
smtbmc bitwuzla

[script]
# The unit is read without its own properties, which use implications that
# read_slang does not take, and its beat buffer is the one-slot RAM model.
# The probe brings out the registers that the invariants name.
# The build has one channel of one row, so every capture is a line-mode one.
read_slang --ignore-assertions -D CLM_NUM_CH=1 -D CLM_ROWS=1 -D SYNTHESIS clm_pkg.sv clm_dma_pkg.sv clm_ram_1r1w_track.sv clm_dma_read.sv clm_dma_burst.sv clm_dma_resp.sv clm_dma.sv clm_dma_peek_pkg.sv clm_dma_probe.sv --top clm_dma_probe
read_slang -D CLM_NUM_CH=1 -D CLM_ROWS=1 -D SYNTHESIS -D FORMAL clm_pkg.sv clm_dma_peek_pkg.sv clm_dma_track.sv clm_dma_proof.sv --top clm_dma_proof
prep -flatten -top clm_dma_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_dma_pkg.sv
../../../rtl/clm_dma_read.sv
../../../rtl/clm_dma_burst.sv
../../../rtl/clm_dma_resp.sv
../../../rtl/clm_dma.sv
../../sva/clm_dma_track.sv
clm_ram_1r1w_track.sv
clm_dma_peek_pkg.sv
clm_dma_probe.sv
clm_dma_proof.sv
