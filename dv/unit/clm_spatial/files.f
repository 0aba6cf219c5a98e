dv/unit/clm_spatial/tb_clm_spatial.sv
