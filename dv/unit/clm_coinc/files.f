dv/unit/clm_coinc/tb_clm_coinc.sv
dv/sva/clm_coinc_model.sv
dv/sva/clm_coinc_sva.sv
