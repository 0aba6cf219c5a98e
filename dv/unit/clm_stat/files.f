dv/unit/clm_stat/tb_clm_stat.sv
