dv/unit/clm_fhist/tb_clm_fhist.sv
