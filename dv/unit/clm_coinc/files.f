dv/unit/clm_coinc/tb_clm_coinc.sv
