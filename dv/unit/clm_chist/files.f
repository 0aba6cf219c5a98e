dv/unit/clm_chist/tb_clm_chist.sv
dv/sva/clm_chist_sva.sv
