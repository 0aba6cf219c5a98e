dv/unit/clm_chist/tb_clm_chist.sv
