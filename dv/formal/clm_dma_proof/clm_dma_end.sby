[options]
mode cover
# The capture that the harness drives here ends at step 121, and the search
# starts one step before the end
depth 122
skip 120
# The trace is written by simulating the witness, which is much faster than
# reading every signal of 121 steps back from the solver
vcd_sim on

[engines]
# Yices reached the cover over three times faster than bitwuzla
smtbmc yices

[script]
# The unit is read without its own properties, which use implications that
# read_slang does not take, and its beat buffer is the one-slot RAM model.
# The probe brings out the registers that the invariants name.
# The build has one channel of one row, so every capture is a line-mode one.
read_slang --ignore-assertions -D CLM_NUM_CH=1 -D CLM_ROWS=1 -D SYNTHESIS clm_pkg.sv clm_dma_pkg.sv clm_ram_1r1w_track.sv clm_dma_read.sv clm_dma_burst.sv clm_dma_resp.sv clm_dma.sv clm_dma_peek_pkg.sv clm_dma_probe.sv --top clm_dma_probe
read_slang -D CLM_NUM_CH=1 -D CLM_ROWS=1 -D SYNTHESIS -D FORMAL -D CLM_DMA_END_COVER clm_pkg.sv clm_dma_peek_pkg.sv clm_dma_track.sv clm_dma_proof.sv --top clm_dma_proof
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
