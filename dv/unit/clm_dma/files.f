dv/common/clm_tb_reset.sv
dv/unit/clm_dma/tb_clm_dma.sv
