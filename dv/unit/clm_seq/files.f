dv/common/clm_tb_reset.sv
dv/unit/clm_seq/tb_clm_seq.sv
