dv/common/clm_tb_reset.sv
dv/unit/clm_dma/tb_clm_dma.sv
dv/sva/clm_dma_track.sv
dv/sva/clm_dma_sva.sv
