dv/unit/clm_fhist/tb_clm_fhist.sv
dv/sva/clm_fhist_sva.sv
