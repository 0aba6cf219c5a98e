dv/common/clm_tb_reset.sv
dv/sva/clm_seq_sva.sv
dv/unit/clm_seq/tb_clm_seq.sv
