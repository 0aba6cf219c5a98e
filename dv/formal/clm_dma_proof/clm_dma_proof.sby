[options]
mode bmc
# Bounded, 24 cycles from reset. The first W beats fall within the bound, a
# capture end does not, and each added step about doubles the run time.
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -D CLM_NUM_CH=1 -D SYNTHESIS clm_pkg.sv fakeregfile_128x64.sv clm_ram_1r1w.sv clm_dma.sv --top clm_dma
read_slang -D CLM_NUM_CH=1 -D SYNTHESIS -D FORMAL clm_pkg.sv clm_dma_track.sv clm_dma_proof.sv --top clm_dma_proof
prep -flatten -top clm_dma_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/clm_ram_1r1w.sv
../../../rtl/clm_dma.sv
../../sva/clm_dma_track.sv
clm_dma_proof.sv
