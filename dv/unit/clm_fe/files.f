dv/unit/clm_fe/tb_clm_fe.sv
