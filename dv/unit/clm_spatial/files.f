dv/unit/clm_spatial/tb_clm_spatial.sv
dv/sva/clm_spatial_sva.sv
