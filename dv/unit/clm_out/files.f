dv/unit/clm_out/tb_clm_out.sv
