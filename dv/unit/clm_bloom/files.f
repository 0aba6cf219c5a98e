dv/unit/clm_bloom/tb_clm_bloom.sv
dv/common/clm_tb_reset.sv
