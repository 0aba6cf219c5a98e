dv/unit/clm_seq/tb_clm_seq.sv
